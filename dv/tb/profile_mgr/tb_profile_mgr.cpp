// =============================================================================
// tb_profile_mgr.cpp : bench and entry point of the profile manager tests
// =============================================================================
#include "tb_pm.h"

#include <cstdarg>
#include <cstdlib>
#include <cstring>
#include <stdexcept>

namespace pm {

std::string g_test;
std::string g_case;
long g_count = 0;

void fail(const char* format, ...) {
  char text[1024];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  std::printf("FAIL %s: %s\n", g_test.c_str(), text);
  std::fflush(stdout);
  std::exit(1);
}

void note(const char* format, ...) {
  char text[1024];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  std::printf("%s: %s\n", g_test.c_str(), text);
  std::fflush(stdout);
}

// -----------------------------------------------------------------------------
// Wide ports
// -----------------------------------------------------------------------------
uint64_t bits(const uint32_t* words, int lsb, int width) {
  uint64_t value = 0;
  for (int b = 0; b < width; ++b) {
    const int at = lsb + b;
    value |= uint64_t((words[at / 32] >> (at % 32)) & 1u) << b;
  }
  return value;
}

Word et_word(const Vtb_profile_mgr* top, int port) {
  Word w{};
  for (int i = 0; i < kWordU32; ++i) w[i] = top->et_rsp_data[port * kWordU32 + i];
  return w;
}

// spb_prof_hdr_t, low bit first
Header acc_header(const Vtb_profile_mgr* top) {
  const uint32_t* w = top->acc_hdr.data();
  Header h{};
  h.encodable  = bits(w, 0, 1);
  h.edges      = int(bits(w, 1, 12));
  for (int rv = 0; rv < 4; ++rv) h.punct[rv] = int(bits(w, 13 + 10 * rv, 10));
  h.iter_limit = int(bits(w, 53, 6));
  h.offset     = int(bits(w, 59, 7));
  h.budget     = int(bits(w, 66, 7));
  h.nm         = int(bits(w, 73, 6));
  h.mrows      = int(bits(w, 79, 10));
  h.n          = int(bits(w, 89, 10));
  h.poly       = int(bits(w, 99, 9));
  h.m          = int(bits(w, 108, 4));
  return h;
}

int acc_k(const Vtb_profile_mgr* top) { return int(top->acc_derived & 0x3FF); }
int acc_layers(const Vtb_profile_mgr* top) { return int((top->acc_derived >> 10) & 0x3FF); }

std::string word_text(const Word& w) {
  std::string text;
  char item[16];
  for (int i = kWordU32 - 1; i >= 0; --i) {
    std::snprintf(item, sizeof item, "%08x%s", w[i], i ? "_" : "");
    text += item;
  }
  return text;
}

// -----------------------------------------------------------------------------
// Bench
// -----------------------------------------------------------------------------
Bench::Bench(VerilatedContext* context, uint64_t seed) : rng(seed), context_(context) {
  top = new Vtb_profile_mgr(context_);
  // rst_n falls before the first edge, so the asynchronous resets act at once
  top->clk = 0;
  top->rst_n = 1;
  top->eval();
  top->rst_n = 0;
  top->apb_psel = 0;
  top->apb_psel_inline = 0;
  top->apb_penable = 0;
  top->apb_pwrite = 0;
  top->apb_paddr = 0;
  top->apb_pwdata = 0;
  top->apb_pstrb = 0;
  top->apb_pprot = 0;
  top->status_in_flight = 0;
  top->status_core_idle = 1;
  top->irq_evt = 0;
  top->accepted_inc = 0;
  top->completed_inc = 0;
  top->error_info_valid = 0;
  top->error_info = 0;
  top->ring_rsp_ready = 0;
  top->ring_rsp_rdata = 0;
  top->ring_rsp_err = 0;
  top->acc_valid = 0;
  top->acc_slot = 0;
  top->acc_op = 0;
  top->rel_valid = 0;
  top->rel_copy = 0;
  top->et_req_valid = 0;
  top->et_req_copy = 0;
  top->et_req_addr = 0;
  top->eval();
}

Bench::~Bench() {
  top->final();
  delete top;
}

void Bench::assert_reset() {
  top->rst_n = 0;
  eval();
  for (int p = 0; p < kEtPorts; ++p) {
    et_pending_[p].clear();
    et_done_[p].clear();
  }
}

void Bench::release_reset() { top->rst_n = 1; }

void Bench::reset(int low_cycles) {
  assert_reset();
  for (int i = 0; i < low_cycles; ++i) step();
  release_reset();
  while (!top->rst_sync_n) step();
  reset_seen_ = true;
  shadow_free_seen = 0;
  validate_done_seen = 0;
  validate_order.clear();
}

void Bench::idle(int cycles) {
  for (int i = 0; i < cycles; ++i) step();
}

void Bench::sample(Cycle& c) {
  c.n = cycle;
  c.acc_fire = top->acc_valid && top->acc_ready;
  c.acc_slot = top->acc_slot;
  c.acc_op = top->acc_op;
  c.acc_copy = top->acc_copy;
  c.acc_gen = top->acc_gen;
  c.acc_cause = top->acc_cause;
  c.acc_ok = top->acc_ok;
  const bool offload_done = top->apb_psel && top->apb_penable && top->apb_pready;
  const bool inline_done = top->apb_psel_inline && top->apb_penable && top->apb_pready_inline;
  c.apb_done = offload_done || inline_done;
  c.apb_write = top->apb_pwrite;
  c.apb_addr = top->apb_paddr;
  c.apb_wdata = top->apb_pwdata;
  c.apb_rdata = inline_done ? top->apb_prdata_inline : top->apb_prdata;
  c.apb_err = inline_done ? top->apb_pslverr_inline : top->apb_pslverr;
  for (int p = 0; p < kRelPorts; ++p) {
    c.rel[p] = (top->rel_valid >> p) & 1;
    c.rel_copy[p] = (top->rel_copy >> (4 * p)) & 0xF;
  }
  c.shadow_free = top->shadow_free_evt;
  c.validate_done = top->validate_done_evt;
  c.apb_inline = inline_done;
  c.irq_evt = top->irq_evt;
  c.accepted_inc = top->accepted_inc;
  c.completed_inc = top->completed_inc;
  c.error_valid = top->error_info_valid;
  c.error_info = top->error_info;
  c.in_flight = top->status_in_flight;
  c.core_idle = top->status_core_idle;
  c.prof_idle = top->prof_idle;
  c.irq = top->irq;
  c.irq_inline = top->irq_inline;
  c.abort_valid = top->abort_valid;
  c.abort_ring = top->abort_ring;
  c.abort_tag = top->abort_tag;
  c.ctrl_enable = top->ctrl_enable;
  c.rst = !top->rst_n || !top->rst_sync_n || !reset_seen_;
}

void Bench::check_et() {
  if (!top->rst_n || !top->rst_sync_n || !reset_seen_) {
    for (int p = 0; p < kEtPorts; ++p) et_pending_[p].clear();
    return;
  }
  for (int p = 0; p < kEtPorts; ++p) {
    const bool valid = (top->et_req_valid >> p) & 1;
    const bool ready = (top->et_req_ready >> p) & 1;
    const bool rsp = (top->et_rsp_valid >> p) & 1;
    if (rsp) {
      if (et_pending_[p].empty()) fail("port %d response without a request (cycle %llu)", p, (unsigned long long)cycle);
      EtRead r = et_pending_[p].front();
      et_pending_[p].pop_front();
      if (r.issued + 2 != cycle)
        fail("port %d response %llu cycles after its request", p, (unsigned long long)(cycle - r.issued));
      et_done_[p].push_back({r, et_word(top, p)});
    } else if (!et_pending_[p].empty() && et_pending_[p].front().issued + 2 <= cycle) {
      fail("port %d response missing two cycles after its request", p);
    }
    if (valid && ready) {
      EtRead r;
      r.copy = (top->et_req_copy >> (4 * p)) & 0xF;
      r.addr = (top->et_req_addr >> (9 * p)) & 0x1FF;
      r.issued = cycle;
      et_pending_[p].push_back(r);
    }
  }
}

void Bench::step() {
  if (cycle >= limit) fail("watchdog: %llu cycles", (unsigned long long)cycle);
  top->clk = 0;
  eval();
  if (drive) {
    drive();
    eval();
  }

  // Ring register stub
  if (top->ring_req_valid) {
    if (ring_wait_left_ < 0) {
      ring_wait_left_ = ring_waits;
      ++ring_requests;
      ring_last_addr = top->ring_req_addr;
      ring_last_write = top->ring_req_write;
      ring_last_wdata = top->ring_req_wdata;
    }
    const bool ready = ring_wait_left_ == 0;
    top->ring_rsp_ready = ready;
    top->ring_rsp_err = ready && ring_err;
    top->ring_rsp_rdata = ready && !ring_err ? ring_rdata : 0;
    if (ready) ring_wait_left_ = -1;
    else --ring_wait_left_;
    eval();
  } else {
    top->ring_rsp_ready = 0;
    top->ring_rsp_err = 0;
    top->ring_rsp_rdata = 0;
  }
  if (top->ring_req_valid_inline) fail("Inline register block forwarded a ring access");

  Cycle c;
  sample(c);
  check_et();
  if (monitor) monitor(c);
  if (c.rst) {
    c.shadow_free = 0;
    c.validate_done = 0;
  }
  shadow_free_seen |= c.shadow_free;
  for (int s = 0; s < kSlots; ++s) {
    if ((c.validate_done >> s) & 1) {
      validate_order.push_back(s);
      last_validate_done = cycle;
    }
  }
  validate_done_seen |= c.validate_done;
  if (c.apb_done) {
    apb_result_.err = c.apb_err;
    apb_result_.rdata = c.apb_rdata;
    apb_seen_ = true;
  }

  top->clk = 1;
  eval();
  ++cycle;
}

ApbResult Bench::apb(uint32_t addr, bool write, uint32_t data, bool inline_block) {
  top->apb_psel = !inline_block;
  top->apb_psel_inline = inline_block;
  top->apb_penable = 0;
  top->apb_pwrite = write;
  top->apb_paddr = addr;
  top->apb_pwdata = write ? data : uint32_t(rng());
  top->apb_pstrb = uint8_t(rng() & 0xF);
  top->apb_pprot = uint8_t(rng() & 0x7);
  apb_seen_ = false;
  step();
  if (apb_seen_) fail("PREADY in the setup phase of 0x%03x", addr);
  top->apb_penable = 1;
  ApbResult res;
  for (;;) {
    step();
    if (apb_seen_) break;
    ++res.waits;
    if (res.waits > 64) fail("APB access to 0x%03x never completed", addr);
  }

  res.err = apb_result_.err;
  res.rdata = apb_result_.rdata;

  // Wait states: none, except accepted EDGE_DATA accesses (at most four) and
  // whatever the ring front end adds
  const bool ring = !inline_block && addr >= SPB_RING_BASE && addr < SPB_RING_BASE + SPB_RING_STRIDE * SPB_RING_COUNT;
  const bool edge_data = addr >= SPB_SLOT_BASE && addr < SPB_SLOT_BASE + SPB_SLOT_STRIDE * kSlots &&
                         (addr - SPB_SLOT_BASE) % SPB_SLOT_STRIDE == SPB_SLOT_EDGE_DATA;
  if (edge_data && !res.err) {
    if (res.waits > 4) fail("EDGE_DATA access at 0x%03x took %d wait states", addr, res.waits);
    edge_data_waits = std::max(edge_data_waits, res.waits);
  } else if (!ring && res.waits != 0) {
    fail("access to 0x%03x took %d wait states", addr, res.waits);
  }
  top->apb_psel = 0;
  top->apb_psel_inline = 0;
  top->apb_penable = 0;
  top->apb_paddr = uint32_t(rng() & 0xFFC);
  top->apb_pwdata = uint32_t(rng());
  return res;
}

uint32_t Bench::rd(uint32_t addr) {
  ApbResult r = apb(addr, false, 0);
  if (r.err) fail("read of 0x%03x refused", addr);
  return r.rdata;
}

void Bench::wr(uint32_t addr, uint32_t data) {
  ApbResult r = apb(addr, true, data);
  if (r.err) fail("write of 0x%08x to 0x%03x refused", data, addr);
}

// -----------------------------------------------------------------------------
// Jobs
// -----------------------------------------------------------------------------
Bench::Accept Bench::accept(int slot, int op) {
  top->acc_valid = 1;
  top->acc_slot = slot;
  top->acc_op = op;
  Accept a;
  for (int i = 0;; ++i) {
    top->clk = 0;
    eval();
    if (top->acc_ready) {
      a.copy = top->acc_copy;
      a.gen = top->acc_gen;
      a.cause = top->acc_cause;
      a.ok = top->acc_ok;
      step();
      break;
    }
    step();
    if (i > 1000) fail("acceptance on slot %d never ready", slot);
  }
  top->acc_valid = 0;
  return a;
}

void Bench::release(int copy) {
  top->rel_valid = 1;
  top->rel_copy = uint8_t(copy & 0xF);
  step();
  top->rel_valid = 0;
}

void Bench::release_two(int copy0, int copy1) {
  top->rel_valid = 3;
  top->rel_copy = uint8_t((copy0 & 0xF) | ((copy1 & 0xF) << 4));
  step();
  top->rel_valid = 0;
}

// -----------------------------------------------------------------------------
// Edge table reads
// -----------------------------------------------------------------------------
Word Bench::read_word(int copy, int addr, int port) {
  const uint8_t bit = uint8_t(1u << port);
  top->et_req_valid |= bit;
  top->et_req_copy = uint16_t((top->et_req_copy & ~(0xFu << (4 * port))) | (uint32_t(copy) << (4 * port)));
  top->et_req_addr = (top->et_req_addr & ~(0x1FFu << (9 * port))) | (uint32_t(addr) << (9 * port));
  for (int i = 0;; ++i) {
    top->clk = 0;
    eval();
    const bool ready = (top->et_req_ready >> port) & 1;
    step();
    if (ready) break;
    if (i > 1000) fail("port %d read of copy %d never granted", port, copy);
  }
  top->et_req_valid &= uint8_t(~bit);
  while (et_done_[port].empty()) step();
  Word w = et_done_[port].front().second;
  et_done_[port].pop_front();
  return w;
}

std::vector<Word> Bench::read_copy(int copy, int port) {
  std::vector<Word> image(kEtabDepth);
  const uint8_t bit = uint8_t(1u << port);
  int next = 0;
  int got = 0;
  top->et_req_copy = uint16_t((top->et_req_copy & ~(0xFu << (4 * port))) | (uint32_t(copy) << (4 * port)));
  while (got < kEtabDepth) {
    if (next < kEtabDepth) {
      top->et_req_valid |= bit;
      top->et_req_addr = (top->et_req_addr & ~(0x1FFu << (9 * port))) | (uint32_t(next) << (9 * port));
    } else {
      top->et_req_valid &= uint8_t(~bit);
    }
    top->clk = 0;
    eval();
    const bool fire = ((top->et_req_valid & top->et_req_ready) >> port) & 1;
    step();
    if (fire) ++next;
    while (!et_done_[port].empty()) {
      const auto& item = et_done_[port].front();
      if (item.first.copy != copy) fail("port %d answered for copy %d", port, item.first.copy);
      image[item.first.addr] = item.second;
      ++got;
      et_done_[port].pop_front();
    }
  }
  top->et_req_valid &= uint8_t(~bit);
  return image;
}

// -----------------------------------------------------------------------------
// Slots
// -----------------------------------------------------------------------------
void Bench::write_header(int slot, const spb::Profile& prof) {
  const auto regs = spb::header_regs(prof);
  for (int r = 0; r < spb::HDR_COUNT; ++r) slot_wr(slot, SPB_SLOT_FIELD + 4u * uint32_t(r), regs[r]);
}

void Bench::load(int slot, const spb::Profile& prof) {
  write_header(slot, prof);
  slot_wr(slot, SPB_SLOT_EDGE_PTR, 0);
  for (uint32_t x : prof.entry) slot_wr(slot, SPB_SLOT_EDGE_DATA, x);
}

int Bench::wait_validate(int slot, uint64_t max_cycles) {
  const uint64_t start = cycle;
  while (!((validate_done_seen >> slot) & 1)) {
    step();
    if (cycle - start > max_cycles) fail("validation of slot %d did not end", slot);
  }
  validate_done_seen &= uint8_t(~(1u << slot));
  return int(last_validate_done - start);
}

// -----------------------------------------------------------------------------
// Model helpers
// -----------------------------------------------------------------------------
std::string case_dir() { return "dv/tests/cases/"; }

spb::Profile load_case(const std::string& name) {
  try {
    return spb::read_prof(case_dir() + name);
  } catch (const std::exception& error) {
    fail("%s", error.what());
  }
}

// Edge words up to the last edge (entries above E are not part of the table),
// column weight words and mask words
void compare_image(const std::string& what, const std::vector<Word>& got, const spb::Derived& der,
                   int edges) {
  if (der.image.size() != size_t(kEtabDepth)) fail("%s: model has no image", what.c_str());
  const int edge_words = (edges + 7) / 8;
  auto check = [&](int addr, uint32_t lane_mask) {
    for (int i = 0; i < kWordU32; ++i) {
      if (!((lane_mask >> i) & 1)) continue;
      if (got[addr][i] != der.image[addr][i])
        fail("%s: word %d entry %d is %08x, model %08x", what.c_str(), addr, i, got[addr][i], der.image[addr][i]);
    }
  };
  for (int w = 0; w < edge_words; ++w) {
    const int valid = std::min(8, edges - 8 * w);
    check(w, (1u << valid) - 1);
  }
  for (int w = spb::kEtabCwtBase; w < spb::kEtabCwtBase + 6; ++w) check(w, 0xFF);
  for (int w = spb::kEtabMaskBase; w < spb::kEtabMaskBase + 8; ++w) check(w, 0xFF);
}

}  // namespace pm

