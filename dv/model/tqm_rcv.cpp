// =============================================================================
// tqm_rcv.cpp : frequency, sweep and phase-jump blocks
// =============================================================================
#include "tqm_rcv.h"

#include <algorithm>

namespace tqm {

using namespace rules;

static int msb(uint64_t x)
{
    return x == 0 ? 0 : 63 - __builtin_clzll(x);
}

static int64_t magnitude(int64_t x)
{
    return x < 0 ? -x : x;
}

// -----------------------------------------------------------------------------
// Frequency detector
// -----------------------------------------------------------------------------
FdOutput fd_update(FdState &state, const cplx &y, int code, bool clear, bool hold)
{
    FdOutput out;
    if (clear) {
        state = FdState();
        return out;
    }
    if (hold) {
        out.err = sat(state.freq, 16);
        out.lock = state.locked();
        return out;
    }
    const int c = code < 0 || code > 4 ? 4 : code;

    // Normalization, square and fourth power
    const int s = (int)state.shift;
    const cplx u = make_cplx(rsat(state.gain * y.i, s, 16), rsat(state.gain * y.q, s, 16));
    const cplx v = make_cplx(rsat(u.i * u.i - u.q * u.q, 12, 16), rsat(u.i * u.q, 11, 16));
    const bool outer = mag2(u) >= (wide_t)kFdRing[c];
    cplx w;
    if (outer)
        w = make_cplx(rsat(v.i * v.i - v.q * v.q, 13, 16), rsat(v.i * v.q, 12, 16));

    // Correlation with the previous symbol
    const int64_t dn = rsat(w.q * state.wprev.i - w.i * state.wprev.q, 12, 16);
    const int64_t cn = rsat(w.i * state.wprev.i + w.q * state.wprev.q, 12, 16);

    // Averages from the pending terms
    const int64_t freq = state.freq - asr(state.freq, kFdFreqShift) + asr(state.pfreq * kFdGain[c], 8);
    const int64_t coh = state.coh - asr(state.coh, kFdCohShift) + state.pcoh;
    const int64_t count = coh > kFdLock[c] ? std::min<int64_t>(state.count + 1, kFdLockCount) : 0;

    // Power and normalization of the next symbol
    const int64_t power = state.power + asr((int64_t)mag2(y) - state.power, kFdPowerShift);
    const int lead = msb((uint64_t)power);
    const int64_t frac = power == 0 ? 0 : (lead >= 4 ? (power >> (lead - 4)) : (power << (4 - lead))) - 16;

    state.wprev = w;
    state.pfreq = dn;
    state.pcoh = cn;
    state.power = power;
    state.gain = kRsq[16 * (lead % 2) + frac];
    state.shift = lead / 2 + 3;
    state.freq = freq;
    state.coh = coh;
    state.count = count;

    out.err = sat(freq, 16);
    out.lock = state.locked();
    return out;
}

// -----------------------------------------------------------------------------
// Sweep control
// -----------------------------------------------------------------------------
int64_t SweepControl::update(int state, bool fd_lock, bool hold, const ChannelConfig &config)
{
    const int64_t range = field(config.words[CFG_SWEEP_RANGE], 15, 0);
    const int64_t step = field(config.words[CFG_SWEEP_RANGE], 31, 16);
    const int64_t dwell = field(config.words[CFG_SWEEP_DWELL], 15, 0);
    const int64_t ratio = field(config.words[CFG_RATE_RATIO], 15, 0);
    SweepEntry &e = entry_;

    const bool acquire = state == SUP_ACQUIRE;
    if (state == SUP_LOCKED)
        e.good = true;
    if (acquire && !hold) {
        e.seen = e.seen || fd_lock;
        e.count = std::min(e.count + (fd_lock ? kSweepStepLocked : kSweepStepUnlocked), kSweepCountMax);
    }

    expired_ = acquire && dwell != 0 && e.count >= kSweepDwellUnit * dwell;
    if (state == SUP_COLD || e.pass) {
        if (e.seen && !e.good)
            e.skip |= 1u << e.pos;

        int next = e.pos + 1;
        int64_t candidate = e.pos % 2 == 0 ? magnitude(e.offset) + step : -e.offset;
        if (e.pos == kSweepPositions - 1 || magnitude(candidate) > range) {
            next = 0;
            candidate = 0;
        }

        e.pass = (e.skip >> next) & 1;
        e.skip &= ~(1u << next);
        e.pos = next;
        e.offset = swrap(candidate, 17);
        e.count = 0;
        e.seen = false;
        e.good = false;
    }
    return rsat(e.offset * ratio, 8, 24);
}

// -----------------------------------------------------------------------------
// Phase-jump detector
// -----------------------------------------------------------------------------
JumpOutput jump_update(JumpState &state, int64_t pd, const cplx &err, int code, bool clear, bool hold)
{
    JumpOutput out;
    if (clear) {
        state = JumpState();
        return out;
    }
    if (hold)
        return out;

    // Narrowed phase error and error energy of the new symbol
    const int64_t x = rsat(pd, kJumpNarrowShift, kJumpNarrowWidth);
    const int64_t a = rsat(err.i, kJumpNarrowShift, kJumpNarrowWidth);
    const int64_t b = rsat(err.q, kJumpNarrowShift, kJumpNarrowWidth);
    const int64_t u = (a * a + b * b) >> kJumpEnergyShift;

    // Window of the new and the five newest stored symbols
    int64_t w[kJumpTaps], z[kJumpTaps];
    w[0] = u;
    z[0] = x;
    for (int i = 1; i < kJumpTaps; ++i) {
        w[i] = state.u[i - 1];
        z[i] = state.x[i - 1];
    }
    int64_t s = 0;
    for (int i = 0; i < kJumpTaps; ++i)
        s += w[i];

    // Means of the symbol that leaves the window
    const int64_t last_u = state.u[kJumpTaps - 1];
    const int64_t last_x = state.x[kJumpTaps - 1];
    state.mag = state.mag + asr((last_u << kJumpMagShift) - state.mag, kJumpMagShift);
    state.turn = state.turn + asr((std::abs(last_x) << kJumpMagShift) - state.turn, kJumpMagShift);
    state.fill = std::min(state.fill + 1, kJumpArm);
    const bool over = (s << kJumpMagShift) > kJumpFactor[std::min(code, 4)] * state.mag && s > kJumpFloor;

    // Turn pair on the two largest energies, lowest index first among equals
    int first = 0;
    for (int i = 1; i < kJumpTaps; ++i)
        if (w[i] > w[first])
            first = i;
    int second = first == 0 ? 1 : 0;
    for (int i = 0; i < kJumpTaps; ++i)
        if (i != first && w[i] > w[second])
            second = i;
    const int newer = std::min(first, second);
    const int older = std::max(first, second);
    const int64_t limit = kJumpTurnFactor * state.turn;
    const bool pair = older == newer + 1 && w[first] < kJumpCell && 3 * (w[first] + w[second]) > 2 * s &&
                      z[older] * z[newer] < 0 &&
                      (std::abs(z[older]) << kJumpMagShift) > limit &&
                      (std::abs(z[newer]) << kJumpMagShift) > limit && kJumpDirOrder[std::min(code, 4)];
    const bool up = pair && z[older] > 0;

    // Watch for the largest energy and report
    const int64_t watch = state.watch;
    if (watch == 0 && state.hold == 0 && state.fill == kJumpArm && over) {
        state.watch = kJumpWatch;
        state.peak = s;
        state.up = up;
        state.valid = pair;
    } else if (watch > 0) {
        state.watch = watch - 1;
        if (s > state.peak) {
            state.peak = s;
            state.up = up;
            state.valid = pair;
        }
    }
    out.jump = watch == 1;
    out.dir = out.jump && state.up;
    out.dir_valid = out.jump && state.valid;
    state.hold = out.jump ? kJumpHoldOff : std::max<int64_t>(state.hold - 1, 0);

    for (int i = 0; i < kJumpTaps; ++i) {
        state.x[i] = z[i];
        state.u[i] = w[i];
    }
    return out;
}

}  // namespace tqm
