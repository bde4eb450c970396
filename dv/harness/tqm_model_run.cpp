// =============================================================================
// tqm_model_run.cpp : model-only run over a stimulus folder
// =============================================================================
#include <algorithm>
#include <chrono>
#include <cmath>
#include <cstdio>
#include <stdexcept>
#include <string>
#include <vector>

#include "tqm_channel.h"
#include "tqm_held.h"
#include "tqm_measure.h"
#include "tqm_mf.h"
#include "tqm_program.h"
#include "tqm_stimulus.h"

using namespace tqm;

// -----------------------------------------------------------------------------
// Options
// -----------------------------------------------------------------------------
struct Options {
    std::string stim;
    long settle = 0;
    long samples = 0;               // per channel, 0 for all
    int trace = -1;
    std::vector<int> channels;      // empty for all
    int tim_kp_add = 0;             // added to the TIM_GAIN kp preset
    int tim_ki_gap = -1;            // ki = kp + gap, -1 for the preset
    int tim_lock_kp_add = -1;       // kp_lock = kp + add, -1 for the preset
    int tim_lock_ki_gap = -1;       // ki_lock = kp_lock + gap, -1 for the preset
    int mu_add = 0;                 // added to MU_FFE_SHIFT and MU_DFE_SHIFT
    int car_preset = 1;             // w_n T = 0.01, 0.015, 0.03 or 0.15
    int offload_shift = -1;
    bool sweep = false;             // default sweep in place of the harness's off
    int dfe_limit = -1;             // MODE.DFE_LIMIT, -1 for the preset
    int dfe_cma_shift = -1;         // MODE.DFE_CMA_SHIFT, -1 for the preset
    std::string twin;               // same case with its bursts made negligible
    int dfe_cma_add = 0;            // added to the DFE_CMA_SHIFT preset
    std::vector<std::pair<double, int>> main_taps;  // MODE.MAIN_TAP from a symbol rate up
    std::vector<std::pair<int, uint32_t>> overrides;
};

// Tracking preset of the timing loop from the acquisition kp
constexpr int kTimLockKpAdd = 2;
constexpr int kTimLockKiGap = 8;

// Carrier loop presets of four natural frequencies per constellation
static const uint32_t kCarPresets[4][5][4] = {
    {{234, 9, 212, 8}, {234, 10, 212, 9}, {223, 11, 202, 10}, {229, 12, 207, 11}, {221, 13, 200, 12}},
    {{175, 8, 238, 7}, {175, 9, 238, 8}, {167, 10, 226, 9}, {171, 11, 232, 10}, {165, 12, 224, 11}},
    {{173, 7, 235, 5}, {173, 8, 235, 6}, {165, 9, 224, 7}, {169, 10, 230, 8}, {163, 11, 221, 9}},
    {{199, 5, 169, 0}, {199, 6, 169, 1}, {190, 7, 161, 2}, {195, 8, 165, 3}, {188, 9, 159, 4}},
};

static Options parse(int argc, char **argv)
{
    Options options;
    for (int k = 1; k < argc; ++k) {
        const std::string arg = argv[k];
        if (arg[0] != '-') {
            options.stim = arg;
            continue;
        }
        if (k + 1 >= argc)
            throw std::runtime_error("missing value for " + arg);
        const std::string value = argv[++k];
        if (arg == "--settle")                options.settle = std::stol(value);
        else if (arg == "--samples")          options.samples = std::stol(value);
        else if (arg == "--trace")            options.trace = std::stoi(value);
        else if (arg == "--channel")          options.channels.push_back(std::stoi(value));
        else if (arg == "--tim-kp-add")       options.tim_kp_add = std::stoi(value);
        else if (arg == "--tim-ki-gap")       options.tim_ki_gap = std::stoi(value);
        else if (arg == "--tim-lock-kp-add")  options.tim_lock_kp_add = std::stoi(value);
        else if (arg == "--tim-lock-ki-gap")  options.tim_lock_ki_gap = std::stoi(value);
        else if (arg == "--mu-add")           options.mu_add = std::stoi(value);
        else if (arg == "--car-preset")       options.car_preset = std::stoi(value);
        else if (arg == "--offload-shift")    options.offload_shift = std::stoi(value);
        else if (arg == "--sweep")            options.sweep = std::stoi(value) != 0;
        else if (arg == "--dfe-limit")        options.dfe_limit = std::stoi(value);
        else if (arg == "--dfe-cma-shift")    options.dfe_cma_shift = std::stoi(value);
        else if (arg == "--twin")             options.twin = value;
        else if (arg == "--dfe-cma-add")      options.dfe_cma_add = std::stoi(value);
        else if (arg == "--main-tap") {
            const size_t at = value.find('@');
            const double from_hz = at == std::string::npos ? 0.0 : std::stod(value.substr(at + 1));
            options.main_taps.emplace_back(from_hz, std::stoi(value.substr(0, at)));
        }
        else if (arg == "--set") {
            const size_t equals = value.find('=');
            if (equals == std::string::npos)
                throw std::runtime_error("--set takes WORD=VALUE");
            options.overrides.emplace_back(std::stoi(value.substr(0, equals)),
                                           (uint32_t)std::stoul(value.substr(equals + 1), nullptr, 0));
        } else {
            throw std::runtime_error("unknown option " + arg);
        }
    }
    if (options.stim.empty() || options.car_preset < 0 || options.car_preset > 3)
        throw std::runtime_error(
            "usage: model_run STIM_DIR [--settle N] [--samples N] [--channel C]... [--trace C]\n"
            "       [--tim-kp-add N] [--tim-ki-gap N] [--tim-lock-kp-add N] [--tim-lock-ki-gap N]\n"
            "       [--mu-add N] [--car-preset 0|1|2|3] [--offload-shift N] [--sweep 0|1]\n"
            "       [--dfe-limit N] [--dfe-cma-shift N] [--dfe-cma-add N] [--main-tap N[@RS_HZ]]...\n"
            "       [--set WORD=VALUE]... [--twin STIM_DIR]");
    return options;
}

