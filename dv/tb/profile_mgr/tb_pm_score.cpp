// =============================================================================
// tb_pm_score.cpp : cycle scoreboard of the registers and profile manager
// =============================================================================
#include "tb_pm.h"

namespace pm {

namespace {

constexpr uint32_t kLocalEnd = SPB_ERROR_INFO + 4;
constexpr uint32_t kSlotEnd  = SPB_SLOT_BASE + SPB_SLOT_STRIDE * SPB_SLOT_COUNT;
constexpr uint32_t kRingEnd  = SPB_RING_BASE + SPB_RING_STRIDE * SPB_RING_COUNT;

int expected_cause(const spb::CopyView& v, int op, bool* ok) {
  int cause = SPB_CAUSE_NONE;
  if (!v.committed)
    cause = SPB_CAUSE_NOT_COMMITTED;
  else if (v.bad)
    cause = SPB_CAUSE_PROFILE_BAD;
  else if (op == SPB_OP_ENCODE && !v.prof.encodable)
    cause = SPB_CAUSE_NOT_ENCODABLE;
  *ok = cause == SPB_CAUSE_NONE;
  return cause;
}

}  // namespace

Score::Score(const Bench* bench) : bench_(bench) {
  for (int s = 0; s < kSlots; ++s) slot[s] = spb::SlotModel(s);
  reset();
}

void Score::reset() {
  for (auto& m : slot) m.reset();
  ctrl_ = SPB_CTRL_ENABLE;
  irq_enable_ = irq_status_ = shadow_free_ = validate_done_ = 0;
  accepted_ = completed_ = error_info_ = 0;
  shadow_free_next_ = 0;
  abort_next_ = false;
}

// -----------------------------------------------------------------------------
// Acceptance
// -----------------------------------------------------------------------------
void Score::check_accept(const Cycle& c) {
  if (!c.acc_fire) return;
  spb::SlotModel& m = slot[c.acc_slot];
  const spb::CopyView v = m.accept();
  bool ok = false;
  const int cause = expected_cause(v, c.acc_op, &ok);
  const int copy = 2 * c.acc_slot + v.copy;
  if (c.acc_copy != copy || c.acc_gen != v.gen || c.acc_cause != cause || c.acc_ok != ok)
    fail("cycle %llu: job on slot %d got copy %d gen %d cause %d ok %d, model copy %d gen %d cause %d ok %d",
         (unsigned long long)c.n, c.acc_slot, c.acc_copy, c.acc_gen, c.acc_cause, int(c.acc_ok), copy, v.gen,
         cause, int(ok));
  if (v.committed) {
    const Header h = acc_header(bench_->top);
    const spb::Profile& p = v.prof;
    const bool same = h.m == p.m && h.poly == p.poly && h.n == p.n && h.mrows == p.mrows && h.nm == p.nm &&
                      h.budget == p.budget && h.offset == p.offset && h.iter_limit == p.iter_limit &&
                      h.punct[0] == p.punct[0] && h.punct[1] == p.punct[1] && h.punct[2] == p.punct[2] &&
                      h.punct[3] == p.punct[3] && h.edges == p.edges && h.encodable == p.encodable;
    if (!same) fail("cycle %llu: job header on slot %d differs from the active copy", (unsigned long long)c.n, c.acc_slot);
    // Derived values of a bad copy are not used by any job
    if (!v.bad && (acc_layers(bench_->top) != v.der.layers || acc_k(bench_->top) != v.der.k))
      fail("cycle %llu: job on slot %d got layers %d k %d, model %d %d", (unsigned long long)c.n, c.acc_slot,
           acc_layers(bench_->top), acc_k(bench_->top), v.der.layers, v.der.k);
  }
  ++acc_checked;
}

// -----------------------------------------------------------------------------
// APB completion
// -----------------------------------------------------------------------------
void Score::check_apb(const Cycle& c) {
  if (!c.apb_done || c.apb_inline) return;
  const uint32_t addr = c.apb_addr;
  bool err = false;
  uint32_t rdata = 0;
  uint32_t known = 0xFFFFFFFFu;

  if (addr & 3) {
    err = true;
  } else if (addr < kLocalEnd) {
    switch (addr) {
      case SPB_ID: rdata = SPB_ID_VALUE; break;
      case SPB_VERSION: rdata = SPB_VERSION_VALUE | SPB_VERSION_OFFLOAD; break;
      case SPB_CTRL:
        rdata = ctrl_;
        if (c.apb_write) ctrl_ = c.apb_wdata & SPB_CTRL_ENABLE;
        break;
      case SPB_STATUS:
        rdata = (c.core_idle && c.prof_idle ? SPB_STATUS_IDLE : 0u) | uint32_t(c.in_flight) << SPB_STATUS_IN_FLIGHT_SHIFT;
        break;
      case SPB_IRQ_STATUS: rdata = irq_status_; break;
      case SPB_IRQ_ENABLE:
        rdata = irq_enable_;
        if (c.apb_write) irq_enable_ = c.apb_wdata & SPB_IRQ_MASK_ALL;
        break;
      case SPB_SHADOW_FREE: rdata = shadow_free_; break;
      case SPB_VALIDATE_DONE: rdata = validate_done_; break;
      case SPB_ABORT:
        if (c.apb_write && (c.apb_wdata & SPB_ABORT_GO)) {
          abort_next_ = true;
          abort_ring_ = int(SPB_GET(c.apb_wdata, SPB_ABORT_RING));
          abort_tag_ = int(SPB_GET(c.apb_wdata, SPB_ABORT_TAG));
        }
        break;
      case SPB_ACCEPTED: rdata = accepted_; break;
      case SPB_COMPLETED: rdata = completed_; break;
      case SPB_ERROR_INFO: rdata = error_info_; break;
      default: err = true; break;
    }
  } else if (addr >= SPB_SLOT_BASE && addr < kSlotEnd) {
    const int s = int((addr - SPB_SLOT_BASE) / SPB_SLOT_STRIDE);
    const uint32_t offset = (addr - SPB_SLOT_BASE) % SPB_SLOT_STRIDE;
    const spb::ApbResult r = c.apb_write ? slot[s].write(offset, c.apb_wdata) : slot[s].read(offset);
    err = r.error;
    rdata = r.rdata;
    known = r.known;
    // The design reads counts from before this cycle's acceptance
    if (!c.apb_write && offset == SPB_SLOT_REFCNT && c.acc_fire && c.acc_slot == s) rdata -= 1;
  } else if (addr >= SPB_RING_BASE && addr < kRingEnd) {
    err = bench_->ring_err;
    rdata = bench_->ring_err ? 0 : bench_->ring_rdata;
  } else {
    err = true;
  }

  if (c.apb_write) rdata = 0;
  if (err) rdata = 0;
  if (c.apb_err != err)
    fail("cycle %llu: %s of 0x%03x %s, model %s", (unsigned long long)c.n, c.apb_write ? "write" : "read", addr,
         c.apb_err ? "refused" : "accepted", err ? "refuses" : "accepts");
  if (c.apb_write && c.apb_rdata != 0) fail("write of 0x%03x returned read data", addr);
  if ((c.apb_rdata & known) != (rdata & known))
    fail("cycle %llu: read of 0x%03x gave 0x%08x, model 0x%08x (known bits 0x%08x)", (unsigned long long)c.n, addr,
         c.apb_rdata, rdata, known);
  ++apb_checked;
}

// -----------------------------------------------------------------------------
// Outputs of the register block
// -----------------------------------------------------------------------------
void Score::check_global(const Cycle& c) {
  if (c.irq != ((irq_status_ & irq_enable_) != 0))
    fail("cycle %llu: irq %d with IRQ_STATUS 0x%02x and IRQ_ENABLE 0x%02x", (unsigned long long)c.n, int(c.irq),
         irq_status_, irq_enable_);
  if (c.ctrl_enable != bool(ctrl_ & SPB_CTRL_ENABLE)) fail("cycle %llu: ctrl_enable differs from CTRL", (unsigned long long)c.n);
  if (c.abort_valid != abort_next_) fail("cycle %llu: abort_valid %d, expected %d", (unsigned long long)c.n, int(c.abort_valid), int(abort_next_));
  if (abort_next_ && (c.abort_ring != abort_ring_ || c.abort_tag != abort_tag_))
    fail("abort names ring %d tag 0x%04x, written ring %d tag 0x%04x", c.abort_ring, c.abort_tag, abort_ring_, abort_tag_);
  abort_next_ = false;
}

// -----------------------------------------------------------------------------
// One cycle
// -----------------------------------------------------------------------------
void Score::on_cycle(const Cycle& c) {
  if (c.rst) {
    reset();
    return;
  }

  // Validations that ended
  uint8_t free_now = shadow_free_next_;
  for (int s = 0; s < kSlots; ++s) {
    if (!((c.validate_done >> s) & 1)) continue;
    if (!slot[s].validating()) fail("cycle %llu: VALIDATE_DONE for slot %d, which is not validating", (unsigned long long)c.n, s);
    slot[s].finish_validation();
    slot[s].take_validate_done();
    if (slot[s].take_shadow_free()) free_now |= uint8_t(1u << s);
  }
  if (c.shadow_free != free_now)
    fail("cycle %llu: SHADOW_FREE events 0x%02x, model 0x%02x", (unsigned long long)c.n, c.shadow_free, free_now);
  if (c.shadow_free || c.validate_done) ++events_checked;

  bool validating = false;
  for (auto& m : slot) validating = validating || m.validating();
  if (c.prof_idle == validating) fail("cycle %llu: profile manager idle %d while the model %s", (unsigned long long)c.n,
                                      int(c.prof_idle), validating ? "validates" : "is idle");

  check_global(c);
  check_accept(c);
  check_apb(c);

  for (int p = 0; p < kRelPorts; ++p) {
    if (!c.rel[p]) continue;
    spb::SlotModel& m = slot[c.rel_copy[p] >> 1];
    if (m.refcnt(c.rel_copy[p] & 1) == 0) fail("test released copy %d without a reference", c.rel_copy[p]);
    m.release(c.rel_copy[p] & 1);
    ++release_checked;
  }

  shadow_free_next_ = 0;
  for (int s = 0; s < kSlots; ++s)
    if (slot[s].take_shadow_free()) shadow_free_next_ |= uint8_t(1u << s);

  // Register updates at the edge, events after clears
  uint32_t irq_set = c.irq_evt;
  if (c.shadow_free) irq_set |= 1u << SPB_IRQ_SHADOW_FREE;
  if (c.validate_done) irq_set |= 1u << SPB_IRQ_VALIDATE_DONE;
  uint32_t irq_clear = 0, free_clear = 0, done_clear = 0;
  if (c.apb_done && c.apb_write && !c.apb_inline) {
    if (c.apb_addr == SPB_IRQ_STATUS) irq_clear = c.apb_wdata & SPB_IRQ_MASK_ALL;
    if (c.apb_addr == SPB_SHADOW_FREE) free_clear = c.apb_wdata & SPB_SLOT_MASK_ALL;
    if (c.apb_addr == SPB_VALIDATE_DONE) done_clear = c.apb_wdata & SPB_SLOT_MASK_ALL;
  }
  irq_status_ = (irq_status_ & ~irq_clear) | irq_set;
  shadow_free_ = (shadow_free_ & ~free_clear) | c.shadow_free;
  validate_done_ = (validate_done_ & ~done_clear) | c.validate_done;
  if (c.accepted_inc) ++accepted_;
  if (c.completed_inc) ++completed_;
  if (c.error_valid) error_info_ = c.error_info & 0x1F;
}

}  // namespace pm
