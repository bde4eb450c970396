// =============================================================================
// tqm_sup.h : lock sequencer model
// =============================================================================
#pragma once

#include <cstdint>

#include "tqm_agc.h"
#include "tqm_beat.h"
#include "tqm_slc.h"
#include "tqm_slot.h"

namespace tqm {

struct SupContext {
    int64_t timer = 0;
    int64_t hold = 0;
    int64_t div = 0;
    int64_t frozen = 0;
    bool band = false;
};

// Metrics and flags that the sequencer decides on
struct SupInputs {
    Gate gate;
    SlcMetrics slc;
    int64_t tap_energy = 0;
    int64_t cma_cost = 0;
    cplx band_corr;
    int64_t car_freq = 0;
    bool fd_lock = false;
    bool expired = false;
    bool phase_jump = false;
    bool phase_dir = false;
    bool phase_dir_valid = false;
    bool saved_valid = false;
    bool enabled = true;
};

// Modes, save, first and restore flags that the sequencer writes for the next symbol
struct NextModes {
    Mode mode;
    bool save = false;
    bool first = false;
    bool restore = false;
};

struct SupEvents {
    bool lock = false;
    bool lock_loss = false;
    bool impulse = false;
    bool warm = false;
    bool cold = false;
    bool diverge = false;
    bool phase_jump = false;
    bool phase_dir = false;
    bool phase_dir_valid = false;
};

Mode modes_of(int state, int64_t timer);

// Band-edge check of the correlation against the fine frequency
bool band_check(const cplx &band_corr, int64_t car_freq);

class Sequencer {
public:
    void reset() { ctx_ = SupContext(); }

    // Modes after a restart pulse
    static NextModes restart_modes();

    // Next state and modes from the metrics of the symbol
    NextModes step(const Slot &slot, const SupInputs &in);

    int next_state() const { return next_state_; }
    const SupEvents &events() const { return events_; }

    const SupContext &context() const { return ctx_; }

private:
    int decide(int state, const Slot &slot, const SupInputs &in, bool diverged);

    SupContext ctx_;
    int next_state_ = SUP_OFF;
    SupEvents events_;
};

}  // namespace tqm
