// =============================================================================
// tqm_harness.cpp : top-level Verilator testbench of tqm_top
// =============================================================================
#include <algorithm>
#include <chrono>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <memory>
#include <set>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vtqm_top.h"
#include "verilated.h"

#include "tqm_bench.h"
#include "tqm_channel.h"
#include "tqm_const.h"
#include "tqm_held.h"
#include "tqm_measure.h"
#include "tqm_mf.h"
#include "tqm_program.h"
#include "tqm_regs.h"
#include "tqm_scenarios.h"
#include "tqm_scoreboard.h"
#include "tqm_stimulus.h"

using namespace tqm;

// Exit status of a run whose only failures are missed targets
constexpr int kExitTargetsMissed = 3;

enum class Outcome { kPass, kTargetsMissed, kFail };

// =============================================================================
// Options
// =============================================================================
struct Options {
    std::string test = "top";
    std::string stim;
    std::string scenario;          // directed scenario, empty for plain traffic
    uint64_t seed = 1;
    ReadyPattern ready;
    uint64_t reset_at = 0;         // cycle of the mid-traffic reset, 0 for none
    long samples = 0;              // samples per channel, 0 for all
    int rotate = 0;                // channel offset of the configuration after reset
    bool cross_en = true;
    bool snapshot_en = true;
    bool measure = false;
    bool skip_cross = false;       // leave out the 32- and 128-QAM channels
    std::vector<int> channels;     // stimulus channels kept, empty for all
    bool keep_going = false;       // report the first mismatch of every channel
    int probe = -1;                // channel whose status words are compared in flight
    int offload_shift = -1;        // ADAPT.OFFLOAD_SHIFT for every channel, -1 for the preset
    int mu_shift = -1;             // all three ADAPT step shifts, -1 for the presets
    int dfe_limit = -1;            // MODE.DFE_LIMIT for every channel, -1 for the preset
    int dfe_cma_shift = -1;        // MODE.DFE_CMA_SHIFT for every channel, -1 for the preset
    bool no_save = false;          // SAVE_MER at its maximum, so that no save is made
    std::vector<std::pair<int, uint32_t>> overrides;   // configuration words set by hand
    long settle = 0;               // beats skipped before measuring
    uint64_t watchdog = 20000;     // ready cycles without a due beat
    uint64_t drain = 200000;       // cycles after the last input
    uint64_t max_cycles = 400000000;
    bool expect_drops = false;     // the ready pattern must cause drops
    int drop_clears = 0;           // W1C writes of OUT_DROP before --ready-end

    // Lock and recovery targets, in symbols
    long lock_within = 0;                // first LOCKED beat, 0 for no bound
    std::map<int, long> lock_bounds;     // per stimulus channel, over lock_within
    bool never_lock = false;
    std::set<int> never_lock_channels;   // per stimulus channel
    bool stay_locked = false;            // no loss of lock once locked
    long loss_within = 0;                // loss of lock after a dropout
    long relock_within = 0;              // back to LOCKED after that loss
    bool erasures = false;               // ERASURE over every 20 dB burst
    bool held_state = false;             // frozen slots hold the model's loop, gain and tap state
    bool relock_bursts = false;          // impulse bursts take the loss and relock bounds of dropouts
    long jump_window = 0;                // PHASE_JUMP after a listed jump
    std::vector<std::string> counts;     // counter bounds such as COLD:1: or WARM::0
    std::map<int, std::vector<std::string>> channel_counts;   // in place of counts of the same name
    int diverge_from = -1;               // state that a divergence must leave, -1 for no check
    int cold_from = -1;                  // state that must lead to COLD without a divergence
    std::vector<std::pair<int, int>> mer_pairs;   // channel against its reference
    double max_mer_cost = 1.0;
};

static void usage()
{
    fprintf(stderr,
            "usage: sim --stim DIR [--test NAME] [--seed N] [--ready P]\n"
            "           [--stall-every N --stall-length N] [--reset-at CYCLE --rotate N]\n"
            "           [--samples N] [--channel C]... [--build full|nocross|nosnap] [--skip-cross]\n"
            "           [--measure --settle N] [--keep-going] [--set WORD=VALUE]\n"
            "           [--probe CHANNEL] [--offload-shift N] [--mu-shift N] [--no-save]\n"
            "           [--dfe-limit N] [--dfe-cma-shift N]\n"
            "           [--watchdog N] [--ready-end CYCLE --expect-drops [--drop-clears N]]\n"
            "           [--lock-within N] [--lock-bound C=N] [--never-lock] [--never-lock-channel C]\n"
            "           [--stay-locked]\n"
            "           [--loss-within N --relock-within N [--relock-bursts]] [--erasures] [--held-state]\n"
            "           [--phase-jumps WINDOW]\n"
            "           [--count NAME:MIN:MAX] [--channel-count C=NAME:MIN:MAX]\n"
            "           [--mer-pair C=R --max-mer-cost DB]\n"
            "           [--diverge-from STATE] [--cold-from STATE]\n"
            "           [--scenario NAME]\n"
            "           [+verilator+...]\n");
}

static const char *const kStateNames[8] = {"OFF", "ACQUIRE", "TRACK", "LOCKED", "WARM", "COLD", "S6", "S7"};
constexpr int kStateAcquire = 1;
constexpr int kStateCold = 5;
constexpr long kDropoutLead = 16;  // beats, matched filter and FFE span ahead of the on-time symbol

static int state_code(const std::string &name)
{
    for (int code = 0; code < 6; ++code)
        if (name == kStateNames[code])
            return code;
    throw std::runtime_error("unknown sequencer state " + name);
}

