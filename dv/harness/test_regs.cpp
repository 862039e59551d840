// =============================================================================
// test_regs.cpp : register reset values and access behaviour
// =============================================================================
#include <vector>

#include "apb_driver.h"
#include "env.h"
#include "regmap.h"
#include "tests.h"

using namespace tb;

namespace {

enum class Kind { RO, RW, W1C, WO };

struct GlobalReg {
  uint32_t addr;
  const char* name;
  Kind kind;
  uint32_t reset;
  uint32_t mask;   // bits that hold a value
};

// STATUS.IDLE is set after reset because no job is in flight and no validation runs
std::vector<GlobalReg> global_regs() {
  return {
      {SPB_ID, "ID", Kind::RO, SPB_ID_VALUE, 0xFFFFFFFFu},
      {SPB_VERSION, "VERSION", Kind::RO, SPB_VERSION_VALUE | (kOffload ? SPB_VERSION_OFFLOAD : 0u),
       SPB_VERSION_NUMBER_MASK | SPB_VERSION_OFFLOAD},
      {SPB_CTRL, "CTRL", Kind::RW, SPB_CTRL_ENABLE, SPB_CTRL_ENABLE},
      {SPB_STATUS, "STATUS", Kind::RO, SPB_STATUS_IDLE, SPB_STATUS_IN_FLIGHT_MASK | SPB_STATUS_IDLE},
      {SPB_IRQ_STATUS, "IRQ_STATUS", Kind::W1C, 0, SPB_IRQ_MASK_ALL},
      {SPB_IRQ_ENABLE, "IRQ_ENABLE", Kind::RW, 0, SPB_IRQ_MASK_ALL},
      {SPB_SHADOW_FREE, "SHADOW_FREE", Kind::W1C, 0, SPB_SLOT_MASK_ALL},
      {SPB_VALIDATE_DONE, "VALIDATE_DONE", Kind::W1C, 0, SPB_SLOT_MASK_ALL},
      {SPB_ABORT, "ABORT", Kind::WO, 0, 0},
      {SPB_ACCEPTED, "ACCEPTED", Kind::RO, 0, 0xFFFFFFFFu},
      {SPB_COMPLETED, "COMPLETED", Kind::RO, 0, 0xFFFFFFFFu},
      {SPB_ERROR_INFO, "ERROR_INFO", Kind::RO, 0,
       SPB_ERROR_INFO_RING_MASK | SPB_ERROR_INFO_WRITE | SPB_ERROR_INFO_DESC | SPB_ERROR_INFO_CPL},
  };
}

const uint32_t kRingRegs[] = {SPB_RING_SQ_BASE_LO, SPB_RING_SQ_BASE_HI, SPB_RING_SQ_SIZE, SPB_RING_SQ_TAIL,
                              SPB_RING_SQ_HEAD,    SPB_RING_CQ_BASE_LO, SPB_RING_CQ_BASE_HI, SPB_RING_CQ_SIZE,
                              SPB_RING_CQ_HEAD,    SPB_RING_CQ_TAIL,    SPB_RING_CTRL,       SPB_RING_STATUS};

// Every word of the 4 KB window; mapped registers against their reset values
void check_reset_values(Env& env, const char* when) {
  Apb& apb = env.apb;
  for (const GlobalReg& r : global_regs()) {
    const uint32_t got = apb.read(r.addr, Resp::OK).rdata;
    if (got != r.reset) fail("%s: %s reads 0x%08x, reset value 0x%08x", when, r.name, got, r.reset);
  }
  for (int s = 0; s < kSlots; ++s) {
    for (uint32_t offset = 0; offset <= SPB_SLOT_LAYERS; offset += 4) {
      if (offset == SPB_SLOT_EDGE_DATA) continue;
      const uint32_t got = apb.read(reg::slot(s, offset), Resp::OK).rdata;
      const uint32_t want = env.slot[s].read(offset).rdata;
      if (got != want) fail("%s: slot %d register 0x%02x reads 0x%08x, reset value 0x%08x", when, s, offset, got, want);
    }
  }
  for (int r = 0; r < kRings; ++r)
    for (uint32_t offset : kRingRegs) {
      const ApbResult got = apb.read(reg::ring(r, offset), kOffload ? Resp::OK : Resp::ERR);
      if (got.rdata != 0) fail("%s: ring %d register 0x%02x reads 0x%08x, reset value 0", when, r, offset, got.rdata);
    }

  for (uint32_t addr = 0; addr < 0x1000; addr += 4) {
    if (reg::is_mapped(addr)) continue;
    const ApbResult got = apb.read(addr, Resp::ERR);
    if (got.rdata != 0) fail("%s: unmapped 0x%03x reads 0x%08x with PSLVERR, zero expected", when, addr, got.rdata);
  }
}

}  // namespace

