// =============================================================================
// env.cpp : register model, profile loader and job traffic
// =============================================================================
#include "env.h"

#include <algorithm>
#include <cmath>
#include <map>

#include "regmap.h"
#if defined(SPB_BUILD_OFFLOAD)
#include "axi_mem.h"
#else
#include "axis_sink.h"
#include "axis_source.h"
#endif

namespace tb {

namespace {

constexpr uint64_t kOutBufferBytes = 512;     // K.m bits at most
constexpr uint64_t kHarqBufferBytes = 4096;   // N.m LLRs at most

uint64_t round_up(uint64_t value, uint64_t align) { return (value + align - 1) / align * align; }

}  // namespace

Env::Env(Bench& b) : bench(b), apb(b.apb()), sb(b) {
  for (int s = 0; s < kSlots; ++s) slot[s] = spb::SlotModel(s);
  sb.on_complete = [this](const Expected& e) {
    slot[e.job.slot & 7].release(e.copy);
    if (slot[e.job.slot & 7].take_shadow_free()) {
      shadow_free_expect |= 1u << (e.job.slot & 7);
      irq_expect |= 1u << SPB_IRQ_SHADOW_FREE;
    }
    irq_expect |= 1u << SPB_IRQ_COMPLETION;
    last_progress_ = bench.cycle();
  };

#if defined(SPB_BUILD_OFFLOAD)
  next_addr_ = (uint64_t(bench.range(1, 0xF0)) << 32) | (uint64_t(bench.rand32()) & 0xFFF00000ull);
  bench.mem().on_aw = [this](uint64_t addr, int beats) { on_record_aw(addr, beats); };
  bench.mem().on_write_done = [this](uint64_t addr, int beats, int resp) { on_record_done(addr, beats, resp); };
#else
  bench.sink().on_packet = [this](const std::vector<uint64_t>& packet, uint64_t cycle) {
    const Expected& e = sb.check_packet(packet, cycle);
    (void)e;
  };
#endif
}

// -----------------------------------------------------------------------------
// Slot registers
// -----------------------------------------------------------------------------
ApbResult Env::slot_write(int s, uint32_t offset, uint32_t data) {
  const spb::ApbResult want = slot[s].write(offset, data);
  ApbResult got = apb.write(reg::slot(s, offset), data, want.error ? Resp::ERR : Resp::OK);
  if (slot[s].take_shadow_free()) {
    shadow_free_expect |= 1u << s;
    irq_expect |= 1u << SPB_IRQ_SHADOW_FREE;
  }
  return got;
}

uint32_t Env::slot_read(int s, uint32_t offset) {
  const spb::ApbResult want = slot[s].read(offset);
  const ApbResult got = apb.read(reg::slot(s, offset), want.error ? Resp::ERR : Resp::OK);
  if ((got.rdata & want.known) != (want.rdata & want.known))
    fail("slot %d register 0x%02x reads 0x%08x, expected 0x%08x (bits 0x%08x)", s, offset, got.rdata, want.rdata,
         want.known);
  return got.rdata;
}

void Env::check_slot(int s, const std::string& when) {
  static const uint32_t offsets[] = {SPB_SLOT_STATUS, SPB_SLOT_REFCNT, SPB_SLOT_FIELD,  SPB_SLOT_SIZE,
                                     SPB_SLOT_DECODE, SPB_SLOT_PUNCT01, SPB_SLOT_PUNCT23, SPB_SLOT_EDGES,
                                     SPB_SLOT_EDGE_PTR, SPB_SLOT_LAYERS};
  for (uint32_t offset : offsets) {
    const spb::ApbResult want = slot[s].read(offset);
    const ApbResult got = apb.read(reg::slot(s, offset), want.error ? Resp::ERR : Resp::OK);
    if ((got.rdata & want.known) != (want.rdata & want.known))
      fail("%s: slot %d register 0x%02x reads 0x%08x, expected 0x%08x", when.c_str(), s, offset, got.rdata,
           want.rdata);
  }
}

// -----------------------------------------------------------------------------
// Profile loader
// -----------------------------------------------------------------------------
void Env::write_profile(int s, const spb::Profile& prof) {
  const auto regs = spb::header_regs(prof);
  static const uint32_t header[spb::HDR_COUNT] = {SPB_SLOT_FIELD,   SPB_SLOT_SIZE,    SPB_SLOT_DECODE,
                                                  SPB_SLOT_PUNCT01, SPB_SLOT_PUNCT23, SPB_SLOT_EDGES};
  for (int i = 0; i < spb::HDR_COUNT; ++i) slot_write(s, header[i], regs[i]);
  slot_write(s, SPB_SLOT_EDGE_PTR, 0);
  for (uint32_t entry : prof.entry) slot_write(s, SPB_SLOT_EDGE_DATA, entry & 0xFFFFFu);
}

// Returns the profile cause the design reported
int Env::validate(int s, uint64_t max_cycles) {
  request_validation(s);
  return await_validation(s, max_cycles);
}

void Env::request_validation(int s) {
  apb.wr(SPB_VALIDATE_DONE, 1u << s);
  validate_done_expect &= ~(1u << s);
  const ApbResult cmd = slot_write(s, SPB_SLOT_CMD, SPB_SLOT_CMD_VALIDATE);
  if (cmd.error) fail("slot %d: VALIDATE refused", s);
}

int Env::await_validation(int s, uint64_t max_cycles) {
  const uint64_t start = bench.cycle();
  while (!(apb.rd(SPB_VALIDATE_DONE) >> s & 1)) {
    if (bench.cycle() - start > max_cycles)
      fail("slot %d: VALIDATE_DONE not set within %llu cycles of VALIDATE", s, (unsigned long long)max_cycles);
  }
  slot[s].finish_validation();
  if (slot[s].take_validate_done()) {
    validate_done_expect |= 1u << s;
    irq_expect |= 1u << SPB_IRQ_VALIDATE_DONE;
  }
  if (slot[s].take_shadow_free()) {
    shadow_free_expect |= 1u << s;
    irq_expect |= 1u << SPB_IRQ_SHADOW_FREE;
  }
  check_slot(s, strf("slot %d after validation", s));

  const uint32_t status = apb.rd(reg::slot(s, SPB_SLOT_STATUS));
  const uint32_t state = SPB_GET(status, SPB_SLOT_STATUS_SHADOW_STATE);
  return state == SPB_SHADOW_BAD ? int(SPB_GET(status, SPB_SLOT_STATUS_SHADOW_CAUSE)) : int(SPB_PROF_OK);
}

void Env::commit(int s) {
  const ApbResult r = slot_write(s, SPB_SLOT_CMD, SPB_SLOT_CMD_COMMIT);
  if (r.error) fail("slot %d: COMMIT refused", s);
}

void Env::load(int s, const spb::Profile& prof) {
  write_profile(s, prof);
  validate(s);
  commit(s);
  check_slot(s, strf("slot %d after commit of %s", s, prof.name.c_str()));
}

void Env::forget_state() {
  for (auto& s : slot) s.reset();
  sb.reset();
  irq_expect = 0;
  shadow_free_expect = 0;
  validate_done_expect = 0;
  for (auto& g : ring) g = Ring();
}

void Env::clear_w1c() {
  apb.wr(SPB_SHADOW_FREE, SPB_SLOT_MASK_ALL);
  apb.wr(SPB_VALIDATE_DONE, SPB_SLOT_MASK_ALL);
  apb.wr(SPB_IRQ_STATUS, SPB_IRQ_MASK_ALL);
  shadow_free_expect = 0;
  validate_done_expect = 0;
  irq_expect = 0;
}

// -----------------------------------------------------------------------------
// Jobs
// -----------------------------------------------------------------------------
void Env::enable(bool on) { apb.wr(SPB_CTRL, on ? SPB_CTRL_ENABLE : 0); }

uint64_t Env::burst_header(const spb::Job& job) {
  auto field = [](uint64_t value, int shift, uint64_t mask) { return value << shift & mask; };
  return field(uint64_t(job.tag), SPB_BURST_TAG_SHIFT, SPB_BURST_TAG_MASK) |
         field(uint64_t(job.slot), SPB_BURST_SLOT_SHIFT, SPB_BURST_SLOT_MASK) |
         field(uint64_t(job.rv), SPB_BURST_RV_SHIFT, SPB_BURST_RV_MASK) |
         field(uint64_t(job.harq), SPB_BURST_HARQ_SHIFT, SPB_BURST_HARQ_MASK) |
         (job.new_data ? SPB_BURST_NEW_DATA : 0) |
         field(uint64_t(job.length), SPB_BURST_LLR_COUNT_SHIFT, SPB_BURST_LLR_COUNT_MASK);
}

#if defined(SPB_BUILD_INLINE)

void Env::send(const spb::Job& job, int ring_index, int beats) {
  (void)ring_index;
  AxisBurst burst;
  burst.header = burst_header(job);
  burst.llr = job.input;
  burst.beats = beats;
  spb::Job model_job = job;
  const int announced = (job.length + kLlrsPerBeat - 1) / kLlrsPerBeat;
  if (beats >= 0 && beats != announced) model_job.burst_mismatch = true;
  burst.on_accept = [this, model_job](uint64_t) {
    sb.accept(model_job, slot[model_job.slot & 7].accept(), 0);
    last_progress_ = bench.cycle();
  };
  const size_t index = input_arrived.size();
  input_arrived.push_back(0);
  input_offered.push_back(0);
  burst.on_offer = [this, index](uint64_t cycle) { input_offered[index] = cycle; };
  burst.on_done = [this, index](uint64_t cycle) { input_arrived[index] = cycle; };
  bench.source().push(std::move(burst));
}

Env::Posted Env::post(const spb::Job&, int) { fail("post: no rings in the Inline build"); }
Env::Posted Env::write_descriptor(const spb::Job&, int) { fail("post: no rings in the Inline build"); }
void Env::doorbell(int) {}
Expected& Env::accept_posted(const Posted&, const spb::CopyView&) { fail("accept_posted: no rings in the Inline build"); }
void Env::service_rings() {}
void Env::on_record_aw(uint64_t, int) {}
void Env::note_read(uint64_t, int) {}
void Env::on_record_done(uint64_t, int, int) {}
void Env::check_before_record(int, const Expected&) {}
void Env::restart_ring(int, uint32_t) { fail("restart_ring: no rings in the Inline build"); }
int Env::ring_of_cq(uint64_t) const { return -1; }
void Env::setup_ring(int, int, int, int) { fail("setup_ring: no rings in the Inline build"); }
uint64_t Env::alloc(uint64_t, uint64_t, uint64_t) { fail("alloc: no system memory in the Inline build"); }

#else

uint64_t Env::alloc(uint64_t bytes, uint64_t align, uint64_t misalign) {
  uint64_t addr = round_up(next_addr_ + uint64_t(bench.range(0, 200)), align) + misalign;
  next_addr_ = addr + bytes;
  bench.mem().fill_random(addr, bytes);
  return addr;
}

void Env::setup_ring(int r, int sq_log2, int cq_log2, int priority) {
  Ring& g = ring[r];
  g = Ring();
  g.sq_log2 = sq_log2;
  g.cq_log2 = cq_log2;
  g.priority = priority;
  g.sq_base = alloc(uint64_t(SPB_DESC_BYTES) << sq_log2, SPB_DESC_BYTES);
  g.cq_base = alloc(uint64_t(SPB_CPL_BYTES) << cq_log2, SPB_CPL_BYTES);
  bench.mem().allow_read(g.sq_base, g.sq_base + (uint64_t(SPB_DESC_BYTES) << sq_log2), strf("ring %d submissions", r));
  bench.mem().allow_write(g.cq_base, g.cq_base + (uint64_t(SPB_CPL_BYTES) << cq_log2), strf("ring %d completions", r));

  auto ring_write = [&](uint32_t offset, uint32_t value) {
    if (apb.write(reg::ring(r, offset), value, Resp::ANY).error)
      fail("ring %d setup: write of 0x%08x to ring register 0x%02x refused with PSLVERR, no job can be submitted", r,
           value, offset);
  };
  ring_write(SPB_RING_SQ_BASE_LO, uint32_t(g.sq_base));
  ring_write(SPB_RING_SQ_BASE_HI, uint32_t(g.sq_base >> 32));
  ring_write(SPB_RING_SQ_SIZE, uint32_t(sq_log2));
  ring_write(SPB_RING_CQ_BASE_LO, uint32_t(g.cq_base));
  ring_write(SPB_RING_CQ_BASE_HI, uint32_t(g.cq_base >> 32));
  ring_write(SPB_RING_CQ_SIZE, uint32_t(cq_log2));
  g.sq_tail = apb.rd(reg::ring(r, SPB_RING_SQ_TAIL));
  g.cq_head = apb.rd(reg::ring(r, SPB_RING_CQ_HEAD));
  g.cq_next = apb.rd(reg::ring(r, SPB_RING_CQ_TAIL));
  g.cq_aw = g.cq_next;
  if (g.sq_tail != 0 || g.cq_head != 0 || g.cq_next != 0)
    fail("ring %d: indices after reset are SQ_TAIL %u CQ_HEAD %u CQ_TAIL %u, zero expected", r, g.sq_tail, g.cq_head,
         g.cq_next);
  ring_write(SPB_RING_CTRL, SPB_RING_CTRL_ENABLE | SPB_SET(SPB_RING_CTRL_PRIORITY, priority));
  g.enabled = true;
}

void Env::send(const spb::Job& job, int r, int beats) {
  (void)beats;
  // The copy is the one active now; tests commit nothing while jobs wait
  const Posted posted = write_descriptor(job, r);
  accept_posted(posted, slot[job.slot & 7].accept());
  input_arrived.push_back(0);
  input_offered.push_back(bench.cycle());
  input_end_.push_back(posted.buf.in + std::max<uint64_t>(job.input.size(), 1) - 1);
  doorbell(r);
}

void Env::note_read(uint64_t addr, int beats) {
  const uint64_t lo = addr & ~uint64_t(kAxiBeatBytes - 1);
  const uint64_t hi = lo + uint64_t(beats) * kAxiBeatBytes;
  for (size_t i = 0; i < input_end_.size(); ++i)
    if (input_arrived[i] == 0 && input_end_[i] >= lo && input_end_[i] < hi) input_arrived[i] = bench.cycle();
}

Env::Posted Env::post(const spb::Job& job, int r) {
  const Posted posted = write_descriptor(job, r);
  doorbell(r);
  return posted;
}

void Env::doorbell(int r) {
  Ring& g = ring[r];
  g.sq_tail = (g.sq_tail + 1) % g.sq_size();
  apb.wr(reg::ring(r, SPB_RING_SQ_TAIL), g.sq_tail);
}

Env::Posted Env::write_descriptor(const spb::Job& job, int r) {
  Ring& g = ring[r];
  if (!g.enabled) fail("send: ring %d is not set up", r);
  auto& mem = bench.mem();

  // Room in the submission ring
  const uint64_t start = bench.cycle();
  uint32_t head = apb.rd(reg::ring(r, SPB_RING_SQ_HEAD));
  while ((g.sq_tail + 1) % g.sq_size() == head % g.sq_size()) {
    service_rings();
    bench.step(8);
    if (bench.cycle() - start > job_limit)
      fail("job not accepted within %llu cycles: ring %d full, SQ_HEAD stays at %u", (unsigned long long)job_limit, r,
           head);
    head = apb.rd(reg::ring(r, SPB_RING_SQ_HEAD));
  }

  // Buffers: the input at any byte, output and HARQ on beats
  JobBuffers buf;
  const uint64_t in_bytes = std::max<uint64_t>(job.input.size(), 1);
  buf.in = alloc(in_bytes, 16, uint64_t(bench.range(0, 15)));
  mem.poke(buf.in, job.input);
  mem.allow_read(buf.in & ~15ull, round_up(buf.in + in_bytes, 16), "input");
  buf.out = alloc(kOutBufferBytes, 16);
  mem.allow_write(buf.out, buf.out + kOutBufferBytes, "output");
  const int h = job.harq & 15;
  if (!harq_buffer_[h]) {
    harq_buffer_[h] = alloc(kHarqBufferBytes, 16);
    harq_before_[h] = mem.peek(harq_buffer_[h], kHarqBufferBytes);
    mem.allow_read(harq_buffer_[h], harq_buffer_[h] + kHarqBufferBytes, strf("HARQ %d", h));
    mem.allow_write(harq_buffer_[h], harq_buffer_[h] + kHarqBufferBytes, strf("HARQ %d", h));
  }
  buf.harq = harq_buffer_[h];

  // Descriptor
  const uint64_t at = g.sq_base + uint64_t(SPB_DESC_BYTES) * g.sq_tail;
  uint32_t words[SPB_DESC_WORDS] = {};
  words[SPB_DESC_W_CTRL] = (job.op == spb::OP_ENCODE ? SPB_DESC_OP_ENCODE : 0) | SPB_SET(SPB_DESC_SLOT, job.slot) |
                           SPB_SET(SPB_DESC_RV, job.rv) | SPB_SET(SPB_DESC_HARQ, job.harq) |
                           (job.new_data ? SPB_DESC_NEW_DATA : 0) | SPB_SET(SPB_DESC_TAG, job.tag);
  words[SPB_DESC_W_IN_ADDR_LO] = uint32_t(buf.in);
  words[SPB_DESC_W_IN_ADDR_HI] = SPB_SET(SPB_DESC_ADDR_HI, buf.in >> 32);
  words[SPB_DESC_W_LENGTH] = SPB_SET(SPB_DESC_LENGTH, job.length);
  words[SPB_DESC_W_OUT_ADDR_LO] = uint32_t(buf.out);
  words[SPB_DESC_W_OUT_ADDR_HI] = SPB_SET(SPB_DESC_ADDR_HI, buf.out >> 32);
  words[SPB_DESC_W_HARQ_ADDR_LO] = uint32_t(buf.harq);
  words[SPB_DESC_W_HARQ_ADDR_HI] = SPB_SET(SPB_DESC_ADDR_HI, buf.harq >> 32);
  for (int w = 0; w < SPB_DESC_WORDS; ++w) mem.poke32(at + 4 * w, words[w]);

  Posted posted;
  posted.job = job;
  posted.ring = r;
  posted.buf = buf;
  return posted;
}

// The output buffer is untouched until the job is decoded, so it is read here
Expected& Env::accept_posted(const Posted& posted, const spb::CopyView& copy) {
  const int h = posted.job.harq & 15;
  Expected& e = sb.accept(posted.job, copy, posted.ring);
  e.out_addr = posted.buf.out;
  e.harq_addr = posted.buf.harq;
  e.out_before = bench.mem().peek(posted.buf.out, kOutBufferBytes);
  if (e.cpl.harq_written) harq_extent_[h] = std::max(harq_extent_[h], e.harq_image.size());
  return e;
}

int Env::ring_of_cq(uint64_t addr) const {
  for (int r = 0; r < kRings; ++r)
    if (ring[r].enabled && addr >= ring[r].cq_base && addr < ring[r].cq_base + 16ull * ring[r].cq_size()) return r;
  return -1;
}

// A record is written only after every data write of its job has its response
void Env::check_before_record(int r, const Expected& e) {
  auto& mem = bench.mem();
  const bool data = e.cpl.status == spb::ST_CONVERGED || e.cpl.status == spb::ST_FAILED;
  if (mem.writes_pending(e.out_addr, e.out_addr + kOutBufferBytes))
    fail("ring %d tag 0x%04x: record written before the output writes have their responses", r, e.cpl.tag);
  // A later job on the same process may be writing the buffer by now. An
  // encode job has no HARQ buffer of its own, so it is left out.
  if (e.job.op == spb::OP_DECODE && !sb.later_job_on_harq(e) &&
      mem.writes_pending(e.harq_addr, e.harq_addr + kHarqBufferBytes))
    fail("ring %d tag 0x%04x: record written before the HARQ writes have their responses", r, e.cpl.tag);
  if (data) {
    const std::vector<uint8_t> want_out = spb::pad_to_beats(e.cpl.out);
    const std::vector<uint8_t> got = mem.peek(e.out_addr, kOutBufferBytes);
    for (size_t b = 0; b < want_out.size(); ++b)
      if (got[b] != want_out[b])
        fail("ring %d tag 0x%04x: output byte %zu is 0x%02x, expected 0x%02x (%s)", r, e.cpl.tag, b, got[b],
             want_out[b], describe(e.cpl).c_str());
    for (size_t b = want_out.size(); b < got.size(); ++b)
      if (got[b] != e.out_before[b])
        fail("ring %d tag 0x%04x: output byte %zu written, the output ends at byte %zu", r, e.cpl.tag, b,
             want_out.size());
  }
  if (e.job.op == spb::OP_DECODE) {
    const int h = e.job.harq & 15;
    const std::vector<uint8_t> got = mem.peek(e.harq_addr, kHarqBufferBytes);
    for (size_t b = harq_extent_[h]; b < got.size(); ++b)
      if (got[b] != harq_before_[h][b])
        fail("ring %d tag 0x%04x: HARQ byte %zu written, HARQ buffers of process %d end at byte %zu", r, e.cpl.tag,
             b, h, harq_extent_[h]);
  }
  if (e.cpl.harq_written && !sb.later_job_on_harq(e)) {
    const std::vector<uint8_t> got = mem.peek(e.harq_addr, e.harq_image.size());
    for (size_t b = 0; b < got.size(); ++b)
      if (got[b] != e.harq_image[b])
        fail("ring %d tag 0x%04x: HARQ byte %zu is 0x%02x, expected 0x%02x", r, e.cpl.tag, b, got[b],
             e.harq_image[b]);
  }
}

void Env::on_record_aw(uint64_t addr, int beats) {
  const int r = ring_of_cq(addr);
  if (r < 0) return;
  Ring& g = ring[r];
  const uint32_t first = uint32_t((addr - g.cq_base) / SPB_CPL_BYTES) % g.cq_size();
  RecordWrite write;
  write.addr = addr;
  write.beats = beats;

  // After a failed record write the ring issues nothing until software has
  // cleared CPL_ERROR and every dropped response is in, then goes again from
  // CQ_TAIL
  if (g.cpl_error) {
    if (!g.cleared)
      fail("ring %d: record written at index %u while CPL_ERROR is set", r, first);
    if (first != g.cq_next)
      fail("ring %d: completion record written at index %u after the restart, %u (CQ_TAIL) expected", r, first,
           g.cq_next);
    if (!g.records.empty())
      fail("ring %d: record at index %u written again with %zu dropped responses still owed", r, first,
           g.records.size());
    g.cpl_error = false;
    g.cleared = false;
    g.cq_aw = g.cq_next;
  }

  const uint32_t in_flight = (g.cq_aw - g.cq_next) % g.cq_size();
  for (int i = 0; i < beats; ++i) {
    const uint32_t index = (first + i) % g.cq_size();
    const uint32_t want = (g.cq_aw + i) % g.cq_size();
    if (index != want) fail("ring %d: completion record written at index %u, expected %u", r, index, want);
    const Expected* e = sb.at(r, in_flight + i);
    if (!e) fail("ring %d: completion record write at index %u with no job outstanding", r, index);
    check_before_record(r, *e);
  }
  g.cq_aw = (g.cq_aw + beats) % g.cq_size();
  g.records.push_back(write);
}

// A response with a non-zero BID is an error response whatever BRESP says.
// The responses of record writes issued up to the cycle of a failed one are
// dropped, and their records are counted when written again after the restart.
void Env::on_record_done(uint64_t addr, int beats, int resp) {
  const int r = ring_of_cq(addr);
  if (r < 0) return;
  Ring& g = ring[r];
  if (g.records.empty() || g.records.front().addr != addr || g.records.front().beats != beats)
    fail("ring %d: response to the record write at 0x%010llx, which is not the oldest record write in flight", r,
         (unsigned long long)addr);
  const RecordWrite write = g.records.front();
  g.records.pop_front();
  if (write.drop) return;

  const bool error = resp != kAxiRespOkay || bench.top().axi_bid != 0;
  if (error) {
    for (auto& later : g.records) later.drop = true;
    g.cpl_error = true;
    g.cleared = false;
    g.cq_aw = g.cq_next;
    return;
  }

  auto& mem = bench.mem();
  for (int i = 0; i < beats; ++i) {
    const uint64_t at = (addr & ~uint64_t(SPB_CPL_BYTES - 1)) + uint64_t(SPB_CPL_BYTES) * i;
    std::array<uint32_t, 4> words;
    for (int w = 0; w < 4; ++w) words[w] = mem.peek32(at + 4 * w);
    sb.check_record(r, words, g.phase, bench.cycle());
    g.cq_next = (g.cq_next + 1) % g.cq_size();
    if (g.cq_next == 0) g.phase ^= 1;
  }
}

void Env::restart_ring(int r, uint32_t bits) {
  Ring& g = ring[r];
  if (bits & SPB_RING_STATUS_CPL_ERROR) g.cleared = true;
  apb.wr(reg::ring(r, SPB_RING_STATUS), bits);
}

void Env::service_rings() {
  for (int r = 0; r < kRings; ++r) {
    Ring& g = ring[r];
    if (g.enabled && g.consume && g.cq_head != g.cq_next) {
      const uint32_t next = g.cq_next;
      apb.wr(reg::ring(r, SPB_RING_CQ_HEAD), next);
      g.cq_head = next;
    }
  }
}

#endif

// Runs until every job sent has completed
void Env::drain(uint64_t max_cycles_per_job, const std::string& what) {
  const std::string prefix = what.empty() ? "" : what + ": ";
  last_progress_ = bench.cycle();
  auto busy = [&] {
#if defined(SPB_BUILD_INLINE)
    return !sb.empty() || !bench.source().idle();
#else
    return !sb.empty();
#endif
  };
  while (busy()) {
    service_rings();
    bench.step();
    if (bench.cycle() - last_progress_ <= max_cycles_per_job) continue;

#if defined(SPB_BUILD_INLINE)
    if (!bench.source().idle() && sb.empty())
      fail("%sjob not accepted within %llu cycles (axis_in_tready stays low, %llu beats taken)", prefix.c_str(),
           (unsigned long long)max_cycles_per_job, (unsigned long long)bench.source().beats_taken());
    const Expected* e = sb.at(0, 0);
    fail("%sjob tag 0x%04x not completed within %llu cycles (%d of %d jobs completed)", prefix.c_str(),
         e ? e->cpl.tag : 0, (unsigned long long)max_cycles_per_job, sb.completed(), sb.accepted());
#else
    const uint32_t accepted = apb.rd(SPB_ACCEPTED);
    const uint32_t head = apb.rd(reg::ring(0, SPB_RING_SQ_HEAD));
    if (accepted < uint32_t(sb.accepted()))
      fail("%sjob not accepted within %llu cycles (ACCEPTED %u of %d submitted, ring 0 SQ_HEAD %u)", prefix.c_str(),
           (unsigned long long)max_cycles_per_job, accepted, sb.accepted(), head);
    const Expected* e = nullptr;
    for (int r = 0; r < kRings && !e; ++r) e = sb.at(r, 0);
    fail("%sjob tag 0x%04x not completed within %llu cycles (%d of %d jobs completed)", prefix.c_str(),
         e ? e->cpl.tag : 0, (unsigned long long)max_cycles_per_job, sb.completed(), sb.accepted());
#endif
  }
  service_rings();
}

void Env::check_counters() {
  const uint32_t accepted = apb.rd(SPB_ACCEPTED);
  const uint32_t completed = apb.rd(SPB_COMPLETED);
  if (accepted != uint32_t(sb.accepted())) fail("ACCEPTED reads %u, %d jobs accepted", accepted, sb.accepted());
  if (completed != uint32_t(sb.completed())) fail("COMPLETED reads %u, %d jobs completed", completed, sb.completed());
  const uint32_t status = apb.rd(SPB_STATUS);
  if (!(status & SPB_STATUS_IDLE) || SPB_GET(status, SPB_STATUS_IN_FLIGHT) != 0)
    fail("STATUS reads 0x%08x after every job completed, IDLE and no job in flight expected", status);
  const uint32_t irq = apb.rd(SPB_IRQ_STATUS);
  if (sb.completed() > 0 && !(irq >> SPB_IRQ_COMPLETION & 1))
    fail("IRQ_STATUS reads 0x%08x, COMPLETION cause expected after %d completions", irq, sb.completed());
}

// -----------------------------------------------------------------------------
// Stimulus
// -----------------------------------------------------------------------------
std::string cases_dir = "dv/tests/cases";

const spb::Profile& case_profile(const std::string& name) {
  static std::map<std::string, spb::Profile> cache;
  auto it = cache.find(name);
  if (it != cache.end()) return it->second;
  const std::string path = cases_dir + "/" + name + ".prof";
  return cache.emplace(name, spb::read_prof(path)).first->second;
}

std::vector<uint8_t> random_bits(std::mt19937_64& rng, int count) {
  std::vector<uint8_t> bits(count);
  for (auto& b : bits) b = uint8_t(rng() & 1);
  return bits;
}

std::vector<uint8_t> to_bytes(const std::vector<int8_t>& llr) { return std::vector<uint8_t>(llr.begin(), llr.end()); }

std::vector<int8_t> clean_llr(const spb::Profile& prof, const spb::Derived& der, int rv,
                              const std::vector<uint8_t>& info, int magnitude) {
  std::vector<uint8_t> tx;
  if (!spb::encode(prof, der, info, rv, &tx)) fail("%s: the model cannot encode this profile", prof.name.c_str());
  std::vector<int8_t> llr(tx.size());
  for (size_t i = 0; i < tx.size(); ++i) llr[i] = int8_t(tx[i] ? -magnitude : magnitude);
  return llr;
}

std::vector<int8_t> awgn_llr(const spb::Profile& prof, const spb::Derived& der, int rv,
                             const std::vector<uint8_t>& info, double sigma, double scale, std::mt19937_64& rng) {
  std::vector<uint8_t> tx;
  if (!spb::encode(prof, der, info, rv, &tx)) fail("%s: the model cannot encode this profile", prof.name.c_str());
  std::normal_distribution<double> noise(0.0, sigma);
  std::vector<int8_t> llr(tx.size());
  for (size_t i = 0; i < tx.size(); ++i) {
    const double y = (tx[i] ? -1.0 : 1.0) + noise(rng);
    const double value = std::round(2.0 * y / (sigma * sigma) * scale);
    llr[i] = int8_t(std::max(-128.0, std::min(127.0, value)));
  }
  return llr;
}

spb::Job decode_job(const spb::Profile& prof, int slot_index, int rv, int harq, bool new_data, int tag,
                    const std::vector<int8_t>& llr) {
  (void)prof;
  spb::Job job;
  job.op = spb::OP_DECODE;
  job.slot = slot_index;
  job.rv = rv;
  job.harq = harq;
  job.new_data = new_data;
  job.tag = tag;
  job.length = int(llr.size());
  job.input = to_bytes(llr);
  return job;
}

}  // namespace tb
