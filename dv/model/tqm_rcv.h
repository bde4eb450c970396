// =============================================================================
// tqm_rcv.h : frequency, sweep and phase-jump blocks
// =============================================================================
#pragma once

#include <cstdint>

#include "tqm_config.h"
#include "tqm_const.h"
#include "tqm_ops.h"
#include "tqm_slot.h"

namespace tqm {

// -----------------------------------------------------------------------------
// Frequency detector
// -----------------------------------------------------------------------------
struct FdState {
    cplx wprev;
    int64_t pfreq = 0;
    int64_t pcoh = 0;
    int64_t power = rules::kFdPowerReset;
    int64_t gain = rules::kFdGainReset;
    int64_t shift = rules::kFdShiftReset;
    int64_t freq = 0;
    int64_t coh = 0;
    int64_t count = 0;

    bool locked() const { return count == rules::kFdLockCount; }
};

struct FdOutput {
    int64_t err = 0;
    bool lock = false;
};

// Next state of the detector; state is replaced in place.
FdOutput fd_update(FdState &state, const cplx &y, int code, bool clear, bool hold);

// -----------------------------------------------------------------------------
// Sweep control
// -----------------------------------------------------------------------------
struct SweepEntry {
    uint32_t skip = 0;
    int64_t count = 0;
    int64_t offset = 0;
    int pos = 0;
    bool pass = false;
    bool good = false;
    bool seen = false;
};

class SweepControl {
public:
    void restart() { entry_ = SweepEntry(); }

    // Entry update of one symbol; returns sweep_off at 2^-24 cycles per sample.
    int64_t update(int state, bool fd_lock, bool hold, const ChannelConfig &config);

    const SweepEntry &entry() const { return entry_; }

    // Dwell expiry in ACQUIRE, which leads the sequencer to COLD
    bool expired() const { return expired_; }

private:
    SweepEntry entry_;
    bool expired_ = false;
};

// -----------------------------------------------------------------------------
// Phase-jump detector
// -----------------------------------------------------------------------------
struct JumpState {
    int64_t x[rules::kJumpTaps] = {};   // x[0] newest
    int64_t u[rules::kJumpTaps] = {};
    int64_t mag = 0;
    int64_t turn = 0;
    int64_t peak = 0;
    bool up = false;
    bool valid = false;
    int64_t watch = 0;
    int64_t hold = 0;
    int64_t fill = 0;
};

struct JumpOutput {
    bool jump = false;
    bool dir = false;
    bool dir_valid = false;
};

JumpOutput jump_update(JumpState &state, int64_t pd, const cplx &err, int code, bool clear, bool hold);

}  // namespace tqm
