// =============================================================================
// tqm_held.cpp : held-state check of frozen slots
// =============================================================================
#include "tqm_held.h"

namespace tqm {

void HeldCheck::step(const Channel &model, long symbol)
{
    std::vector<HeldWord> after = model.held_state();
    const bool frozen = model.last_gate().freeze;
    if (!before_.empty() && frozen && !model.last_fresh() && model.last_state() == before_state_) {
        ++slots;
        for (size_t w = 0; w < after.size(); ++w) {
            const HeldWord &word = after[w];
            if (word.value == before_[w].value || (word.group == 1 && !before_frozen_) ||
                (word.group == 2 && word.value == 0))
                continue;
            ++changed;
            if (first_symbol < 0) {
                first_symbol = symbol;
                first_word = word.name;
            }
        }
    }
    before_ = std::move(after);
    before_frozen_ = frozen;
    before_state_ = model.last_state();
}

}  // namespace tqm
