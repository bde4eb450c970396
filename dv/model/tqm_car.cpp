// =============================================================================
// tqm_car.cpp : coarse mixer and carrier loop model
// =============================================================================
#include "tqm_car.h"

#include <algorithm>
#include <cmath>

#include "tqm_const.h"

namespace tqm {

// -----------------------------------------------------------------------------
// Sine and cosine table
// -----------------------------------------------------------------------------
static const std::array<int64_t, 1025> &quarter_wave()
{
    static std::array<int64_t, 1025> table = [] {
        std::array<int64_t, 1025> t{};
        for (int n = 0; n <= 1024; ++n)
            t[n] = (int64_t)std::floor(16384.0L * std::sin(3.14159265358979323846264338327950288L * n / 2048.0L) + 0.5L);
        return t;
    }();
    return table;
}

void cs(int64_t phase, int64_t &c, int64_t &s)
{
    const std::array<int64_t, 1025> &t = quarter_wave();
    const int64_t m = (int64_t)wrap(rnd(phase, 12), 12);
    const int q = (int)(m / 1024);
    const int n = (int)(m % 1024);
    switch (q) {
    case 0:  c = t[1024 - n]; s = t[n];         break;
    case 1:  c = -t[n];       s = t[1024 - n];  break;
    case 2:  c = -t[1024 - n]; s = -t[n];       break;
    default: c = t[n];        s = -t[1024 - n]; break;
    }
}

// -----------------------------------------------------------------------------
// Coarse mixer
// -----------------------------------------------------------------------------
std::array<cplx, 4> Mixer::mix(const std::array<cplx, 4> &x, int off) const
{
    const uint64_t theta_b = init_ ? 0 : theta_;
    const int64_t freq = init_ ? 0 : freq_;
    std::array<cplx, 4> u;
    for (int k = 0; k < 4; ++k) {
        const int64_t theta = (int64_t)wrap((int64_t)theta_b + (int64_t)(off + k) * freq, 24);
        int64_t c, s;
        cs(theta, c, s);
        u[k].i = rsat(x[k].i * c + x[k].q * s, 14, 13);
        u[k].q = rsat(x[k].q * c - x[k].i * s, 14, 13);
    }
    return u;
}

void Mixer::consume(int consumed)
{
    if (init_) {
        theta_ = 0;
        freq_ = 0;
    }
    theta_ = wrap((int64_t)theta_ + consumed * freq_, 24);
}

// -----------------------------------------------------------------------------
// Carrier loop
// -----------------------------------------------------------------------------
void Carrier::start(const Slot &slot, bool freeze)
{
    slot_ = &slot;
    int64_t i0, f0;
    if (slot.init) {
        ctx_ = CarContext();
        phi0_ = 0;
        i0 = 0;
        f0 = 0;
    } else if (slot.restore) {
        phi0_ = ctx_.phi;
        i0 = ctx_.save_fine;
        f0 = ctx_.save_coarse;
    } else {
        phi0_ = ctx_.phi;
        i0 = ctx_.integ;
        f0 = ctx_.coarse;
    }
    hold_ = freeze || (slot.mode.car_mode != CAR_FD && slot.mode.car_mode != CAR_DD);
    freeze_ = freeze;
    jump_seen_ = ctx_.jump_seen;
    jump_dir_ = ctx_.jump_dir;
    jump_valid_ = ctx_.jump_valid;
    fd_lock_ = ctx_.fd.locked();

    // Sweep step with the detector lock of the channel's previous symbol
    sweep_off_ = sweep_.update(slot.mode.state, fd_lock_, freeze, *slot.cfg);

    // Frequency offload
    const int shift = (int)field(slot.cfg->words[CFG_ADAPT], 28, 24);
    const int64_t ratio = field(slot.cfg->words[CFG_RATE_RATIO], 15, 0);
    const int64_t delta = (hold_ || shift == 31) ? 0 : asr(i0, shift);
    i1_ = i0 - delta;
    delta_ = delta;
    f1_ = swrap(f0 + rnd(delta * ratio, 16), 32);
    cs((int64_t)phi0_, c_, s_);
}

cplx Carrier::derotate(const cplx &z)
{
    return make_cplx(rsat(z.i * c_ + z.q * s_, 14, 16), rsat(z.q * c_ - z.i * s_, 14, 16));
}

static int64_t sign_of(int64_t x)
{
    return x >= 0 ? 1 : -1;
}

// Reduced-constellation radius and gain per constellation code
static const int64_t kReducedRadius[5] = {14, 30, 86, 158, 282};
static const int64_t kReducedGain[5] = {3, 5, 24, 36, 21};

void Carrier::update(const cplx &y, const cplx &a, const cplx &e)
{
    const Slot &slot = *slot_;
    const int code = std::min(slot.cfg->qam(), 4);

    pd_ = 0;
    if (slot.mode.car_mode == CAR_DD) {
        pd_ = rsat(y.q * a.i - y.i * a.q, 4, 16);
    } else if (slot.mode.car_mode == CAR_FD) {
        if (mag2(y) > ((wide_t)kReducedRadius[code] << 18))
            pd_ = rsat(kReducedGain[code] * (y.q * sign_of(y.i) - y.i * sign_of(y.q)), 3, 16);
    }

    // LOCKED and WARM double the natural frequency of the configured preset
    const int state = slot.mode.state;
    const bool tracking = state == SUP_LOCKED || state == SUP_WARM;
    const uint32_t gain = slot.cfg->words[CFG_CAR_GAIN];
    const int64_t kp_mant = field(gain, 7, 0);
    const int64_t ki_mant = field(gain, 23, 16);
    const bool fd_mode = slot.mode.car_mode == CAR_FD;
    const int kp_add = fd_mode ? rules::kFdKpMore[code] : tracking ? -rules::kLockKpLess : 0;
    const int ki_add = fd_mode ? rules::kFdKiMore[code] : tracking ? -rules::kLockKiLess : 0;
    const int kp_shift = std::max<int>(0, (int)field(gain, 12, 8) + kp_add);
    const int ki_shift = std::max<int>(0, (int)field(gain, 28, 24) + ki_add);

    // Frequency aid from the detector state read with the context
    const FdState &fd_read = ctx_.fd;
    const bool aid = rules::kFdAidShift[code] != 0 && state == SUP_ACQUIRE && fd_mode &&
                     fd_read.coh < rules::kFdAidEnd * rules::kFdLock[code];
    const int64_t fd_term = aid ? sat(fd_read.freq, 16) * ((int64_t)1 << (16 - rules::kFdAidShift[code])) : 0;

    // Frequency detector, cleared outside CAR_FD
    const bool fd_clear = slot.init || slot.mode.car_mode != CAR_FD;
    fd_ = fd_update(ctx_.fd, y, code, fd_clear, freeze_);

    // Loop filter, with the slope of a third-order loop in LOCKED and WARM.
    // A held slot coasts on the double averages 2 V1 - V2 of the integrator
    // and 2 A1 - A2 of the slope, which follow a linear change without lag.
    // Each falls back to its own word when the averages lie far from it.
    int64_t i2 = i1_, p = 0;
    const bool third = tracking && slot.mode.car_mode == CAR_DD;
    const int64_t s0 = ctx_.slope, a1 = ctx_.slope_avg1, a2 = ctx_.slope_avg2;
    const int64_t v1 = ctx_.freq_avg1 - delta_, v2 = ctx_.freq_avg2 - delta_;
    if (!hold_) {
        const int64_t k = rnd(256 * ki_mant * pd_, ki_shift);
        i2 = swrap(i1_ + k + fd_term + (third ? s0 : 0), 32);
        p = rnd(256 * kp_mant * pd_, kp_shift);
        ctx_.slope = third ? sat(s0 + asr(k, rules::kSlopeShift), rules::kSlopeWidth) : 0;
        ctx_.slope_avg1 = third ? a1 + rnd(s0 - a1, rules::kSlopeAvgShift) : 0;
        ctx_.slope_avg2 = third ? a2 + rnd(a1 - a2, rules::kSlopeAvgShift) : 0;
        ctx_.freq_avg1 = third ? swrap(v1 + rnd(i2 - v1, rules::kFreqAvgShift), 32) : i2;
        ctx_.freq_avg2 = third ? swrap(v2 + rnd(v1 - v2, rules::kFreqAvgShift), 32) : i2;
    } else if (tracking) {
        const int64_t average = 2 * a1 - a2;
        const bool agree = s0 - average > -rules::kSlopeAgree && s0 - average < rules::kSlopeAgree;
        const int64_t step = agree ? average : s0;
        const int64_t settled = 2 * v1 - v2;
        if (i1_ - settled > -rules::kFreqAgree && i1_ - settled < rules::kFreqAgree) {
            ctx_.freq_avg1 = swrap(v1 + step, 32);
            ctx_.freq_avg2 = swrap(v2 + step, 32);
            i2 = swrap(2 * ctx_.freq_avg1 - ctx_.freq_avg2, 32);
        } else {
            i2 = swrap(i1_ + step, 32);
            ctx_.freq_avg1 = i2;
            ctx_.freq_avg2 = i2;
        }
    } else {
        ctx_.slope = 0;
        ctx_.slope_avg1 = 0;
        ctx_.slope_avg2 = 0;
        ctx_.freq_avg1 = i2;
        ctx_.freq_avg2 = i2;
    }

    // Phase-jump detector on the raw and slicer errors, cleared outside LOCKED
    const bool jump_clear = slot.init || slot.mode.car_mode != CAR_DD || state != SUP_LOCKED;
    jump_ = jump_update(ctx_.jump, pd_, e, code, jump_clear, freeze_);
    ctx_.jump_seen = jump_.jump;
    ctx_.jump_dir = jump_.dir;
    ctx_.jump_valid = jump_.dir_valid;
    const uint64_t phi1 = wrap((int64_t)phi0_ + asr(i2, 8) + p, 24);

    // Error rotation with the derotation angle
    err_ffe_ = make_cplx(rsat(e.i * c_ - e.q * s_, 14, 16), rsat(e.i * s_ + e.q * c_, 14, 16));

    // Context write
    ctx_.phi = phi1;
    ctx_.integ = i2;
    ctx_.coarse = f1_;
    if (slot.save) {
        ctx_.save_fine = i2;
        ctx_.save_coarse = f1_;
    }
}

}  // namespace tqm