static Options parse(int argc, char **argv)
{
    Options options;
    for (int k = 1; k < argc; ++k) {
        const std::string arg = argv[k];
        if (arg[0] == '+')
            continue;
        const bool flag = arg == "--measure" || arg == "--skip-cross" || arg == "--keep-going" ||
                          arg == "--expect-drops" || arg == "--never-lock" || arg == "--stay-locked" ||
                          arg == "--erasures" || arg == "--no-save" || arg == "--held-state" ||
                          arg == "--relock-bursts";
        if (k + 1 >= argc && !flag)
            throw std::runtime_error("missing value for " + arg);
        if (arg == "--stim")              options.stim = argv[++k];
        else if (arg == "--test")         options.test = argv[++k];
        else if (arg == "--seed")         options.seed = std::stoull(argv[++k]);
        else if (arg == "--ready")        options.ready.probability = std::stod(argv[++k]);
        else if (arg == "--stall-every")  options.ready.stall_every = std::stoull(argv[++k]);
        else if (arg == "--stall-length") options.ready.stall_length = std::stoull(argv[++k]);
        else if (arg == "--ready-end")    options.ready.end_cycle = std::stoull(argv[++k]);
        else if (arg == "--scenario")     options.scenario = argv[++k];
        else if (arg == "--reset-at")     options.reset_at = std::stoull(argv[++k]);
        else if (arg == "--rotate")       options.rotate = std::stoi(argv[++k]);
        else if (arg == "--samples")      options.samples = std::stol(argv[++k]);
        else if (arg == "--settle")       options.settle = std::stol(argv[++k]);
        else if (arg == "--watchdog")     options.watchdog = std::stoull(argv[++k]);
        else if (arg == "--drain")        options.drain = std::stoull(argv[++k]);
        else if (arg == "--max-cycles")   options.max_cycles = std::stoull(argv[++k]);
        else if (arg == "--measure")      options.measure = true;
        else if (arg == "--skip-cross")   options.skip_cross = true;
        else if (arg == "--keep-going")   options.keep_going = true;
        else if (arg == "--expect-drops") options.expect_drops = true;
        else if (arg == "--drop-clears")  options.drop_clears = std::stoi(argv[++k]);
        else if (arg == "--probe")        options.probe = std::stoi(argv[++k]);
        else if (arg == "--lock-within")  options.lock_within = std::stol(argv[++k]);
        else if (arg == "--never-lock")   options.never_lock = true;
        else if (arg == "--stay-locked")  options.stay_locked = true;
        else if (arg == "--loss-within")  options.loss_within = std::stol(argv[++k]);
        else if (arg == "--relock-within") options.relock_within = std::stol(argv[++k]);
        else if (arg == "--erasures")     options.erasures = true;
        else if (arg == "--held-state")   options.held_state = true;
        else if (arg == "--relock-bursts") options.relock_bursts = true;
        else if (arg == "--phase-jumps")  options.jump_window = std::stol(argv[++k]);
        else if (arg == "--count")        options.counts.push_back(argv[++k]);
        else if (arg == "--never-lock-channel") options.never_lock_channels.insert(std::stoi(argv[++k]));
        else if (arg == "--channel-count") {
            const std::string value = argv[++k];
            const size_t equals = value.find('=');
            if (equals == std::string::npos)
                throw std::runtime_error("--channel-count takes C=NAME:MIN:MAX");
            options.channel_counts[std::stoi(value.substr(0, equals))].push_back(value.substr(equals + 1));
        }
        else if (arg == "--diverge-from") options.diverge_from = state_code(argv[++k]);
        else if (arg == "--cold-from")    options.cold_from = state_code(argv[++k]);
        else if (arg == "--max-mer-cost") options.max_mer_cost = std::stod(argv[++k]);
        else if (arg == "--lock-bound" || arg == "--mer-pair") {
            const std::string value = argv[++k];
            const size_t equals = value.find('=');
            if (equals == std::string::npos)
                throw std::runtime_error(arg + " takes C=N");
            const int left = std::stoi(value.substr(0, equals));
            const long right = std::stol(value.substr(equals + 1));
            if (arg == "--lock-bound")
                options.lock_bounds[left] = right;
            else
                options.mer_pairs.emplace_back(left, (int)right);
        }
        else if (arg == "--channel")      options.channels.push_back(std::stoi(argv[++k]));
        else if (arg == "--offload-shift") options.offload_shift = std::stoi(argv[++k]);
        else if (arg == "--mu-shift")     options.mu_shift = std::stoi(argv[++k]);
        else if (arg == "--dfe-limit")    options.dfe_limit = std::stoi(argv[++k]);
        else if (arg == "--dfe-cma-shift") options.dfe_cma_shift = std::stoi(argv[++k]);
        else if (arg == "--no-save")      options.no_save = true;
        else if (arg == "--set") {
            const std::string value = argv[++k];
            const size_t equals = value.find('=');
            if (equals == std::string::npos)
                throw std::runtime_error("--set takes WORD=VALUE");
            options.overrides.emplace_back(std::stoi(value.substr(0, equals)),
                                           (uint32_t)std::stoul(value.substr(equals + 1), nullptr, 0));
        }
        else if (arg == "--build") {
            const std::string build = argv[++k];
            options.cross_en = build != "nocross";
            options.snapshot_en = build != "nosnap";
            if (build != "full" && build != "nocross" && build != "nosnap")
                throw std::runtime_error("unknown build " + build);
        } else {
            usage();
            throw std::runtime_error("unknown option " + arg);
        }
    }
    if (options.stim.empty()) {
        usage();
        throw std::runtime_error("no stimulus folder");
    }
    if (options.drop_clears && !(options.expect_drops && options.ready.end_cycle))
        throw std::runtime_error("--drop-clears needs --expect-drops and --ready-end");
    return options;
}

// =============================================================================
// Run
// =============================================================================
class Run {
public:
    Run(const Options &options, VerilatedContext *context)
        : options_(options), bench_(context, options.seed * 0x9E3779B97F4A7C15ull + 1)
    {
        bench_.on_beat = [this](uint64_t data) {
            last_beat_ = bench_.now();
            // A symbol dropped at the end of the stall can still flag the next beat.
            const uint64_t end = options_.ready.end_cycle;
            if (end && bench_.now() > end + 4000 && (data >> 33 & 1)) {
                fail((int)(data >> 28 & 0xF), "DROP beat long after the output became ready");
            }
            if (!scoreboard_.check(data, bench_.ready_cycles()))
                stop_ = true;
            const int c = (int)(data >> 28 & 0xF);
            if (data >> 35 & 1)
                jumps_.push_back({c, (long)scoreboard_.channel(c).beats.size() - 1, -1, -1});
        };
    }

    Outcome execute();

private:
    bool phase(int rotate, bool with_reset);
    void configure(int rotate);
    void check_refusals();
    bool wait_restarts();
    void start_streams();
    bool check_watchdog();
    uint32_t drop_total();
    bool clear_drop_cause();
    bool reconcile_tail(int c);
    void probe_status();
    bool final_checks();
    void report_measurements();
    void read_jump_directions();
    void poll_states();
    bool judge_states(int stim_index, int c);
    bool judge_targets();
    bool target_missed(const std::string &what);
    bool cannot_judge(const std::string &what);
    bool fail(int channel, const std::string &what);

    int dut_channel(int stim_index) const { return (stim_index + rotate_) % 16; }
    long sample_count(const StimChannel &channel) const
    {
        return options_.samples > 0 && options_.samples < channel.nsamples ? options_.samples
                                                                             : channel.nsamples;
    }

    Options options_;
    Bench bench_;
    Scoreboard scoreboard_;
    StimCase stim_;
    std::vector<ChannelConfig> configs_;
    std::vector<std::unique_ptr<Channel>> models_;

    std::vector<HeldCheck> held_;         // frozen slots of the model, per DUT channel
    std::vector<std::vector<long>> due_;   // per DUT channel, samples each beat needs
    std::vector<uint64_t> waiting_;
    int rotate_ = 0;
    uint32_t enabled_ = 0;
    bool stop_ = false;
    bool probed_ = false;
    uint64_t last_beat_ = 0;
    uint64_t clear_interval_ = 0;
    uint64_t next_clear_ = 0;
    int clears_ = 0;
    int clears_under_drops_ = 0;
    std::string failure_;
    bool unjudged_ = false;

    // PHASE_JUMP beats with the direction and its valid bit read from STATE after each
    struct JumpReport {
        int channel;
        long beat;
        int plus;
        int valid;
    };
    std::vector<JumpReport> jumps_;
    size_t jumps_read_ = 0;
    std::map<std::string, uint32_t> counters_[16];   // RC counters as read at the end

