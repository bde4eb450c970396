// =============================================================================
// tqm_car.h : coarse mixer and carrier loop model
// =============================================================================
#pragma once

#include <array>
#include <cstdint>

#include "tqm_ops.h"
#include "tqm_rcv.h"
#include "tqm_slot.h"

namespace tqm {

// Carrier modes of the sequencer
enum CarMode { CAR_HOLD = 0, CAR_FD = 1, CAR_DD = 2 };

// Sine and cosine of a 24-bit phase, scaled by 2^14
void cs(int64_t phase, int64_t &c, int64_t &s);

// -----------------------------------------------------------------------------
// Coarse mixer
// -----------------------------------------------------------------------------
class Mixer {
public:
    void reset() { theta_ = 0; freq_ = 0; }

    void start(const Slot &slot) { init_ = slot.init; }

    // Window of four raw samples at offset off from the read base
    std::array<cplx, 4> mix(const std::array<cplx, 4> &x, int off) const;

    // Phase advance at TNeed + 1, frequency of the next symbol at TCoarse
    void consume(int consumed);
    void set_freq(int64_t freq) { freq_ = freq; init_ = false; }


private:
    uint64_t theta_ = 0;
    int64_t freq_ = 0;
    bool init_ = false;
};

// -----------------------------------------------------------------------------
// Carrier loop
// -----------------------------------------------------------------------------
struct CarContext {
    uint64_t phi = 0;
    int64_t integ = 0;
    int64_t coarse = 0;
    int64_t save_fine = 0;
    int64_t save_coarse = 0;
    int64_t slope = 0;
    int64_t slope_avg1 = 0;
    int64_t slope_avg2 = 0;
    int64_t freq_avg1 = 0;
    int64_t freq_avg2 = 0;
    bool jump_seen = false;
    bool jump_dir = false;
    bool jump_valid = false;
    FdState fd;
    JumpState jump;
};

class Carrier {
public:
    void reset() { ctx_ = CarContext(); }

    // The sweep entry lives in flops that only a restart clears.
    void restart() { sweep_.restart(); }

    // Symbol start and offload; freeze is the slot's gate.
    void start(const Slot &slot, bool freeze);

    // Fine derotator: y from the equalizer output z'
    cplx derotate(const cplx &z);

    // Phase detector, loop and error rotation on the slicer result
    void update(const cplx &y, const cplx &a, const cplx &e);

    cplx err_ffe() const { return err_ffe_; }
    // Mixer word: the 32-bit coarse frequency rounded to 24 bits, plus the sweep
    int64_t coarse_freq() const { return swrap(rnd(f1_, 8) + sweep_off_, 24); }
    int64_t car_freq() const { return i1_; }
    // Detector lock of the channel's previous symbol
    bool fd_lock() const { return fd_lock_; }
    bool sweep_expired() const { return sweep_.expired(); }
    // Jump report of the channel's previous symbol
    bool phase_jump() const { return jump_seen_; }
    bool phase_dir() const { return jump_dir_; }
    bool phase_dir_valid() const { return jump_valid_; }
    const SweepEntry &sweep() const { return sweep_.entry(); }

    const CarContext &context() const { return ctx_; }

private:
    CarContext ctx_;
    const Slot *slot_ = nullptr;
    bool hold_ = false;
    int64_t delta_ = 0;
    bool freeze_ = false;
    bool jump_seen_ = false;
    bool jump_dir_ = false;
    bool jump_valid_ = false;
    bool fd_lock_ = false;
    uint64_t phi0_ = 0;
    int64_t i1_ = 0;
    int64_t f1_ = 0;
    int64_t c_ = 0, s_ = 0;
    int64_t pd_ = 0;
    int64_t sweep_off_ = 0;
    FdOutput fd_;
    JumpOutput jump_;
    SweepControl sweep_;
    cplx err_ffe_;
};

}  // namespace tqm
