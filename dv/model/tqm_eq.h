// =============================================================================
// tqm_eq.h : FFE and DFE equalizer model
// =============================================================================
#pragma once

#include <array>
#include <cstdint>

#include "tqm_ops.h"
#include "tqm_slot.h"

namespace tqm {

// Equalizer modes of the sequencer
enum EqMode { EQ_HOLD = 0, EQ_CMA = 1, EQ_LMS = 2 };

constexpr int kFfeTaps = 16;
constexpr int kDfeTaps = 24;

struct CoefRow {
    std::array<cplx, kFfeTaps> ffe{};
    std::array<cplx, kDfeTaps> dfe{};
};

struct EqContext {
    int64_t energy_last = 0;
    int64_t energy_part = 0;
    int64_t cost = 0;
    cplx err_ffe;
    bool upd_dfe = false;
    bool upd_en = false;
    bool upd_fine = false;
    int upd_mode = 0;
    cplx dfe_new;
    std::array<cplx, kDfeTaps> dline{};
    std::array<cplx, kFfeTaps> xline{};
};

class Equalizer {
public:
    void reset();

    // Update from the stored error, then the equalizer output z'
    cplx filter(const Slot &slot, bool freeze, const cplx &mid, const cplx &on);

    // Stored error and DFE line entry of the slot, from e' of the carrier unit
    void finish(const cplx &err_ffe);

    int64_t cma_cost() const { return ctx_.cost; }
    int64_t tap_energy() const { return ctx_.energy_last; }
    bool coef_sat() const { return coef_sat_; }

    // Coefficient rows of the context store
    CoefRow live;
    CoefRow saved;

    const EqContext &context() const { return ctx_; }

private:
    EqContext ctx_;
    const Slot *slot_ = nullptr;
    bool freeze_ = false;
    bool coef_sat_ = false;
    cplx z_;
    cplx e_cma_;
    std::array<cplx, kFfeTaps> x_{};
    std::array<cplx, kDfeTaps> a_{};
};

}  // namespace tqm
