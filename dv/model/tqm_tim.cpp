// =============================================================================
// tqm_tim.cpp : timing recovery model
// =============================================================================
#include "tqm_tim.h"

#include "tqm_sup.h"

#include <algorithm>

namespace tqm {

void Timing::reset(const ChannelConfig &cfg)
{
    ctx_ = TimContext();
    ctx_.step = cfg.words[CFG_TIM_STEP];
}

void Timing::start(const Slot &slot)
{
    cfg_ = slot.cfg;
    locked_ = slot.mode.state == SUP_LOCKED;
    if (slot.init)
        reset(*slot.cfg);
    p_mid_ = ctx_.frac + ctx_.step;
    p_on_ = p_mid_ + ctx_.step;
}

// -----------------------------------------------------------------------------
// Farrow interpolator
// -----------------------------------------------------------------------------
static int64_t farrow(int64_t x0, int64_t x1, int64_t x2, int64_t x3, int64_t mu)
{
    const int64_t c3 = -x0 + 3 * x1 - 3 * x2 + x3;
    const int64_t c2 = 3 * x0 - 6 * x1 + 3 * x2;
    const int64_t c1 = -2 * x0 - 3 * x1 + 6 * x2 - x3;
    const int64_t c0 = 6 * x1;

    const int64_t h2 = asr(c3 * mu, 16) + c2;
    const int64_t h1 = asr(h2 * mu, 16) + c1;
    return sat(asr(h1 * mu, 16) + c0, 16);
}

cplx Timing::interpolate(const std::array<cplx, 4> &x, int64_t position) const
{
    const int64_t mu = (int64_t)(wrap(position, 24) >> 8);
    return make_cplx(farrow(x[0].i, x[1].i, x[2].i, x[3].i, mu),
                     farrow(x[0].q, x[1].q, x[2].q, x[3].q, mu));
}

// -----------------------------------------------------------------------------
// Matched filter
// -----------------------------------------------------------------------------
void Timing::matched_filter(const cplx &z_mid, const cplx &z_on, cplx &f_mid, cplx &f_on)
{
    std::array<cplx, 24> u_mid, u_on;
    u_mid[0] = z_mid;
    u_on[0] = z_on;
    u_on[1] = z_mid;
    for (int k = 0; k < 23; ++k)
        u_mid[k + 1] = ctx_.line[k];
    for (int k = 0; k < 22; ++k)
        u_on[k + 2] = ctx_.line[k];

    const std::array<int32_t, 12> &h = cfg_->bank;
    wide_t mid_i = 0, mid_q = 0, on_i = 0, on_q = 0;
    for (int k = 0; k < 12; ++k) {
        mid_i += (wide_t)h[k] * (u_mid[k].i + u_mid[23 - k].i);
        mid_q += (wide_t)h[k] * (u_mid[k].q + u_mid[23 - k].q);
        on_i += (wide_t)h[k] * (u_on[k].i + u_on[23 - k].i);
        on_q += (wide_t)h[k] * (u_on[k].q + u_on[23 - k].q);
    }
    f_mid = make_cplx(rsat_w(mid_i, 15, 16), rsat_w(mid_q, 15, 16));
    f_on = make_cplx(rsat_w(on_i, 15, 16), rsat_w(on_q, 15, 16));

    for (int k = 22; k >= 2; --k)
        ctx_.line[k] = ctx_.line[k - 2];
    ctx_.line[1] = z_mid;
    ctx_.line[0] = z_on;
}

// -----------------------------------------------------------------------------
// Gardner detector, loop filter and sample accounting
// -----------------------------------------------------------------------------
void Timing::loop(const cplx &y_mid, const cplx &y_on, bool freeze)
{
    const cplx d = make_cplx(asr(ctx_.prev.i - y_on.i, 1), asr(ctx_.prev.q - y_on.q, 1));
    const int64_t r = d.i * y_mid.i + d.q * y_mid.q;
    const int64_t e = sat(asr(r, 14), 16);

    const uint32_t gain = cfg_->words[CFG_TIM_GAIN];
    const int kp = (int)(locked_ ? field(gain, 20, 16) : field(gain, 4, 0));
    const int ki = (int)(locked_ ? field(gain, 28, 24) : field(gain, 12, 8));
    const int64_t tim_step = cfg_->words[CFG_TIM_STEP];

    // A frozen slot holds the integrator and drops the proportional term
    int64_t integ = ctx_.integ;
    int64_t prop = 0;
    if (!freeze) {
        integ = sat(ctx_.integ + sat(asr(e * ((int64_t)1 << 24), ki), 32), 32);
        prop = asr(e * ((int64_t)1 << 16), kp);
    }
    const int64_t c = sat(asr(integ, 8) + prop, 32);
    ctx_.integ = integ;
    ctx_.step = std::min<int64_t>(std::max<int64_t>(tim_step + c, (int64_t)1 << 24), (int64_t)12 << 24);
    ctx_.prev = y_on;

    consumed_ = (int)(p_on_ >> 24);
    ctx_.frac = (int64_t)wrap(p_on_, 24);
    need_ = (int)((ctx_.frac + 2 * ctx_.step) >> 24) + 3;
}

}  // namespace tqm
