// =============================================================================
// spb_axi_tb.h : AXI4 subordinate memory for the unit testbenches
// =============================================================================
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <string>
#include <unordered_map>
#include <vector>

#include "spb_engine_tb.h"

namespace tb {

// In-order subordinate for ID 0 traffic. Write data reaches the memory only
// with an OKAY response, unless an error rule says that it lands. Error rules
// answer bursts that touch [lo, hi).
template <typename Top>
class AxiSlave {
 public:
  struct ErrorRule {
    bool write = false;
    uint64_t lo = 0;
    uint64_t hi = 0;
    int count = 1;      // bursts still to hit, negative for every burst
    int how = SLVERR;
  };

  // Write error kinds: SLVERR that misses memory, SLVERR that lands, and
  // OKAY with a non-zero BID, which lands and which the block takes as an error
  enum { SLVERR = 0, SLVERR_LANDS = 1, BAD_BID = 2 };

  AxiSlave(const std::string& test, Rng& rng) : test_(test), rng_(rng) {}

  int bp = 0;            // percent hold-off on every channel
  int max_latency = 8;   // extra cycles before data or a response
  int max_reads_seen = 0;
  bool hold_b = false;   // keep every write response back
  bool last_landed = false;   // the write passed to on_write reached memory
  std::vector<ErrorRule> rules;

  // Write burst with its response, after the B handshake
  std::function<void(uint64_t addr, int beats, bool err)> on_write;
  // Read burst on AR, with the error decision
  std::function<void(uint64_t addr, int beats, bool err)> on_read;

  void poke(uint64_t addr, const std::vector<uint8_t>& bytes) {
    for (size_t i = 0; i < bytes.size(); ++i) mem_[addr + i] = bytes[i];
  }
  uint8_t peek(uint64_t addr) const {
    auto it = mem_.find(addr);
    return it == mem_.end() ? uint8_t(0xEE) : it->second;
  }
  bool idle() const { return reads_.empty() && writes_.empty() && bresps_.empty(); }

  // Writes to [lo, hi) whose data is in and whose response is owed
  int responses_owed(uint64_t lo, uint64_t hi) const {
    int owed = 0;
    for (const Burst& b : bresps_)
      if (b.addr >= lo && b.addr < hi) ++owed;
    return owed;
  }

  void drive(Top& top, uint64_t now) {
    top.axi_arready = !chance(rng_, bp);
    top.axi_awready = !chance(rng_, bp);
    top.axi_wready = !chance(rng_, bp);
    if (!r_valid_ && !reads_.empty() && reads_.front().ready_at <= now && !chance(rng_, bp)) r_valid_ = true;
    top.axi_rvalid = r_valid_;
    if (r_valid_) {
      const Burst& rb = reads_.front();
      const uint64_t at = rb.addr + uint64_t(rb.done) * 16;
      for (int w = 0; w < 4; ++w) {
        uint32_t v = 0;
        for (int b = 0; b < 4; ++b) v |= uint32_t(peek(at + uint64_t(w * 4 + b))) << (8 * b);
        top.axi_rdata[w] = rb.err ? v ^ 0x5A5A5A5Au : v;
      }
      top.axi_rlast = rb.done == rb.beats - 1;
      top.axi_rresp = uint8_t(rb.resp);
      top.axi_rid = 0;
    }
    if (!b_valid_ && !hold_b && !bresps_.empty() && bresps_.front().ready_at <= now && !chance(rng_, bp))
      b_valid_ = true;
    top.axi_bvalid = b_valid_;
    if (b_valid_) {
      top.axi_bresp = uint8_t(bresps_.front().resp);
      top.axi_bid = bresps_.front().bad_id ? 1 : 0;
    }
  }