// -----------------------------------------------------------------------------
// Preset changes on top of the harness programming
// -----------------------------------------------------------------------------
static void adjust(ChannelConfig &config, const StimChannel &channel, const Options &options)
{
    uint32_t &tim = config.words[CFG_TIM_GAIN];
    const int kp = (int)field(tim, 4, 0) + options.tim_kp_add;
    const int ki = options.tim_ki_gap >= 0 ? kp + options.tim_ki_gap : (int)field(tim, 12, 8) + options.tim_kp_add;
    const int kp_lock = kp + (options.tim_lock_kp_add >= 0 ? options.tim_lock_kp_add : kTimLockKpAdd);
    const int ki_lock = kp_lock + (options.tim_lock_ki_gap >= 0 ? options.tim_lock_ki_gap : kTimLockKiGap);
    tim = (uint32_t)kp | ((uint32_t)ki << 8) | ((uint32_t)kp_lock << 16) | ((uint32_t)ki_lock << 24);

    uint32_t &adapt = config.words[CFG_ADAPT];
    const uint32_t ffe = field(adapt, 9, 5) + options.mu_add;
    const uint32_t dfe = field(adapt, 14, 10) + options.mu_add;
    adapt = (adapt & ~(0x3FFu << 5)) | (ffe << 5) | (dfe << 10);
    if (options.offload_shift >= 0)
        adapt = (adapt & ~(0x1Fu << 24)) | ((uint32_t)options.offload_shift << 24);

    uint32_t &mode = config.words[CFG_MODE];
    if (options.dfe_limit >= 0)
        mode = (mode & ~(0xFFu << 16)) | ((uint32_t)options.dfe_limit << 16);
    const int dfe_cma_shift =
        options.dfe_cma_shift >= 0 ? options.dfe_cma_shift : (int)field(mode, 28, 24) + options.dfe_cma_add;
    mode = (mode & ~(0x1Fu << 24)) | ((uint32_t)dfe_cma_shift << 24);
    double tap_from_hz = -1.0;
    for (const auto &tap : options.main_taps)
        if (tap.first <= channel.rs_hz && tap.first > tap_from_hz) {
            tap_from_hz = tap.first;
            mode = (mode & ~(0xFu << 8)) | ((uint32_t)tap.second << 8);
        }

    const uint32_t *car = kCarPresets[options.car_preset][config.qam()];
    config.words[CFG_CAR_GAIN] = car[0] | (car[1] << 8) | (car[2] << 16) | (car[3] << 24);

    if (options.sweep) {
        config.words[CFG_SWEEP_RANGE] = rules::kSweepDefaultRange | (rules::kSweepDefaultStep << 16);
        config.words[CFG_SWEEP_DWELL] = rules::kSweepDefaultDwell;
    }

    for (const auto &word : options.overrides)
        config.words.at(word.first) = word.second;
}

