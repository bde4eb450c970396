// =============================================================================
// tqm_agc.h : gain control and impulse detection model
// =============================================================================
#pragma once

#include <cstdint>

#include "tqm_const.h"
#include "tqm_ops.h"
#include "tqm_slot.h"

namespace tqm {

struct AgcContext {
    int64_t gain = 0;       // U6.18
    int64_t pshort = 0;
    int64_t plong = 0;
    int64_t armed = 0;
    cplx prev_on;           // z_on of the previous symbol
    cplx corr;              // lag-T/2 correlation average Q
};

struct Gate {
    bool freeze = false;
    bool impulse = false;
    bool loss = false;
};

class Agc {
public:
    void reset() { ctx_ = AgcContext(); }

    // Detector on the interpolant pair and band-edge correlation of the pair;
    // returns the slot's gate.
    Gate detect(const Slot &slot, const cplx &z_mid, const cplx &z_on);

    // Scaling of the matched-filter pair and the gain update
    void scale(const cplx &f_mid, const cplx &f_on, cplx &y_mid, cplx &y_on);

    int64_t power_report() const;
    cplx band_corr() const { return ctx_.corr; }

    const AgcContext &context() const { return ctx_; }

private:
    AgcContext ctx_;
    const Slot *slot_ = nullptr;
    Gate gate_;
};

}  // namespace tqm