    // STATE as polled, one entry per run of equal reads, with the beats
    // received before its first read and the DIVERGE counter read just ahead
    // of the first and the last read of the run
    struct StateRun {
        int state;
        size_t beat;
        uint32_t diverge_first;
        uint32_t diverge_last;
    };
    std::vector<StateRun> states_[16];
    uint64_t last_poll_ = 0;
    uint64_t longest_poll_gap_ = 0;
};

bool Run::fail(int channel, const std::string &what)
{
    if (failure_.empty()) {
        char head[200];
        snprintf(head, sizeof head, "test %s seed %llu channel %d cycle %llu: ", options_.test.c_str(),
                 (unsigned long long)options_.seed, channel, (unsigned long long)bench_.now());
        failure_ = head + what;
    }
    stop_ = true;
    return false;
}

// -----------------------------------------------------------------------------
// Configuration
// -----------------------------------------------------------------------------
void Run::configure(int rotate)
{
    rotate_ = rotate;
    configs_.clear();
    enabled_ = 0;

    for (const StimChannel &channel : stim_.channels) {
        ChannelConfig config = program_channel(stim_, channel, options_.cross_en);
        config.channel = dut_channel(channel.index);
        if (options_.offload_shift >= 0)
            config.words[CFG_ADAPT] = (config.words[CFG_ADAPT] & ~(0x1Fu << 24)) |
                                      ((uint32_t)options_.offload_shift << 24);
        if (options_.no_save)
            config.words[CFG_LOCK_MER] |= 0xFFFF0000u;
        if (options_.mu_shift >= 0)
            config.words[CFG_ADAPT] = (config.words[CFG_ADAPT] & ~0x7FFFu) |
                                      (uint32_t)options_.mu_shift * 0x421u;
        if (options_.dfe_limit >= 0)
            config.words[CFG_MODE] = (config.words[CFG_MODE] & ~(0xFFu << 16)) |
                                     ((uint32_t)options_.dfe_limit << 16);
        if (options_.dfe_cma_shift >= 0)
            config.words[CFG_MODE] = (config.words[CFG_MODE] & ~(0x1Fu << 24)) |
                                     ((uint32_t)options_.dfe_cma_shift << 24);
        for (const auto &word : options_.overrides)
            config.words.at(word.first) = word.second;
        config.bank = default_bank(config.mf_bank());
        configs_.push_back(config);

        for (int word = 0; word < CFG_WORDS; ++word) {
            if (bench_.apb_write(config_addr(config.channel, word), config.words[word]))
                fail(config.channel, "pslverr on a configuration write");
        }
        for (int word = 0; word < CFG_WORDS; ++word) {
            const uint32_t value = bench_.apb_read(config_addr(config.channel, word));
            if (value != config.words[word]) {
                char text[120];
                snprintf(text, sizeof text, "shadow word %d reads 0x%08x, wrote 0x%08x", word, value,
                         config.words[word]);
                fail(config.channel, text);
            }
        }
        enabled_ |= 1u << config.channel;
    }

    // Setting the enable bits requests the restarts.
    bench_.apb_write(REG_CH_ENABLE, enabled_);
}

// Refused writes: unsupported QAM codes, partial strobes, read-only and
// unmapped addresses. Each must end with pslverr and change nothing.
void Run::check_refusals()
{
    const int c = dut_channel(stim_.channels[0].index);
    const uint32_t mode_addr = config_addr(c, CFG_MODE);
    const uint32_t before = bench_.apb_read(mode_addr);

    std::vector<uint32_t> codes = {5, 6, 7};
    if (!options_.cross_en) {
        codes.push_back(1);
        codes.push_back(3);
    }
    for (uint32_t code : codes)
        if (!bench_.apb_write(mode_addr, (before & ~7u) | code))
            fail(c, "MODE write of QAM code " + std::to_string(code) + " not refused");
    if (!bench_.apb_write(mode_addr, before ^ 0x10, 0x7))
        fail(c, "MODE write with a partial strobe not refused");
    if (bench_.apb_read(mode_addr) != before)
        fail(c, "a refused MODE write changed the register");

    if (!bench_.apb_write(REG_ID, 0))
        fail(-1, "write to ID not refused");
    bool error = false;
    const uint32_t unmapped = bench_.apb_read(0x0F0, &error);
    if (!error || unmapped != 0)
        fail(-1, "unmapped read at 0x0F0 did not return pslverr and zero");
    if (!bench_.apb_write(SNAPSHOT_BASE, 1))
        fail(-1, "write to the snapshot window not refused");
}

bool Run::wait_restarts()
{
    for (int poll = 0; poll < 64; ++poll) {
        const uint32_t pending = bench_.apb_read(REG_CH_RESTART) & 0xFFFF;
        if (!pending)
            return true;
    }
    return fail(-1, "restarts still pending after 64 polls");
}

void Run::start_streams()
{
    models_.clear();
    models_.resize(16);
    held_.assign(16, HeldCheck());
    due_.assign(16, {});
    waiting_.assign(16, 0);
    const uint64_t base = bench_.now() + 1;

    for (size_t n = 0; n < stim_.channels.size(); ++n) {
        const StimChannel &channel = stim_.channels[n];
        const ChannelConfig &config = configs_[n];
        const int c = config.channel;

        // Expected beats and the sample count each one needs
        models_[c].reset(new Channel(config));
        models_[c]->keep_history(c == options_.probe);
        std::vector<uint64_t> expected;
        std::vector<Beat> beats;
        const long count = sample_count(channel);
        for (long k = 0; k < count; ++k) {
            beats.clear();
            models_[c]->push(channel.i[k], channel.q[k], beats);
            for (const Beat &beat : beats) {
                expected.push_back(beat.pack());
                due_[c].push_back(k + 1);
            }
            if (options_.held_state && !beats.empty())
                held_[c].step(*models_[c], (long)expected.size() - 1);
        }
        scoreboard_.expect(c, std::move(expected));

        InputStream stream;
        stream.channel = c;
        stream.i = &channel.i;
        stream.q = &channel.q;
        stream.present_hz = channel.present_hz;
        const uint64_t period = (uint64_t)std::ceil(kClockHz / channel.present_hz);
        stream.start_cycle = base + bench_.rng()() % period;
        stream.limit = (size_t)count;
        bench_.add_stream(stream);
    }
}

// -----------------------------------------------------------------------------
// Watchdog
// -----------------------------------------------------------------------------
// A channel whose next beat has all its samples presented must deliver a beat
// within the bound, counted in cycles with the output ready.
bool Run::check_watchdog()
{
    for (int c = 0; c < 16; ++c) {
        ChannelScore &score = scoreboard_.channel(c);
        if (score.next >= score.expected.size()) {
            waiting_[c] = 0;
            continue;
        }
        const bool due = (uint64_t)due_[c][score.next] <= bench_.presented(c);
        if (!due || score.last_ready_cycles > waiting_[c]) {
            waiting_[c] = due ? bench_.ready_cycles() : 0;
            continue;
        }
        if (waiting_[c] && bench_.ready_cycles() - waiting_[c] > options_.watchdog && !reconcile_tail(c)) {
            char text[120];
            snprintf(text, sizeof text, "no output beat for %llu ready cycles, beat %zu due",
                     (unsigned long long)options_.watchdog, score.next);
            return fail(c, text);
        }
    }
    return true;
}