// -----------------------------------------------------------------------------
// Sequencer history
// -----------------------------------------------------------------------------
// State changes as STATE@SYMBOL, where SYMBOL is the first symbol issued in
// the new state. Long histories keep their first and last changes.
static std::string state_changes(const std::vector<ChannelStatus> &history)
{
    static const char *const names[8] = {"OFF", "ACQ", "TRK", "LCK", "WARM", "COLD", "S6", "S7"};
    std::vector<std::string> changes = {"ACQ@0"};
    uint32_t last = SUP_ACQUIRE;
    for (size_t n = 0; n < history.size(); ++n) {
        const uint32_t state = history[n].state & 7;
        if (state != last)
            changes.push_back(std::string(names[state]) + "@" + std::to_string(n + 1));
        last = state;
    }

    const size_t keep = 8;
    std::string text;
    for (size_t k = 0; k < changes.size(); ++k) {
        if (changes.size() > 2 * keep && k == keep) {
            text += " ... (" + std::to_string(changes.size() - 2 * keep) + " more)";
            k = changes.size() - keep;
        }
        text += " " + changes[k];
    }
    return text;
}

// -----------------------------------------------------------------------------
// Burst leak against a twin run
// -----------------------------------------------------------------------------
// The twin stimulus is the same case with every burst far below the signal,
// so both runs agree up to the first symbol that a burst reaches. That symbol
// and every later one up to the freeze must be frozen: the first differing
// beat gives the first symbol whose sample y the burst reached, and the first
// differing held state the first update it made.
struct Trace {
    std::vector<Beat> beats;
    std::vector<std::vector<HeldWord>> states;
    std::vector<Gate> gates;
    std::vector<cplx> mid, on;
};

static Trace run_trace(const ChannelConfig &config, const StimChannel &channel, long count)
{
    Trace trace;
    Channel model(config);
    for (long k = 0; k < count; ++k) {
        const size_t before = trace.beats.size();
        model.push(channel.i[k], channel.q[k], trace.beats);
        if (trace.beats.size() > before + 1)
            throw std::runtime_error("two symbols from one sample");
        if (trace.beats.size() > before) {
            trace.states.push_back(model.held_state());
            trace.gates.push_back(model.last_gate());
            trace.mid.push_back(model.last_mid());
            trace.on.push_back(model.last_on());
        }
    }
    return trace;
}

static bool beats_differ(const Beat &a, const Beat &b)
{
    return a.soft_i != b.soft_i || a.soft_q != b.soft_q || a.erasure != b.erasure;
}

static void twin_report(const ChannelConfig &config, const StimChannel &burst, const StimChannel &quiet, long count)
{
    const Trace a = run_trace(config, burst, count);
    const Trace b = run_trace(config, quiet, std::min<long>(count, quiet.nsamples));
    const long n = (long)std::min(a.beats.size(), b.beats.size());
    long beat_at = -1, state_at = -1;
    std::string field;
    for (long k = 0; k < n && beat_at < 0; ++k)
        if (beats_differ(a.beats[k], b.beats[k]))
            beat_at = k;
    for (long k = 0; k < n && state_at < 0; ++k)
        for (size_t w = 0; w < a.states[k].size(); ++w)
            if (a.states[k][w].value != b.states[k][w].value) {
                state_at = k;
                field = a.states[k][w].name;
                break;
            }
    const long first = std::min(beat_at < 0 ? n : beat_at, state_at < 0 ? n : state_at);
    long frozen_at = -1, frozen_run = 0;
    for (long k = std::max(first - 64, 0L); k < (long)a.gates.size(); ++k)
        if (a.gates[k].freeze) {
            frozen_at = k;
            while (k < (long)a.gates.size() && a.gates[k].freeze) {
                ++frozen_run;
                ++k;
            }
            break;
        }
    // Unfrozen symbols whose interpolant pair carries a burst part at or above
    // the long average of the signal
    long strong = 0;
    for (long k = std::max(first - 4, 0L); k < std::min(first + 64, n) && (frozen_at < 0 || k < frozen_at); ++k) {
        const int64_t plong = a.states[k][1].value;
        const int64_t mid = mag2(make_cplx(a.mid[k].i - b.mid[k].i, a.mid[k].q - b.mid[k].q));
        const int64_t on = mag2(make_cplx(a.on[k].i - b.on[k].i, a.on[k].q - b.on[k].q));
        strong += std::max(mid, on) >= plong;
    }
    const long leak_beats = beat_at < 0 || frozen_at < 0 ? 0 : std::max(frozen_at - beat_at, 0L);
    const long leak_state = state_at < 0 || frozen_at < 0 ? 0 : std::max(frozen_at - state_at, 0L);
    printf("twin channel %2d qam %3d rs %.3e level %.0f dB: first beat %ld, first state %ld (%s), freeze %ld for "
           "%ld, unfrozen beats %ld, unfrozen updates %ld, unfrozen strong symbols %ld\n",
           burst.index, burst.qam, burst.rs_hz, burst.impulses.empty() ? 0.0 : burst.impulses[0].value, beat_at,
           state_at, field.empty() ? "-" : field.c_str(), frozen_at, frozen_run, leak_beats, leak_state, strong);
}