// -----------------------------------------------------------------------------
// Reset values
// -----------------------------------------------------------------------------
SPB_TEST(reg_reset_values, 200000) {
  Env env(bench);
  bench.reset();
  check_reset_values(env, "after the first reset");

  // Byte addresses inside a register are not register addresses
  for (uint32_t addr : {0x001u, 0x002u, 0x003u, 0x10Fu, 0x126u})
    if (env.apb.read(addr, Resp::ERR).rdata != 0) fail("unaligned address 0x%03x reads non-zero", addr);

  // Unmapped writes are refused and change nothing
  for (int i = 0; i < 64; ++i) {
    uint32_t addr;
    do addr = bench.rand32() & 0xFFC;
    while (reg::is_mapped(addr));
    env.apb.write(addr, bench.rand32(), Resp::ERR);
  }
  check_reset_values(env, "after unmapped writes");

  // Dirty every writable register, then reset again
  Apb& apb = env.apb;
  apb.wr(SPB_CTRL, 1);
  apb.wr(SPB_IRQ_ENABLE, SPB_IRQ_MASK_ALL);
  for (int s = 0; s < kSlots; ++s) {
    for (uint32_t offset = SPB_SLOT_FIELD; offset <= SPB_SLOT_EDGES; offset += 4)
      env.slot_write(s, offset, bench.rand32());
    env.slot_write(s, SPB_SLOT_EDGE_PTR, bench.rand32() & 0x7FF);
  }
  if (kOffload)
    for (int r = 0; r < kRings; ++r) {
      apb.wr(reg::ring(r, SPB_RING_SQ_BASE_LO), bench.rand32());
      apb.wr(reg::ring(r, SPB_RING_SQ_BASE_HI), bench.rand32());
      apb.wr(reg::ring(r, SPB_RING_SQ_SIZE), uint32_t(bench.range(1, 12)));
      apb.wr(reg::ring(r, SPB_RING_CQ_BASE_LO), bench.rand32());
      apb.wr(reg::ring(r, SPB_RING_CQ_BASE_HI), bench.rand32());
      apb.wr(reg::ring(r, SPB_RING_CQ_SIZE), uint32_t(bench.range(1, 12)));
      apb.wr(reg::ring(r, SPB_RING_CQ_HEAD), 1);
    }
  bench.step(bench.range(0, 5));
  bench.reset(bench.range(1, 8));
  for (auto& s : env.slot) s.reset();
  check_reset_values(env, "after the second reset");
}

