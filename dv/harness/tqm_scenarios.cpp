// =============================================================================
// tqm_scenarios.cpp : directed top-level scenarios
// =============================================================================
#include "tqm_scenarios.h"

#include <algorithm>
#include <chrono>
#include <cmath>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <stdexcept>
#include <vector>

#include "tqm_bench.h"
#include "tqm_channel.h"
#include "tqm_mf.h"
#include "tqm_program.h"
#include "tqm_stimulus.h"

extern "C" {
#include "../../sw/tqm_regs.h"
}

namespace tqm {

// Writable bits of the configuration words; reserved bits read as zero
static const uint32_t kConfigMask[CFG_WORDS] = {
    0x1FFF0F37, 0xFFFFFFFF, 0x0000FFFF, 0x1F1F1F1F, 0x1FFF1FFF, 0x1F0F7FFF,
    0xFFFFFFFF, 0xFFFFFFFF, 0x0000FFFF, 0xFFFFFFFF, 0x0000FFFF, 0x00FFFFFF};

constexpr uint32_t kStepLow = 0x01400000;
constexpr uint32_t kStepHigh = 0x0A000000;

// =============================================================================
// Channel tracks
// =============================================================================
// A segment starts at a restart, and its configuration is one of the listed
// shadow copies. When the input of the channel was held across the restart,
// its first sample is known exactly. Otherwise it is one of those accepted
// between the request and the end of the poll that saw it run, or the first
// one after.
struct Segment {
    std::vector<ChannelConfig> configs;
    uint64_t from = 0;
    uint64_t to = 0;
    bool exact = false;
    size_t chosen_sample = 0;
    int chosen_config = -1;
    size_t beats = 0;
};

// A read right after a restart request can still show RESTART_PENDING clear,
// because the request reaches the pending flag a cycle later than a register
// write. The held input therefore stays off for this long after the request,
// well past the longest wait behind a slot in flight (56 cycles).
constexpr uint64_t kRestartHold = 128;

struct Track {
    const StimChannel *stim = nullptr;
    ChannelConfig shadow;
    std::vector<Segment> segments;
    std::vector<uint64_t> beats;
    std::vector<uint64_t> cycles;
};

class Scenario {
public:
    Scenario(const ScenarioOptions &options, VerilatedContext *context)
        : options_(options), bench_(context, options.seed * 0x9E3779B97F4A7C15ull + 7)
    {
        bench_.on_beat = [this](uint64_t data) {
            const int c = (int)((data >> 28) & 0xF);
            tracks_[c].beats.push_back(data);
            tracks_[c].cycles.push_back(bench_.now());
            last_beat_ = bench_.now();
        };
    }

    bool run();

private:
    bool fail(const std::string &what);
    void note(const std::string &what) { printf("note: %s\n", what.c_str()); }

    // Setup and traffic
    void start(uint32_t enable_mask, bool paused = false);
    void launch(uint32_t enable_mask, bool paused = false);
    ChannelConfig preset(int c) const;
    void write_config(int c, const ChannelConfig &config);
    uint64_t poll_restart(int c);
    bool hold_input(int c);
    void release_input(int c, uint64_t request);
    void restart(int c, const std::vector<ChannelConfig> &configs);
    void set_enable(uint32_t mask);
    bool advance(uint64_t cycles);
    bool drain(uint64_t quiet = 30000);
    std::vector<uint64_t> expect(int c, const ChannelConfig &config, size_t first) const;
    bool check_tracks();
    bool check_counters_clean(int c);
    bool check_reports_quiet(int c);
    uint32_t read(uint32_t addr, bool *error = nullptr) { return bench_.apb_read(addr, error); }

    // Scenarios
    bool regs();
    bool meet();
    bool reconfig();
    bool disable();
    bool snapshot();
    bool snap_status();
    bool irq();
    bool reset_access();
    bool runaway();

