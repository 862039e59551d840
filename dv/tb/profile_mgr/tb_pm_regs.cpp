// =============================================================================
// tb_pm_regs.cpp : register map, commit and reference count tests
// =============================================================================
#include "tb_pm.h"

namespace pm {

// -----------------------------------------------------------------------------
// Shared steps
// -----------------------------------------------------------------------------
std::unique_ptr<Score> start(Bench& b) {
  auto score = std::make_unique<Score>(&b);
  Score* s = score.get();
  b.monitor = [s](const Cycle& c) { s->on_cycle(c); };
  b.reset();
  return score;
}

int validate(Bench& b, int slot) {
  b.slot_wr(slot, SPB_SLOT_CMD, SPB_SLOT_CMD_VALIDATE);
  return b.wait_validate(slot);
}

void commit(Bench& b, int slot) { b.slot_wr(slot, SPB_SLOT_CMD, SPB_SLOT_CMD_COMMIT); }

int shadow_state(uint32_t status) { return int(SPB_GET(status, SPB_SLOT_STATUS_SHADOW_STATE)); }
int shadow_cause(uint32_t status) { return int(SPB_GET(status, SPB_SLOT_STATUS_SHADOW_CAUSE)); }
int active_copy(uint32_t status) { return (status & SPB_SLOT_STATUS_ACTIVE_COPY) ? 1 : 0; }
int active_gen(uint32_t status) { return int(SPB_GET(status, SPB_SLOT_STATUS_ACTIVE_GEN)); }
bool writable(uint32_t status) { return status & SPB_SLOT_STATUS_SHADOW_WRITABLE; }

// Loads, validates and commits a profile; returns the new active copy
int install(Bench& b, int slot, const spb::Profile& prof) {
  b.load(slot, prof);
  validate(b, slot);
  commit(b, slot);
  return 2 * slot + active_copy(b.slot_status(slot));
}

void expect_refused(Bench& b, uint32_t addr, bool write, uint32_t data, const char* what) {
  const ApbResult r = b.apb(addr, write, data);
  if (!r.err) fail("%s at 0x%03x was not refused", what, addr);
  if (r.rdata) fail("%s at 0x%03x returned data", what, addr);
}

// Every slot register, compared by the scoreboard
void read_slot(Bench& b, int slot) {
  for (uint32_t off = SPB_SLOT_CMD; off <= SPB_SLOT_LAYERS; off += 4) {
    if (off == SPB_SLOT_EDGE_DATA) continue;
    b.slot_rd(slot, off);
  }
}

void read_globals(Bench& b) {
  for (uint32_t addr = SPB_ID; addr <= SPB_ERROR_INFO; addr += 4) b.rd(addr);
}

// -----------------------------------------------------------------------------
// Reset values and field widths
// -----------------------------------------------------------------------------
void test_reset_values(Bench& b) {
  auto score = start(b);
  if (b.rd(SPB_ID) != SPB_ID_VALUE) fail("ID");
  if (b.rd(SPB_VERSION) != (SPB_VERSION_VALUE | SPB_VERSION_OFFLOAD)) fail("VERSION");
  if (b.rd(SPB_STATUS) != SPB_STATUS_IDLE) fail("STATUS after reset");
  read_globals(b);
  for (int s = 0; s < kSlots; ++s) {
    read_slot(b, s);
    const uint32_t st = b.slot_status(s);
    if (shadow_state(st) != SPB_SHADOW_DIRTY || !writable(st) || (st & SPB_SLOT_STATUS_ACTIVE_COMMITTED))
      fail("slot %d STATUS 0x%08x after reset", s, st);
  }

  // Read-only registers ignore writes
  for (uint32_t addr : {SPB_ID, SPB_VERSION, SPB_STATUS, SPB_ACCEPTED, SPB_COMPLETED, SPB_ERROR_INFO}) {
    b.wr(addr, 0xFFFFFFFFu);
    b.rd(addr);
  }
  for (int s = 0; s < kSlots; ++s)
    for (uint32_t off : {SPB_SLOT_STATUS, SPB_SLOT_REFCNT, SPB_SLOT_LAYERS}) b.slot_wr(s, off, 0xFFFFFFFFu);

  // Reserved bits read as zero
  b.wr(SPB_CTRL, 0xFFFFFFFFu);
  if (b.rd(SPB_CTRL) != SPB_CTRL_ENABLE) fail("CTRL reserved bits");
  b.wr(SPB_IRQ_ENABLE, 0xFFFFFFFFu);
  if (b.rd(SPB_IRQ_ENABLE) != SPB_IRQ_MASK_ALL) fail("IRQ_ENABLE reserved bits");
  for (int s = 0; s < kSlots; ++s) {
    for (uint32_t off = SPB_SLOT_FIELD; off <= SPB_SLOT_EDGE_PTR; off += 4) b.slot_wr(s, off, 0xFFFFFFFFu);
    read_slot(b, s);
  }
  if (b.slot_rd(2, SPB_SLOT_EDGE_PTR) != SPB_SLOT_EDGE_PTR_MASK) fail("EDGE_PTR width");
  if (b.slot_rd(2, SPB_SLOT_FIELD) != (SPB_SLOT_FIELD_M_MASK | SPB_SLOT_FIELD_POLY_MASK)) fail("FIELD width");

  // EDGE_DATA after reset reads the RAM as it is
  b.slot_wr(5, SPB_SLOT_EDGE_PTR, 17);
  b.slot_rd(5, SPB_SLOT_EDGE_DATA);
  if (b.slot_rd(5, SPB_SLOT_EDGE_PTR) != 18) fail("EDGE_PTR did not advance on a read");
  note("%llu APB accesses checked", (unsigned long long)score->apb_checked);
}

// -----------------------------------------------------------------------------
// Unmapped addresses, ring forwarding and the Inline block
// -----------------------------------------------------------------------------
void test_unmapped(Bench& b) {
  auto score = start(b);
  std::vector<uint32_t> holes;
  for (uint32_t a = SPB_ERROR_INFO + 4; a < SPB_SLOT_BASE; a += 4) holes.push_back(a);
  for (uint32_t a = SPB_SLOT_BASE + SPB_SLOT_STRIDE * kSlots; a < SPB_RING_BASE; a += 4) holes.push_back(a);
  for (uint32_t a = SPB_RING_BASE + SPB_RING_STRIDE * SPB_RING_COUNT; a < 0x1000; a += 0x24) holes.push_back(a);
  holes.push_back(0xFFC);
  for (int s = 0; s < kSlots; ++s)
    for (uint32_t off = SPB_SLOT_LAYERS + 4; off < SPB_SLOT_STRIDE; off += 4) holes.push_back(SPB_SLOT_ADDR(s, off));
  for (uint32_t a : {0x001u, 0x002u, 0x00Bu, 0x103u, 0x129u, 0x2EEu, 0x401u, 0x42Fu}) holes.push_back(a);

  for (uint32_t a : holes) {
    expect_refused(b, a, false, 0, "unmapped read");
    expect_refused(b, a, true, uint32_t(b.rng()), "unmapped write");
  }
  read_globals(b);
  for (int s = 0; s < kSlots; ++s) read_slot(b, s);

  // Ring addresses go to the ring front end with its wait states and errors
  for (int i = 0; i < 64; ++i) {
    const int ring = int(b.rng() % SPB_RING_COUNT);
    const uint32_t addr = SPB_RING_ADDR(ring, 4u * uint32_t(b.rng() % 16));
    const bool write = b.rng() & 1;
    const uint32_t data = uint32_t(b.rng());
    b.ring_waits = int(b.rng() % 4);
    b.ring_err = (b.rng() % 4) == 0;
    b.ring_rdata = uint32_t(b.rng());
    const int before = b.ring_requests;
    const ApbResult r = b.apb(addr, write, data);
    if (b.ring_requests != before + 1) fail("ring access 0x%03x not forwarded once", addr);
    if (b.ring_last_addr != addr || b.ring_last_write != write || (write && b.ring_last_wdata != data))
      fail("ring access 0x%03x forwarded as 0x%03x", addr, b.ring_last_addr);
    if (r.waits != b.ring_waits) fail("ring access took %d wait states, front end gave %d", r.waits, b.ring_waits);
  }
  b.ring_waits = 0;
  b.ring_err = false;

  // Inline build: ring addresses unmapped, VERSION without the Offload bit
  const ApbResult version = b.apb(SPB_VERSION, false, 0, true);
  if (version.err || version.rdata != SPB_VERSION_VALUE) fail("Inline VERSION 0x%08x", version.rdata);
  const ApbResult id = b.apb(SPB_ID, false, 0, true);
  if (id.err || id.rdata != SPB_ID_VALUE) fail("Inline ID");
  for (int r = 0; r < SPB_RING_COUNT; ++r) {
    for (uint32_t off = 0; off < SPB_RING_STRIDE; off += 4) {
      const ApbResult rd = b.apb(SPB_RING_ADDR(r, off), false, 0, true);
      const ApbResult wr = b.apb(SPB_RING_ADDR(r, off), true, 1, true);
      if (!rd.err || rd.rdata || !wr.err) fail("Inline ring address 0x%03x mapped", SPB_RING_ADDR(r, off));
    }
  }
  bool forwarded = false;
  int aborts = 0;
  b.drive = [&]() {
    forwarded = forwarded || b.top->inline_prof_valid;
    aborts += b.top->inline_abort_valid;
  };
  const ApbResult slot = b.apb(SPB_SLOT_ADDR(3, SPB_SLOT_STATUS), false, 0, true);
  if (!forwarded || slot.err) fail("Inline slot access not forwarded to the profile port");
  b.apb(SPB_ABORT, true, SPB_ABORT_GO, true);
  b.idle(2);
  b.drive = nullptr;
  if (aborts != 1) fail("Inline abort pulses %d", aborts);
  note("%zu holes, %llu APB accesses checked", holes.size(), (unsigned long long)score->apb_checked);
}

// -----------------------------------------------------------------------------
// Control, status, counters, error capture, abort, interrupt
// -----------------------------------------------------------------------------
void test_global(Bench& b) {
  auto score = start(b);
  b.wr(SPB_CTRL, SPB_CTRL_ENABLE);
  if (!b.top->ctrl_enable) fail("ctrl_enable low after CTRL.ENABLE");
  b.wr(SPB_CTRL, 0);

  for (int i = 0; i < 16; ++i) {
    b.top->status_in_flight = uint8_t(b.rng());
    b.top->status_core_idle = b.rng() & 1;
    b.rd(SPB_STATUS);
  }
  b.top->status_in_flight = 0;
  b.top->status_core_idle = 1;

  // Counter and error pulses while registers are read
  b.drive = [&b]() {
    b.top->accepted_inc = (b.rng() % 3) == 0;
    b.top->completed_inc = (b.rng() % 4) == 0;
    b.top->error_info_valid = (b.rng() % 8) == 0;
    b.top->error_info = uint8_t(b.rng() & 0x1F);
    b.top->irq_evt = (b.rng() % 5) == 0 ? uint8_t(1u << (b.rng() % SPB_IRQ_COUNT)) : 0;
  };
  for (int i = 0; i < 200; ++i) {
    switch (b.rng() % 6) {
      case 0: b.rd(SPB_ACCEPTED); break;
      case 1: b.rd(SPB_COMPLETED); break;
      case 2: b.rd(SPB_ERROR_INFO); break;
      case 3: b.wr(SPB_IRQ_ENABLE, uint32_t(b.rng())); break;
      case 4: b.wr(SPB_IRQ_STATUS, uint32_t(b.rng())); break;
      default: b.rd(SPB_IRQ_STATUS); break;
    }
  }
  b.drive = nullptr;
  b.top->accepted_inc = 0;
  b.top->completed_inc = 0;
  b.top->error_info_valid = 0;
  b.top->irq_evt = 0;
  b.idle(2);
  if (b.rd(SPB_ACCEPTED) == 0 || b.rd(SPB_COMPLETED) == 0) fail("counters did not count");

  // Abort pulses only for writes with bit 31
  int pulses = 0;
  b.drive = [&b, &pulses]() { pulses += b.top->abort_valid; };
  for (int i = 0; i < 32; ++i) {
    const uint32_t value = uint32_t(b.rng()) | (i % 2 ? SPB_ABORT_GO : 0u);
    b.wr(SPB_ABORT, value & ~(i % 2 ? 0u : SPB_ABORT_GO));
    b.idle(1);
  }
  b.drive = nullptr;
  if (pulses != 16) fail("%d abort pulses for 16 abort writes", pulses);
  if (b.rd(SPB_ABORT) != 0) fail("ABORT reads non-zero");

  // Interrupt line for each cause
  b.wr(SPB_IRQ_STATUS, SPB_IRQ_MASK_ALL);
  for (int cause = 0; cause < SPB_IRQ_COUNT; ++cause) {
    b.wr(SPB_IRQ_ENABLE, 1u << cause);
    b.top->irq_evt = uint8_t(1u << ((cause + 1) % SPB_IRQ_COUNT));
    b.idle(1);
    b.top->irq_evt = 0;
    b.idle(1);
    if (b.top->irq) fail("irq for a disabled cause");
    b.top->irq_evt = uint8_t(1u << cause);
    b.idle(1);
    b.top->irq_evt = 0;
    b.idle(1);
    if (!b.top->irq) fail("irq low with cause %d enabled and set", cause);
    b.wr(SPB_IRQ_STATUS, SPB_IRQ_MASK_ALL);
    if (b.top->irq) fail("irq high after clearing");
  }
  note("%llu APB accesses checked", (unsigned long long)score->apb_checked);
}

// -----------------------------------------------------------------------------
// Write-one-to-clear with an event in the cycle of the clear
// -----------------------------------------------------------------------------
void test_w1c(Bench& b) {
  auto score = start(b);
  const spb::Profile prof = load_case("small64.prof");

  // IRQ_STATUS: every cause raised in the completion cycle of its own clear
  for (int cause = 0; cause < SPB_IRQ_COUNT; ++cause) {
    b.top->irq_evt = uint8_t(SPB_IRQ_MASK_ALL);
    b.idle(1);
    b.top->irq_evt = 0;
    b.drive = [&b, cause]() {
      const bool access = b.top->apb_psel && b.top->apb_penable && b.top->apb_paddr == SPB_IRQ_STATUS;
      b.top->irq_evt = access ? uint8_t(1u << cause) : 0;
    };
    b.wr(SPB_IRQ_STATUS, SPB_IRQ_MASK_ALL);
    b.drive = nullptr;
    b.top->irq_evt = 0;
    if (b.rd(SPB_IRQ_STATUS) != (1u << cause)) fail("IRQ_STATUS cause %d lost in the cycle of its clear", cause);
    b.wr(SPB_IRQ_STATUS, 0);
    if (b.rd(SPB_IRQ_STATUS) != (1u << cause)) fail("writing zero cleared IRQ_STATUS");
    b.wr(SPB_IRQ_STATUS, 1u << cause);
    if (b.rd(SPB_IRQ_STATUS) != 0) fail("IRQ_STATUS not cleared");
  }

  // SHADOW_FREE: a job on the shadow is released so that the event lands in
  // the completion cycle of the clear
  install(b, 0, prof);
  const Bench::Accept job = b.accept(0);
  install(b, 0, prof);
  if (writable(b.slot_status(0))) fail("shadow held by a job is writable");
  b.wr(SPB_SHADOW_FREE, SPB_SLOT_MASK_ALL);
  b.wr(SPB_IRQ_STATUS, SPB_IRQ_MASK_ALL);
  if (b.rd(SPB_SHADOW_FREE) != 0) fail("SHADOW_FREE not cleared");
  bool released = false;
  b.drive = [&b, &released, &job]() {
    const bool setup = b.top->apb_psel && !b.top->apb_penable && b.top->apb_paddr == SPB_SHADOW_FREE;
    b.top->rel_valid = setup && !released;
    b.top->rel_copy = uint8_t(job.copy);
    if (setup) released = true;
  };
  b.wr(SPB_SHADOW_FREE, 0x01);
  b.drive = nullptr;
  b.top->rel_valid = 0;
  if (!(b.rd(SPB_SHADOW_FREE) & 1)) fail("SHADOW_FREE bit lost in the cycle of its clear");
  if (!(b.rd(SPB_IRQ_STATUS) & (1u << SPB_IRQ_SHADOW_FREE))) fail("SHADOW_FREE cause not raised");

  // VALIDATE_DONE: the same validation timed twice
  b.load(3, prof);
  b.slot_wr(3, SPB_SLOT_CMD, SPB_SLOT_CMD_VALIDATE);
  const uint64_t first_start = b.cycle;
  b.wait_validate(3);
  const uint64_t duration = b.last_validate_done - first_start;
  b.wr(SPB_VALIDATE_DONE, SPB_SLOT_MASK_ALL);
  b.wr(SPB_IRQ_STATUS, SPB_IRQ_MASK_ALL);
  b.slot_wr(3, SPB_SLOT_EDGES, spb::header_regs(prof)[spb::HDR_EDGES]);
  b.slot_wr(3, SPB_SLOT_CMD, SPB_SLOT_CMD_VALIDATE);
  const uint64_t second_start = b.cycle;
  while (b.cycle + 1 < second_start + duration) b.step();
  b.wr(SPB_VALIDATE_DONE, 1u << 3);
  if (b.last_validate_done + 1 != b.cycle) fail("validation time changed between two runs");
  b.validate_done_seen = 0;
  if (!(b.rd(SPB_VALIDATE_DONE) & (1u << 3))) fail("VALIDATE_DONE bit lost in the cycle of its clear");
  b.wr(SPB_VALIDATE_DONE, 1u << 3);
  if (b.rd(SPB_VALIDATE_DONE) != 0) fail("VALIDATE_DONE not cleared");
  note("validation %llu cycles, %llu APB accesses checked", (unsigned long long)duration,
       (unsigned long long)score->apb_checked);
}

// -----------------------------------------------------------------------------
// Acceptance in the completion cycle of COMMIT
// -----------------------------------------------------------------------------
void test_commit_race(Bench& b) {
  auto score = start(b);
  const spb::Profile first = load_case("small64.prof");
  const spb::Profile second = load_case("small256.prof");
  const int old_copy = install(b, 2, first);
  b.load(2, second);
  validate(b, 2);
  const int old_gen = active_gen(b.slot_status(2));

  // A job waiting from the setup phase is accepted in the commit cycle. The
  // next one is held in the cycle after the commit and then takes the new copy.
  Bench::Accept race{}, after{};
  int phase = 0;
  int after_waits = 0;
  b.drive = [&]() {
    const bool command = b.top->apb_psel && b.top->apb_paddr == SPB_SLOT_ADDR(2, SPB_SLOT_CMD);
    b.top->acc_valid = 0;
    if (command && phase == 0) {
      b.top->acc_valid = 1;
      b.top->acc_slot = 2;
      b.top->acc_op = SPB_OP_DECODE;
      b.top->eval();
      if (b.top->apb_penable) {
        if (!b.top->apb_pready || !b.top->acc_ready) fail("commit and job not in the same cycle");
        race = {b.top->acc_copy, b.top->acc_gen, b.top->acc_cause, bool(b.top->acc_ok)};
        phase = 1;
      }
    } else if (phase == 1) {
      b.top->acc_valid = 1;
      b.top->acc_slot = 2;
      b.top->eval();
      if (b.top->acc_ready) {
        after = {b.top->acc_copy, b.top->acc_gen, b.top->acc_cause, bool(b.top->acc_ok)};
        phase = 2;
      } else {
        ++after_waits;
      }
    }
  };
  commit(b, 2);
  for (int i = 0; i < 8 && phase == 1; ++i) b.step();
  b.drive = nullptr;
  b.top->acc_valid = 0;
  if (phase != 2) fail("race not driven");
  if (after_waits == 0) fail("job accepted in the cycle after the commit");
  if (race.copy != old_copy || race.gen != old_gen) fail("job in the commit cycle took copy %d gen %d", race.copy, race.gen);
  if (after.copy != (old_copy ^ 1) || after.gen != ((old_gen + 1) & 0xFF))
    fail("job after the commit took copy %d gen %d", after.copy, after.gen);

  // The old copy is the shadow and is held, so it is not free yet
  b.shadow_free_seen = 0;
  const uint32_t st = b.slot_status(2);
  if (writable(st) || active_copy(st) != (after.copy & 1)) fail("slot STATUS 0x%08x after the race", st);
  b.release(race.copy);
  b.idle(2);
  if (!(b.shadow_free_seen & (1u << 2))) fail("no SHADOW_FREE after the last job on the old copy ended");
  b.release(after.copy);

  // Same race with the old copy unreferenced apart from the racing job
  b.load(2, first);
  validate(b, 2);
  phase = 0;
  b.drive = [&]() {
    const bool command = b.top->apb_psel && b.top->apb_paddr == SPB_SLOT_ADDR(2, SPB_SLOT_CMD);
    b.top->acc_valid = command && phase == 0;
    b.top->acc_slot = 2;
    if (command && phase == 0 && b.top->apb_penable) {
      b.top->eval();
      if (!b.top->acc_ready) fail("job not accepted in the commit cycle");
      race = {b.top->acc_copy, b.top->acc_gen, b.top->acc_cause, bool(b.top->acc_ok)};
      phase = 1;
    }
  };
  b.shadow_free_seen = 0;
  commit(b, 2);
  b.drive = nullptr;
  b.top->acc_valid = 0;
  b.idle(2);
  if (b.shadow_free_seen & (1u << 2)) fail("SHADOW_FREE although a job took the old copy in the commit cycle");
  b.release(race.copy);
  b.idle(2);
  if (!(b.shadow_free_seen & (1u << 2))) fail("no SHADOW_FREE after the racing job ended");
  note("%llu jobs, %llu APB accesses checked", (unsigned long long)score->acc_checked,
       (unsigned long long)score->apb_checked);
}

// -----------------------------------------------------------------------------
// Refused writes, VALIDATE and COMMIT
// -----------------------------------------------------------------------------
void test_refuse(Bench& b) {
  auto score = start(b);
  const spb::Profile a = load_case("small64.prof");
  const spb::Profile big = load_case("gf64_n682_w4.prof");
  const spb::Derived a_der = spb::validate(a);

  // Referenced shadow
  install(b, 1, a);
  const Bench::Accept job = b.accept(1);
  install(b, 1, load_case("rate56.prof"));
  const uint32_t st = b.slot_status(1);
  const uint32_t ptr = b.slot_rd(1, SPB_SLOT_EDGE_PTR);
  if (writable(st)) fail("referenced shadow writable");
  for (uint32_t off = SPB_SLOT_FIELD; off <= SPB_SLOT_EDGES; off += 4)
    expect_refused(b, SPB_SLOT_ADDR(1, off), true, 0, "header write to a referenced shadow");
  expect_refused(b, SPB_SLOT_ADDR(1, SPB_SLOT_EDGE_DATA), true, 0x1234, "EDGE_DATA write to a referenced shadow");
  expect_refused(b, SPB_SLOT_ADDR(1, SPB_SLOT_EDGE_DATA), false, 0, "EDGE_DATA read of a referenced shadow");
  expect_refused(b, SPB_SLOT_ADDR(1, SPB_SLOT_CMD), true, SPB_SLOT_CMD_VALIDATE, "VALIDATE of a referenced shadow");
  expect_refused(b, SPB_SLOT_ADDR(1, SPB_SLOT_CMD), true, SPB_SLOT_CMD_COMMIT, "COMMIT of a referenced shadow");
  read_slot(b, 1);
  if (b.slot_status(1) != st || b.slot_rd(1, SPB_SLOT_EDGE_PTR) != ptr) fail("refused requests changed the slot");
  compare_image("referenced shadow", b.read_copy(job.copy), a_der, a.edges);
  b.release(job.copy);
  if (!writable(b.slot_status(1))) fail("shadow not writable after its job ended");

  // Validating shadow
  b.load(2, big);
  b.slot_wr(2, SPB_SLOT_CMD, SPB_SLOT_CMD_VALIDATE);
  if (shadow_state(b.slot_status(2)) != SPB_SHADOW_VALIDATING) fail("shadow not VALIDATING");
  for (uint32_t off = SPB_SLOT_FIELD; off <= SPB_SLOT_EDGES; off += 4) {
    expect_refused(b, SPB_SLOT_ADDR(2, off), true, 0, "header write during validation");
    b.slot_rd(2, off);
  }
  expect_refused(b, SPB_SLOT_ADDR(2, SPB_SLOT_EDGE_DATA), true, 0, "EDGE_DATA write during validation");
  expect_refused(b, SPB_SLOT_ADDR(2, SPB_SLOT_EDGE_DATA), false, 0, "EDGE_DATA read during validation");
  expect_refused(b, SPB_SLOT_ADDR(2, SPB_SLOT_CMD), true, SPB_SLOT_CMD_VALIDATE, "VALIDATE during validation");
  expect_refused(b, SPB_SLOT_ADDR(2, SPB_SLOT_CMD), true, SPB_SLOT_CMD_COMMIT, "COMMIT during validation");
  b.slot_rd(2, SPB_SLOT_REFCNT);
  b.slot_rd(2, SPB_SLOT_LAYERS);
  if (shadow_state(b.slot_status(2)) != SPB_SHADOW_VALIDATING) fail("refusals ended the validation");
  b.wait_validate(2);
  if (shadow_state(b.slot_status(2)) != SPB_SHADOW_GOOD) fail("validation after refusals not GOOD");

  // DIRTY shadow
  expect_refused(b, SPB_SLOT_ADDR(3, SPB_SLOT_CMD), true, SPB_SLOT_CMD_COMMIT, "COMMIT of a shadow never validated");
  b.load(3, a);
  validate(b, 3);
  b.slot_wr(3, SPB_SLOT_SIZE, spb::header_regs(a)[spb::HDR_SIZE]);
  if (shadow_state(b.slot_status(3)) != SPB_SHADOW_DIRTY) fail("header write did not make the shadow DIRTY");
  expect_refused(b, SPB_SLOT_ADDR(3, SPB_SLOT_CMD), true, SPB_SLOT_CMD_COMMIT, "COMMIT of a DIRTY shadow");
  validate(b, 3);
  b.slot_wr(3, SPB_SLOT_EDGE_PTR, 4);
  if (shadow_state(b.slot_status(3)) != SPB_SHADOW_GOOD) fail("EDGE_PTR write changed the shadow state");
  b.slot_wr(3, SPB_SLOT_EDGE_DATA, a.entry[4]);
  expect_refused(b, SPB_SLOT_ADDR(3, SPB_SLOT_CMD), true, SPB_SLOT_CMD_COMMIT, "COMMIT after an edge write");
  if ((b.slot_status(3) & SPB_SLOT_STATUS_ACTIVE_COMMITTED)) fail("refused commit committed");

  // Edge pointer at the end of the table
  for (uint32_t p : {2728u, 2729u, 4095u}) {
    b.slot_wr(4, SPB_SLOT_EDGE_PTR, p);
    expect_refused(b, SPB_SLOT_ADDR(4, SPB_SLOT_EDGE_DATA), true, 1, "EDGE_DATA write past the table");
    expect_refused(b, SPB_SLOT_ADDR(4, SPB_SLOT_EDGE_DATA), false, 0, "EDGE_DATA read past the table");
    if (b.slot_rd(4, SPB_SLOT_EDGE_PTR) != p) fail("refused EDGE_DATA moved EDGE_PTR");
  }
  b.slot_wr(4, SPB_SLOT_EDGE_PTR, 2727);
  b.slot_wr(4, SPB_SLOT_EDGE_DATA, 0x5A5A5);
  if (b.slot_rd(4, SPB_SLOT_EDGE_PTR) != 2728) fail("EDGE_PTR after the last entry");
  b.slot_wr(4, SPB_SLOT_EDGE_PTR, 2727);
  if (b.slot_rd(4, SPB_SLOT_EDGE_DATA) != 0x5A5A5) fail("last entry read back");

  // Command values
  for (uint32_t cmd : {0u, 3u, 0xFFFFFFFCu, 0x7u}) expect_refused(b, SPB_SLOT_ADDR(5, SPB_SLOT_CMD), true, cmd, "unknown command");
  b.slot_wr(5, SPB_SLOT_CMD, 0x100u | SPB_SLOT_CMD_VALIDATE);
  b.wait_validate(5);
  note("%llu APB accesses checked", (unsigned long long)score->apb_checked);
}

// -----------------------------------------------------------------------------
// Back-to-back commits with jobs in flight (design review R2)
// -----------------------------------------------------------------------------
void test_r2(Bench& b) {
  auto score = start(b);
  const spb::Profile x = load_case("small64.prof");
  const spb::Profile y = load_case("testcode.prof");
  const spb::Derived x_der = spb::validate(x);
  const spb::Derived y_der = spb::validate(y);

  const int x_copy = install(b, 4, x);
  std::vector<Bench::Accept> x_jobs;
  for (int i = 0; i < 3; ++i) x_jobs.push_back(b.accept(4));
  for (const auto& j : x_jobs)
    if (j.copy != x_copy || !j.ok) fail("job did not take X");

  b.load(4, y);
  validate(b, 4);
  commit(b, 4);
  const uint32_t st = b.slot_status(4);
  const uint32_t refcnt = b.slot_rd(4, SPB_SLOT_REFCNT);
  if (SPB_GET(refcnt, SPB_SLOT_REFCNT_SHADOW) != 3 || SPB_GET(refcnt, SPB_SLOT_REFCNT_ACTIVE) != 0)
    fail("REFCNT 0x%08x after commit of Y", refcnt);

  // Second commit refused, nothing moves
  expect_refused(b, SPB_SLOT_ADDR(4, SPB_SLOT_CMD), true, SPB_SLOT_CMD_COMMIT, "second commit with X in use");
  expect_refused(b, SPB_SLOT_ADDR(4, SPB_SLOT_CMD), true, SPB_SLOT_CMD_VALIDATE, "VALIDATE of X in use");
  expect_refused(b, SPB_SLOT_ADDR(4, SPB_SLOT_EDGES), true, 1, "header write to X in use");
  if (b.slot_status(4) != st || b.slot_rd(4, SPB_SLOT_REFCNT) != refcnt) fail("refused commit changed the slot");

  const Bench::Accept y_job = b.accept(4);
  if (y_job.copy != (x_copy ^ 1) || y_job.gen != active_gen(st)) fail("new job did not take Y");
  compare_image("X under its jobs", b.read_copy(x_copy, 1), x_der, x.edges);
  compare_image("Y", b.read_copy(y_job.copy, 2), y_der, y.edges);

  // X is free once its last job ends, and can then be committed back
  for (size_t i = 0; i < x_jobs.size(); ++i) {
    b.shadow_free_seen = 0;
    expect_refused(b, SPB_SLOT_ADDR(4, SPB_SLOT_CMD), true, SPB_SLOT_CMD_COMMIT, "commit with X in use");
    b.release(x_jobs[i].copy);
    b.idle(2);
    const bool last = i + 1 == x_jobs.size();
    if (bool(b.shadow_free_seen & (1u << 4)) != last) fail("SHADOW_FREE after release %zu of 3", i + 1);
  }
  commit(b, 4);
  const Bench::Accept x_again = b.accept(4);
  if (x_again.copy != x_copy || x_again.gen != ((active_gen(st) + 1) & 0xFF)) fail("commit back to X");
  compare_image("Y after X came back", b.read_copy(y_job.copy, 0), y_der, y.edges);
  b.release_two(y_job.copy, x_again.copy);
  note("%llu jobs, %llu APB accesses checked", (unsigned long long)score->acc_checked,
       (unsigned long long)score->apb_checked);
}

// -----------------------------------------------------------------------------
// Reference counts
// -----------------------------------------------------------------------------
void test_refcount(Bench& b) {
  auto score = start(b);
  const spb::Profile prof = load_case("small64.prof");
  const int c0 = install(b, 0, prof);
  const int c1 = install(b, 1, prof);

  auto count = [&](int slot) { return int(SPB_GET(b.slot_rd(slot, SPB_SLOT_REFCNT), SPB_SLOT_REFCNT_ACTIVE)); };
  for (int i = 0; i < 3; ++i) b.accept(0);
  if (count(0) != 3) fail("count after three jobs");

  // Accept and release on one copy in one cycle, after the lookup cycle
  b.top->acc_valid = 1;
  b.top->acc_slot = 0;
  b.step();
  b.top->rel_valid = 1;
  b.top->rel_copy = uint8_t(c0);
  b.step();
  b.top->acc_valid = 0;
  b.top->rel_valid = 0;
  if (count(0) != 3) fail("accept and release in one cycle changed the count");

  // Both release ports on one copy
  b.release_two(c0, c0);
  if (count(0) != 1) fail("two releases in one cycle");

  // Accept on one copy, release on another
  b.accept(1);
  b.top->acc_valid = 1;
  b.top->acc_slot = 1;
  b.step();
  b.top->rel_valid = 1;
  b.top->rel_copy = uint8_t(c0);
  b.step();
  b.top->acc_valid = 0;
  b.top->rel_valid = 0;
  if (count(0) != 0 || count(1) != 2) fail("accept and release on two copies");

  // Largest count. The job side never holds that many jobs, and the bound
  // checker asserts that no job is accepted at it.
  for (int i = 0; i < 253; ++i) b.accept(1);
  if (count(1) != 255) fail("count %d, expected 255", count(1));
  for (int i = 0; i < 255; i += 2) {
    if (i + 1 < 255) b.release_two(c1, c1);
    else b.release(c1);
  }
  if (count(1) != 0) fail("count did not return to zero");
  note("%llu jobs, %llu releases checked", (unsigned long long)score->acc_checked,
       (unsigned long long)score->release_checked);
}

// -----------------------------------------------------------------------------
// Acceptance ready from a register
// -----------------------------------------------------------------------------
// Ready must not follow the requested slot or operation within a cycle, also
// with one copy at a large count.
void test_ready_registered(Bench& b) {
  auto score = start(b);
  const spb::Profile prof = load_case("small64.prof");
  const int c0 = install(b, 0, prof);
  const int c1 = install(b, 1, prof);
  (void)c0;
  for (int i = 0; i < 255; ++i) b.accept(1);

  int changes = 0;
  for (int cycle = 0; cycle < 64; ++cycle) {
    b.top->acc_valid = 1;
    b.top->acc_slot = 0;
    b.top->acc_op = SPB_OP_DECODE;
    b.top->clk = 0;
    b.top->eval();
    const bool first = b.top->acc_ready;
    for (int slot = 1; slot < kSlots; ++slot) {
      b.top->acc_slot = slot;
      b.top->acc_op = slot & 1;
      b.top->eval();
      if (bool(b.top->acc_ready) != first) ++changes;
    }
    b.top->acc_slot = 0;
    b.top->acc_op = SPB_OP_DECODE;
    b.top->eval();
    b.step();
  }
  b.top->acc_valid = 0;
  b.step();
  if (changes != 0) fail("acceptance ready followed the requested slot within a cycle %d times", changes);
  for (int i = 0; i < 255; ++i) b.release(c1);
  note("%llu jobs checked", (unsigned long long)score->acc_checked);
}

// -----------------------------------------------------------------------------
// Last release of the shadow against a write, VALIDATE or COMMIT
// -----------------------------------------------------------------------------
// A request that completes in the cycle of the shadow's last release sees the
// count before the release and is refused. A request whose setup phase is the
// cycle of the release completes in the next cycle and is accepted.
void test_release_race(Bench& b) {
  auto score = start(b);
  const spb::Profile prof = load_case("small64.prof");
  constexpr int kSlot = 4;
  install(b, kSlot, prof);

  struct Request {
    const char* name;
    uint32_t offset;
    uint32_t data;
  };
  const Request requests[] = {
      {"header write", SPB_SLOT_DECODE, spb::header_regs(prof)[spb::HDR_DECODE]},
      {"VALIDATE", SPB_SLOT_CMD, SPB_SLOT_CMD_VALIDATE},
      {"COMMIT", SPB_SLOT_CMD, SPB_SLOT_CMD_COMMIT},
  };
  int refused = 0;
  int accepted = 0;
  for (const Request& request : requests) {
    for (const bool in_completion : {true, false}) {
      // Good shadow held by one job
      b.load(kSlot, prof);
      validate(b, kSlot);
      const Bench::Accept job = b.accept(kSlot);
      commit(b, kSlot);
      if (writable(b.slot_status(kSlot))) fail("shadow held by a job is writable");

      // Last release in the completion or the setup cycle of the request
      const uint32_t addr = SPB_SLOT_ADDR(kSlot, request.offset);
      bool released = false;
      b.drive = [&]() {
        const bool phase = b.top->apb_psel && b.top->apb_paddr == addr && bool(b.top->apb_penable) == in_completion;
        b.top->rel_valid = phase && !released;
        b.top->rel_copy = uint8_t(job.copy);
        if (phase) released = true;
      };
      const ApbResult result = b.try_wr(addr, request.data);
      b.drive = nullptr;
      b.top->rel_valid = 0;
      if (!released) fail("%s: release not driven", request.name);

      if (in_completion && !result.err)
        fail("%s completing in the cycle of the last release was accepted", request.name);
      if (!in_completion && result.err)
        fail("%s completing in the cycle after the last release was refused", request.name);
      if (in_completion)
        ++refused;
      else
        ++accepted;
      if (!result.err && request.offset == SPB_SLOT_CMD && request.data == SPB_SLOT_CMD_VALIDATE)
        b.wait_validate(kSlot);
      b.idle(2);
    }
  }
  note("%d requests refused, %d accepted, %llu APB accesses checked", refused, accepted,
       (unsigned long long)score->apb_checked);
}

// -----------------------------------------------------------------------------
// Shadow free status and interrupt
// -----------------------------------------------------------------------------
void test_shadow_free(Bench& b) {
  auto score = start(b);
  const spb::Profile prof = load_case("small256.prof");
  b.wr(SPB_IRQ_ENABLE, 1u << SPB_IRQ_SHADOW_FREE);

  // End of a validation
  b.load(6, prof);
  b.shadow_free_seen = 0;
  validate(b, 6);
  b.idle(2);
  if (!(b.shadow_free_seen & (1u << 6))) fail("no SHADOW_FREE at the end of a validation");
  if (!(b.rd(SPB_SHADOW_FREE) & (1u << 6)) || !b.top->irq) fail("SHADOW_FREE register or irq after validation");
  b.wr(SPB_SHADOW_FREE, SPB_SLOT_MASK_ALL);
  b.wr(SPB_IRQ_STATUS, SPB_IRQ_MASK_ALL);
  if (b.top->irq) fail("irq after clearing");

  // Commit that leaves an unreferenced shadow
  b.shadow_free_seen = 0;
  commit(b, 6);
  b.idle(2);
  if (!(b.shadow_free_seen & (1u << 6)) || !b.top->irq) fail("no SHADOW_FREE for a commit that leaves a free copy");
  b.wr(SPB_SHADOW_FREE, SPB_SLOT_MASK_ALL);
  b.wr(SPB_IRQ_STATUS, SPB_IRQ_MASK_ALL);

  // Commit that leaves a referenced shadow, freed by its last release
  const Bench::Accept j1 = b.accept(6);
  const Bench::Accept j2 = b.accept(6);
  b.load(6, prof);
  validate(b, 6);
  b.wr(SPB_SHADOW_FREE, SPB_SLOT_MASK_ALL);
  b.wr(SPB_IRQ_STATUS, SPB_IRQ_MASK_ALL);
  b.shadow_free_seen = 0;
  commit(b, 6);
  b.idle(2);
  if (b.shadow_free_seen || b.top->irq) fail("SHADOW_FREE for a referenced shadow");
  if (writable(b.slot_status(6))) fail("referenced shadow writable");
  b.release(j1.copy);
  b.idle(2);
  if (b.shadow_free_seen || b.rd(SPB_SHADOW_FREE)) fail("SHADOW_FREE with a job still on the shadow");
  b.release(j2.copy);
  b.idle(2);
  if (!(b.shadow_free_seen & (1u << 6)) || !(b.rd(SPB_SHADOW_FREE) & (1u << 6)) || !b.top->irq)
    fail("no SHADOW_FREE after the last release");
  if (!writable(b.slot_status(6))) fail("shadow not writable after the last release");

  // Releases of the active copy do not free the shadow
  const Bench::Accept j3 = b.accept(6);
  b.wr(SPB_SHADOW_FREE, SPB_SLOT_MASK_ALL);
  b.shadow_free_seen = 0;
  b.release(j3.copy);
  b.idle(2);
  if (b.shadow_free_seen) fail("SHADOW_FREE for a release of the active copy");
  note("%llu events checked", (unsigned long long)score->events_checked);
}

// -----------------------------------------------------------------------------
// Derived data of a shadow that is not GOOD
// -----------------------------------------------------------------------------
// LAYERS and the link bits of EDGE_DATA show the last validation only while
// the shadow is GOOD; each state is read against fixed values, not the model.
void test_shadow_derived(Bench& b) {
  auto score = start(b);
  const spb::Profile prof = load_case("small64.prof");
  const spb::Derived der = spb::validate(prof);
  if (der.cause != spb::PROF_OK || der.layers < 2) fail("small64.prof is not a good profile of several layers");
  int linked = -1;
  for (int e = 0; e < prof.edges && linked < 0; ++e)
    if (der.entry[e] >> 20) linked = e;
  if (linked < 0) fail("small64.prof has no edge with a non-zero link");
  const int slot = 5;

  auto state_name = [](int state) {
    static const char* const names[] = {"DIRTY", "VALIDATING", "GOOD", "BAD"};
    return names[state & 3];
  };
  auto expect_derived = [&](int want_state, const char* when, bool table_written = true) {
    const int state = shadow_state(b.slot_status(slot));
    if (state != want_state) fail("%s: shadow %s, %s expected", when, state_name(state), state_name(want_state));
    const bool good = state == SPB_SHADOW_GOOD;
    const uint32_t layers = b.slot_rd(slot, SPB_SLOT_LAYERS);
    if (layers != (good ? uint32_t(der.layers) : 0u))
      fail("%s: LAYERS reads %u while the shadow is %s", when, layers, state_name(state));
    b.slot_wr(slot, SPB_SLOT_EDGE_PTR, uint32_t(linked));
    const uint32_t entry = b.slot_rd(slot, SPB_SLOT_EDGE_DATA);
    const uint32_t want = good ? der.entry[linked] : (prof.entry[linked] & spb::kEdgeSwMask);
    const uint32_t mask = table_written ? 0xFFFFFFFFu : ~spb::kEdgeSwMask;
    if ((entry & mask) != (want & mask))
      fail("%s: EDGE_DATA %d reads 0x%08x while the shadow is %s, 0x%08x expected", when, linked, entry,
           state_name(state), want);
  };

  // GOOD after the first validation
  expect_derived(SPB_SHADOW_DIRTY, "after reset", false);
  b.load(slot, prof);
  expect_derived(SPB_SHADOW_DIRTY, "after loading");
  validate(b, slot);
  expect_derived(SPB_SHADOW_GOOD, "after validation");

  // VALIDATING again: LAYERS read between two STATUS reads that both show it
  b.slot_wr(slot, SPB_SLOT_CMD, SPB_SLOT_CMD_VALIDATE);
  int sandwiched = 0;
  for (;;) {
    const int before = shadow_state(b.slot_status(slot));
    const uint32_t layers = b.slot_rd(slot, SPB_SLOT_LAYERS);
    const int after = shadow_state(b.slot_status(slot));
    if (before != SPB_SHADOW_VALIDATING || after != SPB_SHADOW_VALIDATING) break;
    if (layers != 0) fail("LAYERS reads %u while the shadow is VALIDATING after a GOOD validation", layers);
    ++sandwiched;
  }
  if (sandwiched == 0) fail("no LAYERS read fell inside the second validation");
  b.wait_validate(slot);
  expect_derived(SPB_SHADOW_GOOD, "after the second validation");

  // DIRTY after a header write of the old value, then after an edge write
  b.slot_wr(slot, SPB_SLOT_DECODE, spb::header_regs(prof)[spb::HDR_DECODE]);
  expect_derived(SPB_SHADOW_DIRTY, "after a DECODE write to a GOOD shadow");
  validate(b, slot);
  expect_derived(SPB_SHADOW_GOOD, "after validation of the rewritten header");
  b.slot_wr(slot, SPB_SLOT_EDGE_PTR, 0);
  b.slot_wr(slot, SPB_SLOT_EDGE_DATA, prof.entry[0]);
  expect_derived(SPB_SHADOW_DIRTY, "after an EDGE_DATA write to a GOOD shadow");

  // BAD: one row more than the table holds
  spb::Profile bad = prof;
  bad.mrows += 1;
  b.write_header(slot, bad);
  if (spb::validate(bad).cause != spb::PROF_ROW_COUNT) fail("the bad header does not fail ROW_COUNT in the model");
  validate(b, slot);
  expect_derived(SPB_SHADOW_BAD, "after validation of a bad header");

  // A commit leaves the old GOOD active copy behind as the shadow
  b.write_header(slot, prof);
  validate(b, slot);
  commit(b, slot);
  b.load(slot, prof);
  validate(b, slot);
  commit(b, slot);
  expect_derived(SPB_SHADOW_GOOD, "after a commit over a GOOD active copy");
  note("%d LAYERS reads during validation, %llu APB accesses checked", sandwiched,
       (unsigned long long)score->apb_checked);
}

// -----------------------------------------------------------------------------
// Commit generations
// -----------------------------------------------------------------------------
void test_generation(Bench& b) {
  auto score = start(b);
  const spb::Profile prof = load_case("short256.prof");
  install(b, 7, prof);
  b.load(7, prof);
  validate(b, 7);
  for (int i = 2; i <= 300; ++i) {
    commit(b, 7);
    if (i % 37 == 0 || i >= 254) {
      const uint32_t st = b.slot_status(7);
      if (active_gen(st) != (i & 0xFF) || active_copy(st) != (i & 1)) fail("commit %d: STATUS 0x%08x", i, st);
      const Bench::Accept j = b.accept(7);
      if (j.gen != (i & 0xFF) || j.copy != 14 + (i & 1) || !j.ok) fail("commit %d: job gen %d copy %d", i, j.gen, j.copy);
      b.release(j.copy);
    }
  }
  if (active_gen(b.slot_status(6)) != 0) fail("another slot's generation moved");
  note("%llu jobs checked", (unsigned long long)score->acc_checked);
}

}  // namespace pm
