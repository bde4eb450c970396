// =============================================================================
// tqm_held.h : held-state check of frozen slots
// =============================================================================
#pragma once

#include <string>
#include <vector>

#include "tqm_channel.h"

namespace tqm {

// A frozen slot in the same state as the slot before it must leave the words
// of group 0 as it found them. The taps (group 1) may still take the update
// of the last unfrozen symbol in the first frozen slot, and the window and
// state counts (group 2) may only restart from 0.
class HeldCheck {
public:
    // Call after every symbol of the model, with the symbol's index.
    void step(const Channel &model, long symbol);

    long slots = 0;
    long changed = 0;
    long first_symbol = -1;
    std::string first_word;

private:
    std::vector<HeldWord> before_;
    bool before_frozen_ = false;
    int before_state_ = -1;
};

}  // namespace tqm
