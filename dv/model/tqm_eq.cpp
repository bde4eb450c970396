// =============================================================================
// tqm_eq.cpp : FFE and DFE equalizer model
// =============================================================================
#include "tqm_eq.h"

#include <algorithm>

#include "tqm_const.h"

namespace tqm {

void Equalizer::reset()
{
    ctx_ = EqContext();
    live = CoefRow();
    saved = CoefRow();
}

static int64_t update_component(int64_t coef, wide_t gradient, int shift, bool &clamped)
{
    const wide_t value = (wide_t)coef - rnd_w(gradient, shift);
    const int64_t result = sat_w(value, 24);
    clamped |= (wide_t)result != value;
    return result;
}

static int64_t tap_power(const cplx *taps, int count)
{
    wide_t sum = 0;
    for (int k = 0; k < count; ++k) {
        const cplx t = make_cplx(asr(taps[k].i, 8), asr(taps[k].q, 8));
        sum += mag2(t);
    }
    return usat((int64_t)rnd_w(sum, 12), 16);
}

cplx Equalizer::filter(const Slot &slot, bool freeze, const cplx &mid, const cplx &on)
{
    slot_ = &slot;
    freeze_ = freeze;
    coef_sat_ = false;

    // Slot start: reset row, saved row or live row
    CoefRow row;
    if (slot.init) {
        ctx_ = EqContext();
        row = CoefRow();
        row.ffe[slot.cfg->main_tap() & 15] = make_cplx((int64_t)1 << 20, 0);
    } else if (slot.restore) {
        row = saved;
    } else {
        row = live;
    }

    // Tap energy over two symbols, from the coefficients as read
    if ((slot.seq & 1) == 0) {
        ctx_.energy_part = tap_power(row.ffe.data(), kFfeTaps);
    } else {
        const int64_t p = tap_power(row.dfe.data(), kDfeTaps);
        ctx_.energy_last = usat(ctx_.energy_part + p, 16);
    }

    // Update from the previous symbol
    const bool fresh = slot.init || slot.restore;
    const bool apply_ffe = !fresh && ctx_.upd_en && (ctx_.upd_mode == EQ_CMA || ctx_.upd_mode == EQ_LMS);
    const bool apply_dfe = apply_ffe && ctx_.upd_dfe;
    const bool lms = ctx_.upd_mode == EQ_LMS;
    const uint32_t adapt = slot.cfg->words[CFG_ADAPT];
    const int fine = ctx_.upd_fine ? (int)rules::kFineStepAdd : 0;
    const int s = std::min((lms ? (int)field(adapt, 9, 5) : (int)field(adapt, 4, 0)) + fine, 31);
    const int s_d = std::min((lms ? (int)field(adapt, 14, 10) + 4 : slot.cfg->dfe_cma_shift()) + fine, 31);
    const int64_t limit = (int64_t)slot.cfg->dfe_limit() << 12;

    if (apply_ffe) {
        for (int i = 0; i < kFfeTaps; ++i) {
            const cplx_w g = cmul(ctx_.err_ffe, conj(ctx_.xline[i]));
            row.ffe[i].i = update_component(row.ffe[i].i, g.i, s, coef_sat_);
            row.ffe[i].q = update_component(row.ffe[i].q, g.q, s, coef_sat_);
        }
    }
    if (apply_dfe) {
        for (int j = 0; j < kDfeTaps; ++j) {
            const cplx_w g = cmul(ctx_.err_ffe, conj(ctx_.dline[j]));
            row.dfe[j].i = update_component(row.dfe[j].i, g.i, s_d, coef_sat_);
            row.dfe[j].q = update_component(row.dfe[j].q, g.q, s_d, coef_sat_);

            // Tap limit of blind adaptation, after sat and outside coef_sat
            if (!lms) {
                row.dfe[j].i = std::min(std::max(row.dfe[j].i, -limit), limit);
                row.dfe[j].q = std::min(std::max(row.dfe[j].q, -limit), limit);
            }
        }
    }

    // Written to the live row, and to the saved row on save or init slots
    live = row;
    if (slot.save || slot.init)
        saved = row;

    // Lines
    x_[0] = on;
    x_[1] = mid;
    for (int i = 2; i < kFfeTaps; ++i)
        x_[i] = ctx_.xline[i - 2];
    a_[0] = ctx_.dfe_new;
    for (int j = 1; j < kDfeTaps; ++j)
        a_[j] = ctx_.dline[j - 1];

    // Filters, one exact sum and one rounding
    cplx_w sum_f, sum_d;
    for (int i = 0; i < kFfeTaps; ++i) {
        const cplx c = make_cplx(asr(row.ffe[i].i, 8), asr(row.ffe[i].q, 8));
        sum_f = add(sum_f, cmul(c, x_[i]));
    }
    if (slot.mode.dfe_on) {
        for (int j = 0; j < kDfeTaps; ++j) {
            const cplx b = make_cplx(asr(row.dfe[j].i, 8), asr(row.dfe[j].q, 8));
            sum_d = add(sum_d, cmul(b, a_[j]));
        }
    }
    cplx_w sum = sum_f;
    sum.i += 32 * sum_d.i;
    sum.q += 32 * sum_d.q;
    const cplx z = rsat(sum, 12, 16);
    z_ = z;

    // CMA error and cost
    const int64_t r2 = constellation(slot.cfg->qam()).r2_q18;
    const int64_t m = rsat_w(mag2(z) - r2, 12, 16);
    e_cma_ = make_cplx(rsat(z.i * m, 13, 16), rsat(z.q * m, 13, 16));
    if (!freeze) {
        const int64_t magnitude = m < 0 ? -m : m;
        ctx_.cost = ctx_.cost + asr(magnitude - ctx_.cost, 4);
    }
    return z;
}

// DFE line entry: the decided point in the equalizer domain in LMS, and the
// output limited to the constellation radius K_q otherwise
static int64_t line_entry(int64_t value, bool lms, int64_t radius)
{
    const int64_t entry = sat(rnd(value, 5), 10);
    return lms ? entry : std::min(std::max(entry, -radius), radius);
}

void Equalizer::finish(const cplx &err_ffe)
{
    const Slot &slot = *slot_;
    const bool lms = slot.mode.eq_mode == EQ_LMS;
    switch (slot.mode.eq_mode) {
    case EQ_LMS:
        ctx_.err_ffe = err_ffe;
        break;
    case EQ_CMA:
        ctx_.err_ffe = e_cma_;
        break;
    default:
        ctx_.err_ffe = cplx();
        break;
    }
    const cplx point = lms ? sub(z_, err_ffe) : z_;
    const int64_t radius = constellation(slot.cfg->qam()).dfe_radius;
    ctx_.dfe_new = make_cplx(line_entry(point.i, lms, radius), line_entry(point.q, lms, radius));
    ctx_.upd_mode = slot.mode.eq_mode;
    ctx_.upd_dfe = slot.mode.dfe_on;
    ctx_.upd_en = !freeze_;
    ctx_.upd_fine = slot.mode.fine;
    ctx_.xline = x_;
    ctx_.dline = a_;
}

}  // namespace tqm
