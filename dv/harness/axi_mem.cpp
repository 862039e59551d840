// =============================================================================
// axi_mem.cpp : AXI4 subordinate memory with latency and error injection
// =============================================================================
#if defined(SPB_BUILD_OFFLOAD)

#include "axi_mem.h"

#include <algorithm>

namespace tb {

namespace {

constexpr uint64_t kPageBytes = 4096;
constexpr int kAxiSize16 = 4;
constexpr int kAxiBurstIncr = 1;
constexpr int kAxiCache = 0x3;
// Twice the design's own limit, so a read or write beyond it can be seen
constexpr int kMaxOutstanding = 16;

}  // namespace

AxiMem::AxiMem(Bench& bench) : bench_(bench) { bench_.add_agent(this); }

// -----------------------------------------------------------------------------
// Backdoor
// -----------------------------------------------------------------------------
uint8_t* AxiMem::byte_at(uint64_t addr) {
  const uint64_t page = addr / kPageBytes;
  auto it = pages_.find(page);
  if (it == pages_.end()) {
    // Untouched memory holds a pattern that depends on the address only
    std::vector<uint8_t> fresh(kPageBytes);
    uint64_t x = page * 0x9E3779B97F4A7C15ull + 0x1234567ull;
    for (auto& b : fresh) {
      x ^= x << 13, x ^= x >> 7, x ^= x << 17;
      b = uint8_t(x);
    }
    it = pages_.emplace(page, std::move(fresh)).first;
  }
  return &it->second[addr % kPageBytes];
}

void AxiMem::poke(uint64_t addr, const std::vector<uint8_t>& bytes) {
  for (size_t i = 0; i < bytes.size(); ++i) *byte_at(addr + i) = bytes[i];
}

void AxiMem::poke32(uint64_t addr, uint32_t value) {
  for (int i = 0; i < 4; ++i) *byte_at(addr + i) = uint8_t(value >> (8 * i));
}

std::vector<uint8_t> AxiMem::peek(uint64_t addr, size_t count) {
  std::vector<uint8_t> out(count);
  for (size_t i = 0; i < count; ++i) out[i] = *byte_at(addr + i);
  return out;
}

uint32_t AxiMem::peek32(uint64_t addr) {
  uint32_t v = 0;
  for (int i = 0; i < 4; ++i) v |= uint32_t(*byte_at(addr + i)) << (8 * i);
  return v;
}

void AxiMem::fill_random(uint64_t addr, size_t count) {
  for (size_t i = 0; i < count; ++i) *byte_at(addr + i) = uint8_t(bench_.rand32());
}

// -----------------------------------------------------------------------------
// Regions and errors
// -----------------------------------------------------------------------------
void AxiMem::allow_read(uint64_t lo, uint64_t hi, const std::string& name) { read_regions_.push_back({lo, hi, name}); }

void AxiMem::allow_write(uint64_t lo, uint64_t hi, const std::string& name) {
  write_regions_.push_back({lo, hi, name});
}

void AxiMem::clear_regions() {
  read_regions_.clear();
  write_regions_.clear();
}

bool AxiMem::in_regions(const std::vector<AxiRegion>& regions, uint64_t lo, uint64_t hi) const {
  for (const AxiRegion& r : regions)
    if (lo >= r.lo && hi <= r.hi) return true;
  return false;
}

int AxiMem::error_for(bool write, uint64_t lo, uint64_t hi, uint64_t number, int* id, bool* land) {
  *id = 0;
  if (land) *land = false;
  for (AxiErrorRule& rule : errors_) {
    if (rule.write != write || rule.count == 0) continue;
    if (lo >= rule.hi || hi <= rule.lo) continue;
    if (rule.burst >= 0 && uint64_t(rule.burst) != number) continue;
    if (rule.count > 0) --rule.count;
    *id = rule.id;
    if (land) *land = rule.land;
    return rule.resp;
  }
  return kAxiRespOkay;
}

bool AxiMem::writes_pending(uint64_t lo, uint64_t hi) const {
  for (const Burst& b : pending_)
    if (b.addr < hi && b.addr + uint64_t(b.beats) * kAxiBeatBytes > lo) return true;
  return false;
}

bool AxiMem::idle() const {
  return reads_.empty() && writes_.empty() && responses_.empty() && early_w_.empty() && pending_.empty();
}

int AxiMem::latency() {
  if (bench_.chance(50)) return min_latency + bench_.range(0, std::min(2, max_latency));
  return min_latency + bench_.range(0, max_latency);
}

// -----------------------------------------------------------------------------
// Protocol checks
// -----------------------------------------------------------------------------
void AxiMem::check_address(const char* channel, uint64_t addr, int len, int size, int burst, int id, int cache,
                           int prot) {
  if (id != 0) fail("AXI %s: ID %d, 0 expected", channel, id);
  if (size != kAxiSize16) fail("AXI %s 0x%010llx: AxSIZE %d, 4 expected", channel, (unsigned long long)addr, size);
  if (burst != kAxiBurstIncr) fail("AXI %s 0x%010llx: AxBURST %d, INCR expected", channel, (unsigned long long)addr, burst);
  if (len >= kAxiMaxBeats)
    fail("AXI %s 0x%010llx: %d beats, at most %d allowed", channel, (unsigned long long)addr, len + 1, kAxiMaxBeats);
  if (cache != kAxiCache) fail("AXI %s 0x%010llx: AxCACHE 0x%x, 0x3 expected", channel, (unsigned long long)addr, cache);
  if (prot != 0) fail("AXI %s 0x%010llx: AxPROT %d, 0 expected", channel, (unsigned long long)addr, prot);
  const uint64_t first = addr & ~uint64_t(kAxiBeatBytes - 1);
  const uint64_t last = first + uint64_t(len) * kAxiBeatBytes;
  if (first / kPageBytes != last / kPageBytes)
    fail("AXI %s 0x%010llx len %d crosses a 4 KB boundary", channel, (unsigned long long)addr, len + 1);
}

void AxiMem::check_stable(Held& held, bool valid, bool ready, const std::vector<uint64_t>& payload,
                          const char* channel) {
  if (held.valid) {
    if (!valid) fail("AXI %s: VALID dropped before READY", channel);
    if (payload != held.payload) fail("AXI %s: payload changed while VALID and not READY", channel);
  }
  held.valid = valid && !ready;
  held.payload = payload;
}

// -----------------------------------------------------------------------------
// Pins
// -----------------------------------------------------------------------------
void AxiMem::drive() {
  Top& t = bench_.top();
  const uint64_t now = bench_.cycle();

  t.axi_arready = int(reads_.size()) < kMaxOutstanding && !bench_.chance(traffic.ready_stall);
  t.axi_awready = int(writes_.size() + responses_.size()) < kMaxOutstanding && !bench_.chance(traffic.ready_stall);
  t.axi_wready = !bench_.chance(traffic.ready_stall);

  // Read data; a presented beat stays until it is taken
  const bool gated = !reads_.empty() && read_gate &&
                     read_gate(reads_.front().addr, reads_.front().addr + uint64_t(reads_.front().beats) * kAxiBeatBytes);
  if (!r_valid_ && !reads_.empty() && !hold_reads_ && !gated && reads_.front().ready_at <= now &&
      !bench_.chance(traffic.valid_gap)) {
    const Burst& b = reads_.front();
    const uint64_t beat_addr = b.addr + uint64_t(b.done) * kAxiBeatBytes;
    for (int w = 0; w < 4; ++w) r_data_[w] = peek32(beat_addr + 4 * w);
    r_valid_ = true;
  }
  t.axi_rvalid = r_valid_;
  t.axi_rid = r_valid_ ? reads_.front().id : 0;
  if (r_valid_) {
    const Burst& b = reads_.front();
    for (int w = 0; w < 4; ++w) t.axi_rdata[w] = r_data_[w];
    t.axi_rresp = b.resp;
    t.axi_rlast = b.done + 1 == b.beats;
  } else {
    for (int w = 0; w < 4; ++w) t.axi_rdata[w] = bench_.rand32();
    t.axi_rresp = bench_.rand32() & 3;
    t.axi_rlast = bench_.rand32() & 1;
  }

  // Write response
  const bool write_gated =
      !responses_.empty() && write_gate &&
      write_gate(responses_.front().addr, responses_.front().addr + uint64_t(responses_.front().beats) * kAxiBeatBytes);
  if (!b_valid_ && !responses_.empty() && !hold_writes_ && !write_gated && responses_.front().ready_at <= now &&
      !bench_.chance(traffic.valid_gap))
    b_valid_ = true;
  t.axi_bvalid = b_valid_;
  t.axi_bid = b_valid_ ? responses_.front().id : 0;
  t.axi_bresp = b_valid_ ? responses_.front().resp : bench_.rand32() & 3;

  if (bench_.in_reset()) {
    t.axi_arready = bench_.chance(50);
    t.axi_awready = bench_.chance(50);
    t.axi_wready = bench_.chance(50);
  }
}

void AxiMem::sample() {
  Top& t = bench_.top();
  if (bench_.in_reset()) return;

  // Stability of the manager's channels
  check_stable(ar_held_, t.axi_arvalid, t.axi_arready,
               {uint64_t(t.axi_araddr), t.axi_arlen, t.axi_arsize, t.axi_arburst, t.axi_arid, t.axi_arcache,
                t.axi_arprot},
               "AR");
  check_stable(aw_held_, t.axi_awvalid, t.axi_awready,
               {uint64_t(t.axi_awaddr), t.axi_awlen, t.axi_awsize, t.axi_awburst, t.axi_awid, t.axi_awcache,
                t.axi_awprot},
               "AW");
  check_stable(w_held_, t.axi_wvalid, t.axi_wready,
               {t.axi_wdata[0], t.axi_wdata[1], t.axi_wdata[2], t.axi_wdata[3], t.axi_wstrb, t.axi_wlast}, "W");

  // Read address
  if (t.axi_arvalid && t.axi_arready) {
    const uint64_t addr = t.axi_araddr;
    check_address("AR", addr, t.axi_arlen, t.axi_arsize, t.axi_arburst, t.axi_arid, t.axi_arcache, t.axi_arprot);
    Burst b;
    b.raw_addr = addr;
    b.addr = addr & ~uint64_t(kAxiBeatBytes - 1);
    b.beats = t.axi_arlen + 1;
    const uint64_t hi = b.addr + uint64_t(b.beats) * kAxiBeatBytes;
    if (!in_regions(read_regions_, std::max(addr, b.addr), hi))
      fail("AXI read 0x%010llx, %d beats, outside every buffer", (unsigned long long)addr, b.beats);
    b.resp = error_for(false, b.addr, hi, read_bursts, &b.id);
    b.ready_at = bench_.cycle() + 1 + latency();
    reads_.push_back(b);
    ++read_bursts;
  }

  // Read data
  if (r_valid_ && t.axi_rready) {
    Burst& b = reads_.front();
    r_valid_ = false;
    if (++b.done == b.beats) {
      Burst finished = b;
      reads_.pop_front();
      if (on_read_done) on_read_done(finished.raw_addr, finished.beats, finished.resp);
    }
  }

  // Write address
  if (t.axi_awvalid && t.axi_awready) {
    const uint64_t addr = t.axi_awaddr;
    check_address("AW", addr, t.axi_awlen, t.axi_awsize, t.axi_awburst, t.axi_awid, t.axi_awcache, t.axi_awprot);
    Burst b;
    b.raw_addr = addr;
    b.addr = addr & ~uint64_t(kAxiBeatBytes - 1);
    b.beats = t.axi_awlen + 1;
    b.resp = error_for(true, b.addr, b.addr + uint64_t(b.beats) * kAxiBeatBytes, write_bursts, &b.id, &b.land);
    writes_.push_back(b);
    pending_.push_back(b);
    ++write_bursts;
    if (on_aw) on_aw(b.raw_addr, b.beats);
    while (!early_w_.empty() && !writes_.empty()) {
      WBeat beat = early_w_.front();
      early_w_.pop_front();
      apply_w(beat);
    }
  }

  // Write data
  if (t.axi_wvalid && t.axi_wready) {
    WBeat beat;
    for (int i = 0; i < kAxiBeatBytes; ++i) beat.data[i] = uint8_t(t.axi_wdata[i / 4] >> (8 * (i % 4)));
    beat.strb = t.axi_wstrb;
    beat.last = t.axi_wlast;
    if (writes_.empty()) {
      if (early_w_.size() >= size_t(kAxiMaxBeats * kMaxOutstanding)) fail("AXI W: too many beats ahead of AW");
      early_w_.push_back(beat);
    } else {
      apply_w(beat);
    }
  }

  // Write response
  if (b_valid_ && t.axi_bready) {
    b_valid_ = false;
    Burst b = responses_.front();
    responses_.pop_front();
    for (auto it = pending_.begin(); it != pending_.end(); ++it)
      if (it->raw_addr == b.raw_addr && it->beats == b.beats) {
        pending_.erase(it);
        break;
      }
    if (on_write_done) on_write_done(b.raw_addr, b.beats, b.resp);
  }
}

void AxiMem::apply_w(const WBeat& beat) {
  Burst& b = writes_.front();
  const uint64_t beat_addr = b.addr + uint64_t(b.done) * kAxiBeatBytes;
  const bool last = b.done + 1 == b.beats;
  if (beat.last != last)
    fail("AXI W 0x%010llx beat %d of %d: WLAST %d", (unsigned long long)b.raw_addr, b.done + 1, b.beats,
         int(beat.last));

  // Every data write covers whole beats
  if (beat.strb != 0xFFFF)
    fail("AXI W 0x%010llx beat %d: WSTRB 0x%04x, whole beats expected", (unsigned long long)b.raw_addr, b.done,
         beat.strb);
  if (!in_regions(write_regions_, beat_addr, beat_addr + kAxiBeatBytes))
    fail("AXI write 0x%010llx outside every buffer", (unsigned long long)beat_addr);
  if (b.resp == kAxiRespOkay || b.land)
    for (int i = 0; i < kAxiBeatBytes; ++i)
      if (beat.strb >> i & 1) *byte_at(beat_addr + i) = beat.data[i];

  if (++b.done == b.beats) {
    b.ready_at = bench_.cycle() + 1 + latency();
    responses_.push_back(b);
    writes_.pop_front();
  }
}

void AxiMem::on_reset() {
  // Transfers in flight are abandoned along with the design's
  reads_.clear();
  writes_.clear();
  responses_.clear();
  early_w_.clear();
  pending_.clear();
  r_valid_ = false;
  b_valid_ = false;
  ar_held_ = Held();
  aw_held_ = Held();
  w_held_ = Held();
  read_bursts = 0;
  write_bursts = 0;
}

}  // namespace tb

#endif
