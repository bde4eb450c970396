// =============================================================================
// tqm_program.cpp : register values software writes per channel
// =============================================================================
#include "tqm_program.h"

#include "tqm_const.h"

#include <cmath>
#include <fstream>
#include <sstream>
#include <stdexcept>

namespace tqm {

int qam_code(int order)
{
    switch (order) {
    case 16:  return 0;
    case 32:  return 1;
    case 64:  return 2;
    case 128: return 3;
    case 256: return 4;
    }
    throw std::runtime_error("unsupported constellation " + std::to_string(order));
}

// Roll-off of a channel from its notes file, 0 when it is not given.
static double read_rolloff(const StimCase &stim, const StimChannel &channel)
{
    std::ifstream file(stim.folder + "/ch" + std::to_string(channel.index) + ".txt");
    std::string line;
    while (std::getline(file, line)) {
        std::istringstream words(line);
        std::string key, equals;
        double value;
        if (words >> key >> equals >> value && key == "rolloff" && equals == "=")
            return value;
    }
    return 0.0;
}

// Nearest of the four reset banks: roll-off 0.12, 0.15, 0.18 and 0.25
static int bank_for(double rolloff)
{
    const double bank_rolloff[4] = {0.12, 0.15, 0.18, 0.25};
    int best = 0;
    for (int b = 1; b < 4; ++b)
        if (std::fabs(rolloff - bank_rolloff[b]) < std::fabs(rolloff - bank_rolloff[best]))
            best = b;
    return best;
}

// -----------------------------------------------------------------------------
// Presets
// -----------------------------------------------------------------------------
// Timing detector slope per matched-filter bank
static const double kTimKf[4] = {0.33, 0.43, 0.51, 0.72};

// Carrier loop at w_n T = 0.015: kp_mant, kp_shift, ki_mant, ki_shift
static const uint32_t kCarGain[5][4] = {
    {175, 8, 238, 7}, {175, 9, 238, 8}, {167, 10, 226, 9}, {171, 11, 232, 10}, {165, 12, 224, 11}};

// Equalizer step shifts: CMA, LMS FFE, DFE
static const uint32_t kEqShift[5][3] = {{8, 10, 2}, {10, 11, 3}, {12, 12, 4}, {14, 13, 5}, {16, 14, 6}};

// Main tap and blind DFE per constellation and symbol rate. A row applies
// from its rate up to the next row of the same constellation.
struct RatePreset {
    int order;
    double rs_from_hz;
    uint32_t main_tap;
    uint32_t dfe_limit;
    uint32_t dfe_cma_shift;
};
static const RatePreset kRatePreset[] = {
    {16,  0.0,   10, 0x20, 4},
    {16,  2.5e6, 4,  0x20, 4},
    {32,  0.0,   10, 0x20, 6},
    {32,  2.5e6, 4,  0x20, 6},
    {64,  0.0,   10, 0x20, 8},
    {64,  2.5e6, 4,  0x20, 8},
    {128, 0.0,   10, 0x20, 10},
    {128, 2.5e6, 4,  0x20, 10},
    {256, 0.0,   10, 0x20, 14},
    {256, 2.5e6, 12, 0x20, 16},
};

static const RatePreset &rate_preset(int order, double rs_hz)
{
    const RatePreset *best = nullptr;
    for (const RatePreset &row : kRatePreset)
        if (row.order == order && row.rs_from_hz <= rs_hz && (!best || row.rs_from_hz > best->rs_from_hz))
            best = &row;
    if (!best)
        throw std::runtime_error("no rate preset for " + std::to_string(order) + "-QAM");
    return *best;
}

// Lock thresholds: lock_mer, save_mer, loss_err, acq_err
static const uint32_t kLock[5][4] = {
    {3840, 4352, 2584, 3254}, {4608, 5120, 2591, 3261}, {5376, 5888, 2727, 3432},
    {6144, 6656, 2668, 3359}, {6912, 7424, 2772, 3490}};

constexpr uint32_t kOffloadShift = 10;
constexpr uint32_t kAgcShift = 10;
constexpr uint32_t kTrackTimeout = 32;
constexpr uint32_t kImpShift = 3;
constexpr uint32_t kHangover = 48;

ChannelConfig program_channel(const StimCase &stim, const StimChannel &channel, bool cross_en)
{
    ChannelConfig config;
    config.channel = channel.index;
    config.cross_en = cross_en;

    const int code = qam_code(channel.qam);
    const double rolloff = read_rolloff(stim, channel);
    const int bank = rolloff > 0.0 ? bank_for(rolloff) : 0;
    const RatePreset &preset = rate_preset(channel.qam, channel.rs_hz);
    config.words[CFG_MODE] = (uint32_t)code | ((uint32_t)bank << 4) | (preset.main_tap << 8) |
                             (preset.dfe_limit << 16) | (preset.dfe_cma_shift << 24);

    // Timing NCO step in samples per half symbol, and the rate ratio
    const double step = channel.fs_hz / (2.0 * channel.rs_hz);
    config.words[CFG_TIM_STEP] = (uint32_t)std::llround(step * 16777216.0);
    config.words[CFG_RATE_RATIO] = (uint32_t)std::llround(channel.rs_hz / channel.fs_hz * 65536.0);

    // Timing loop, wide for acquisition and narrow once LOCKED
    const double es = constellation(code).es;
    const int kp = (int)std::lround(std::log2(es * kTimKf[bank] / step)) + 3;
    const int ki = kp + 8;
    const int kp_lock = kp + 2;
    const int ki_lock = kp_lock + 8;
    config.words[CFG_TIM_GAIN] = (uint32_t)kp | ((uint32_t)ki << 8) | ((uint32_t)kp_lock << 16) |
                                 ((uint32_t)ki_lock << 24);

    const uint32_t *car = kCarGain[code];
    config.words[CFG_CAR_GAIN] = car[0] | (car[1] << 8) | (car[2] << 16) | (car[3] << 24);

    const uint32_t *mu = kEqShift[code];
    config.words[CFG_ADAPT] = mu[0] | (mu[1] << 5) | (mu[2] << 10) | (kAgcShift << 16) | (kOffloadShift << 24);

    const uint32_t *lock = kLock[code];
    config.words[CFG_LOCK_MER] = lock[0] | (lock[1] << 16);
    config.words[CFG_LOCK_ERR] = lock[3] | (lock[2] << 16);
    config.words[CFG_TIMEOUT] = kTrackTimeout;
    config.words[CFG_SWEEP_RANGE] = 0;
    config.words[CFG_SWEEP_DWELL] = 0;
    const uint32_t max_len = field(kConfigReset[CFG_FREEZE], 15, 4);
    config.words[CFG_FREEZE] = kImpShift | (max_len << 4) | (kHangover << 16);
    return config;
}

}  // namespace tqm
