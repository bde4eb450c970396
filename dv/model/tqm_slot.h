// =============================================================================
// tqm_slot.h : slot descriptor and per-symbol links
// =============================================================================
#pragma once

#include <cstdint>

#include "tqm_config.h"

namespace tqm {

// Sequencer states
enum SupState { SUP_OFF = 0, SUP_ACQUIRE = 1, SUP_TRACK = 2, SUP_LOCKED = 3, SUP_WARM = 4, SUP_COLD = 5 };

// Sequencer modes carried by a slot
struct Mode {
    int state = 0;
    int eq_mode = 0;
    bool dfe_on = false;
    int car_mode = 0;
    bool fine = false;
    bool freeze = false;
    bool reseed = false;
};

struct Slot {
    uint32_t seq = 0;        // 16 bits, wrapping
    bool init = false;
    bool restore = false;
    bool save = false;
    bool first = false;
    Mode mode;
    const ChannelConfig *cfg = nullptr;
};

}  // namespace tqm
