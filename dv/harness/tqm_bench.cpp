// =============================================================================
// tqm_bench.cpp : clock, APB, input and output drivers of tqm_top
// =============================================================================
#include "tqm_bench.h"

#include "tqm_regs.h"

#include <cmath>
#include <cstdio>

namespace tqm {

uint64_t InputStream::due(size_t k) const
{
    return start_cycle + (uint64_t)std::llround((long double)k * (long double)kClockHz / present_hz);
}

Bench::Bench(VerilatedContext *context, uint64_t seed)
    : context_(context), top_(new Vtqm_top(context, "tqm_top")), rng_(seed)
{
    Vtqm_top *t = top_.get();
    t->clk = 0;
    t->rst_n = 0;
    t->s_axis_tvalid = 0;
    t->s_axis_tdata = 0;
    t->s_axis_tid = 0;
    t->m_axis_tready = 0;
    t->psel = 0;
    t->penable = 0;
    t->pwrite = 0;
    t->paddr = 0;
    t->pwdata = 0;
    t->pstrb = 0;
    t->pprot = 0;
    t->eval();
}

Bench::~Bench()
{
    top_->final();
}

void Bench::fail(const std::string &what)
{
    if (protocol_error_.empty())
        protocol_error_ = "cycle " + std::to_string(cycles_) + ": " + what;
}

// -----------------------------------------------------------------------------
// Clock
// -----------------------------------------------------------------------------
void Bench::cycle()
{
    Vtqm_top *t = top_.get();
    t->rst_n = in_reset_ ? 0 : 1;
    drive_inputs();
    drive_ready();

    t->clk = 0;
    t->eval();
    context_->timeInc(1);
    check_outputs();

    t->clk = 1;
    t->eval();
    context_->timeInc(1);
    ++cycles_;
}

void Bench::reset(int cycles, bool access_meets_reset)
{
    in_reset_ = true;
    pending_.clear();
    streams_.clear();
    held_valid_ = false;
    Vtqm_top *t = top_.get();
    t->psel = 0;
    t->penable = 0;
    for (int k = 0; k < cycles; ++k) {
        // Inputs toggle at random during reset, and no port may respond.
        t->s_axis_tvalid = rng_() & 1;
        t->s_axis_tdata = (uint32_t)rng_() & 0xFFFFFF;
        t->s_axis_tid = rng_() & 0xF;
        t->m_axis_tready = rng_() & 1;
        if (access_meets_reset && k == cycles - 1) {
            t->psel = 1;
            t->pwrite = 0;
            t->paddr = REG_ID;
        }
        cycle_in_reset(k);
    }

    // Last cycle of reset: rst_n is high at its closing edge, while every
    // registered output still holds its reset value.
    in_reset_ = false;
    edge_cycle_ = true;
    if (access_meets_reset)
        t->penable = 1;
    cycle();
    edge_cycle_ = false;

    // First cycle after reset
    first_cycle_ = true;
    if (!access_meets_reset) {
        t->psel = 1;
        t->penable = 0;
        t->pwrite = 0;
        t->paddr = REG_ID;
        t->pprot = rng_() & 7;
    }
    pending_.push_back(InputBeat{(int)(rng_() & 0xF), (uint32_t)rng_() & 0xFFFFFF});
    force_ready_ = true;
    cycle();
    force_ready_ = false;
    first_cycle_ = false;

    // These are recorded apart, so that the run goes on and checks the data.
    if (!pending_.empty())
        first_cycle_errors_.push_back("input beat not accepted in the first cycle after reset");
    if (access_meets_reset) {
        if (!apb_ready_ || apb_error_ || apb_rdata_ != ID_VALUE)
            first_cycle_errors_.push_back(
                "APB read of ID whose access phase met the last cycle of reset did not complete "
                "after one wait state (" + apb_state() + ")");
    } else {
        if (!apb_ready_)
            first_cycle_errors_.push_back("pready low in the first cycle after reset");
        t->penable = 1;
        cycle();
        if (!apb_ready_ || apb_error_ || apb_rdata_ != ID_VALUE)
            first_cycle_errors_.push_back(
                "APB read of ID set up in the first cycle after reset did not complete in the next cycle (" +
                apb_state() + ")");
    }
    int waits = 0;
    for (; waits < 16 && !apb_ready_; ++waits)
        cycle();
    if (waits)
        first_cycle_errors_.push_back("the read completed " + std::to_string(waits) + " cycles later, " +
                                      (waits == 16 ? std::string("or never") : apb_state()));
    t->psel = 0;
    t->penable = 0;
}

void Bench::write_across_reset(uint32_t addr, uint32_t data, int lead, int cycles)
{
    Vtqm_top *t = top_.get();
    t->psel = 1;
    t->penable = 0;
    t->pwrite = 1;
    t->paddr = addr;
    t->pwdata = data;
    t->pstrb = 0xF;
    t->pprot = rng_() & 7;

    // The master ends the access at the first pready of its access phase,
    // in reset or not.
    bool open = true;
    auto next_phase = [&]() {
        if (t->penable && apb_ready_) {
            open = false;
            apb_cycle_ = cycles_ - 1;
            t->psel = 0;
            t->penable = 0;
        } else if (open) {
            t->penable = 1;
        }
    };
    if (lead > 0) {
        cycle();
        next_phase();
    }

    // Reset
    in_reset_ = true;
    pending_.clear();
    streams_.clear();
    held_valid_ = false;
    for (int k = 0; k < cycles; ++k) {
        t->s_axis_tvalid = rng_() & 1;
        t->s_axis_tdata = (uint32_t)rng_() & 0xFFFFFF;
        t->s_axis_tid = rng_() & 0xF;
        drive_ready();
        cycle_in_reset(k);
        next_phase();
    }

    // Last cycle of reset, the wait state
    in_reset_ = false;
    edge_cycle_ = true;
    cycle();
    edge_cycle_ = false;
    next_phase();

    // First cycle after reset, which completes the write
    first_cycle_ = true;
    pending_.push_back(InputBeat{(int)(rng_() & 0xF), (uint32_t)rng_() & 0xFFFFFF});
    force_ready_ = true;
    cycle();
    force_ready_ = false;
    first_cycle_ = false;
    if (!pending_.empty())
        fail("input beat not accepted in the first cycle after reset");
    if (open && (!apb_ready_ || apb_error_)) {
        char text[160];
        snprintf(text, sizeof text,
                 "write of 0x%03x held through reset did not complete in the first cycle after reset (%s)", addr,
                 apb_state().c_str());
        fail(text);
    }
    if (open)
        apb_cycle_ = cycles_ - 1;
    t->psel = 0;
    t->penable = 0;
}

void Bench::cycle_in_reset(int index)
{
    Vtqm_top *t = top_.get();
    t->rst_n = 0;
    t->clk = 0;
    t->eval();
    context_->timeInc(1);

    // The first cycle in reset counts too, so the outputs must fall with
    // rst_n and not wait for the edge.
    apb_ready_ = t->pready;
    apb_error_ = t->pslverr;
    if (t->s_axis_tready || t->m_axis_tvalid || t->pready || t->irq)
        fail("a port is active in cycle " + std::to_string(index + 1) + " of reset (" + port_state() + ")");

    t->clk = 1;
    t->eval();
    context_->timeInc(1);
    ++cycles_;
}

// -----------------------------------------------------------------------------
// Input driver
// -----------------------------------------------------------------------------
void Bench::add_stream(const InputStream &stream)
{
    streams_.push_back(stream);
}

bool Bench::input_idle() const
{
    if (!pending_.empty())
        return false;
    for (const InputStream &stream : streams_)
        if (stream.next < stream.limit && !stream.paused)
            return false;
    return true;
}

InputStream *Bench::stream_of(int channel)
{
    for (InputStream &stream : streams_)
        if (stream.channel == channel)
            return &stream;
    return nullptr;
}

void Bench::pause(int channel)
{
    if (InputStream *stream = stream_of(channel))
        stream->paused = true;
}

// The stream picks up its own rate again from the current cycle.
void Bench::resume(int channel)
{
    InputStream *stream = stream_of(channel);
    if (!stream)
        return;
    stream->paused = false;
    const uint64_t offset = stream->due(stream->next) - stream->start_cycle;
    stream->start_cycle = cycles_ > offset ? cycles_ - offset : 0;
}

// Queues samples of one channel at once, ahead of its own schedule.
void Bench::burst(int channel, int count)
{
    InputStream *stream = stream_of(channel);
    if (!stream)
        return;
    for (int k = 0; k < count && stream->next < stream->limit; ++k, ++stream->next) {
        const uint32_t i = (uint32_t)(*stream->i)[stream->next] & 0xFFF;
        const uint32_t q = (uint32_t)(*stream->q)[stream->next] & 0xFFF;
        pending_.push_back(InputBeat{channel, i | (q << 12)});
    }
    if (!stream->paused)
        resume(channel);
}

void Bench::drive_inputs()
{
    for (InputStream &stream : streams_) {
        while (!stream.paused && stream.next < stream.limit && stream.due(stream.next) <= cycles_) {
            const uint32_t i = (uint32_t)(*stream.i)[stream.next] & 0xFFF;
            const uint32_t q = (uint32_t)(*stream.q)[stream.next] & 0xFFF;
            pending_.push_back(InputBeat{stream.channel, i | (q << 12)});
            ++stream.next;
        }
    }

    Vtqm_top *t = top_.get();
    if (edge_cycle_) {
        // A beat offered here must not be taken.
        t->s_axis_tvalid = 1;
        t->s_axis_tdata = (uint32_t)rng_() & 0xFFFFFF;
        t->s_axis_tid = rng_() & 0xF;
    } else if (!in_reset_ && !pending_.empty()) {
        t->s_axis_tvalid = 1;
        t->s_axis_tdata = pending_.front().data;
        t->s_axis_tid = pending_.front().channel;
    } else {
        t->s_axis_tvalid = 0;
        t->s_axis_tdata = (uint32_t)rng_() & 0xFFFFFF;
        t->s_axis_tid = rng_() & 0xF;
    }
}

// -----------------------------------------------------------------------------
// Output monitor
// -----------------------------------------------------------------------------
void Bench::drive_ready()
{
    bool ready;
    if (force_ready_) {
        top_->m_axis_tready = 1;
        return;
    }
    if (ready_.stall_every && cycles_ >= next_stall_) {
        stall_until_ = cycles_ + ready_.stall_length;
        next_stall_ = cycles_ + ready_.stall_every;
    }
    if (ready_.end_cycle && cycles_ >= ready_.end_cycle)
        ready = true;
    else if (cycles_ < stall_until_)
        ready = false;
    else if (ready_.probability >= 1.0)
        ready = true;
    else
        ready = std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < ready_.probability;
    top_->m_axis_tready = ready;
}

void Bench::check_outputs()
{
    Vtqm_top *t = top_.get();
    apb_ready_ = t->pready;
    apb_rdata_ = t->prdata;
    apb_error_ = t->pslverr;

    if (edge_cycle_) {
        if (t->s_axis_tready || t->m_axis_tvalid || t->pready || t->irq)
            fail("a port is active in the last cycle of reset (" + port_state() + ")");
        held_valid_ = false;
        return;
    }
    if (!t->s_axis_tready)
        fail("s_axis_tready low out of reset");
    if (t->s_axis_tvalid && t->s_axis_tready) {
        presented_[pending_.front().channel]++;
        if (log_accepts_)
            accepted_[pending_.front().channel].push_back(cycles_);
        pending_.pop_front();
    }

    if (t->m_axis_tready)
        ++ready_cycles_;
    if (held_valid_ && (!t->m_axis_tvalid || t->m_axis_tdata != held_data_))
        fail("m_axis_tdata changed or m_axis_tvalid fell while not taken");
    if (first_cycle_ && t->m_axis_tvalid)
        fail("m_axis_tvalid high in the first cycle after reset");
    held_valid_ = t->m_axis_tvalid && !t->m_axis_tready;
    held_data_ = t->m_axis_tdata;
    if (t->m_axis_tvalid && t->m_axis_tready && on_beat)
        on_beat(t->m_axis_tdata);
}

std::string Bench::port_state() const
{
    const Vtqm_top *t = top_.get();
    char text[96];
    snprintf(text, sizeof text, "s_axis_tready %d m_axis_tvalid %d pready %d pslverr %d irq %d", t->s_axis_tready,
             t->m_axis_tvalid, t->pready, t->pslverr, t->irq);
    return text;
}

std::string Bench::apb_state() const
{
    char text[80];
    snprintf(text, sizeof text, "pready %d pslverr %d prdata 0x%08x", apb_ready_, apb_error_, apb_rdata_);
    return text;
}

// -----------------------------------------------------------------------------
// APB4 master
// -----------------------------------------------------------------------------
uint32_t Bench::apb_access(bool write, uint32_t addr, uint32_t data, uint32_t strobe, bool *error)
{
    Vtqm_top *t = top_.get();
    t->psel = 1;
    t->penable = 0;
    t->pwrite = write;
    t->paddr = addr;
    t->pwdata = write ? data : (uint32_t)rng_();
    t->pstrb = write ? strobe : 0;
    t->pprot = rng_() & 7;
    cycle();

    t->penable = 1;
    for (int wait = 0;; ++wait) {
        cycle();
        if (apb_ready_) {
            apb_cycle_ = cycles_ - 1;
            break;
        }
        if (wait == 16) {
            fail("APB access without pready");
            break;
        }
    }
    if (error)
        *error = apb_error_;
    t->psel = 0;
    t->penable = 0;
    t->pwrite = rng_() & 1;
    t->paddr = (uint32_t)rng_() & 0xFFF;
    return apb_rdata_;
}

uint32_t Bench::apb_read(uint32_t addr, bool *error)
{
    return apb_access(false, addr, 0, 0, error);
}

bool Bench::apb_write(uint32_t addr, uint32_t data, uint32_t strobe)
{
    bool error = false;
    apb_access(true, addr, data, strobe, &error);
    return error;
}

}  // namespace tqm