// Symbols dropped at the end of a channel's stream are followed by no beat
// that could carry DROP. They are accepted when the DROPS counter accounts for
// exactly the missing beats.
bool Run::reconcile_tail(int c)
{
    ChannelScore &score = scoreboard_.channel(c);
    const uint64_t missing = score.expected.size() - score.next;
    const uint32_t drops = bench_.apb_read(status_addr(c, ST_DROPS)) & 0xFFFF;
    if (drops >= 0xFFFF || drops < score.skipped || drops - score.skipped != missing)
        return false;
    score.skipped += missing;
    score.next = score.expected.size();
    return true;
}

// -----------------------------------------------------------------------------
// OUT_DROP cleared under drops
// -----------------------------------------------------------------------------
uint32_t Run::drop_total()
{
    uint32_t total = 0;
    for (const ChannelConfig &config : configs_)
        total += bench_.apb_read(status_addr(config.channel, ST_DROPS)) & 0xFFFF;
    return total;
}

// A drop counted between the two sums falls after the W1C and before the read
// of IRQ_STATUS, so OUT_DROP must read set. When the sums agree, a drop may
// still have met the W1C, which the ports cannot show, so that write is left
// undecided.
bool Run::clear_drop_cause()
{
    bench_.apb_write(REG_IRQ_STATUS, 1u << 1);
    const uint32_t before = drop_total();
    const uint32_t after = drop_total();
    const uint32_t causes = bench_.apb_read(REG_IRQ_STATUS);
    ++clears_;
    if (after == before)
        return true;
    ++clears_under_drops_;
    if (!(causes & 2u))
        return fail(-1, "OUT_DROP reads clear after a W1C although " + std::to_string(after - before) +
                            " symbols were dropped since");
    return true;
}

// -----------------------------------------------------------------------------
// Status probe
// -----------------------------------------------------------------------------
// A status word read in flight belongs to one of the symbols between the last
// beat received and the last that can be queued or in flight. The first word
// that matches none of them is reported once, with the model's candidates.
void Run::probe_status()
{
    const int c = options_.probe;
    if (!models_[c])
        return;
    const std::vector<ChannelStatus> &history = models_[c]->history();
    const size_t first = scoreboard_.channel(c).next;
    if (first == 0)
        return;

    struct Probe {
        const char *name;
        uint32_t offset;
        uint32_t mask;
        uint32_t ChannelStatus::*field;
    };
    static const Probe probes[] = {
        {"CAR_FREQ", ST_CAR_FREQ, 0xFFFFFFFF, &ChannelStatus::car_freq},
        {"TIM_FREQ", ST_TIM_FREQ, 0xFFFFFFFF, &ChannelStatus::tim_freq},
        {"POWER", ST_POWER, 0xFFFF, &ChannelStatus::power},
        {"MER", ST_MER, 0xFFFF, &ChannelStatus::mer},
    };
    for (const Probe &probe : probes) {
        const uint32_t value = bench_.apb_read(status_addr(c, probe.offset)) & probe.mask;
        const size_t low = first - 1;
        const size_t high = std::min(history.size(), first + 16);
        bool found = false;
        for (size_t k = low; k < high && !found; ++k)
            found = ((history[k].*probe.field) & probe.mask) == value;
        if (!found) {
            printf("PROBE channel %d cycle %llu beats %zu: %s reads 0x%x, model symbols %zu to %zu:",
                   c, (unsigned long long)bench_.now(), first, probe.name, value, low, high - 1);
            for (size_t k = low; k < high; ++k)
                printf(" 0x%x", (history[k].*probe.field) & probe.mask);
            printf("\n");
            probed_ = true;
            return;
        }
    }
}

// -----------------------------------------------------------------------------
// One traffic phase: configure, run, and drain or reset
// -----------------------------------------------------------------------------
bool Run::phase(int rotate, bool with_reset)
{
    scoreboard_.clear();

    const uint32_t id = bench_.apb_read(REG_ID);
    if (id != ID_VALUE) {
        char text[80];
        snprintf(text, sizeof text, "ID reads 0x%08x", id);
        return fail(-1, text);
    }

    // Only the beat of the first cycle after reset has reached the block. The
    // counter may trail the beat by a few cycles.
    for (int k = 0; k < 8; ++k)
        bench_.cycle();
    const uint32_t disabled = bench_.apb_read(REG_DIS_COUNT) & 0xFFFF;
    if (disabled != 1)
        return fail(-1, "DIS_COUNT reads " + std::to_string(disabled) + " after reset, expected 1");
    bench_.apb_write(REG_DIS_COUNT, 0);

    const uint32_t build = bench_.apb_read(REG_BUILD);
    const uint32_t build_expected = (uint32_t)options_.cross_en | ((uint32_t)options_.snapshot_en << 1) | (16u << 8);
    if (build != build_expected) {
        char text[80];
        snprintf(text, sizeof text, "BUILD reads 0x%08x, expected 0x%08x", build, build_expected);
        return fail(-1, text);
    }

    // Shadow words hold their reset values until written.
    for (int c = 0; c < 16; ++c)
        for (int word = 0; word < CFG_WORDS; ++word) {
            const uint32_t value = bench_.apb_read(config_addr(c, word));
            if (value != kConfigReset[word]) {
                char text[100];
                snprintf(text, sizeof text, "shadow word %d reads 0x%08x after reset, reset value 0x%08x",
                         word, value, kConfigReset[word]);
                return fail(c, text);
            }
        }

    configure(rotate);
    check_refusals();
    if (stop_ || !wait_restarts())
        return false;
    start_streams();
    if (options_.drop_clears && options_.ready.end_cycle > bench_.now()) {
        clear_interval_ = (options_.ready.end_cycle - bench_.now()) / (options_.drop_clears + 1);
        next_clear_ = bench_.now() + clear_interval_;
    }

    uint64_t idle_since = 0;
    uint64_t reconciled = 0;
    uint64_t next_poll = bench_.now() + 4096;
    while (!stop_) {
        bench_.cycle();
        if (!bench_.protocol_error().empty())
            return fail(-1, bench_.protocol_error());
        if (bench_.now() > options_.max_cycles)
            return fail(-1, "cycle limit reached");

        if (with_reset && bench_.now() >= options_.reset_at)
            return true;

        if (options_.probe >= 0 && !probed_ && bench_.now() % 64 == 0)
            probe_status();
        if (options_.diverge_from >= 0 || options_.cold_from >= 0)
            poll_states();
        read_jump_directions();
        if (clears_ < options_.drop_clears && clear_interval_ && bench_.now() >= next_clear_) {
            next_clear_ += clear_interval_;
            if (!clear_drop_cause())
                return false;
        }
        if (bench_.now() >= next_poll) {
            next_poll = bench_.now() + 4096;
            if (!check_watchdog())
                return false;
            // Status reads in mid-traffic exercise the APB port next to the streams.
            const int c = dut_channel(stim_.channels[bench_.rng()() % stim_.channels.size()].index);
            bench_.apb_read(status_addr(c, ST_STATE));
        }

        if (bench_.input_idle()) {
            if (!idle_since)
                idle_since = bench_.now();
            if (scoreboard_.all_complete())
                break;
            // Once the output has been quiet for a while, only tail drops can
            // explain a channel that is still short of beats.
            const uint64_t quiet = options_.watchdog / 4;
            if (bench_.now() - last_beat_ > quiet && bench_.now() - reconciled > quiet) {
                for (int c = 0; c < 16; ++c)
                    if (!scoreboard_.complete(c))
                        reconcile_tail(c);
                reconciled = bench_.now();
            }
            if (scoreboard_.all_complete())
                break;
            if (bench_.now() - idle_since > options_.drain) {
                for (int c = 0; c < 16; ++c)
                    if (!scoreboard_.complete(c))
                        return fail(c, "drain time-out at beat " + std::to_string(scoreboard_.channel(c).next) +
                                            " of " + std::to_string(scoreboard_.channel(c).expected.size()));
            }
        }
    }
    if (scoreboard_.failed()) {
        failure_.clear();
        return fail(-1, scoreboard_.report());
    }
    return !stop_;
}

