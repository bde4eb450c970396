// =============================================================================
// tqm_tim.h : timing recovery model
// =============================================================================
#pragma once

#include <array>
#include <cstdint>

#include "tqm_ops.h"
#include "tqm_slot.h"

namespace tqm {

struct TimContext {
    int64_t frac = 0;                 // U0.24
    int64_t step = 0;                 // U8.24
    int64_t integ = 0;                // signed 32, 2^-32
    cplx prev;
    std::array<cplx, 23> line{};      // L[0] newest
};

class Timing {
public:
    void reset(const ChannelConfig &cfg);

    // Positions of the slot; window offsets are n - 1 from the read base.
    void start(const Slot &slot);
    int mid_offset() const { return (int)(p_mid_ >> 24) - 1; }
    int on_offset() const { return (int)(p_on_ >> 24) - 1; }
    int64_t mid_position() const { return p_mid_; }
    int64_t on_position() const { return p_on_; }

    // Interpolants from the mixed windows, x[0] oldest
    cplx interpolate(const std::array<cplx, 4> &x, int64_t position) const;

    // Matched-filter pair; also shifts the delay line.
    void matched_filter(const cplx &z_mid, const cplx &z_on, cplx &f_mid, cplx &f_on);

    // Detector and loop on the AGC-scaled pair
    void loop(const cplx &y_mid, const cplx &y_on, bool freeze);

    // Sample accounting after the loop
    int consumed() const { return consumed_; }
    int need() const { return need_; }
    int64_t integrator() const { return ctx_.integ; }

    const TimContext &context() const { return ctx_; }

private:
    TimContext ctx_;
    const ChannelConfig *cfg_ = nullptr;
    bool locked_ = false;             // narrow loop gains of LOCKED
    int64_t p_mid_ = 0;
    int64_t p_on_ = 0;
    int consumed_ = 0;
    int need_ = 0;
};

}  // namespace tqm
