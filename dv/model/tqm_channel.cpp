// =============================================================================
// tqm_channel.cpp : bit-exact model of one channel
// =============================================================================
#include "tqm_channel.h"

#include <algorithm>

namespace tqm {

static uint32_t count_up(uint32_t counter, bool event)
{
    return event && counter < 0xFFFF ? counter + 1 : counter;
}

Channel::Channel(const ChannelConfig &config)
{
    restart(config);
}

void Channel::restart(const ChannelConfig &config)
{
    config_ = config;
    buffer_.clear();
    symbols_ = 0;
    context_valid_ = false;
    saved_valid_ = false;
    first_pending_ = true;
    modes_ = Sequencer::restart_modes();
    need_ = init_need();

    // The mixer words live in flops outside the context store, and a restart
    // leaves them alone. The first slot carries init, which zeroes them.
    mixer_.reset();
    car_.restart();
}

int Channel::init_need() const
{
    return (int)usat(asr(2 * (int64_t)config_.words[CFG_TIM_STEP], 24) + 3, 5);
}

bool Channel::next_init() const
{
    return !context_valid_ || modes_.mode.state == SUP_COLD;
}

// A context-init slot restarts from position 0 with the configured step, so
// it waits for the larger of the stored need and the need of that step.
int Channel::effective_need() const
{
    return next_init() ? std::max(need_, init_need()) : need_;
}

void Channel::push(int i, int q, std::vector<Beat> &out)
{
    buffer_.push_back(make_cplx(i, q));
    while ((int)buffer_.size() >= effective_need())
        out.push_back(issue());
}

std::array<cplx, 4> Channel::window(int offset) const
{
    std::array<cplx, 4> x;
    for (int k = 0; k < 4; ++k)
        x[k] = buffer_[offset + k];
    return x;
}

Beat Channel::issue()
{
    // Slot descriptor
    Slot slot;
    slot.seq = (uint32_t)(symbols_ & 0xFFFF);
    slot.init = next_init();
    slot.restore = modes_.restore;
    slot.save = modes_.save;
    slot.first = first_pending_ || modes_.first;
    slot.mode = modes_.mode;
    slot.cfg = &config_;
    ++symbols_;
    context_valid_ = true;
    first_pending_ = false;

    // Windows, interpolants and gate
    tim_.start(slot);
    mixer_.start(slot);
    const int mid_offset = tim_.mid_offset();
    const int on_offset = tim_.on_offset();
    const cplx z_mid = tim_.interpolate(mixer_.mix(window(mid_offset), mid_offset), tim_.mid_position());
    const cplx z_on = tim_.interpolate(mixer_.mix(window(on_offset), on_offset), tim_.on_position());
    const Gate gate = agc_.detect(slot, z_mid, z_on);
    last_gate_ = gate;
    last_state_ = slot.mode.state;
    last_mid_ = z_mid;
    last_on_ = z_on;
    last_fresh_ = slot.init || slot.restore;

    // Matched filter, gain and timing loop
    cplx f_mid, f_on, y_mid, y_on;
    tim_.matched_filter(z_mid, z_on, f_mid, f_on);
    agc_.scale(f_mid, f_on, y_mid, y_on);
    tim_.loop(y_mid, y_on, gate.freeze);

    const int consumed = tim_.consumed();
    buffer_.erase(buffer_.begin(), buffer_.begin() + consumed);
    need_ = tim_.need();
    mixer_.consume(consumed);

    // Equalizer, derotator and slicer
    if (slot.init)
        eq_.reset();
    car_.start(slot, gate.freeze);
    const cplx z = eq_.filter(slot, gate.freeze, y_mid, y_on);
    const cplx y = car_.derotate(z);
    const SlcResult result = slc_.slice(slot, gate.freeze, y);
    car_.update(y, result.dec, result.err);
    eq_.finish(car_.err_ffe());
    mixer_.set_freq(car_.coarse_freq());

    // Saved-valid flag at TCoefSave
    if (slot.save)
        saved_valid_ = true;
    else if (slot.init)
        saved_valid_ = false;

    // Sequencer
    SupInputs inputs;
    inputs.gate = gate;
    inputs.slc = slc_.metrics();
    inputs.tap_energy = eq_.tap_energy();
    inputs.cma_cost = eq_.cma_cost();
    inputs.band_corr = agc_.band_corr();
    inputs.car_freq = car_.car_freq();
    inputs.fd_lock = car_.fd_lock();
    inputs.expired = car_.sweep_expired();
    inputs.phase_jump = car_.phase_jump();
    inputs.phase_dir = car_.phase_dir();
    inputs.phase_dir_valid = car_.phase_dir_valid();
    inputs.saved_valid = saved_valid_;
    const NextModes next = sup_.step(slot, inputs);
    const SupEvents &events = sup_.events();
    modes_ = next;

    Beat beat;
    beat.soft_i = (int)result.soft.i;
    beat.soft_q = (int)result.soft.q;
    beat.level_i = result.level_i;
    beat.level_q = result.level_q;
    beat.channel = config_.channel;
    beat.locked = slot.mode.state == SUP_LOCKED;
    beat.first = slot.first;
    beat.erasure = gate.freeze;
    beat.phase_jump = car_.phase_jump();

    // Status and counters
    const int state = sup_.next_state();
    if (events.phase_jump) {
        jump_plus_ = events.phase_dir;
        jump_valid_ = events.phase_dir_valid;
    }
    status_.state = (uint32_t)state | ((uint32_t)(state == SUP_LOCKED) << 4) | ((uint32_t)saved_valid_ << 5) |
                    ((uint32_t)jump_plus_ << 8) | ((uint32_t)jump_valid_ << 9);
    status_.mer = (uint32_t)slc_.metrics().mer_db;
    status_.car_freq = (uint32_t)car_.car_freq();
    status_.tim_freq = (uint32_t)tim_.integrator();
    status_.power = (uint32_t)agc_.power_report();
    status_.sticky |= (eq_.coef_sat() ? 4u : 0u) | (events.lock_loss ? 8u : 0u) | (events.impulse ? 16u : 0u);
    status_.lock_loss = count_up(status_.lock_loss, events.lock_loss);
    status_.impulse = count_up(status_.impulse, events.impulse);
    status_.locks = count_up(status_.locks, events.lock);
    status_.warm = count_up(status_.warm, events.warm);
    status_.cold = count_up(status_.cold, events.cold);
    status_.diverge = count_up(status_.diverge, events.diverge);
    status_.phase_jump = count_up(status_.phase_jump, events.phase_jump);

    // Interrupt causes: 2 LOCK, 3 LOCK_LOSS, 4 REACQUIRE, 5 DIVERGE,
    // 6 PHASE_JUMP, 7 IMPULSE, 8 SATURATE
    status_.causes |= (events.lock ? 1u << 2 : 0u) | (events.lock_loss ? 1u << 3 : 0u) |
                      (events.warm || events.cold ? 1u << 4 : 0u) | (events.diverge ? 1u << 5 : 0u) |
                      (events.phase_jump ? 1u << 6 : 0u) | (events.impulse ? 1u << 7 : 0u) |
                      (eq_.coef_sat() ? 1u << 8 : 0u);
    if (keep_history_)
        history_.push_back(status_);
    return beat;
}

// -----------------------------------------------------------------------------
// Held state
// -----------------------------------------------------------------------------
std::vector<HeldWord> Channel::held_state() const
{
    std::vector<HeldWord> words;
    const AgcContext &agc = agc_.context();
    words.push_back({"agc.gain", agc.gain, 0});
    words.push_back({"agc.plong", agc.plong, 0});
    words.push_back({"agc.corr.i", agc.corr.i, 0});
    words.push_back({"agc.corr.q", agc.corr.q, 0});
    words.push_back({"tim.integ", tim_.context().integ, 0});

    const CarContext &car = car_.context();
    words.push_back({"car.slope", car.slope, 0});
    words.push_back({"car.slope_avg1", car.slope_avg1, 0});
    words.push_back({"car.slope_avg2", car.slope_avg2, 0});
    words.push_back({"car.fd.freq", car.fd.freq, 0});
    words.push_back({"car.fd.coh", car.fd.coh, 0});
    words.push_back({"car.fd.count", car.fd.count, 0});
    words.push_back({"car.fd.power", car.fd.power, 0});
    words.push_back({"car.jump.mag", car.jump.mag, 0});
    words.push_back({"car.jump.fill", car.jump.fill, 0});

    for (int i = 0; i < kFfeTaps; ++i) {
        words.push_back({"eq.ffe.i", eq_.live.ffe[i].i, 1});
        words.push_back({"eq.ffe.q", eq_.live.ffe[i].q, 1});
    }
    for (int j = 0; j < kDfeTaps; ++j) {
        words.push_back({"eq.dfe.i", eq_.live.dfe[j].i, 1});
        words.push_back({"eq.dfe.q", eq_.live.dfe[j].q, 1});
    }
    words.push_back({"eq.cost", eq_.context().cost, 0});

    // Group 2 may only return to 0, on a window close or a change of state.
    const SlcContext &slc = slc_.context();
    words.push_back({"slc.eshort", slc.eshort, 0});
    words.push_back({"slc.sum", slc.sum, 2});
    words.push_back({"slc.count", slc.count, 2});
    words.push_back({"sup.timer", sup_.context().timer, 2});

    return words;
}

}  // namespace tqm