// -----------------------------------------------------------------------------
// End-of-run checks against the model
// -----------------------------------------------------------------------------
bool Run::final_checks()
{
    bool clean = true;
    for (int c = 0; c < 16; ++c)
        if (!scoreboard_.channel(c).mismatch.empty()) {
            printf("MISMATCH test %s seed %llu %s\n", options_.test.c_str(),
                   (unsigned long long)options_.seed, scoreboard_.channel(c).mismatch.c_str());
            clean = false;
        }
    if (!clean)
        return fail(-1, "beats differ on the channels above");
    if (options_.expect_drops) {
        uint64_t skipped = 0;
        for (int c = 0; c < 16; ++c)
            skipped += scoreboard_.channel(c).skipped;
        printf("symbols dropped %llu\n", (unsigned long long)skipped);
        if (!skipped)
            return fail(-1, "the backpressure dropped no symbol");
        const uint32_t causes = bench_.apb_read(REG_IRQ_STATUS);
        if (!(causes & 2))
            return fail(-1, "OUT_DROP cause not set after drops");

        // The drops have stopped, so one more W1C clears OUT_DROP alone.
        if (options_.drop_clears) {
            printf("OUT_DROP cleared %d times, %d of them with drops after the clear\n", clears_,
                   clears_under_drops_);
            if (clears_ < options_.drop_clears || 2 * clears_under_drops_ < options_.drop_clears)
                return fail(-1, "too few OUT_DROP clears met continuing drops");
            bench_.apb_write(REG_IRQ_STATUS, 1u << 1);
            const uint32_t left = bench_.apb_read(REG_IRQ_STATUS);
            if (left != (causes & ~2u)) {
                char text[100];
                snprintf(text, sizeof text, "IRQ_STATUS reads 0x%03x after a W1C of OUT_DROP, was 0x%03x", left,
                         causes);
                return fail(-1, text);
            }
        }
    }

    // A few idle cycles let the status words settle after the last beat.
    for (int k = 0; k < 64; ++k)
        bench_.cycle();

    for (const ChannelConfig &config : configs_) {
        const int c = config.channel;
        const ChannelScore &score = scoreboard_.channel(c);
        const ChannelStatus &want = models_[c]->status();

        const uint32_t drops = bench_.apb_read(status_addr(c, ST_DROPS)) & 0xFFFF;
        if (drops != std::min<uint64_t>(score.skipped, 0xFFFF))
            return fail(c, "DROPS reads " + std::to_string(drops) + ", scoreboard skipped " +
                               std::to_string(score.skipped));
        const uint32_t overflows = bench_.apb_read(status_addr(c, ST_OVERFLOWS)) & 0xFFFF;
        if (overflows)
            return fail(c, "OVERFLOWS reads " + std::to_string(overflows));

        struct Word {
            uint32_t offset;
            const char *name;
            uint32_t expected;
            uint32_t mask;
        };
        const Word words[] = {
            {ST_STATE, "STATE", want.state | 0x40, 0xFF},
            {ST_MER, "MER", want.mer, 0xFFFF},
            {ST_CAR_FREQ, "CAR_FREQ", want.car_freq, 0xFFFFFFFF},
            {ST_TIM_FREQ, "TIM_FREQ", want.tim_freq, 0xFFFFFFFF},
            {ST_POWER, "POWER", want.power, 0xFFFF},
            {ST_STICKY, "STICKY", want.sticky | (score.skipped ? 2u : 0u), 0x1F},
            {ST_LOCK_LOSS, "LOCK_LOSS", want.lock_loss, 0xFFFF},
            {ST_WARM, "WARM", want.warm, 0xFFFF},
            {ST_COLD, "COLD", want.cold, 0xFFFF},
            {ST_DIVERGE, "DIVERGE", want.diverge, 0xFFFF},
            {ST_PHASE_JUMP, "PHASE_JUMP", want.phase_jump, 0xFFFF},
            {ST_IMPULSE, "IMPULSE", want.impulse, 0xFFFF},
            {ST_LOCKS, "LOCKS", want.locks, 0xFFFF},
        };
        for (const Word &word : words) {
            const uint32_t value = bench_.apb_read(status_addr(c, word.offset)) & word.mask;
            counters_[c][word.name] = value;
        }
        for (const Word &word : words) {
            const uint32_t value = counters_[c][word.name];
            if (value != (word.expected & word.mask)) {
                char text[120];
                snprintf(text, sizeof text, "%s reads 0x%x, model 0x%x", word.name, value,
                         word.expected & word.mask);
                return fail(c, text);
            }
        }
    }
    return true;
}

void Run::report_measurements()
{
    for (size_t n = 0; n < stim_.channels.size(); ++n) {
        const StimChannel &channel = stim_.channels[n];
        const int c = configs_[n].channel;
        const Measurement m = measure(scoreboard_.channel(c).beats, channel, options_.settle);
        const uint32_t mer = bench_.apb_read(status_addr(c, ST_MER)) & 0xFFFF;
        const uint32_t locks = bench_.apb_read(status_addr(c, ST_LOCKS)) & 0xFFFF;
        const std::vector<Beat> &beats = scoreboard_.channel(c).beats;
        long locked_at = -1;
        for (size_t k = 0; k < beats.size() && locked_at < 0; ++k)
            if (beats[k].locked)
                locked_at = (long)k;
        printf("measure channel %d qam %d esn0_db %.2f beats %ld mer_reg_db %.2f mer_soft_db %.2f "
               "symbols %ld errors %ld ser %.3e lag %ld rotation %d locks %u locked_at %ld\n",
               channel.index, channel.qam, channel.esn0_db, m.beats, mer / 256.0,
               m.mer_soft_db, m.symbols, m.errors, m.ser(), m.lag, m.rotation, locks, locked_at);
    }
}