// -----------------------------------------------------------------------------
// Phase-jump reports
// -----------------------------------------------------------------------------
// Quarter turn and share of matching symbols of the beats first to last
// against the transmitted symbols, at the lag within 16 of the given one that
// matches best. A report whose turn differs before and after it follows a
// slip of the carrier, and one without a change is a false alarm.
static std::pair<int, double> quarter_turn(const std::vector<Beat> &beats, const StimChannel &channel, long lag,
                                           long first, long last)
{
    const int levels = constellation_of(channel.qam).levels;
    long best = -1, count = 0;
    int turn = -1;
    for (int rotation = 0; rotation < 4; ++rotation)
        for (long shift = std::max(lag - 16, 0L); shift <= lag + 16; ++shift) {
            long hits = 0, total = 0;
            for (long n = std::max(first, 0L); n <= last && n < (long)beats.size(); ++n) {
                const long s = n - shift;
                if (s < 0 || s >= (long)channel.sym_i.size())
                    continue;
                int i = 2 * beats[n].level_i - (levels - 1);
                int q = 2 * beats[n].level_q - (levels - 1);
                for (int k = 0; k < rotation; ++k) {
                    const int t = i;
                    i = -q;
                    q = t;
                }
                hits += i == channel.sym_i[s] && q == channel.sym_q[s];
                ++total;
            }
            if (hits > best) {
                best = hits;
                count = total;
                turn = rotation;
            }
        }
    return {turn, count ? (double)best / count : 0.0};
}

// A report within 64 symbols after a listed jump detects it, and every other
// report is printed with its beat and the quarter turn of the decisions
// before and after it.
static void report_jumps(const StimChannel &channel, const std::vector<Beat> &beats,
                         const std::vector<ChannelStatus> &history, long lag)
{
    const long window = 64;
    std::vector<long> reports;
    for (size_t n = 0; n < beats.size(); ++n)
        if (beats[n].phase_jump)
            reports.push_back((long)n);
    std::vector<bool> matched(reports.size(), false);
    long jumps = 0, detected = 0, given = 0, right = 0, locked = 0;
    for (const StimEvent &jump : channel.phase_jumps) {
        const long at = jump.symbol + std::max(lag, 0L);
        if (at < 1 || at + window >= (long)beats.size() || !beats[at - 1].locked || !beats[at + window].locked)
            continue;
        ++jumps;
        for (size_t k = 0; k < reports.size(); ++k) {
            if (matched[k] || reports[k] < at || reports[k] > at + window)
                continue;
            matched[k] = true;
            ++detected;
            const uint32_t state = history[reports[k]].state;
            if (state >> 9 & 1) {
                ++given;
                right += (int)(state >> 8 & 1) == (jump.value > 0);
            }
            break;
        }
    }
    for (const Beat &beat : beats)
        locked += beat.locked;
    std::string alarms;
    long count = 0;
    for (size_t k = 0; k < reports.size(); ++k)
        if (!matched[k]) {
            ++count;
            const auto before = quarter_turn(beats, channel, lag, reports[k] - 300, reports[k] - 44);
            const auto after = quarter_turn(beats, channel, lag, reports[k] + 44, reports[k] + 300);
            char text[96];
            snprintf(text, sizeof text, " %ld(turn %d %.2f to %d %.2f)", reports[k], before.first, before.second,
                     after.first, after.second);
            alarms += text;
        }
    printf("  ch %2d jumps %ld detected %ld given %ld right %ld alarms %ld locked %ld%s%s\n", channel.index, jumps,
           detected, given, right, count, locked, count ? " at" : "", alarms.c_str());
}