  void sample(Top& top, uint64_t now) {
    if (top.axi_arvalid && top.axi_arready) {
      check("read", top.axi_araddr, top.axi_arlen, top.axi_arsize, top.axi_arburst, top.axi_arid, top.axi_arcache,
            top.axi_arprot);
      Burst rb;
      rb.addr = top.axi_araddr;
      rb.beats = top.axi_arlen + 1;
      rb.ready_at = now + uint64_t(pick(rng_, 0, max_latency));
      rb.err = hit(false, rb.addr, rb.beats);
      rb.resp = rb.err ? (chance(rng_, 50) ? 2 : 3) : 0;
      reads_.push_back(rb);
      if (int(reads_.size()) > max_reads_seen) max_reads_seen = int(reads_.size());
      if (reads_.size() > 8) fail(test_, "more than eight reads outstanding");
      if (on_read) on_read(rb.addr, rb.beats, rb.err);
    }
    if (top.axi_rvalid && top.axi_rready) {
      r_valid_ = false;
      if (++reads_.front().done == reads_.front().beats) reads_.pop_front();
    }
    if (top.axi_awvalid && top.axi_awready) {
      check("write", top.axi_awaddr, top.axi_awlen, top.axi_awsize, top.axi_awburst, top.axi_awid, top.axi_awcache,
            top.axi_awprot);
      Burst wb;
      wb.addr = top.axi_awaddr;
      wb.beats = top.axi_awlen + 1;
      int how = SLVERR;
      wb.err = hit(true, wb.addr, wb.beats, &how);
      wb.resp = wb.err && how != BAD_BID ? 2 : 0;
      wb.bad_id = wb.err && how == BAD_BID;
      wb.lands = !wb.err || how != SLVERR;
      writes_.push_back(wb);
      if (writes_.size() + bresps_.size() > 9) fail(test_, "too many writes outstanding");
    }
    if (top.axi_wvalid && top.axi_wready) {
      Burst* wb = nullptr;
      for (Burst& w : writes_)
        if (w.done < w.beats) {
          wb = &w;
          break;
        }
      if (!wb) fail(test_, "write data ahead of its address");
      if (top.axi_wstrb != 0xFFFF) fail(test_, "partial write strobes");
      if (bool(top.axi_wlast) != (wb->done == wb->beats - 1)) fail(test_, "WLAST on the wrong beat");
      for (int b = 0; b < 16; ++b) wb->data.push_back(uint8_t(top.axi_wdata[b / 4] >> (8 * (b % 4))));
      if (++wb->done == wb->beats) {
        wb->ready_at = now + uint64_t(pick(rng_, 0, max_latency));
        bresps_.push_back(*wb);
        writes_.pop_front();
      }
    }
    if (top.axi_bvalid && top.axi_bready) {
      b_valid_ = false;
      const Burst done = bresps_.front();
      bresps_.pop_front();
      if (done.lands)
        for (size_t i = 0; i < done.data.size(); ++i) mem_[done.addr + i] = done.data[i];
      last_landed = done.lands;
      if (on_write) on_write(done.addr, done.beats, done.err);
    }
  }

 private:
  struct Burst {
    uint64_t addr = 0;
    int beats = 0;
    int done = 0;
    uint64_t ready_at = 0;
    bool err = false;
    bool bad_id = false;
    bool lands = true;
    int resp = 0;
    std::vector<uint8_t> data;
  };

  bool hit(bool write, uint64_t addr, int beats, int* how = nullptr) {
    const uint64_t end = addr + uint64_t(beats) * 16;
    for (ErrorRule& r : rules) {
      if (r.write != write || r.count == 0 || end <= r.lo || addr >= r.hi) continue;
      if (r.count > 0) --r.count;
      if (how) *how = r.how;
      return true;
    }
    return false;
  }

  void check(const char* ch, uint64_t addr, int len, int size, int burst, int id, int cache, int prot) {
    const std::string what = std::string(ch) + " burst";
    if (addr & 15) fail(test_, what + " not 16-byte aligned");
    if (len > 15) fail(test_, what + " longer than 16 beats");
    if (size != 4 || burst != 1 || id != 0 || cache != 3 || prot != 0) fail(test_, what + " attributes");
    if ((addr & 0xFFF) + uint64_t(len + 1) * 16 > 4096) fail(test_, what + " crosses 4 KB");
  }

  std::string test_;
  Rng& rng_;
  std::unordered_map<uint64_t, uint8_t> mem_;
  std::deque<Burst> reads_;
  std::deque<Burst> writes_;
  std::deque<Burst> bresps_;
  bool r_valid_ = false;
  bool b_valid_ = false;
};

}  // namespace tb