// -----------------------------------------------------------------------------
// Lock and recovery targets
// -----------------------------------------------------------------------------
// STATE holds the direction and DIR_VALID of the last jump only, so it is read
// as soon as the PHASE_JUMP beat has been taken.
void Run::read_jump_directions()
{
    while (jumps_read_ < jumps_.size()) {
        const size_t k = jumps_read_++;
        const uint32_t state = bench_.apb_read(status_addr(jumps_[k].channel, ST_STATE));
        jumps_[k].plus = (int)(state >> 8 & 1);
        jumps_[k].valid = (int)(state >> 9 & 1);
    }
}

// -----------------------------------------------------------------------------
// Sequencer state trace
// -----------------------------------------------------------------------------
// STATE and DIVERGE of every channel are read back to back in each round. A
// round must take less than 32 cycles, against at least 56 cycles between two
// issues of a channel, so that every state that lasts one symbol is seen.
// DIVERGE is read first, so the last count of a run precedes the state change
// that ends it.
void Run::poll_states()
{
    if (last_poll_)
        longest_poll_gap_ = std::max(longest_poll_gap_, bench_.now() - last_poll_);
    last_poll_ = bench_.now();
    for (const ChannelConfig &config : configs_) {
        const int c = config.channel;
        const uint32_t diverge = bench_.apb_read(status_addr(c, ST_DIVERGE)) & 0xFFFF;
        const int state = (int)(bench_.apb_read(status_addr(c, ST_STATE)) & 7);
        std::vector<StateRun> &runs = states_[c];
        if (runs.empty() || runs.back().state != state)
            runs.push_back({state, scoreboard_.channel(c).beats.size(), diverge, diverge});
        else
            runs.back().diverge_last = diverge;
    }
}

// A visit to COLD counts as a divergence when DIVERGE rose between the last
// read of the state before it and the first read of the state after it.
bool Run::judge_states(int stim_index, int c)
{
    const std::vector<StateRun> &runs = states_[c];
    bool ok = true;
    char text[300];
    std::string trace;
    long diverged = 0, plain_cold = 0;
    for (size_t k = 0; k < runs.size(); ++k) {
        const StateRun &run = runs[k];
        bool divergence = false;
        if (run.state == kStateCold && k > 0) {
            const uint32_t after = k + 1 < runs.size() ? runs[k + 1].diverge_first : run.diverge_last;
            divergence = after > runs[k - 1].diverge_last;
            const int from = runs[k - 1].state;
            if (divergence && from == options_.diverge_from)
                ++diverged;
            if (!divergence && from == options_.cold_from)
                ++plain_cold;
            if (k + 1 < runs.size() && runs[k + 1].state != kStateAcquire) {
                snprintf(text, sizeof text, "states channel %d: COLD followed by %s", stim_index,
                         kStateNames[runs[k + 1].state]);
                ok = target_missed(text);
            }
        }
        if (k < 12 || k + 4 >= runs.size())
            trace += std::string(" ") + kStateNames[run.state] + "@" + std::to_string(run.beat) +
                     (divergence ? "(diverge)" : "");
        else if (k == 12)
            trace += " ...";
    }
    printf("states channel %d at beats received (%zu changes, polls at most %llu cycles apart):%s\n", stim_index,
           runs.size(), (unsigned long long)longest_poll_gap_, trace.c_str());

    if (longest_poll_gap_ >= 32) {
        snprintf(text, sizeof text, "states channel %d: polls %llu cycles apart, a state of one symbol can "
                 "be missed", stim_index, (unsigned long long)longest_poll_gap_);
        ok = cannot_judge(text);
    }
    if (options_.diverge_from >= 0) {
        snprintf(text, sizeof text, "divergence channel %d: %ld from %s", stim_index, diverged,
                 kStateNames[options_.diverge_from]);
        printf("%s\n", text);
        if (!diverged)
            ok = target_missed(text);
    }
    if (options_.cold_from >= 0) {
        snprintf(text, sizeof text, "COLD without divergence channel %d: %ld from %s", stim_index, plain_cold,
                 kStateNames[options_.cold_from]);
        printf("%s\n", text);
        if (!plain_cold)
            ok = target_missed(text);
    }
    return ok;
}

bool Run::target_missed(const std::string &what)
{
    printf("TARGET MISSED test %s: %s\n", options_.test.c_str(), what.c_str());
    return false;
}

// A target that the harness could not judge fails the run as a harness fault.
bool Run::cannot_judge(const std::string &what)
{
    printf("FAILURE test %s seed %llu: %s\n", options_.test.c_str(), (unsigned long long)options_.seed,
           what.c_str());
    unjudged_ = true;
    return false;
}

static long first_locked(const std::vector<Beat> &beats, long from)
{
    for (long n = std::max(from, 0L); n < (long)beats.size(); ++n)
        if (beats[n].locked)
            return n;
    return -1;
}

static long first_unlocked(const std::vector<Beat> &beats, long from)
{
    for (long n = std::max(from, 0L); n < (long)beats.size(); ++n)
        if (!beats[n].locked)
            return n;
    return -1;
}

