// =============================================================================
// tqm_bench.h : clock, APB, input and output drivers of tqm_top
// =============================================================================
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtqm_top.h"
#include "verilated.h"

namespace tqm {

constexpr double kClockHz = 480e6;

// -----------------------------------------------------------------------------
// Output ready patterns
// -----------------------------------------------------------------------------
struct ReadyPattern {
    double probability = 1.0;     // chance of ready in a cycle outside a stall
    uint64_t stall_every = 0;     // cycles between long stalls, 0 for none
    uint64_t stall_length = 0;    // cycles of a long stall
    uint64_t end_cycle = 0;       // ready held high from this cycle, 0 for never
};

// -----------------------------------------------------------------------------
// Input streams
// -----------------------------------------------------------------------------
struct InputStream {
    int channel = 0;
    const std::vector<int16_t> *i = nullptr;
    const std::vector<int16_t> *q = nullptr;
    double present_hz = 0.0;
    uint64_t start_cycle = 0;
    size_t next = 0;             // next sample to queue
    size_t limit = 0;            // samples to present in all
    bool paused = false;
    uint64_t due(size_t k) const;
};

struct InputBeat {
    int channel;
    uint32_t data;
};

// -----------------------------------------------------------------------------
// Bench
// -----------------------------------------------------------------------------
class Bench {
public:
    Bench(VerilatedContext *context, uint64_t seed);
    ~Bench();

    // Clock and reset. The first cycle after reset presents one input beat,
    // holds the output ready and sets up a read of ID, which completes in the
    // next cycle. With access_meets_reset the read is set up in the last
    // cycle with rst_n low instead, so that its access phase meets the last
    // cycle of reset and completes one cycle later.
    void cycle();
    void reset(int cycles, bool access_meets_reset = false);

    // APB write that meets a reset of the given length. The reset starts in
    // the write's setup phase (lead 0) or in its access phase (lead 1), and
    // the master holds the access phase until pready, which must not come
    // before the first cycle after reset. The output ready keeps its pattern
    // through the reset.
    void write_across_reset(uint32_t addr, uint32_t data, int lead, int cycles);
    uint64_t now() const { return cycles_; }

    // APB4 master, blocking; each access takes two or more cycles
    uint32_t apb_read(uint32_t addr, bool *error = nullptr);
    bool apb_write(uint32_t addr, uint32_t data, uint32_t strobe = 0xF);

    // Input driver
    void add_stream(const InputStream &stream);
    bool input_idle() const;
    uint64_t presented(int channel) const { return presented_[channel]; }
    InputStream *stream_of(int channel);
    void pause(int channel);
    void resume(int channel);
    void burst(int channel, int count);

    // Cycle in which each sample of a channel was accepted, kept when enabled
    void log_accepts(bool on) { log_accepts_ = on; }
    const std::vector<uint64_t> &accepted(int channel) const { return accepted_[channel]; }

    // Access-phase cycle of the last completed APB access
    uint64_t apb_cycle() const { return apb_cycle_; }
    bool irq() const { return top_->irq; }

    // Output monitor
    void set_ready(const ReadyPattern &pattern) { ready_ = pattern; }
    std::function<void(uint64_t data)> on_beat;
    uint64_t ready_cycles() const { return ready_cycles_; }
    bool output_held() const { return held_valid_; }

    // Protocol errors found by the drivers, empty while none
    const std::string &protocol_error() const { return protocol_error_; }
    const std::vector<std::string> &first_cycle_errors() const { return first_cycle_errors_; }

    std::mt19937_64 &rng() { return rng_; }

private:
    void cycle_in_reset(int index);
    uint32_t apb_access(bool write, uint32_t addr, uint32_t data, uint32_t strobe, bool *error);
    void drive_inputs();
    void drive_ready();
    void check_outputs();
    void fail(const std::string &what);
    std::string apb_state() const;
    std::string port_state() const;

    VerilatedContext *context_;
    std::unique_ptr<Vtqm_top> top_;
    std::mt19937_64 rng_;
    uint64_t cycles_ = 0;
    uint64_t ready_cycles_ = 0;
    bool in_reset_ = true;
    bool edge_cycle_ = false;      // closing edge is the first with rst_n high
    bool first_cycle_ = false;     // first cycle after reset
    bool force_ready_ = false;

    std::vector<InputStream> streams_;
    std::deque<InputBeat> pending_;
    uint64_t presented_[16] = {};
    bool log_accepts_ = false;
    std::vector<uint64_t> accepted_[16];
    uint64_t apb_cycle_ = 0;

    ReadyPattern ready_;
    uint64_t stall_until_ = 0;
    uint64_t next_stall_ = 0;
    bool held_valid_ = false;
    uint64_t held_data_ = 0;

    bool apb_ready_ = false;
    uint32_t apb_rdata_ = 0;
    bool apb_error_ = false;

    std::string protocol_error_;
    std::vector<std::string> first_cycle_errors_;
};

}  // namespace tqm