    ScenarioOptions options_;
    Bench bench_;
    StimCase stim_;
    Track tracks_[16];
    uint32_t enabled_ = 0;
    uint64_t last_beat_ = 0;
    std::string failure_;
    uint32_t runaway_mask_ = 0;
};

// Blind DFE of the runaway scenario: a limit of nearly 1.0 and a step 2^20
// times the preset
constexpr uint32_t kRunawayLimit = 255;
constexpr uint32_t kRunawayShift = 2;

bool Scenario::fail(const std::string &what)
{
    if (failure_.empty()) {
        char head[160];
        snprintf(head, sizeof head, "test %s seed %llu cycle %llu: ", options_.test.c_str(),
                 (unsigned long long)options_.seed, (unsigned long long)bench_.now());
        failure_ = head + what;
        printf("MISMATCH %s\n", failure_.c_str());
    }
    return false;
}

// =============================================================================
// Setup and traffic
// =============================================================================
ChannelConfig Scenario::preset(int c) const
{
    ChannelConfig config = program_channel(stim_, *tracks_[c].stim, options_.cross_en);
    config.channel = c;
    if (runaway_mask_ >> c & 1)
        config.words[CFG_MODE] = (config.words[CFG_MODE] & 0x0000FFFFu) | (kRunawayLimit << 16) |
                                 (kRunawayShift << 24);
    config.bank = default_bank(config.mf_bank());
    return config;
}

void Scenario::write_config(int c, const ChannelConfig &config)
{
    for (int word = 0; word < CFG_WORDS; ++word)
        if (bench_.apb_write(TQM_CFG(c, 4u * word), config.words[word]))
            fail("pslverr on a configuration write of channel " + std::to_string(c));
    tracks_[c].shadow = config;
    tracks_[c].shadow.bank = default_bank(config.mf_bank());
}

uint64_t Scenario::poll_restart(int c)
{
    for (int poll = 0; poll < 200; ++poll)
        if (!(read(TQM_STAT(c, TQM_STAT_STATE)) & TQM_STATE_RESTART))
            return bench_.now();
    fail("RESTART_PENDING of channel " + std::to_string(c) + " still set after 200 polls");
    return bench_.now();
}

// Stops the channel's input and waits until its queued beats are taken.
// Returns whether the input was running.
bool Scenario::hold_input(int c)
{
    InputStream *stream = bench_.stream_of(c);
    if (!stream || stream->paused)
        return false;
    bench_.pause(c);
    while (bench_.accepted(c).size() < stream->next && advance(1)) {
    }
    return true;
}

void Scenario::release_input(int c, uint64_t request)
{
    while (bench_.now() < request + kRestartHold && advance(1)) {
    }
    bench_.resume(c);
}

// The input is held across the restart, so the first sample after it is
// the first one kept. Extra configurations cover a shadow write that may or
// may not have made the restart.
void Scenario::restart(int c, const std::vector<ChannelConfig> &configs)
{
    const bool running = hold_input(c);
    Segment segment;
    segment.exact = true;
    segment.chosen_sample = bench_.accepted(c).size();
    bench_.apb_write(TQM_CH_RESTART, 1u << c);
    segment.from = bench_.apb_cycle();
    segment.configs = configs.empty() ? std::vector<ChannelConfig>{tracks_[c].shadow} : configs;
    segment.to = poll_restart(c);
    tracks_[c].segments.push_back(segment);
    if (running)
        release_input(c, segment.from);
}

void Scenario::set_enable(uint32_t mask)
{
    const uint32_t rising = mask & ~enabled_;
    uint32_t held = 0;
    for (int c = 0; c < 16; ++c)
        if ((rising >> c & 1) && hold_input(c))
            held |= 1u << c;

    bench_.apb_write(TQM_CH_ENABLE, mask);
    const uint64_t write = bench_.apb_cycle();
    enabled_ = mask;
    for (int c = 0; c < 16; ++c)
        if (rising >> c & 1) {
            Segment segment;
            segment.exact = true;
            segment.chosen_sample = bench_.accepted(c).size();
            segment.from = write;
            segment.configs = {tracks_[c].shadow};
            segment.to = poll_restart(c);
            tracks_[c].segments.push_back(segment);
        }
    for (int c = 0; c < 16; ++c)
        if (held >> c & 1)
            release_input(c, write);
}

void Scenario::start(uint32_t enable_mask, bool paused)
{
    stim_ = read_stimulus(options_.stim);
    bench_.reset(4 + (int)(bench_.rng()() % 8));
    launch(enable_mask, paused);
}

void Scenario::launch(uint32_t enable_mask, bool paused)
{
    bench_.log_accepts(true);
    for (const StimChannel &channel : stim_.channels)
        tracks_[channel.index].stim = &channel;

    for (int c = 0; c < 16; ++c)
        if ((enable_mask >> c & 1) && tracks_[c].stim)
            write_config(c, preset(c));
    set_enable(enable_mask);

    for (const StimChannel &channel : stim_.channels) {
        InputStream stream;
        stream.channel = channel.index;
        stream.i = &channel.i;
        stream.q = &channel.q;
        stream.present_hz = channel.present_hz;
        stream.start_cycle = bench_.now() + 1 + bench_.rng()() % 24;
        stream.limit = (size_t)(options_.samples > 0 && options_.samples < channel.nsamples ? options_.samples
                                                                                            : channel.nsamples);
        stream.paused = paused || !(enable_mask >> channel.index & 1);
        bench_.add_stream(stream);
    }
}

bool Scenario::advance(uint64_t cycles)
{
    for (uint64_t k = 0; k < cycles; ++k) {
        bench_.cycle();
        if (!bench_.protocol_error().empty())
            return fail(bench_.protocol_error());
    }
    return failure_.empty();
}

// Runs until every stream has been presented and the output has been quiet.
bool Scenario::drain(uint64_t quiet)
{
    const uint64_t limit = bench_.now() + 200000000ull;
    while (!bench_.input_idle() || bench_.now() - last_beat_ < quiet) {
        if (!advance(256))
            return false;
        if (bench_.now() > limit)
            return fail("no end of traffic");
    }
    return true;
}

std::vector<uint64_t> Scenario::expect(int c, const ChannelConfig &config, size_t first) const
{
    Channel model(config);
    const StimChannel &stim = *tracks_[c].stim;
    const size_t end = bench_.accepted(c).size();
    std::vector<uint64_t> out;
    std::vector<Beat> beats;
    for (size_t k = first; k < end; ++k) {
        beats.clear();
        model.push(stim.i[k], stim.q[k], beats);
        for (const Beat &beat : beats)
            out.push_back(beat.pack());
    }
    return out;
}

// Every channel's beats are the prefix of one model run per segment, and the
// last segment is complete.
bool Scenario::check_tracks()
{
    for (int c = 0; c < 16; ++c) {
        Track &track = tracks_[c];
        if (!track.stim || track.segments.empty()) {
            if (!track.beats.empty())
                return fail("beats on channel " + std::to_string(c) + ", which never ran");
            continue;
        }
        const std::vector<uint64_t> &accepted = bench_.accepted(c);
        size_t position = 0;
        for (size_t n = 0; n < track.segments.size(); ++n) {
            Segment &segment = track.segments[n];
            const bool last = n + 1 == track.segments.size();
            std::vector<size_t> samples;
            if (segment.exact)
                samples.push_back(segment.chosen_sample);
            for (size_t k = 0; k < accepted.size() && !segment.exact; ++k) {
                if (accepted[k] >= segment.from && accepted[k] <= segment.to)
                    samples.push_back(k);
                if (accepted[k] > segment.to) {
                    samples.push_back(k);
                    break;
                }
            }
            if (samples.empty())
                samples.push_back(accepted.size());

            size_t best = 0, best_size = 0, matches = 0;
            bool found = false, complete = false;
            std::vector<uint64_t> best_expected;
            for (size_t s : samples)
                for (size_t k = 0; k < segment.configs.size(); ++k) {
                    const std::vector<uint64_t> expected = expect(c, segment.configs[k], s);
                    size_t m = 0;
                    while (m < expected.size() && position + m < track.beats.size() &&
                           expected[m] == track.beats[position + m])
                        ++m;
                    const bool whole = m == expected.size() && position + m == track.beats.size();
                    if (m > 0)
                        ++matches;
                    if (!found || m > best || (last && whole && !complete)) {
                        found = true;
                        best = m;
                        best_size = expected.size();
                        best_expected = expected;
                        complete = whole;
                        segment.chosen_sample = s;
                        segment.chosen_config = (int)k;
                    }
                }
            segment.beats = best;
            printf("channel %d segment %zu: first sample %zu of candidates", c, n, segment.chosen_sample);
            for (size_t k : samples)
                printf(" %zu", k);
            printf(", configuration %d, %zu beats\n", segment.chosen_config, best);
            if (matches > 1 && best > 0)
                note("channel " + std::to_string(c) + " segment " + std::to_string(n) +
                     ": more than one start matches a prefix");
            // A segment that is not the last must run up to the FIRST beat of the next one.
            const bool cut = position + best < track.beats.size() &&
                             (best == 0 || !(track.beats[position + best] >> 36 & 1));
            const bool short_segment = !last && cut;
            if ((last && !complete) || short_segment) {
                // Which word of the previous configuration would explain the beats
                if (n > 0)
                    for (int word = 0; word < CFG_WORDS; ++word) {
                        ChannelConfig mixed = segment.configs[segment.chosen_config];
                        const ChannelConfig &old = track.segments[n - 1].configs[track.segments[n - 1].chosen_config];
                        if (mixed.words[word] == old.words[word])
                            continue;
                        mixed.words[word] = old.words[word];
                        mixed.bank = default_bank(mixed.mf_bank());
                        const std::vector<uint64_t> expected = expect(c, mixed, segment.chosen_sample);
                        size_t m = 0;
                        while (m < expected.size() && position + m < track.beats.size() &&
                               expected[m] == track.beats[position + m])
                            ++m;
                        printf("diagnosis: with word %d of the old configuration, %zu beats match\n", word, m);
                    }
                // Nearby first samples, in case the flush kept or lost one
                const ChannelConfig &chosen = segment.configs[segment.chosen_config];
                for (long shift = -40; shift <= 40; ++shift) {
                    const long s = (long)segment.chosen_sample + shift;
                    if (s < 0 || s >= (long)accepted.size())
                        continue;
                    const std::vector<uint64_t> expected = expect(c, chosen, (size_t)s);
                    size_t m = 0;
                    while (m < expected.size() && position + m < track.beats.size() &&
                           expected[m] == track.beats[position + m])
                        ++m;
                    if (m > best || shift == 0)
                        printf("diagnosis: first sample %ld (cycle %llu), %zu beats match\n", s,
                               (unsigned long long)accepted[s], m);
                }
                printf("diagnosis: segment cycles %llu to %llu\n", (unsigned long long)segment.from,
                       (unsigned long long)segment.to);
                char text[600];
                if (position + best < track.beats.size() && best < best_size)
                    snprintf(text, sizeof text,
                             "channel %d segment %zu beat %zu: field mismatch\n  expected %s\n  actual   %s", c, n,
                             best, Beat::unpack(best_expected[best]).str().c_str(),
                             Beat::unpack(track.beats[position + best]).str().c_str());
                else
                    snprintf(text, sizeof text, "channel %d segment %zu: %zu beats received, model %zu", c, n,
                             track.beats.size() - position, best_size);
                return fail(text);
            }
            position += best;
        }
    }
    return true;
}

bool Scenario::check_counters_clean(int c)
{
    const uint32_t drops = read(TQM_STAT(c, TQM_STAT_DROPS)) & 0xFFFF;
    const uint32_t overflows = read(TQM_STAT(c, TQM_STAT_OVERFLOWS)) & 0xFFFF;
    if (drops || overflows)
        return fail("channel " + std::to_string(c) + " DROPS " + std::to_string(drops) + " OVERFLOWS " +
                    std::to_string(overflows) + " with the output always ready");
    return true;
}

// A channel whose segments hold no reacquisition, divergence, phase jump or
// impulse in their model runs must read zero in those counters and in STICKY
// bit 4.
bool Scenario::check_reports_quiet(int c)
{
    const Track &track = tracks_[c];
    if (track.segments.empty())
        return fail("channel " + std::to_string(c) + " ran no segment");
    for (size_t n = 0; n < track.segments.size(); ++n) {
        const Segment &segment = track.segments[n];
        const size_t end = n + 1 < track.segments.size() ? track.segments[n + 1].chosen_sample
                                                         : bench_.accepted(c).size();
        Channel model(segment.configs[segment.chosen_config]);
        std::vector<Beat> beats;
        for (size_t k = segment.chosen_sample; k < end; ++k) {
            beats.clear();
            model.push(track.stim->i[k], track.stim->q[k], beats);
        }
        const ChannelStatus &want = model.status();
        if (want.warm || want.cold || want.diverge || want.phase_jump || want.impulse ||
            (want.sticky & TQM_STICKY_IMPULSE))
            return fail("model of channel " + std::to_string(c) + " reports an event the traffic should not hold");
    }

    static const struct {
        uint32_t offset;
        const char *name;
    } counters[] = {
        {TQM_STAT_WARM, "WARM"},
        {TQM_STAT_COLD, "COLD"},
        {TQM_STAT_DIVERGE, "DIVERGE"},
        {TQM_STAT_PHASE_JUMP, "PHASE_JUMP"},
        {TQM_STAT_IMPULSE, "IMPULSE"},
    };
    for (const auto &counter : counters) {
        const uint32_t value = read(TQM_STAT(c, counter.offset)) & 0xFFFF;
        if (value)
            return fail("channel " + std::to_string(c) + " " + counter.name + " reads " + std::to_string(value) +
                        " after " + std::to_string(track.beats.size()) + " beats without such an event");
    }
    if (read(TQM_STAT(c, TQM_STAT_STICKY)) & TQM_STICKY_IMPULSE)
        return fail("channel " + std::to_string(c) + " STICKY bit 4 set without an impulse");
    return true;
}

// =============================================================================
// Registers
// =============================================================================
bool Scenario::regs()
{
    stim_ = read_stimulus(options_.stim);
    bench_.reset(4 + (int)(bench_.rng()() % 8));
    for (int k = 0; k < 8; ++k)
        bench_.cycle();

    // Expected reset value of every mapped word, the rest are unmapped
    std::map<uint32_t, uint32_t> reset;
    const uint32_t build = (options_.cross_en ? TQM_BUILD_CROSS : 0) | (options_.snapshot_en ? TQM_BUILD_SNAP : 0) |
                           (TQM_NUM_CHANNELS << 8);
    reset[TQM_ID] = TQM_ID_VALUE;
    reset[TQM_BUILD] = build;
    reset[TQM_CH_ENABLE] = 0;
    reset[TQM_CH_RESTART] = 0;
    reset[TQM_IRQ_STATUS] = 0;
    reset[TQM_IRQ_ENABLE] = 0;
    reset[TQM_DIS_COUNT] = 1;      // the beat of the first cycle after reset
    reset[TQM_SNAP_CTRL] = 0;
    reset[TQM_SNAP_STATUS] = 0;
    for (uint32_t b = 0; b < TQM_MF_BANKS; ++b) {
        const std::array<int32_t, 12> bank = default_bank((int)b);
        for (uint32_t k = 0; k < TQM_MF_TAPS; ++k)
            reset[TQM_MF_COEF(b, k)] = (uint32_t)bank[k] & 0xFFFF;
    }
    for (uint32_t c = 0; c < 16; ++c) {
        for (int word = 0; word < CFG_WORDS; ++word)
            reset[TQM_CFG(c, 4u * word)] = kConfigReset[word];
        for (uint32_t offset = 0; offset <= TQM_STAT_LOCKS; offset += 4)
            reset[TQM_STAT(c, offset)] = 0;
    }
    for (uint32_t addr = 0xC00; addr < 0xE00; addr += 4)
        reset[addr] = 0;

    // Whole map after reset
    for (uint32_t addr = 0; addr < 0x1000; addr += 4) {
        bool error = false;
        const uint32_t value = read(addr, &error);
        const auto known = reset.find(addr);
        char text[120];
        if (addr == TQM_IRQ_SET) {
            if (!error || value) {
                snprintf(text, sizeof text, "read of write-only IRQ_SET: pslverr %d data 0x%08x", error, value);
                return fail(text);
            }
        } else if (known == reset.end()) {
            if (!error || value) {
                snprintf(text, sizeof text, "unmapped read 0x%03x: pslverr %d data 0x%08x", addr, error, value);
                return fail(text);
            }
        } else if (error || value != known->second) {
            snprintf(text, sizeof text, "0x%03x reads 0x%08x pslverr %d after reset, reset value 0x%08x", addr,
                     value, error, known->second);
            return fail(text);
        }
    }

    // Misaligned addresses are unmapped
    for (uint32_t addr : {0x002u, 0x009u, 0x403u, 0x801u}) {
        bool error = false;
        const uint32_t value = read(addr, &error);
        if (!error || value) {
            char text[120];
            snprintf(text, sizeof text, "misaligned read 0x%03x: pslverr %d data 0x%08x", addr, error, value);
            return fail(text);
        }
    }

    // Write and read back every configuration word with random data
    auto legal = [&](int word, uint32_t value) {
        if (word == CFG_MODE) {
            static const uint32_t cross[] = {0, 1, 2, 3, 4}, plain[] = {0, 2, 4};
            const uint32_t code = options_.cross_en ? cross[value % 5] : plain[value % 3];
            return (value & ~7u) | code;
        }
        if (word == CFG_TIM_STEP)
            return kStepLow + value % (kStepHigh - kStepLow + 1);
        return value;
    };
    std::vector<uint32_t> written(16 * CFG_WORDS);
    for (int c = 0; c < 16; ++c)
        for (int word = 0; word < CFG_WORDS; ++word) {
            const uint32_t value = legal(word, (uint32_t)bench_.rng()());
            written[c * CFG_WORDS + word] = value & kConfigMask[word];
            if (bench_.apb_write(TQM_CFG(c, 4u * word), value))
                return fail("legal write of channel " + std::to_string(c) + " word " + std::to_string(word) +
                            " refused");
        }
    for (int c = 0; c < 16; ++c)
        for (int word = 0; word < CFG_WORDS; ++word) {
            const uint32_t value = read(TQM_CFG(c, 4u * word));
            if (value != written[c * CFG_WORDS + word]) {
                char text[120];
                snprintf(text, sizeof text, "channel %d word %d reads 0x%08x, wrote 0x%08x masked", c, word, value,
                         written[c * CFG_WORDS + word]);
                return fail(text);
            }
        }
    for (uint32_t b = 0; b < TQM_MF_BANKS; ++b)
        for (uint32_t k = 0; k < TQM_MF_TAPS; ++k) {
            const uint32_t value = (uint32_t)bench_.rng()();
            bench_.apb_write(TQM_MF_COEF(b, k), value);
            const uint32_t back = read(TQM_MF_COEF(b, k));
            if (back != (value & 0xFFFF))
                return fail("bank word does not read back zero-extended");
            bench_.apb_write(TQM_MF_COEF(b, k), reset[TQM_MF_COEF(b, k)]);
        }
    bench_.apb_write(TQM_IRQ_ENABLE, 0xFFFFFFFF);
    if (read(TQM_IRQ_ENABLE) != 0x3FF)
        return fail("IRQ_ENABLE does not read back 0x3FF");
    bench_.apb_write(TQM_IRQ_ENABLE, 0);
    bench_.apb_write(TQM_SNAP_CTRL, 0x5);
    if (read(TQM_SNAP_CTRL) != (options_.snapshot_en ? 5u : 0u))
        return fail("SNAP_CTRL does not read back its channel");

    // Refused writes, each leaving its word unchanged
    auto refused = [&](uint32_t addr, uint32_t value, uint32_t strobe, const std::string &what) {
        const uint32_t before = read(addr);
        if (!bench_.apb_write(addr, value, strobe))
            return fail(what + " not refused");
        if (read(addr) != before)
            return fail(what + " changed the word");
        return true;
    };
    const uint32_t mode = TQM_CFG(3, TQM_CFG_MODE);
    const uint32_t step = TQM_CFG(3, TQM_CFG_TIM_STEP);
    std::vector<uint32_t> codes = {5, 6, 7};
    if (!options_.cross_en) {
        codes.push_back(1);
        codes.push_back(3);
    }
    bool ok = true;
    for (uint32_t code : codes)
        ok = ok && refused(mode, (read(mode) & ~7u) | code, 0xF, "QAM code " + std::to_string(code));
    ok = ok && refused(step, kStepLow - 1, 0xF, "TIM_STEP 0x013FFFFF");
    ok = ok && refused(step, kStepHigh + 1, 0xF, "TIM_STEP 0x0A000001");
    ok = ok && refused(step, 0, 0xF, "TIM_STEP 0");
    for (uint32_t strobe = 0; strobe < 15 && ok; ++strobe)
        ok = refused(TQM_CFG(7, TQM_CFG_CAR_GAIN), ~read(TQM_CFG(7, TQM_CFG_CAR_GAIN)), strobe,
                     "write with strobes 0x" + std::to_string(strobe));
    for (uint32_t addr : {TQM_ID, TQM_BUILD, TQM_SNAP_STATUS, TQM_STAT(2, TQM_STAT_STATE), TQM_STAT(2, TQM_STAT_MER),
                          TQM_STAT(2, TQM_STAT_CAR_FREQ), TQM_STAT(2, TQM_STAT_TIM_FREQ), TQM_STAT(2, TQM_STAT_POWER),
                          TQM_SNAP_FFE(0), TQM_SNAP_SOFT(3), 0xD20u})
        ok = ok && refused(addr, 0xFFFFFFFF, 0xF, "read-only write at 0x" + std::to_string(addr));
    for (uint32_t addr : {0x028u, 0x0FCu, 0x130u, 0x200u, 0x3FCu, 0x430u, 0x83Cu, 0xE00u, 0xFFCu})
        ok = ok && refused(addr, 0xFFFFFFFF, 0xF, "unmapped write at 0x" + std::to_string(addr));
    if (!ok)
        return false;
    for (uint32_t value : {kStepLow, kStepHigh}) {
        if (bench_.apb_write(step, value) || read(step) != value)
            return fail("TIM_STEP limit value refused");
    }

    // Traffic on the preset configurations, then the event reports that must
    // stay quiet. The smoke case holds no impulse, and the sequencer has no
    // reacquisition, divergence or phase-jump path.
    uint32_t mask = 0;
    for (const StimChannel &channel : stim_.channels)
        if (options_.cross_en || (channel.qam != 32 && channel.qam != 128))
            mask |= 1u << channel.index;
    launch(mask);
    if (!failure_.empty() || !advance(60000))
        return false;

    // RESTART_PENDING around a request: reads back to back before and after
    // the write, with samples arriving one per cycle so that the first one
    // kept brackets the restart cycle.
    const int pending_channel = __builtin_ctz(mask);
    hold_input(pending_channel);
    bench_.burst(pending_channel, 12);
    const uint32_t state_before = read(TQM_STAT(pending_channel, TQM_STAT_STATE));
    bench_.apb_write(TQM_CH_RESTART, 1u << pending_channel);
    const uint64_t request = bench_.apb_cycle();
    const uint32_t state_after = read(TQM_STAT(pending_channel, TQM_STAT_STATE));
    const uint64_t after_cycle = bench_.apb_cycle();
    Segment pending_segment;
    pending_segment.from = request - 4;
    pending_segment.configs = {tracks_[pending_channel].shadow};
    pending_segment.to = poll_restart(pending_channel);
    tracks_[pending_channel].segments.push_back(pending_segment);
    release_input(pending_channel, request);
    if (!advance(20000))
        return false;

    for (int c = 0; c < 16; ++c)
        if (mask >> c & 1)
            hold_input(c);
    if (!drain(5000) || !check_tracks())
        return false;

    // The read before the write ends two cycles ahead of the write's access
    // cycle and the read after it two cycles behind, the closest the port
    // allows. The flag must read set in the later read unless the restart
    // had run by then.
    {
        const Segment &segment = tracks_[pending_channel].segments.back();
        const std::vector<uint64_t> &accepted = bench_.accepted(pending_channel);
        const uint64_t first = accepted[segment.chosen_sample];
        const uint64_t previous = segment.chosen_sample ? accepted[segment.chosen_sample - 1] : 0;
        const bool set_before = state_before & TQM_STATE_RESTART;
        const bool set_after = state_after & TQM_STATE_RESTART;
        printf("RESTART_PENDING of channel %d: request in cycle %llu, read %d in cycle %llu and %d in cycle %llu, "
               "restart between cycles %llu and %llu\n",
               pending_channel, (unsigned long long)request, set_before, (unsigned long long)(request - 2), set_after,
               (unsigned long long)after_cycle, (unsigned long long)previous, (unsigned long long)first);
        if (set_before)
            return fail("RESTART_PENDING reads set before the request");
        if (previous >= after_cycle && !set_after)
            return fail("RESTART_PENDING reads clear in the cycle " + std::to_string(after_cycle - request) +
                        " after the request, before the restart ran");
        if (first < after_cycle && set_after)
            return fail("RESTART_PENDING reads set after the restart ran");
    }

    size_t beats = 0;
    for (int c = 0; c < 16; ++c)
        if (mask >> c & 1) {
            if (tracks_[c].beats.empty())
                return fail("channel " + std::to_string(c) + " delivered no beat");
            beats += tracks_[c].beats.size();
            if (!check_reports_quiet(c))
                return false;
        }
    const uint32_t causes = read(TQM_IRQ_STATUS);
    if (causes & (TQM_IRQ_REACQUIRE | TQM_IRQ_DIVERGE | TQM_IRQ_PHASE_JUMP | TQM_IRQ_IMPULSE)) {
        char text[100];
        snprintf(text, sizeof text, "IRQ_STATUS reads 0x%03x, a cause the traffic did not hold", causes);
        return fail(text);
    }
    printf("event reports quiet after %zu beats\n", beats);
    return true;
}

// =============================================================================
// Requests that meet
// =============================================================================
bool Scenario::meet()
{
    // Channels 2, 5, 7, 9 and 12 run, 11 stays disabled for the counter case.
    const uint32_t mask = (1u << 2) | (1u << 5) | (1u << 7) | (1u << 9) | (1u << 12);
    start(mask);
    if (!failure_.empty() || !advance(60000))
        return false;

    // Restarts while in flight, a few times at random points
    for (int k = 0; k < 3; ++k) {
        restart(2, {});
        if (!advance(20000 + bench_.rng()() % 4000))
            return false;
    }

    // A shadow write in flight takes effect only at the next restart.
    ChannelConfig changed = tracks_[5].shadow;
    changed.words[CFG_CAR_GAIN] = (changed.words[CFG_CAR_GAIN] & ~(0x1Fu << 8)) |
                                  ((field(changed.words[CFG_CAR_GAIN], 12, 8) + 1) << 8);
    changed.words[CFG_TIM_GAIN] += 0x00010001;
    write_config(5, changed);
    if (!advance(30000))
        return false;
    restart(5, {});
    if (!advance(20000))
        return false;

    // A shadow write right after the restart request: the active copy is the
    // old one when the restart ran at or before the write, the new one after.
    // Samples arrive one per cycle around the request, so that the first one
    // kept brackets the restart cycle.
    int decided = 0;
    std::vector<std::pair<size_t, uint64_t>> trials;
    for (int trial = 0; trial < 6; ++trial) {
        const ChannelConfig before = tracks_[7].shadow;
        ChannelConfig after = before;
        after.words[CFG_MODE] = (before.words[CFG_MODE] & ~7u) | (before.qam() == 2 ? 4u : 2u);
        hold_input(7);
        bench_.burst(7, 12);
        bench_.apb_write(TQM_CH_RESTART, 1u << 7);
        Segment segment;
        segment.from = bench_.apb_cycle() - 4;
        segment.configs = {before, after};
        bench_.apb_write(TQM_CFG(7, TQM_CFG_MODE), after.words[CFG_MODE]);
        const uint64_t write = bench_.apb_cycle();
        tracks_[7].shadow = after;
        segment.to = poll_restart(7);
        tracks_[7].segments.push_back(segment);
        trials.emplace_back(tracks_[7].segments.size() - 1, write);
        release_input(7, segment.from + 4);
        if (!advance(12000 + bench_.rng()() % 3000))
            return false;
    }

    // An input beat in the restart cycle: the channel is idle, and its samples
    // arrive one per cycle around the request.
    bench_.pause(9);
    if (!advance(3000))
        return false;
    bench_.burst(9, 10);
    bench_.apb_write(TQM_CH_RESTART, 1u << 9);
    const uint64_t burst_write = bench_.apb_cycle();
    Segment burst_segment;
    burst_segment.from = burst_write - 4;
    burst_segment.configs = {tracks_[9].shadow};
    burst_segment.to = std::max(poll_restart(9), burst_write + 12);
    tracks_[9].segments.push_back(burst_segment);
    if (!advance(40))
        return false;
    bench_.resume(9);

    // Disabling while the restart is pending, then enabling again
    bench_.apb_write(TQM_CH_RESTART, 1u << 12);
    bench_.apb_write(TQM_CH_ENABLE, mask & ~(1u << 12));
    enabled_ = mask & ~(1u << 12);
    poll_restart(12);
    const uint32_t state = read(TQM_STAT(12, TQM_STAT_STATE));
    if (state & TQM_STATE_ENABLED)
        return fail("STATE of channel 12 shows ENABLED after the disable");
    const size_t beats_at_disable = tracks_[12].beats.size();
    if (!advance(20000))
        return false;
    if (tracks_[12].beats.size() > beats_at_disable + 1)
        return fail("channel 12 delivered " + std::to_string(tracks_[12].beats.size() - beats_at_disable) +
                    " beats while disabled");
    set_enable(mask);

    // A counter event in the cycle of its clear: samples of a disabled channel
    // arrive every cycle while DIS_COUNT is cleared, so one of them meets the
    // write, and the count read later must take in every beat at or after it.
    bench_.apb_write(TQM_DIS_COUNT, 0);
    InputStream *spare = bench_.stream_of(11);
    if (!spare)
        return fail("no stream for channel 11");
    const size_t sent_before = bench_.accepted(11).size();
    bench_.burst(11, 6);
    bench_.apb_write(TQM_DIS_COUNT, 0);
    const uint64_t clear = bench_.apb_cycle();
    if (!advance(40))
        return false;
    const uint32_t counted = read(TQM_DIS_COUNT) & 0xFFFF;
    size_t at_or_after = 0;
    for (size_t k = sent_before; k < bench_.accepted(11).size(); ++k)
        at_or_after += bench_.accepted(11)[k] >= clear;
    printf("dis_count after clear %u, beats at or after the clear cycle %zu, before %zu\n", counted, at_or_after,
           bench_.accepted(11).size() - sent_before - at_or_after);
    if (counted < at_or_after || counted > 6)
        return fail("DIS_COUNT " + std::to_string(counted) + " after a clear that met its events, " +
                    std::to_string(at_or_after) + " beats at or after the clear");

    if (!drain() || !check_tracks())
        return false;

    // Outcomes that the sample times pin down
    const Segment &kept = tracks_[9].segments.back();
    const uint64_t kept_cycle = bench_.accepted(9)[kept.chosen_sample];
    printf("restart of idle channel 9: request in cycle %llu, first kept sample in cycle %llu\n",
           (unsigned long long)burst_write, (unsigned long long)kept_cycle);
    if (kept_cycle < burst_write || kept_cycle > burst_write + 3 || kept.chosen_sample == 0)
        return fail("first kept sample of the idle restart is not in the cycles after the request");
    for (const auto &trial : trials) {
        const Segment &segment = tracks_[7].segments[trial.first];
        const std::vector<uint64_t> &accepted = bench_.accepted(7);
        const uint64_t first = accepted[segment.chosen_sample];
        const uint64_t previous = segment.chosen_sample ? accepted[segment.chosen_sample - 1] : 0;
        const bool took_new = segment.chosen_config == 1;
        if (first <= trial.second && took_new)
            return fail("restart ran by the shadow write's cycle but took the new MODE");
        if (previous >= trial.second && !took_new)
            return fail("restart ran after the shadow write's cycle but took the old MODE");
        decided += first <= trial.second || previous >= trial.second;
    }
    printf("restart against shadow write: %d of %zu trials decided by sample times\n", decided, trials.size());
    for (int c : {2, 5, 7, 9, 12})
        if (!check_counters_clean(c))
            return false;
    return true;
}

// =============================================================================
// Reconfiguration of one channel at full load
// =============================================================================
bool Scenario::reconfig()
{
    start(0xFFFF);
    if (!failure_.empty() || !advance(120000))
        return false;

    const int c = 6;
    ChannelConfig config = tracks_[c].shadow;
    const int qam = config.qam() == 4 ? 2 : 4;
    const double fs = tracks_[c].stim->fs_hz, rs = 5.0e6;
    config.words[CFG_MODE] = (config.words[CFG_MODE] & ~7u) | (uint32_t)qam;
    config.words[CFG_TIM_STEP] = (uint32_t)std::llround(fs / (2.0 * rs) * 16777216.0);
    config.words[CFG_RATE_RATIO] = (uint32_t)std::llround(rs / fs * 65536.0);
    const int kp = (int)field(config.words[CFG_TIM_GAIN], 4, 0) + (qam == 4 ? 2 : -2);
    config.words[CFG_TIM_GAIN] = (uint32_t)kp | (uint32_t)(kp + 8) << 8 | (uint32_t)(kp + 1) << 16 |
                                 (uint32_t)(kp + 9) << 24;
    write_config(c, config);
    restart(c, {});
    if (!drain() || !check_tracks())
        return false;
    const Segment &segment = tracks_[c].segments.back();
    printf("channel %d: %zu beats before the restart, %zu after on QAM code %d\n", c,
           tracks_[c].segments[0].beats, segment.beats, qam);
    if (segment.beats < 1000)
        return fail("reconfigured channel produced too few beats to compare");
    for (int k = 0; k < 16; ++k)
        if (!check_counters_clean(k))
            return false;
    return true;
}

// =============================================================================
// Disable and re-enable in mid-traffic
// =============================================================================
bool Scenario::disable()
{
    start(0xFFFF);
    if (!failure_.empty() || !advance(80000))
        return false;
    const int c = 10;
    bench_.apb_write(TQM_DIS_COUNT, 0);
    set_enable(0xFFFF & ~(1u << c));
    const size_t beats = tracks_[c].beats.size();
    const size_t samples = bench_.accepted(c).size();
    if (!advance(30000))
        return false;
    if (tracks_[c].beats.size() > beats + 1)
        return fail("disabled channel delivered more than its slot in flight");
    const uint32_t discarded = read(TQM_DIS_COUNT) & 0xFFFF;
    const size_t arrived = bench_.accepted(c).size() - samples;
    if (discarded + 1 < arrived || discarded > arrived + 1)
        return fail("DIS_COUNT " + std::to_string(discarded) + " for " + std::to_string(arrived) +
                    " samples of the disabled channel");
    set_enable(0xFFFF);
    if (!drain() || !check_tracks())
        return false;
    for (int k = 0; k < 16; ++k)
        if (!check_counters_clean(k))
            return false;
    return true;
}

// =============================================================================
// Snapshot
// =============================================================================
bool Scenario::snapshot()
{
    const int c = 2;
    start(1u << c);
    if (!failure_.empty())
        return false;
    if (!options_.snapshot_en) {
        if (!advance(20000))
            return false;
        bench_.apb_write(TQM_SNAP_CTRL, TQM_SNAP_START | c);
        if (!advance(20000))
            return false;
        for (uint32_t addr : {(uint32_t)TQM_SNAP_CTRL, (uint32_t)TQM_SNAP_STATUS})
            if (read(addr))
                return fail("snapshot register reads non-zero in the build without it");
        for (uint32_t addr = 0xC00; addr < 0xE00; addr += 4)
            if (read(addr))
                return fail("snapshot window reads non-zero in the build without it");
        return drain() && check_tracks();
    }

    if (!advance(150000))
        return false;
    if (!(read(TQM_STAT(c, TQM_STAT_STATE)) & TQM_STATE_LOCKED))
        note("channel not LOCKED when the capture is armed");
    bench_.apb_write(TQM_SNAP_CTRL, TQM_SNAP_START | c);
    const uint64_t armed = bench_.apb_cycle();
    uint32_t status = 0;
    for (int poll = 0; poll < 5000 && !(status & TQM_SNAP_DONE); ++poll) {
        status = read(TQM_SNAP_STATUS);
        advance(16);
    }
    if (!(status & TQM_SNAP_DONE) || TQM_SNAP_COUNT(status) != 32 || (status & TQM_SNAP_BUSY))
        return fail("SNAP_STATUS 0x" + std::to_string(status) + " after the capture");
    if (!(read(TQM_IRQ_STATUS) & TQM_IRQ_SNAP_DONE))
        return fail("SNAP_DONE cause not set");

    std::vector<uint32_t> soft(32), ffe(16), dfe(24);
    for (uint32_t k = 0; k < 32; ++k)
        soft[k] = read(TQM_SNAP_SOFT(k));
    for (uint32_t k = 0; k < 16; ++k)
        ffe[k] = read(TQM_SNAP_FFE(k));
    for (uint32_t k = 0; k < 24; ++k)
        dfe[k] = read(TQM_SNAP_DFE(k));

    // The 32 symbols are consecutive beats of the channel from about the arm.
    const Track &track = tracks_[c];
    size_t first = 0;
    while (first < track.cycles.size() && track.cycles[first] < armed)
        ++first;
    int offset = -1;
    for (int shift = -8; shift <= 8 && offset < 0; ++shift) {
        const long base = (long)first + shift;
        if (base < 0 || base + 32 > (long)track.beats.size())
            continue;
        bool same = true;
        for (int k = 0; k < 32 && same; ++k) {
            const uint64_t beat = track.beats[base + k];
            same = soft[k] == ((uint32_t)(beat & 0x3FF) | (uint32_t)((beat >> 10) & 0x3FF) << 16);
        }
        if (same)
            offset = shift + 8;
    }
    if (offset < 0)
        return fail("snapshot symbols match no 32 consecutive beats near the arm");
    printf("snapshot symbols start %d beats from the first beat received after the arm\n", offset - 8);

    const uint32_t main_tap = (uint32_t)tracks_[c].shadow.main_tap();
    auto magnitude = [](uint32_t word) {
        const int i = (int16_t)(word & 0xFFFF), q = (int16_t)(word >> 16);
        return std::sqrt((double)i * i + (double)q * q);
    };
    const double main = magnitude(ffe[main_tap]);
    printf("snapshot main tap %u: %.0f\n", main_tap, main);
    if (main < 2048 || main > 8192)
        return fail("main FFE tap magnitude " + std::to_string(main) + " far from 4096");
    for (uint32_t k = 0; k < 16; ++k)
        if (k != main_tap && magnitude(ffe[k]) > main / 4)
            return fail("FFE tap " + std::to_string(k) + " above a quarter of the main tap");
    for (uint32_t k = 0; k < 24; ++k)
        if (magnitude(dfe[k]) > main / 4)
            return fail("DFE tap " + std::to_string(k) + " above a quarter of the main tap");
    return drain() && check_tracks();
}

// =============================================================================
// Snapshot status
// =============================================================================
// SNAP_STATUS is read back to back from START until DONE, which is one read
// every two cycles. A status that lasts one cycle escapes such reads half of
// the time, so the reads start at a random parity and the capture is repeated.
constexpr int kStatusCaptures = 16;
constexpr int kStatusPolls = 20000;

bool Scenario::snap_status()
{
    const int c = 11;
    start((1u << 2) | (1u << 5) | (1u << c));
    if (!failure_.empty() || !advance(4000))
        return false;

    for (int capture = 0; capture < kStatusCaptures; ++capture) {
        bench_.apb_write(TQM_SNAP_CTRL, TQM_SNAP_START | c);
        const uint64_t armed = bench_.apb_cycle();
        if (!advance(bench_.rng()() & 1))
            return false;

        uint32_t previous = 0;
        uint64_t previous_cycle = 0;
        for (int poll = 0;; ++poll) {
            if (poll == kStatusPolls)
                return fail("capture " + std::to_string(capture) + " not DONE after " +
                            std::to_string(kStatusPolls) + " reads of SNAP_STATUS");
            const uint32_t status = read(TQM_SNAP_STATUS);
            const uint64_t cycle = bench_.apb_cycle();
            const bool busy = status & TQM_SNAP_BUSY;
            const bool done = status & TQM_SNAP_DONE;
            const uint32_t count = TQM_SNAP_COUNT(status);
            const char *error = nullptr;
            if (!busy && !done)
                error = "neither BUSY nor DONE";
            else if (busy && done)
                error = "both BUSY and DONE";
            else if (poll == 0 && done)
                error = "DONE of the capture before still set";
            else if (count > TQM_SNAP_SYMBOLS)
                error = "count above 32";
            else if (poll > 0 && count < TQM_SNAP_COUNT(previous))
                error = "count below that of the read before";
            else if (done && count != TQM_SNAP_SYMBOLS)
                error = "DONE with a count other than 32";
            if (error) {
                char text[240];
                snprintf(text, sizeof text,
                         "capture %d read %d in cycle %llu: SNAP_STATUS 0x%08x, %s (START in cycle %llu", capture,
                         poll, (unsigned long long)cycle, status, error, (unsigned long long)armed);
                std::string what = text;
                if (poll > 0) {
                    snprintf(text, sizeof text, ", read before in cycle %llu: 0x%08x",
                             (unsigned long long)previous_cycle, previous);
                    what += text;
                }
                return fail(what + ")");
            }
            if (done) {
                printf("capture %d: %d reads, last BUSY in cycle %llu, DONE in cycle %llu\n", capture, poll + 1,
                       (unsigned long long)previous_cycle, (unsigned long long)cycle);
                break;
            }
            previous = status;
            previous_cycle = cycle;
        }
        if (!advance(bench_.rng()() % 64))
            return false;
    }
    return true;
}

// =============================================================================
// Interrupts
// =============================================================================
bool Scenario::irq()
{
    const uint32_t mask = (1u << 0) | (1u << 8);
    start(mask);
    if (!failure_.empty())
        return false;
    bench_.apb_write(TQM_IRQ_ENABLE, 0x3FF);
    if (bench_.irq())
        return fail("irq high with no cause");

    // Lock of a clean channel
    for (int k = 0; k < 80 && !(read(TQM_IRQ_STATUS) & TQM_IRQ_LOCK); ++k)
        if (!advance(5000))
            return false;
    uint32_t status = read(TQM_IRQ_STATUS);
    if (!(status & TQM_IRQ_LOCK) || !bench_.irq())
        return fail("LOCK cause or irq missing after the channels locked");
    bench_.apb_write(TQM_IRQ_STATUS, status);
    advance(2);
    if (read(TQM_IRQ_STATUS) & TQM_IRQ_LOCK)
        return fail("W1C left LOCK set");

    // Output drops under a long stall
    ReadyPattern stall;
    stall.probability = 0.0;
    bench_.set_ready(stall);
    if (!advance(40000))
        return false;
    bench_.set_ready(ReadyPattern());
    advance(200);
    status = read(TQM_IRQ_STATUS);
    const uint32_t drops = read(TQM_STAT(0, TQM_STAT_DROPS)) & 0xFFFF;
    const uint32_t sticky = read(TQM_STAT(0, TQM_STAT_STICKY));
    if (!(status & TQM_IRQ_OUT_DROP) || !drops || !(sticky & TQM_STICKY_DROP))
        return fail("stall gave OUT_DROP " + std::to_string(status >> 1 & 1) + " DROPS " + std::to_string(drops) +
                    " STICKY " + std::to_string(sticky));

    // Input overflow: a burst that the channel cannot consume
    bench_.burst(8, 48);
    if (!advance(200))
        return false;
    status = read(TQM_IRQ_STATUS);
    const uint32_t overflows = read(TQM_STAT(8, TQM_STAT_OVERFLOWS)) & 0xFFFF;
    if (!(status & TQM_IRQ_IN_OVERFLOW) || !overflows ||
        !(read(TQM_STAT(8, TQM_STAT_STICKY)) & TQM_STICKY_OVERFLOW))
        return fail("burst gave IN_OVERFLOW " + std::to_string(status & 1) + " OVERFLOWS " +
                    std::to_string(overflows));

    // Clear all, then IRQ_SET each cause with and without its enable
    bench_.pause(0);
    bench_.pause(8);
    if (!advance(20000))
        return false;
    bench_.apb_write(TQM_IRQ_STATUS, 0x3FF);
    advance(2);
    if (read(TQM_IRQ_STATUS) || bench_.irq())
        return fail("causes or irq left after W1C of all");
    for (uint32_t bit = 0; bit < 10; ++bit) {
        bench_.apb_write(TQM_IRQ_ENABLE, 0x3FF & ~(1u << bit));
        bench_.apb_write(TQM_IRQ_SET, 1u << bit);
        advance(2);
        if (read(TQM_IRQ_STATUS) != (1u << bit) || bench_.irq())
            return fail("IRQ_SET of masked cause " + std::to_string(bit));
        bench_.apb_write(TQM_IRQ_ENABLE, 0x3FF);
        advance(1);
        if (!bench_.irq())
            return fail("irq low after enabling cause " + std::to_string(bit));
        bench_.apb_write(TQM_IRQ_STATUS, 1u << bit);
        advance(1);
        if (bench_.irq() || read(TQM_IRQ_STATUS))
            return fail("W1C of cause " + std::to_string(bit) + " left it set");
    }
    return true;
}

// =============================================================================
// Resets that meet an access
// =============================================================================
// Every round raises irq through IRQ_SET and then resets the block, idle or in
// mid-traffic, with the output ready or with a beat held. A write of
// IRQ_ENABLE whose setup or access phase meets the reset is held until pready,
// and must complete in the first cycle after reset. The plain resets set up a
// read of ID in the first cycle after reset or in the last cycle in reset.
enum class Meet { Setup, Access, None, LastCycle };

struct ResetRound {
    bool traffic;
    bool stall;
    Meet meet;
    int cycles;
};

static const ResetRound kResetRounds[] = {
    // traffic  stall  meet             cycles
    {false,     false, Meet::Access,    3},
    {false,     false, Meet::Setup,     3},
    {false,     false, Meet::None,      2},
    {true,      false, Meet::Access,    3},
    {true,      true,  Meet::Access,    3},
    {true,      false, Meet::Setup,     1},
    {true,      true,  Meet::Setup,     2},
    {true,      true,  Meet::None,      1},
    {true,      true,  Meet::LastCycle, 3},
    {true,      true,  Meet::Access,    1},
    {true,      false, Meet::LastCycle, 1},
};

constexpr uint32_t kHeldEnable = 0x30F;

bool Scenario::reset_access()
{
    static const char *const meet_names[] = {"setup phase", "access phase", "no access", "read set up in reset"};
    const uint32_t mask = (1u << 2) | (1u << 5) | (1u << 11);
    stim_ = read_stimulus(options_.stim);
    bench_.reset(4 + (int)(bench_.rng()() % 8));
    if (!advance(8))
        return false;

    for (size_t n = 0; n < sizeof kResetRounds / sizeof kResetRounds[0]; ++n) {
        const ResetRound &round = kResetRounds[n];
        const std::string name = "round " + std::to_string(n) + " (" + (round.traffic ? "traffic" : "idle") +
                                 (round.stall ? ", output stalled" : "") + ", " +
                                 meet_names[(int)round.meet] + ", " + std::to_string(round.cycles) +
                                 (round.cycles == 1 ? " cycle" : " cycles") + " in reset)";

        // Traffic up to a beat, then the stall
        bench_.set_ready(ReadyPattern());
        if (round.traffic) {
            launch(mask);
            const uint64_t launched = bench_.now();
            while (last_beat_ <= launched && bench_.now() < launched + 50000)
                if (!advance(64))
                    return false;
            if (last_beat_ <= launched)
                return fail(name + ": no output beat");
        }
        bench_.apb_write(TQM_IRQ_ENABLE, TQM_IRQ_LOCK);
        bench_.apb_write(TQM_IRQ_SET, TQM_IRQ_LOCK);
        if (!advance(2))
            return false;
        if (round.stall) {
            ReadyPattern stall;
            stall.probability = 0.0;
            bench_.set_ready(stall);
            const uint64_t stalled = bench_.now();
            while (!bench_.output_held() && bench_.now() < stalled + 50000)
                if (!advance(1))
                    return false;
            if (!bench_.output_held())
                return fail(name + ": no output beat held");
        }
        if (!bench_.irq())
            return fail(name + ": irq low before the reset with LOCK set and enabled");

        // Reset
        const uint64_t round_start = bench_.now();
        switch (round.meet) {
        case Meet::Setup:     bench_.write_across_reset(TQM_IRQ_ENABLE, kHeldEnable, 0, round.cycles); break;
        case Meet::Access:    bench_.write_across_reset(TQM_IRQ_ENABLE, kHeldEnable, 1, round.cycles); break;
        case Meet::None:      bench_.reset(round.cycles); break;
        case Meet::LastCycle: bench_.reset(round.cycles, true); break;
        }
        enabled_ = 0;
        bench_.set_ready(ReadyPattern());

        // Registers after it
        const bool held = round.meet == Meet::Setup || round.meet == Meet::Access;
        const uint32_t enable = read(TQM_IRQ_ENABLE);
        const uint32_t status = read(TQM_IRQ_STATUS);
        printf("%s starting in cycle %llu: IRQ_ENABLE 0x%03x, IRQ_STATUS 0x%03x, irq %d\n", name.c_str(),
               (unsigned long long)round_start, enable, status, bench_.irq());
        if (!bench_.protocol_error().empty())
            return fail(name + ": " + bench_.protocol_error());
        const uint32_t want = held ? kHeldEnable : 0;
        if (enable != want || status != 0 || bench_.irq()) {
            char text[160];
            snprintf(text, sizeof text,
                     ": IRQ_ENABLE 0x%03x IRQ_STATUS 0x%03x irq %d after reset, expected 0x%03x 0 0", enable,
                     status, bench_.irq(), want);
            return fail(name + text);
        }
        if (!advance(bench_.rng()() % 16))
            return false;
    }
    return true;
}

// =============================================================================
// Runaway DFE recursion
// =============================================================================
// The 64-QAM channels of the echo case at 7 and 1 MBd start with a blind DFE
// that runs away. Each attempt must end in a divergence and COLD, and the
// next one must start again, without a lock. The preset MODE word and a
// restart must then bring the channel to LOCKED.
bool Scenario::runaway()
{
    const int channels[2] = {1, 3};
    const uint32_t mask = (1u << channels[0]) | (1u << channels[1]);
    runaway_mask_ = mask;
    start(mask);
    if (!failure_.empty())
        return false;

    // Attempts under the runaway DFE
    uint32_t diverge[16] = {}, cold[16] = {};
    bool locked = false;
    for (int poll = 0; poll < 400; ++poll) {
        if (!advance(8192))
            return false;
        bool done = true;
        for (int c : channels) {
            diverge[c] = read(TQM_STAT(c, TQM_STAT_DIVERGE)) & 0xFFFF;
            cold[c] = read(TQM_STAT(c, TQM_STAT_COLD)) & 0xFFFF;
            locked |= (read(TQM_STAT(c, TQM_STAT_STATE)) & TQM_STATE_LOCKED) != 0;
            done &= diverge[c] >= 3;
        }
        if (done)
            break;
    }
    for (int c : channels) {
        printf("channel %d under the runaway DFE: DIVERGE %u, COLD %u\n", c, diverge[c], cold[c]);
        if (diverge[c] < 3 || cold[c] < diverge[c])
            return fail("channel " + std::to_string(c) + " did not diverge three times, each into COLD");
    }
    if (locked)
        return fail("a channel locked under the runaway DFE");

    // Preset MODE and a restart
    runaway_mask_ = 0;
    for (int c : channels) {
        write_config(c, preset(c));
        restart(c, {});
    }
    bool relocked[16] = {};
    for (int poll = 0; poll < 2000; ++poll) {
        if (!advance(8192))
            return false;
        bool done = true;
        for (int c : channels) {
            relocked[c] |= (read(TQM_STAT(c, TQM_STAT_STATE)) & TQM_STATE_LOCKED) != 0;
            done &= relocked[c];
        }
        if (done)
            break;
    }
    for (int c : channels) {
        printf("channel %d on the preset DFE: LOCKED %d\n", c, relocked[c]);
        if (!relocked[c])
            return fail("channel " + std::to_string(c) + " did not lock on the preset DFE");
    }
    return drain() && check_tracks();
}

bool Scenario::run()
{
    const auto started = std::chrono::steady_clock::now();
    bool ok;
    if (options_.name == "regs")           ok = regs();
    else if (options_.name == "meet")      ok = meet();
    else if (options_.name == "reconfig")  ok = reconfig();
    else if (options_.name == "disable")   ok = disable();
    else if (options_.name == "snapshot")  ok = snapshot();
    else if (options_.name == "snap_status") ok = snap_status();
    else if (options_.name == "irq")       ok = irq();
    else if (options_.name == "reset_access") ok = reset_access();
    else if (options_.name == "runaway")   ok = runaway();
    else throw std::runtime_error("unknown scenario " + options_.name);
    ok = ok && failure_.empty() && bench_.protocol_error().empty();
    if (!bench_.protocol_error().empty())
        fail(bench_.protocol_error());
    for (const std::string &error : bench_.first_cycle_errors()) {
        printf("FAILURE test %s seed %llu: %s\n", options_.test.c_str(), (unsigned long long)options_.seed,
               error.c_str());
        ok = false;
    }
    const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - started).count();
    printf("cycles %llu time %.1f s speed %.0f cycles/s\n", (unsigned long long)bench_.now(), seconds,
           bench_.now() / seconds);
    return ok;
}

bool run_scenario(const ScenarioOptions &options, VerilatedContext *context)
{
    Scenario scenario(options, context);
    return scenario.run();
}

}  // namespace tqm