// Beat n carries transmitted symbol n - lag. Event times are given in
// transmitted symbols, so the lag found by the measurement moves them to beat
// indices. A channel without lock has no lag and keeps the symbol index.
bool Run::judge_targets()
{
    bool ok = true;
    char text[300];

    // A channel rule that names no channel of the run cannot be judged
    std::set<int> named(options_.never_lock_channels);
    for (const auto &entry : options_.channel_counts)
        named.insert(entry.first);
    for (const int index : named) {
        bool found = false;
        for (const StimChannel &channel : stim_.channels)
            found |= channel.index == index;
        if (!found)
            ok = target_missed("channel rule for channel " + std::to_string(index) + ", which the run does not have");
    }

    for (size_t n = 0; n < stim_.channels.size(); ++n) {
        const StimChannel &channel = stim_.channels[n];
        const int c = configs_.size() > n ? configs_[n].channel : dut_channel(channel.index);
        const std::vector<Beat> &beats = scoreboard_.channel(c).beats;
        const Measurement aligned = measure(beats, channel, 0);
        const long lag = std::max(aligned.lag, 0L);
        const long locked_at = first_locked(beats, 0);
        const double percent = 100.0 * channel.carrier_hz / channel.rs_actual_hz;

        // Lock time
        const auto bound = options_.lock_bounds.find(channel.index);
        const long lock_bound = bound != options_.lock_bounds.end() ? bound->second : options_.lock_within;
        const bool never_lock = options_.never_lock || options_.never_lock_channels.count(channel.index);
        if (lock_bound || never_lock) {
            const bool late = locked_at < 0 || locked_at > lock_bound;
            snprintf(text, sizeof text, "lock channel %d qam %d carrier %+.2f%% symbols %ld bound %ld%s",
                     channel.index, channel.qam, percent, locked_at, never_lock ? 0L : lock_bound,
                     never_lock ? (locked_at < 0 ? " never, as required" : " locked against the rule")
                                : (late ? (locked_at < 0 ? " never" : " late") : ""));
            printf("%s\n", text);
            if (never_lock ? locked_at >= 0 : late)
                ok = target_missed(text);
        }

        // Loss of lock once locked
        if (options_.stay_locked) {
            const long lost = locked_at < 0 ? -1 : first_unlocked(beats, locked_at);
            snprintf(text, sizeof text, "stay locked channel %d: locked at %ld, first beat out of lock %ld",
                     channel.index, locked_at, lost);
            printf("%s\n", text);
            if (locked_at < 0 || lost >= 0)
                ok = target_missed(text);
        }

        // Dropouts. The gain control and the lock detector see the blanked
        // samples up to the span of the matched filter and the FFE ahead of the
        // beat of the dropout's first symbol, so lock is read that far before it.
        // A burst that outlasts the longest freeze is judged as a dropout.
        std::vector<StimEvent> losses = channel.dropouts;
        if (options_.relock_bursts)
            losses.insert(losses.end(), channel.impulses.begin(), channel.impulses.end());
        if (options_.loss_within || options_.relock_within)
            for (const StimEvent &dropout : losses) {
                const long at = dropout.symbol + lag;
                const long ahead = at - kDropoutLead;
                const bool before = ahead > 0 && ahead <= (long)beats.size() && beats[ahead - 1].locked;
                const long lost = first_unlocked(beats, std::max(ahead, 0L));
                const long back = lost < 0 ? -1 : first_locked(beats, lost);
                bool first = false;
                for (long k = std::max(lost, 0L); lost >= 0 && k <= (back < 0 ? lost : back); ++k)
                    first |= beats[k].first;
                snprintf(text, sizeof text,
                         "dropout channel %d at symbol %ld (beat %ld): locked before %d, loss after %ld (bound %ld), "
                         "LOCKED again after %ld (bound %ld), FIRST seen %d",
                         channel.index, dropout.symbol, at, before, lost < 0 ? -1 : lost - at, options_.loss_within,
                         back < 0 ? -1 : back - lost, options_.relock_within, first);
                printf("%s\n", text);
                if (ahead <= 0 || ahead > (long)beats.size())
                    ok = cannot_judge(text + std::string(", outside the beats of the run"));
                else if (!before || lost < 0 || lost - at > options_.loss_within || back < 0 ||
                         (options_.relock_within && back - lost > options_.relock_within))
                    ok = target_missed(text);
            }

        // Impulse bursts of 20 dB and more must be erased while they last.
        if (options_.erasures)
            for (const StimEvent &burst : channel.impulses) {
                const long length = std::lround(burst.length_us * 1e-6 * channel.rs_actual_hz);
                const long at = burst.symbol + lag;
                const long end = std::min<long>(at + length + 512, (long)beats.size());
                long erased = 0, missing = 0;
                for (long k = std::max(at - 16, 0L); k < end; ++k)
                    erased += beats[k].erasure;
                for (long k = at + 8; k < at + length && k < (long)beats.size(); ++k)
                    missing += !beats[k].erasure;
                snprintf(text, sizeof text,
                         "impulse channel %d at symbol %ld, %.1f us, %.0f dB: %ld ERASURE beats, %ld beats of the "
                         "burst without ERASURE",
                         channel.index, burst.symbol, burst.length_us, burst.value, erased, missing);
                printf("%s\n", text);
                if (burst.value >= 20.0 && at >= (long)beats.size())
                    ok = cannot_judge(text + std::string(", beyond the beats of the run"));
                else if (burst.value >= 20.0 && (erased == 0 || missing > 0))
                    ok = target_missed(text);
            }

        // Frozen slots hold the model's state. The design's state follows
        // through the beat scoreboard, which compares every beat.
        if (options_.held_state) {
            const HeldCheck &check = held_[c];
            snprintf(text, sizeof text,
                     "held state channel %d: %ld frozen slots checked, %ld words changed, first at symbol %ld (%s)",
                     channel.index, check.slots, check.changed, check.first_symbol,
                     check.first_word.empty() ? "none" : check.first_word.c_str());
            printf("%s\n", text);
            if (check.slots == 0)
                ok = cannot_judge(text);
            else if (check.changed > 0)
                ok = target_missed(text);
        }

        // Phase jumps: each must be reported, a direction given must be right,
        // and every other report counts as a false alarm.
        if (options_.jump_window) {
            std::vector<bool> matched(jumps_.size(), false);
            long detected = 0, given = 0, wrong = 0, beyond = 0;
            for (const StimEvent &jump : channel.phase_jumps) {
                const long at = jump.symbol + lag;
                beyond += at >= (long)beats.size();
                for (size_t k = 0; k < jumps_.size(); ++k) {
                    const JumpReport &report = jumps_[k];
                    if (report.channel != c || matched[k] || report.beat < at || report.beat > at + options_.jump_window)
                        continue;
                    matched[k] = true;
                    ++detected;
                    if (report.valid == 1) {
                        ++given;
                        wrong += report.plus != (jump.value > 0);
                    }
                    break;
                }
            }
            long alarms = 0, locked = 0;
            for (size_t k = 0; k < jumps_.size(); ++k)
                alarms += jumps_[k].channel == c && !matched[k];
            for (const Beat &beat : beats)
                locked += beat.locked;
            snprintf(text, sizeof text,
                     "phase jumps channel %d qam %d: %ld of %zu detected (rate %.3f), direction given for %ld, %ld "
                     "of them wrong, %ld false alarms in %ld locked symbols (%.2e per symbol)",
                     channel.index, channel.qam, detected, channel.phase_jumps.size(),
                     channel.phase_jumps.empty() ? 0.0 : (double)detected / channel.phase_jumps.size(), given,
                     wrong, alarms, locked, locked ? (double)alarms / locked : 0.0);
            printf("%s\n", text);
            if (beyond)
                ok = cannot_judge(text + std::string(", ") + std::to_string(beyond) +
                                  " of the jumps beyond the beats of the run");
            else if (detected < (long)channel.phase_jumps.size() || wrong > 0 || alarms > 0 || locked == 0)
                ok = target_missed(text);
        }

        if ((options_.diverge_from >= 0 || options_.cold_from >= 0) && !judge_states(channel.index, c))
            ok = false;

        // Counter bounds NAME:MIN:MAX, either bound may be left empty. A rule
        // of the channel replaces the common rules of the same name.
        const auto own = options_.channel_counts.find(channel.index);
        const std::vector<std::string> none;
        const std::vector<std::string> &channel_rules = own != options_.channel_counts.end() ? own->second : none;
        std::vector<std::string> rules = channel_rules;
        for (const std::string &rule : options_.counts) {
            const std::string name = rule.substr(0, rule.find(':'));
            bool replaced = false;
            for (const std::string &other : channel_rules)
                replaced |= other.substr(0, other.find(':')) == name;
            if (!replaced)
                rules.push_back(rule);
        }
        for (const std::string &rule : rules) {
            const size_t first = rule.find(':');
            const size_t second = first == std::string::npos ? first : rule.find(':', first + 1);
            if (second == std::string::npos) {
                ok = cannot_judge("counter rule " + rule + " is not NAME:MIN:MAX");
                continue;
            }
            const std::string name = rule.substr(0, first);
            const std::string low = rule.substr(first + 1, second - first - 1);
            const std::string high = rule.substr(second + 1);
            const auto found = counters_[c].find(name);
            const bool read = found != counters_[c].end();
            const long value = read ? (long)found->second : -1;
            const bool holds = read && (low.empty() || value >= std::stol(low)) &&
                               (high.empty() || value <= std::stol(high));
            snprintf(text, sizeof text, "counter channel %d %s reads %s, allowed %s to %s", channel.index,
                     name.c_str(), read ? std::to_string(value).c_str() : "nothing (not read)",
                     low.empty() ? "0" : low.c_str(), high.empty() ? "any" : high.c_str());
            printf("%s\n", text);
            if (!read)
                ok = cannot_judge(text);
            else if (!holds)
                ok = target_missed(text);
        }
    }

    // MER cost of an impairment against a reference channel of the same run
    for (const auto &pair : options_.mer_pairs) {
        const StimChannel *test = nullptr, *reference = nullptr;
        int test_c = -1, reference_c = -1;
        for (size_t n = 0; n < stim_.channels.size(); ++n) {
            if (stim_.channels[n].index == pair.first) {
                test = &stim_.channels[n];
                test_c = configs_[n].channel;
            }
            if (stim_.channels[n].index == pair.second) {
                reference = &stim_.channels[n];
                reference_c = configs_[n].channel;
            }
        }
        if (!test || !reference) {
            ok = cannot_judge("MER pair " + std::to_string(pair.first) + "=" + std::to_string(pair.second) +
                              " names a channel that did not run");
            continue;
        }
        const Measurement with = measure(scoreboard_.channel(test_c).beats, *test, options_.settle);
        const Measurement without = measure(scoreboard_.channel(reference_c).beats, *reference, options_.settle);
        const double cost = without.mer_soft_db - with.mer_soft_db;
        if (with.beats < 1000 || without.beats < 1000) {
            snprintf(text, sizeof text, "MER pair %d=%d: %ld and %ld locked beats after the settling, too few",
                     pair.first, pair.second, with.beats, without.beats);
            printf("%s\n", text);
            ok = target_missed(text);
            continue;
        }
        snprintf(text, sizeof text,
                 "MER channel %d %.2f dB over %ld beats, reference channel %d %.2f dB over %ld beats, cost %.2f dB "
                 "(at most %.2f)",
                 pair.first, with.mer_soft_db, with.beats, pair.second, without.mer_soft_db, without.beats, cost,
                 options_.max_mer_cost);
        printf("%s\n", text);
        if (cost > options_.max_mer_cost)
            ok = target_missed(text);
    }
    return ok;
}

