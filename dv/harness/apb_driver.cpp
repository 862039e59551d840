// =============================================================================
// apb_driver.cpp : APB4 manager with random idle gaps
// =============================================================================
#include "apb_driver.h"

#include "regmap.h"

namespace tb {

Apb::Apb(Bench& bench) : bench_(bench) { bench_.add_agent(this); }

// EDGE_DATA waits for the edge-table RAM, every other register answers at once
bool Apb::held_across_reset() const { return bench_.in_reset() || bench_.first_cycle_out_of_reset(); }

int Apb::allowed_waits(uint32_t addr) const { return reg::is_edge_data(addr) ? reg::kEdgeDataWaits : 0; }

// -----------------------------------------------------------------------------
// Accesses
// -----------------------------------------------------------------------------
void Apb::start(bool write, uint32_t addr, uint32_t data, bool skip_gap) {
  if (busy()) fail("APB start while an access is in progress");
  write_ = write;
  addr_ = addr;
  wdata_ = data;
  strb_ = bench_.chance(50) ? 0xF : bench_.rand32() & 0xF;
  prot_ = bench_.rand32() & 7;
  gap_ = skip_gap ? 0 : bench_.range(0, max_gap_);
  waits_ = 0;
  done_ = false;
  state_ = gap_ ? State::GAP : State::SETUP;
}

ApbResult Apb::run(bool write, uint32_t addr, uint32_t data, Resp expect) {
  start(write, addr, data);
  const uint64_t limit = uint64_t(max_gap_) + 2 + uint64_t(allowed_waits(addr)) + 1;
  const uint64_t begin = bench_.cycle();
  while (!done_) {
    if (bench_.cycle() - begin > limit)
      fail("APB %s 0x%03x did not complete within %llu cycles", write ? "write" : "read", addr,
           (unsigned long long)limit);
    bench_.step();
  }
  if (expect == Resp::OK && last_.error)
    fail("APB %s 0x%03x%s: unexpected PSLVERR", write ? "write" : "read", addr,
         write ? strf(" data 0x%08x", data).c_str() : "");
  if (expect == Resp::ERR && !last_.error)
    fail("APB %s 0x%03x%s: PSLVERR expected, access completed without error", write ? "write" : "read", addr,
         write ? strf(" data 0x%08x", data).c_str() : "");
  return last_;
}

ApbResult Apb::read(uint32_t addr, Resp expect) { return run(false, addr, 0, expect); }

ApbResult Apb::write(uint32_t addr, uint32_t data, Resp expect) { return run(true, addr, data, expect); }

// -----------------------------------------------------------------------------
// Pins
// -----------------------------------------------------------------------------
void Apb::drive() {
  Top& t = bench_.top();
  switch (state_) {
    case State::IDLE:
    case State::GAP:
      // Address and data pins carry noise while the bus is idle
      t.apb_psel = 0;
      t.apb_penable = 0;
      t.apb_pwrite = bench_.rand32() & 1;
      t.apb_paddr = bench_.rand32() & 0xFFF;
      t.apb_pwdata = bench_.rand32();
      t.apb_pstrb = bench_.rand32() & 0xF;
      t.apb_pprot = bench_.rand32() & 7;
      break;
    case State::SETUP:
    case State::ACCESS:
      t.apb_psel = 1;
      t.apb_penable = state_ == State::ACCESS;
      t.apb_pwrite = write_;
      t.apb_paddr = addr_;
      t.apb_pwdata = write_ ? wdata_ : bench_.rand32();
      t.apb_pstrb = write_ ? strb_ : 0;
      t.apb_pprot = prot_;
      break;
  }
}

void Apb::sample() {
  Top& t = bench_.top();
  switch (state_) {
    case State::IDLE:
      break;
    case State::GAP:
      if (--gap_ <= 0) state_ = State::SETUP;
      break;
    case State::SETUP:
      state_ = State::ACCESS;
      break;
    case State::ACCESS:
      if (t.apb_pready) {
        last_.error = t.apb_pslverr;
        last_.rdata = t.apb_prdata;
        last_.waits = waits_;
        last_.done_cycle = bench_.cycle();
        if (!write_ && last_.error && t.apb_prdata != 0 && !reg::is_mapped(addr_))
          fail("APB read 0x%03x: unmapped read returned 0x%08x with PSLVERR, zero expected", addr_, t.apb_prdata);
        done_ = true;
        state_ = State::IDLE;
      } else if (held_across_reset()) {
        // Sampled as a setup phase in the first cycle after reset, so no wait state
      } else if (++waits_ > allowed_waits(addr_)) {
        fail("APB %s 0x%03x: more than %d wait state(s)", write_ ? "write" : "read", addr_, allowed_waits(addr_));
      }
      break;
  }
}

void Apb::on_reset() {
  state_ = State::IDLE;
  done_ = false;
}

}  // namespace tb