// -----------------------------------------------------------------------------
// Entry point
// -----------------------------------------------------------------------------
int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->randReset(2);

  uint64_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    const char* arg = argv[i];
    if (!std::strncmp(arg, "+test=", 6)) pm::g_test = arg + 6;
    if (!std::strncmp(arg, "+case=", 6)) pm::g_case = arg + 6;
    if (!std::strncmp(arg, "+count=", 7)) pm::g_count = std::strtol(arg + 7, nullptr, 0);
    if (!std::strncmp(arg, "+verilator+seed+", 16)) seed = std::strtoull(arg + 16, nullptr, 0);
  }
  if (pm::g_test.empty()) {
    pm::g_test = "profile_mgr";
    pm::fail("no +test= given");
  }

  const pm::TestEntry* entry = nullptr;
  for (const auto& t : pm::tests())
    if (pm::g_test == t.name) entry = &t;
  if (!entry) pm::fail("unknown test");

  {
    pm::Bench bench(context.get(), seed);
    entry->fn(bench);
    bench.monitor = nullptr;
    bench.drive = nullptr;
    bench.idle(4);
  }
  if (context->gotError()) pm::fail("simulation reported an error");
  const std::string label = pm::g_case.empty() ? pm::g_test : pm::g_test + " " + pm::g_case;
  std::printf("PASS %s\n", label.c_str());
  return 0;
}