Outcome Run::execute()
{
    stim_ = read_stimulus(options_.stim);
    std::vector<StimChannel> kept;
    for (StimChannel &channel : stim_.channels) {
        const bool cross = channel.qam == 32 || channel.qam == 128;
        const bool listed = options_.channels.empty() ||
                            std::find(options_.channels.begin(), options_.channels.end(), channel.index) !=
                                options_.channels.end();
        if (listed && !(cross && options_.skip_cross))
            kept.push_back(std::move(channel));
    }
    stim_.channels = std::move(kept);
    if (stim_.channels.empty())
        throw std::runtime_error("no channel left to run");
    printf("test %s seed %llu case %s channels %zu\n", options_.test.c_str(),
           (unsigned long long)options_.seed, stim_.name.c_str(), stim_.channels.size());
    bench_.set_ready(options_.ready);
    scoreboard_.keep_going(options_.keep_going);

    const auto started = std::chrono::steady_clock::now();
    bench_.reset(4 + (int)(bench_.rng()() % 8));
    bool ok = bench_.protocol_error().empty() || fail(-1, bench_.protocol_error());
    if (ok && options_.reset_at) {
        ok = phase(0, true);
        if (ok) {
            printf("reset at cycle %llu, beats checked before it: ", (unsigned long long)bench_.now());
            uint64_t checked = 0;
            for (int c = 0; c < 16; ++c)
                checked += scoreboard_.channel(c).next;
            printf("%llu\n", (unsigned long long)checked);
            if (!checked)
                ok = fail(-1, "no beat before the mid-traffic reset");
        }
        if (ok) {
            bench_.reset(2 + (int)(bench_.rng()() % 16), true);
            if (!bench_.protocol_error().empty())
                ok = fail(-1, bench_.protocol_error());
        }
        if (ok)
            ok = phase(options_.rotate, false);
    } else if (ok) {
        ok = phase(0, false);
    }
    if (ok)
        ok = final_checks();

    const double seconds =
        std::chrono::duration<double>(std::chrono::steady_clock::now() - started).count();
    uint64_t beats = 0;
    for (int c = 0; c < 16; ++c)
        beats += scoreboard_.channel(c).received;
    printf("cycles %llu beats %llu time %.1f s speed %.0f cycles/s\n", (unsigned long long)bench_.now(),
           (unsigned long long)beats, seconds, bench_.now() / seconds);

    if (options_.measure)
        report_measurements();
    const bool met = judge_targets();
    for (const std::string &error : bench_.first_cycle_errors()) {
        printf("FAILURE test %s seed %llu: %s\n", options_.test.c_str(), (unsigned long long)options_.seed,
               error.c_str());
        ok = false;
    }
    if (!failure_.empty()) {
        printf("MISMATCH %s\n", failure_.c_str());
        ok = false;
    }
    if (!ok || unjudged_)
        return Outcome::kFail;
    return met ? Outcome::kPass : Outcome::kTargetsMissed;
}

// =============================================================================
// Main
// =============================================================================
int main(int argc, char **argv)
{
    std::unique_ptr<VerilatedContext> context(new VerilatedContext);
    context->commandArgs(argc, argv);
    context->fatalOnError(false);

    Outcome outcome = Outcome::kFail;
    try {
        const Options options = parse(argc, argv);
        if (!options.scenario.empty()) {
            ScenarioOptions scenario;
            scenario.name = options.scenario;
            scenario.test = options.test;
            scenario.stim = options.stim;
            scenario.seed = options.seed;
            scenario.cross_en = options.cross_en;
            scenario.snapshot_en = options.snapshot_en;
            scenario.samples = options.samples;
            outcome = run_scenario(scenario, context.get()) ? Outcome::kPass : Outcome::kFail;
        } else {
            Run run(options, context.get());
            outcome = run.execute();
        }
    } catch (const std::exception &error) {
        printf("ERROR %s\n", error.what());
        outcome = Outcome::kFail;
    }
    if (context->gotError())
        outcome = Outcome::kFail;
    printf("%s\n", outcome == Outcome::kPass ? "PASS" : "FAIL");

    // Missed targets alone exit with a status of their own, so that a test of
    // group known can tell them from every other failure.
    switch (outcome) {
    case Outcome::kPass:
        return 0;
    case Outcome::kTargetsMissed:
        return kExitTargetsMissed;
    default:
        return 1;
    }
}