int main(int argc, char **argv)
{
    try {
        const Options options = parse(argc, argv);
        const StimCase stim = read_stimulus(options.stim);
        for (const StimChannel &channel : stim.channels) {
            if (!options.channels.empty() &&
                std::find(options.channels.begin(), options.channels.end(), channel.index) == options.channels.end())
                continue;
            ChannelConfig config = program_channel(stim, channel, true);
            adjust(config, channel, options);
            config.bank = default_bank(config.mf_bank());
            if (!options.twin.empty()) {
                static const StimCase quiet = read_stimulus(options.twin);
                const long count = options.samples > 0 && options.samples < channel.nsamples ? options.samples
                                                                                             : channel.nsamples;
                for (const StimChannel &other : quiet.channels)
                    if (other.index == channel.index)
                        twin_report(config, channel, other, count);
                continue;
            }
            Channel model(config);
            model.keep_history(true);

            const auto started = std::chrono::steady_clock::now();
            const long count = options.samples > 0 && options.samples < channel.nsamples ? options.samples
                                                                                         : channel.nsamples;
            std::vector<Beat> beats;
            HeldCheck held;
            for (long k = 0; k < count; ++k) {
                const size_t before = beats.size();
                model.push(channel.i[k], channel.q[k], beats);
                if (beats.size() > before)
                    held.step(model, (long)beats.size() - 1);
            }
            const double seconds =
                std::chrono::duration<double>(std::chrono::steady_clock::now() - started).count();

            if (channel.index == options.trace) {
                for (size_t n = 0; n < beats.size(); ++n)
                    printf("beat %zu %s\n", n, beats[n].str().c_str());
                for (size_t n = 0; n < model.history().size(); n += 256) {
                    const ChannelStatus &entry = model.history()[n];
                    printf("status %zu state %u mer %.2f car_freq %d\n", n, entry.state & 7, entry.mer / 256.0,
                           (int32_t)entry.car_freq);
                }
            }

            // Lock time, and the first block of 1,024 symbols from which every
            // block mean of the timing integrator stays within 10 % of the last
            // one (or 5 ppm of the step)
            long locked_at = -1;
            for (size_t n = 0; n < beats.size() && locked_at < 0; ++n)
                if (beats[n].locked)
                    locked_at = (long)n;
            const std::vector<ChannelStatus> &history = model.history();
            std::vector<double> means;
            for (size_t start = 0; start + 1024 <= history.size(); start += 1024) {
                double sum = 0.0;
                for (size_t n = start; n < start + 1024; ++n)
                    sum += (int32_t)history[n].tim_freq;
                means.push_back(sum / 1024.0);
            }
            long tim_settled = -1;
            if (!means.empty()) {
                const double target = means.back();
                const double step = (double)config.words[CFG_TIM_STEP] * 256.0;
                const double tolerance = std::max(0.1 * std::fabs(target), 5e-6 * step);
                for (long k = (long)means.size() - 1; k >= 0 && std::fabs(means[k] - target) <= tolerance; --k)
                    tim_settled = 1024 * k;
            }

            const ChannelStatus &status = model.status();
            const Measurement m = measure(beats, channel, options.settle);
            printf("channel %2d qam %3d rs %.3e fs %.3e beats %zu locked_at %ld locks %u losses %u "
                   "tim_settled %ld tim_freq %d state %u mer_reg %.2f mer_soft %.2f symbols %ld errors %ld "
                   "ser %.3e lag %ld (%.2f s)\n",
                   channel.index, channel.qam, channel.rs_hz, channel.fs_hz, beats.size(), locked_at,
                   status.locks, status.lock_loss, tim_settled, (int32_t)status.tim_freq, status.state & 7,
                   status.mer / 256.0, m.mer_soft_db, m.symbols, m.errors, m.ser(), m.lag, seconds);
            const double percent = 100.0 * channel.carrier_hz / channel.rs_actual_hz;
            if (locked_at >= 0)
                printf("lock channel %d qam %d carrier %+.2f%% symbols %ld\n", channel.index, channel.qam, percent,
                       locked_at);
            else
                printf("lock channel %d qam %d carrier %+.2f%% not locked after %zu\n", channel.index, channel.qam,
                       percent, beats.size());
            // ERASURE runs as FIRST_BEAT+LENGTH
            std::string erased;
            for (size_t n = 0; n < beats.size(); ++n) {
                if (!beats[n].erasure || (n > 0 && beats[n - 1].erasure))
                    continue;
                size_t end = n;
                while (end < beats.size() && beats[end].erasure)
                    ++end;
                erased += " " + std::to_string(n) + "+" + std::to_string(end - n);
            }
            printf("  ch %2d erasures%s\n", channel.index, erased.empty() ? " none" : erased.c_str());
            printf("  ch %2d held state: %ld frozen slots, %ld words changed, first at %ld (%s)\n", channel.index,
                   held.slots, held.changed, held.first_symbol, held.first_word.empty() ? "none" : held.first_word.c_str());
            printf("  ch %2d first_lock %ld warm %u cold %u diverge %u impulse %u jump %u states%s\n",
                   channel.index, locked_at, status.warm, status.cold, status.diverge, status.impulse,
                   status.phase_jump, state_changes(history).c_str());
            report_jumps(channel, beats, history, m.lag);
        }
    } catch (const std::exception &error) {
        printf("ERROR %s\n", error.what());
        return 1;
    }
    return 0;
}
