// =============================================================================
// tqm_channel.h : bit-exact model of one channel
// =============================================================================
#pragma once

#include <cstdint>
#include <deque>
#include <vector>

#include "tqm_agc.h"
#include "tqm_beat.h"
#include "tqm_car.h"
#include "tqm_config.h"
#include "tqm_eq.h"
#include "tqm_ops.h"
#include "tqm_slc.h"
#include "tqm_sup.h"
#include "tqm_tim.h"

namespace tqm {

// Status words and counters as the channel's last symbol left them
struct ChannelStatus {
    uint32_t state = 0;          // STATE bits 5:0 and 8
    uint32_t mer = 0;
    uint32_t car_freq = 0;
    uint32_t tim_freq = 0;
    uint32_t power = 0;
    uint32_t sticky = 0;         // bits 2 to 4
    uint32_t lock_loss = 0;
    uint32_t warm = 0;
    uint32_t cold = 0;
    uint32_t diverge = 0;
    uint32_t phase_jump = 0;
    uint32_t impulse = 0;
    uint32_t locks = 0;
    uint32_t causes = 0;         // IRQ_STATUS bits that the channel raised
};

// One word of the state that a frozen slot must hold. Words of group 1 may
// still change in the first frozen slot of a run, because the equalizer
// applies the error of the symbol before it there.
struct HeldWord {
    const char *name;
    int64_t value;
    int group;
};

class Channel {
public:
    explicit Channel(const ChannelConfig &config);

    // Back to an empty buffer and a cold context, with a new configuration.
    void restart(const ChannelConfig &config);

    // One input sample; appends the beats of every symbol it lets issue.
    void push(int i, int q, std::vector<Beat> &out);

    const ChannelStatus &status() const { return status_; }
    const Carrier &carrier() const { return car_; }
    const Equalizer &equalizer() const { return eq_; }

    // Loop, gain, tap and measure state after the last symbol, and its gate
    std::vector<HeldWord> held_state() const;
    const Gate &last_gate() const { return last_gate_; }
    int last_state() const { return last_state_; }
    cplx last_mid() const { return last_mid_; }
    cplx last_on() const { return last_on_; }
    bool last_fresh() const { return last_fresh_; }

    // Status after every symbol, kept when enabled, for probing the design
    void keep_history(bool on) { keep_history_ = on; }
    const std::vector<ChannelStatus> &history() const { return history_; }

private:
    Beat issue();
    std::array<cplx, 4> window(int offset) const;
    int init_need() const;
    bool next_init() const;
    int effective_need() const;

    ChannelConfig config_;
    std::deque<cplx> buffer_;     // oldest unconsumed sample first
    int need_ = 0;
    uint64_t symbols_ = 0;
    bool context_valid_ = false;
    bool saved_valid_ = false;
    bool first_pending_ = false;
    bool jump_plus_ = false;
    bool jump_valid_ = false;
    NextModes modes_;

    Timing tim_;
    Mixer mixer_;
    Agc agc_;
    Equalizer eq_;
    Carrier car_;
    Slicer slc_;
    Sequencer sup_;

    ChannelStatus status_;
    Gate last_gate_;
    int last_state_ = 0;
    cplx last_mid_;
    cplx last_on_;
    bool last_fresh_ = false;
    bool keep_history_ = false;
    std::vector<ChannelStatus> history_;
};

}  // namespace tqm
