// =============================================================================
// tqm_stimulus.h : stimulus folder reader
// =============================================================================
#pragma once

#include <cstdint>
#include <string>
#include <vector>

namespace tqm {

// Impairment placed at a transmitted symbol: a dropout or impulse burst of
// length_us, a phase jump of value degrees or a level step of value dB
struct StimEvent {
    long symbol = 0;
    double length_us = 0.0;
    double value = 0.0;
};

struct StimChannel {
    int index = -1;
    int qam = 0;
    double rs_hz = 0.0;
    double fs_hz = 0.0;
    double present_hz = 0.0;
    double esn0_db = 0.0;
    long nsamples = 0;
    long nsym = 0;
    std::vector<int16_t> i;
    std::vector<int16_t> q;
    std::vector<int> sym_i;
    std::vector<int> sym_q;
    double rs_actual_hz = 0.0;
    double carrier_hz = 0.0;
    std::vector<StimEvent> dropouts;
    std::vector<StimEvent> impulses;
    std::vector<StimEvent> phase_jumps;
    std::vector<StimEvent> level_steps;
};

struct StimCase {
    std::string name;
    std::string folder;
    uint64_t seed = 0;
    std::vector<StimChannel> channels;
};

// Throws std::runtime_error on a missing or malformed file.
StimCase read_stimulus(const std::string &folder);

}  // namespace tqm
