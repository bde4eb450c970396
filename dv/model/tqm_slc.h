// =============================================================================
// tqm_slc.h : slicer and MER model
// =============================================================================
#pragma once

#include <cstdint>

#include "tqm_ops.h"
#include "tqm_slot.h"

namespace tqm {

struct SlcContext {
    int64_t sum = 0;
    int64_t count = 0;
    int64_t eshort = ((int64_t)1 << 27) - 1;
    int64_t mer = 0;
};

struct SlcResult {
    cplx dec;           // odd levels
    int level_i = 0;
    int level_q = 0;
    cplx soft;
    cplx err;
};

struct SlcMetrics {
    int64_t mer_db = 0;
    bool mer_new = false;
    int64_t err_short = 0;
};

class Slicer {
public:
    void reset() { ctx_ = SlcContext(); }

    SlcResult slice(const Slot &slot, bool freeze, const cplx &y);
    const SlcMetrics &metrics() const { return metrics_; }

    const SlcContext &context() const { return ctx_; }

private:
    SlcContext ctx_;
    SlcMetrics metrics_;
};

// MER in U8.8 dB of an error power sum over a window of 1,024 symbols
int64_t mer_of_sum(int64_t sum, int code);

}  // namespace tqm
