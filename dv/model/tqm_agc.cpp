// =============================================================================
// tqm_agc.cpp : gain control and impulse detection model
// =============================================================================
#include "tqm_agc.h"

#include <algorithm>

#include "tqm_const.h"

namespace tqm {

// Rq = round(2^19 / Es) and G0 per constellation code
static const int64_t kRq[5] = {52429, 26214, 12483, 6394, 3084};
static const int64_t kG0[5] = {262144, 370688, 537344, 750592, 1080832};

static int code_of(const Slot &slot)
{
    const int code = slot.cfg->qam();
    return code > 4 ? 4 : code;
}

// Round half up on the step, not asr, which would pull Q by half an LSB of r
// per component towards minus infinity and decide the check at low levels.
static int64_t band_average(int64_t average, int64_t product)
{
    const int64_t r = sat(product, rules::kBandWidth);
    return average + rnd(r - average, rules::kBandAvgShift);
}

Gate Agc::detect(const Slot &slot, const cplx &z_mid, const cplx &z_on)
{
    slot_ = &slot;
    if (slot.init) {
        ctx_ = AgcContext();
        ctx_.gain = kG0[code_of(slot)];
    }

    const int imp = (int)field(slot.cfg->words[CFG_FREEZE], 3, 0);
    const int64_t p = (int64_t)mag2(z_on);
    const int64_t q = std::max<int64_t>(mag2(z_mid), p);
    const int64_t ps = ctx_.pshort + asr(p - ctx_.pshort, 2);
    const bool armed = ctx_.armed == 1024;

    // A reseed slot raises no impulse and moves the long average to the short one.
    const wide_t threshold = (wide_t)ctx_.plong << imp;
    gate_ = Gate();
    gate_.impulse = armed && !slot.mode.reseed && ((wide_t)ps > threshold || (wide_t)q > threshold);
    gate_.loss = armed && 16 * (wide_t)ps < (wide_t)ctx_.plong;
    gate_.freeze = slot.mode.freeze || gate_.impulse;

    ctx_.pshort = ps;
    if (slot.mode.reseed)
        ctx_.plong = ps;
    else if (!gate_.freeze)
        ctx_.plong = ctx_.plong + asr(p - ctx_.plong, 8);
    ctx_.armed = std::min<int64_t>(ctx_.armed + 1, 1024);

    // Band edges: c = z_mid conj(prev_on) - z_on conj(z_mid), both at lag T/2
    if (!gate_.freeze) {
        const cplx &m = z_mid;
        const cplx &o = z_on;
        const cplx &p = ctx_.prev_on;
        const int64_t ci = m.i * p.i + m.q * p.q - o.i * m.i - o.q * m.q;
        const int64_t cq = m.q * p.i - m.i * p.q - o.q * m.i + o.i * m.q;
        ctx_.corr = make_cplx(band_average(ctx_.corr.i, ci), band_average(ctx_.corr.q, cq));
    }
    ctx_.prev_on = z_on;
    return gate_;
}

void Agc::scale(const cplx &f_mid, const cplx &f_on, cplx &y_mid, cplx &y_on)
{
    const int64_t g = ctx_.gain >> 8;
    y_mid = make_cplx(rsat(g * f_mid.i, 10, 16), rsat(g * f_mid.q, 10, 16));
    y_on = make_cplx(rsat(g * f_on.i, 10, 16), rsat(g * f_on.q, 10, 16));

    const int64_t pa = (int64_t)mag2(y_on);
    const int64_t pn = std::min<int64_t>(rnd(pa, 12), 65535);
    const int64_t e = sat(rnd(pn * kRq[code_of(*slot_)], 14) - 2048, 16);
    const int a = (int)field(slot_->cfg->words[CFG_ADAPT], 19, 16);
    if (!gate_.freeze)
        ctx_.gain = std::min<int64_t>(std::max<int64_t>(ctx_.gain - rnd(g * e, a + 3), 256), ((int64_t)1 << 24) - 1);
}

int64_t Agc::power_report() const
{
    const int64_t pl = ctx_.plong;
    if (pl <= 0)
        return 0;
    int k = 63 - __builtin_clzll((uint64_t)pl);
    const int64_t mantissa = k >= 11 ? (pl >> (k - 11)) : (pl << (11 - k));
    return 2048 * (int64_t)k + mantissa - 2048;
}

}  // namespace tqm
