// =============================================================================
// tqm_config.h : channel configuration words of the model
// =============================================================================
#pragma once

#include <array>
#include <cstdint>

namespace tqm {

// -----------------------------------------------------------------------------
// Configuration word offsets, in words from the channel base
// -----------------------------------------------------------------------------
enum ConfigWord {
    CFG_MODE        = 0,
    CFG_TIM_STEP    = 1,
    CFG_RATE_RATIO  = 2,
    CFG_TIM_GAIN    = 3,
    CFG_CAR_GAIN    = 4,
    CFG_ADAPT       = 5,
    CFG_LOCK_MER    = 6,
    CFG_LOCK_ERR    = 7,
    CFG_TIMEOUT     = 8,
    CFG_SWEEP_RANGE = 9,
    CFG_SWEEP_DWELL = 10,
    CFG_FREEZE      = 11,
    CFG_WORDS       = 12
};

constexpr std::array<uint32_t, CFG_WORDS> kConfigReset = {
    0x16200404, 0x02000000, 0x00004000, 0x120A1008, 0x0BE00CA5, 0x1F0A19D0,
    0x1D001B00, 0x0AD40DA2, 0x00000020, 0x00000000, 0x00000000, 0x00304003};

inline uint32_t field(uint32_t word, int high, int low)
{
    return (word >> low) & ((high - low == 31) ? 0xFFFFFFFFu : ((1u << (high - low + 1)) - 1));
}

// -----------------------------------------------------------------------------
// Channel configuration
// -----------------------------------------------------------------------------
// The words are the active copy that the restart loads. The bank holds the 12
// coefficients of the matched-filter bank that MODE selects.
struct ChannelConfig {
    int channel = 0;
    bool cross_en = true;
    std::array<uint32_t, CFG_WORDS> words = kConfigReset;
    std::array<int32_t, 12> bank{};

    int qam() const { return (int)field(words[CFG_MODE], 2, 0); }
    int mf_bank() const { return (int)field(words[CFG_MODE], 5, 4); }
    int main_tap() const { return (int)field(words[CFG_MODE], 11, 8); }
    int dfe_limit() const { return (int)field(words[CFG_MODE], 23, 16); }
    int dfe_cma_shift() const { return (int)field(words[CFG_MODE], 28, 24); }
};

}  // namespace tqm
