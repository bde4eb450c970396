// =============================================================================
// tqm_sup.cpp : lock sequencer model
// =============================================================================
#include "tqm_sup.h"

#include <algorithm>

#include "tqm_car.h"
#include "tqm_const.h"
#include "tqm_eq.h"

namespace tqm {

using namespace rules;

Mode modes_of(int state, int64_t timer)
{
    Mode mode;
    mode.state = state;
    switch (state) {
    case SUP_ACQUIRE:
        mode.eq_mode = EQ_CMA;
        mode.dfe_on = true;
        mode.car_mode = CAR_FD;
        mode.fine = timer >= kFineAcquire;
        break;
    case SUP_TRACK:
        mode.eq_mode = EQ_LMS;
        mode.dfe_on = true;
        mode.car_mode = CAR_DD;
        mode.fine = timer >= kFineTrack;
        break;
    case SUP_LOCKED:
        mode.eq_mode = EQ_LMS;
        mode.dfe_on = true;
        mode.car_mode = CAR_DD;
        mode.fine = true;
        break;
    case SUP_WARM:
        mode.eq_mode = timer >= kWarmHold ? EQ_LMS : EQ_HOLD;
        mode.dfe_on = true;
        mode.car_mode = timer >= kWarmHold ? CAR_DD : CAR_FD;
        mode.fine = true;
        break;
    default:
        mode.eq_mode = EQ_HOLD;
        mode.car_mode = CAR_HOLD;
        break;
    }
    return mode;
}

NextModes Sequencer::restart_modes()
{
    NextModes next;
    next.mode = modes_of(SUP_ACQUIRE, 0);
    return next;
}

// Q turns by pi times the offset that the matched filter sees, which is I1 at
// a true lock and a quarter cycle more or less at a quarter-turn lock.
bool band_check(const cplx &band_corr, int64_t car_freq)
{
    const int64_t k = asr((int64_t)(int32_t)car_freq + ((int64_t)1 << (kBandTurnShift - 1)), kBandTurnShift);
    const int64_t c = kBandCos[k < 0 ? -k : k];
    const int64_t s = k < 0 ? -kBandSin[-k] : kBandSin[k];
    const int64_t vi = band_corr.i * c + band_corr.q * s;
    const int64_t vq = band_corr.q * c - band_corr.i * s;
    return 256 * (vq < 0 ? -vq : vq) <= kBandTan * vi;
}

static bool is_active(int state)
{
    return state == SUP_ACQUIRE || state == SUP_TRACK || state == SUP_LOCKED || state == SUP_WARM;
}

// -----------------------------------------------------------------------------
// Transitions
// -----------------------------------------------------------------------------
// Returns the next state, and leaves the counts and events of the symbol in
// ctx_ and events_.
int Sequencer::decide(int s, const Slot &slot, const SupInputs &in, bool diverged)
{
    const ChannelConfig &cfg = *slot.cfg;
    const int64_t lock_mer = field(cfg.words[CFG_LOCK_MER], 15, 0);
    const int64_t loss_err = field(cfg.words[CFG_LOCK_ERR], 31, 16);
    const int64_t track_timeout = field(cfg.words[CFG_TIMEOUT], 15, 0);
    const int code = std::min(cfg.qam(), 4);

    const SlcMetrics &m = in.slc;
    const bool window_locks = m.mer_new && (uint64_t)m.mer_db >= (uint64_t)lock_mer;
    const int64_t timer = in.gate.freeze ? ctx_.timer : std::min(ctx_.timer + 1, kTimerMax);
    const bool timed_out = track_timeout != 0 && timer >= kTimeoutUnit * track_timeout;
    int next = s;

    if (!in.enabled) {
        next = SUP_OFF;
    } else if (diverged) {
        next = SUP_COLD;
        events_.diverge = true;
    } else {
        switch (s) {
        case SUP_OFF:
            next = SUP_ACQUIRE;
            break;

        case SUP_ACQUIRE:
            if ((in.fd_lock || kFdAidShift[code] == 0) && timer >= kHandOverTime &&
                (uint64_t)m.mer_db + kHandOverMargin >= (uint64_t)lock_mer)
                next = SUP_TRACK;
            else if (in.expired)
                next = SUP_COLD;
            break;

        case SUP_TRACK:
            if (window_locks)
                next = ctx_.band ? SUP_LOCKED : SUP_COLD;
            else if (m.mer_new && timer >= kTrackFail[code])
                next = SUP_ACQUIRE;
            else if (timed_out)
                next = SUP_COLD;
            break;

        case SUP_LOCKED:
            if ((uint64_t)m.err_short > (uint64_t)loss_err || in.gate.loss)
                next = in.saved_valid ? SUP_WARM : SUP_COLD;
            break;

        case SUP_WARM:
            if (window_locks && timer >= kWarmSettle)
                next = ctx_.band ? SUP_LOCKED : SUP_COLD;
            else if (m.mer_new && timer >= kWarmFail)
                next = SUP_COLD;
            else if (timed_out)
                next = SUP_COLD;
            break;

        case SUP_COLD:
            next = SUP_ACQUIRE;
            break;
        }
    }

    events_.lock = next == SUP_LOCKED && s != SUP_LOCKED;
    events_.lock_loss = in.enabled && s == SUP_LOCKED && next != SUP_LOCKED;
    events_.warm = next == SUP_WARM && s != SUP_WARM;
    events_.cold = next == SUP_COLD && s != SUP_COLD;

    ctx_.timer = next == s && (s == SUP_ACQUIRE || s == SUP_TRACK || s == SUP_WARM) ? timer : 0;
    return next;
}

// -----------------------------------------------------------------------------
// Symbol step
// -----------------------------------------------------------------------------
NextModes Sequencer::step(const Slot &slot, const SupInputs &in)
{
    if (slot.init)
        ctx_ = SupContext();
    events_ = SupEvents();

    const ChannelConfig &cfg = *slot.cfg;
    const int64_t save_mer = field(cfg.words[CFG_LOCK_MER], 31, 16);
    const int64_t max_len = field(cfg.words[CFG_FREEZE], 15, 4);
    const int64_t hangover = field(cfg.words[CFG_FREEZE], 23, 16);

    // Undefined encodings act as ACQUIRE with a zero count.
    int s = slot.mode.state;
    if (s > SUP_COLD) {
        s = SUP_ACQUIRE;
        ctx_.timer = 0;
    }

    // Divergence run over the active states
    const bool wild = in.tap_energy > kTapEnergyHigh || in.tap_energy < kTapEnergyLow || in.cma_cost > kCmaCostHigh;
    ctx_.div = is_active(s) && wild ? std::min(ctx_.div + 1, kDivMax) : 0;
    const bool diverged = ctx_.div >= kDivergeRun;

    const int next = decide(s, slot, in, diverged);
    next_state_ = next;

    // The check of this symbol serves the channel's next decision.
    ctx_.band = band_check(in.band_corr, in.car_freq);

    // Hangover, and the end of a freeze that lasts too long
    events_.impulse = in.gate.impulse && ctx_.hold == 0;
    ctx_.hold = in.gate.impulse ? hangover : std::max<int64_t>(ctx_.hold - 1, 0);
    ctx_.frozen = in.gate.freeze ? std::min(ctx_.frozen + 1, kFrozenMax) : 0;
    bool reseed = false;
    if (max_len != 0 && ctx_.frozen >= max_len) {
        ctx_.hold = 0;
        ctx_.frozen = 0;
        reseed = true;
    }

    events_.phase_jump = in.phase_jump;
    events_.phase_dir = in.phase_dir;
    events_.phase_dir_valid = in.phase_dir_valid;

    NextModes modes;
    modes.mode = modes_of(next, ctx_.timer);
    modes.mode.freeze = ctx_.hold > 0;
    modes.mode.reseed = reseed;
    modes.save = s == SUP_LOCKED && next == SUP_LOCKED && in.slc.mer_new &&
                 (uint64_t)in.slc.mer_db >= (uint64_t)save_mer && !in.gate.freeze;
    modes.first = s == SUP_LOCKED && (next == SUP_WARM || next == SUP_COLD);
    modes.restore = s == SUP_LOCKED && next == SUP_WARM;
    return modes;
}

}  // namespace tqm