// -----------------------------------------------------------------------------
// Read, write and write-one-to-clear behaviour
// -----------------------------------------------------------------------------
SPB_TEST(reg_rw, 400000) {
  Env env(bench);
  Apb& apb = env.apb;
  bench.reset();
  Top& top = bench.top();

  // Read-only registers ignore writes
  for (const GlobalReg& r : global_regs()) {
    if (r.kind != Kind::RO) continue;
    apb.write(r.addr, ~r.reset, Resp::OK);
    const uint32_t got = apb.rd(r.addr);
    if (got != r.reset) fail("%s reads 0x%08x after a write, 0x%08x expected", r.name, got, r.reset);
  }

  // Read-write registers keep their defined bits only
  for (const GlobalReg& r : global_regs()) {
    if (r.kind != Kind::RW) continue;
    for (int i = 0; i < 8; ++i) {
      const uint32_t value = i == 0 ? 0xFFFFFFFFu : i == 1 ? 0 : bench.rand32();
      apb.wr(r.addr, value);
      const uint32_t got = apb.rd(r.addr);
      if (got != (value & r.mask)) fail("%s reads 0x%08x after writing 0x%08x", r.name, got, value);
    }
    apb.wr(r.addr, 0);
  }

  // ABORT with nothing to abort does nothing
  apb.write(SPB_ABORT, 0x80000000u, Resp::OK);
  apb.write(SPB_ABORT, bench.rand32(), Resp::OK);
  if (apb.rd(SPB_ACCEPTED) != 0 || apb.rd(SPB_COMPLETED) != 0) fail("ABORT with no job changed the job counters");

  // Slot headers round trip through the shadow copy
  for (int s = 0; s < kSlots; ++s) {
    for (uint32_t offset = SPB_SLOT_FIELD; offset <= SPB_SLOT_EDGES; offset += 4) {
      for (int i = 0; i < 4; ++i) {
        const uint32_t value = i == 0 ? 0xFFFFFFFFu : bench.rand32();
        env.slot_write(s, offset, value);
        env.slot_read(s, offset);
      }
    }
    env.slot_write(s, SPB_SLOT_STATUS, 0xFFFFFFFFu);
    env.slot_write(s, SPB_SLOT_REFCNT, 0xFFFFFFFFu);
    env.slot_write(s, SPB_SLOT_LAYERS, 0xFFFFFFFFu);
    env.check_slot(s, strf("slot %d header round trip", s));

    // CMD codes other than VALIDATE and COMMIT are refused
    env.slot_write(s, SPB_SLOT_CMD, 0);
    env.slot_write(s, SPB_SLOT_CMD, 3);
    env.slot_write(s, SPB_SLOT_CMD, 2);   // DIRTY shadow: refused
    env.slot_read(s, SPB_SLOT_CMD);
  }

  // Edge pointer: auto-increment on EDGE_DATA writes and reads
  for (int s : {0, 5, 7}) {
    const uint32_t base = uint32_t(bench.range(0, reg::kEMax - 40));
    env.slot_write(s, SPB_SLOT_EDGE_PTR, base);
    for (int i = 0; i < 20; ++i) env.slot_write(s, SPB_SLOT_EDGE_DATA, bench.rand32());
    env.slot_read(s, SPB_SLOT_EDGE_PTR);
    env.slot_write(s, SPB_SLOT_EDGE_PTR, base);
    for (int i = 0; i < 20; ++i) env.slot_read(s, SPB_SLOT_EDGE_DATA);
    env.slot_read(s, SPB_SLOT_EDGE_PTR);

    // The pointer stops at E_MAX, and accesses there are refused
    env.slot_write(s, SPB_SLOT_EDGE_PTR, reg::kEMax - 2);
    env.slot_write(s, SPB_SLOT_EDGE_DATA, bench.rand32() & 0xFFFFF);
    env.slot_write(s, SPB_SLOT_EDGE_DATA, bench.rand32() & 0xFFFFF);
    env.slot_read(s, SPB_SLOT_EDGE_PTR);
    env.slot_write(s, SPB_SLOT_EDGE_DATA, bench.rand32() & 0xFFFFF);
    env.slot_read(s, SPB_SLOT_EDGE_DATA);
    env.slot_read(s, SPB_SLOT_EDGE_PTR);
    env.slot_write(s, SPB_SLOT_EDGE_PTR, 0xFFFFFFFFu);
    env.slot_read(s, SPB_SLOT_EDGE_PTR);
    env.slot_read(s, SPB_SLOT_EDGE_DATA);
    env.slot_write(s, SPB_SLOT_EDGE_DATA, 0);
    env.slot_write(s, SPB_SLOT_EDGE_PTR, reg::kEMax - 2);
    env.slot_read(s, SPB_SLOT_EDGE_DATA);
    env.slot_read(s, SPB_SLOT_EDGE_DATA);
    env.slot_read(s, SPB_SLOT_EDGE_DATA);
    env.slot_read(s, SPB_SLOT_EDGE_PTR);
    env.check_slot(s, strf("slot %d after edge pointer checks", s));
  }

  // A validation raises SHADOW_FREE and VALIDATE_DONE; W1C and the irq pin
  env.write_profile(2, case_profile("small64"));
  env.validate(2);
  const uint32_t causes = (1u << SPB_IRQ_SHADOW_FREE) | (1u << SPB_IRQ_VALIDATE_DONE);
  if ((apb.rd(SPB_IRQ_STATUS) & causes) != causes)
    fail("IRQ_STATUS reads 0x%08x after a validation, causes 0x%x expected", apb.rd(SPB_IRQ_STATUS), causes);
  if (apb.rd(SPB_SHADOW_FREE) != 1u << 2) fail("SHADOW_FREE reads 0x%08x, 0x4 expected", apb.rd(SPB_SHADOW_FREE));
  if (apb.rd(SPB_VALIDATE_DONE) != 1u << 2)
    fail("VALIDATE_DONE reads 0x%08x, 0x4 expected", apb.rd(SPB_VALIDATE_DONE));
  if (top.irq) fail("irq high with IRQ_ENABLE clear");

  auto irq_now = [&]() {
    top.eval();
    return bool(top.irq);
  };
  apb.wr(SPB_IRQ_ENABLE, 1u << SPB_IRQ_VALIDATE_DONE);
  if (!irq_now()) fail("irq low with VALIDATE_DONE pending and enabled");
  apb.wr(SPB_IRQ_ENABLE, ~causes & SPB_IRQ_MASK_ALL);
  if (irq_now()) fail("irq high with only disabled causes pending");
  apb.wr(SPB_IRQ_ENABLE, 1u << SPB_IRQ_SHADOW_FREE);
  if (!irq_now()) fail("irq low with SHADOW_FREE pending and enabled");

  // Writing zeros clears nothing, writing ones clears only those bits
  apb.wr(SPB_IRQ_STATUS, 0);
  apb.wr(SPB_SHADOW_FREE, 0);
  apb.wr(SPB_VALIDATE_DONE, 0xFB);
  if ((apb.rd(SPB_IRQ_STATUS) & causes) != causes) fail("IRQ_STATUS lost a cause on a write of zero");
  if (apb.rd(SPB_SHADOW_FREE) != 4) fail("SHADOW_FREE changed on a write of zero");
  if (apb.rd(SPB_VALIDATE_DONE) != 4) fail("VALIDATE_DONE changed on a write to other bits");
  apb.wr(SPB_IRQ_STATUS, 1u << SPB_IRQ_SHADOW_FREE);
  if (irq_now()) fail("irq high after its only enabled cause was cleared");
  if (apb.rd(SPB_IRQ_STATUS) != 1u << SPB_IRQ_VALIDATE_DONE)
    fail("IRQ_STATUS reads 0x%08x after clearing SHADOW_FREE", apb.rd(SPB_IRQ_STATUS));
  apb.wr(SPB_IRQ_ENABLE, SPB_IRQ_MASK_ALL);
  if (!irq_now()) fail("irq low with VALIDATE_DONE pending and every cause enabled");
  apb.wr(SPB_IRQ_STATUS, 0xFFFFFFFFu);
  if (irq_now()) fail("irq high after IRQ_STATUS was cleared");
  if (apb.rd(SPB_IRQ_STATUS) != 0) fail("IRQ_STATUS not cleared by writing ones");
  apb.wr(SPB_SHADOW_FREE, 0xFFFFFFFFu);
  apb.wr(SPB_VALIDATE_DONE, 4);
  if (apb.rd(SPB_SHADOW_FREE) != 0 || apb.rd(SPB_VALIDATE_DONE) != 0) fail("slot W1C bits not cleared");
  apb.wr(SPB_IRQ_ENABLE, 0);

  // Links of a good table read back through EDGE_DATA, reserved bits of writes ignored
  env.slot_write(2, SPB_SLOT_EDGE_PTR, 0);
  for (size_t e = 0; e < case_profile("small64").entry.size(); ++e) env.slot_read(2, SPB_SLOT_EDGE_DATA);
  env.slot_write(2, SPB_SLOT_EDGE_PTR, 3);
  env.slot_write(2, SPB_SLOT_EDGE_DATA, (bench.rand32() & 0xFFF00000u) | 0x0400Au);
  env.slot_write(2, SPB_SLOT_EDGE_PTR, 3);
  env.slot_read(2, SPB_SLOT_EDGE_DATA);
  env.check_slot(2, "slot 2 after an edge write to a good shadow");

  // Ring registers (Offload)
  if (kOffload) {
    for (int r = 0; r < kRings; ++r) {
      struct Field {
        uint32_t offset;
        uint32_t mask;
      };
      const Field fields[] = {{SPB_RING_SQ_BASE_LO, SPB_RING_SQ_BASE_LO_MASK},
                              {SPB_RING_SQ_BASE_HI, SPB_RING_BASE_HI_MASK},
                              {SPB_RING_CQ_BASE_LO, SPB_RING_CQ_BASE_LO_MASK},
                              {SPB_RING_CQ_BASE_HI, SPB_RING_BASE_HI_MASK},
                              {SPB_RING_CTRL, SPB_RING_CTRL_PRIORITY_MASK}};
      for (const Field& f : fields)
        for (int i = 0; i < 4; ++i) {
          const uint32_t value = i == 0 ? 0xFFFFFFFFu & ~1u : bench.rand32() & ~1u;
          apb.wr(reg::ring(r, f.offset), value);
          const uint32_t got = apb.rd(reg::ring(r, f.offset));
          if (got != (value & f.mask))
            fail("ring %d register 0x%02x reads 0x%08x after writing 0x%08x", r, f.offset, got, value);
        }
      for (uint32_t offset : {SPB_RING_SQ_SIZE, SPB_RING_CQ_SIZE})
        for (uint32_t size = SPB_RING_SIZE_LOG2_MIN; size <= SPB_RING_SIZE_LOG2_MAX; ++size) {
          apb.wr(reg::ring(r, offset), size | (bench.rand32() & ~0xFu));
          if (apb.rd(reg::ring(r, offset)) != size) fail("ring %d size register 0x%02x lost %u", r, offset, size);
        }
      for (uint32_t offset : {SPB_RING_SQ_TAIL, SPB_RING_CQ_HEAD}) {
        const uint32_t value = bench.rand32() & SPB_RING_INDEX_MASK;
        apb.wr(reg::ring(r, offset), value);
        if (apb.rd(reg::ring(r, offset)) != value) fail("ring %d index register 0x%02x lost %u", r, offset, value);
      }
      for (uint32_t offset : {SPB_RING_SQ_HEAD, SPB_RING_CQ_TAIL, SPB_RING_STATUS}) {
        apb.write(reg::ring(r, offset), 0xFFFFFFFFu, Resp::OK);
        if (apb.rd(reg::ring(r, offset)) != 0) fail("ring %d register 0x%02x changed on a write", r, offset);
      }

      // An enabled ring refuses writes to its base, size and index registers
      apb.wr(reg::ring(r, SPB_RING_SQ_TAIL), 0);
      apb.wr(reg::ring(r, SPB_RING_CQ_HEAD), 0);
      apb.wr(reg::ring(r, SPB_RING_CTRL), SPB_RING_CTRL_ENABLE);
      for (uint32_t offset : {SPB_RING_SQ_BASE_LO, SPB_RING_SQ_BASE_HI, SPB_RING_SQ_SIZE, SPB_RING_CQ_BASE_LO,
                              SPB_RING_CQ_BASE_HI, SPB_RING_CQ_SIZE}) {
        const uint32_t before = apb.rd(reg::ring(r, offset));
        apb.write(reg::ring(r, offset), ~before, Resp::ERR);
        if (apb.rd(reg::ring(r, offset)) != before) fail("ring %d register 0x%02x changed while enabled", r, offset);
      }
      apb.write(reg::ring(r, SPB_RING_SQ_TAIL), 0, Resp::OK);
      apb.write(reg::ring(r, SPB_RING_CQ_HEAD), 0, Resp::OK);
      if (apb.rd(reg::ring(r, SPB_RING_CTRL)) != SPB_RING_CTRL_ENABLE) fail("ring %d CTRL lost ENABLE", r);
      apb.wr(reg::ring(r, SPB_RING_CTRL), 0);
      if (apb.rd(reg::ring(r, SPB_RING_STATUS)) != 0) fail("ring %d STATUS non-zero with no traffic", r);
    }
  }

  // Nothing above may have started a job
  if (apb.rd(SPB_ACCEPTED) != 0) fail("ACCEPTED non-zero after register tests");
  if (bench.top().irq) fail("irq high at the end with IRQ_ENABLE clear");
}
