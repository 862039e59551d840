// =============================================================================
// test_profile.cpp : profile loading, validation causes and commit refusals
// =============================================================================
#include <functional>
#include <vector>

#include "apb_driver.h"
#include "env.h"
#include "regmap.h"
#include "tests.h"
#if defined(SPB_BUILD_OFFLOAD)
#include "axi_mem.h"
#else
#include "axis_source.h"
#endif

using namespace tb;

namespace {

// One defect per validation rule, applied to a good profile
spb::Profile bad_profile(const spb::Profile& good, int cause) {
  spb::Profile p = good;
  auto set_col = [&](int e, int col) { p.entry[e] = (p.entry[e] & ~0x3FFu) | uint32_t(col); };
  auto set_coef = [&](int e, int coef) { p.entry[e] = (p.entry[e] & ~(0xFFu << 10)) | uint32_t(coef) << 10; };
  switch (cause) {
    case spb::PROF_FIELD:
      p.m = 7;
      break;
    case spb::PROF_POLY:
      p.poly = 0x41;   // x^6 + 1 is not primitive
      break;
    case spb::PROF_LENGTH:
      p.m = 8, p.poly = 0x11D, p.n = 513;
      break;
    case spb::PROF_HEADER:
      p.budget = 2 * p.nm + 1;
      break;
    case spb::PROF_EDGE_COUNT:
      p.edges = 0;
      break;
    case spb::PROF_COL_INDEX:
      set_col(5, p.n);
      break;
    case spb::PROF_COEF:
      set_coef(7, 0);
      break;
    case spb::PROF_ROW_WEIGHT:
      p.entry[0] |= 1u << 18;
      break;
    case spb::PROF_ROW_COUNT:
      p.mrows -= 1;
      break;
    case spb::PROF_LAYER:
      for (size_t e = 0; e + 1 < p.entry.size(); ++e)
        if (spb::edge_layer_last(p.entry[e])) {
          p.entry[e] &= ~(1u << 19);
          break;
        }
      break;
    case spb::PROF_SHARED_COL: {
      // Row 1 takes a column of row 0, both in layer 0
      const int first_row1 = [&] {
        for (size_t e = 0; e < p.entry.size(); ++e)
          if (spb::edge_row_last(p.entry[e])) return int(e) + 1;
        return 0;
      }();
      set_col(first_row1, spb::edge_col(p.entry[0]));
      break;
    }
    case spb::PROF_COL_WEIGHT:
      p.n += 1;   // the new last column has no edge
      break;
    case spb::PROF_PIVOT: {
      // First parity edge moved to another parity column that breaks the pivots
      const int k = p.n - p.mrows;
      bool found = false;
      for (size_t e = 0; e < p.entry.size() && !found; ++e) {
        if (spb::edge_col(p.entry[e]) < k) continue;
        for (int col = k; col < p.n && !found; ++col) {
          spb::Profile trial = p;
          trial.entry[e] = (trial.entry[e] & ~0x3FFu) | uint32_t(col);
          if (spb::validate(trial).cause == spb::PROF_PIVOT) p = trial, found = true;
        }
      }
      break;
    }
    default:
      break;
  }
  p.name = good.name + "_" + spb::prof_cause_name(cause);
  return p;
}

}  // namespace

// -----------------------------------------------------------------------------
// Loading, validation and commit
// -----------------------------------------------------------------------------
SPB_TEST(profile_load, 3000000) {
  Env env(bench);
  Apb& apb = env.apb;
  bench.reset();

  // Good profiles in two slots
  struct Case {
    int slot;
    const char* name;
  };
  for (const Case& c : {Case{0, "small64"}, Case{3, "testcode"}}) {
    const spb::Profile& prof = case_profile(c.name);
    const spb::Derived der = spb::validate(prof);
    if (der.cause != spb::PROF_OK) fail("%s: the model finds the profile bad (%s)", c.name, spb::prof_cause_name(der.cause));

    env.write_profile(c.slot, prof);
    env.check_slot(c.slot, strf("%s written", c.name));
    const int cause = env.validate(c.slot);
    if (cause != spb::PROF_OK) fail("%s: validation reports cause %d (%s)", c.name, cause, spb::prof_cause_name(cause));
    const uint32_t layers = apb.rd(reg::slot(c.slot, SPB_SLOT_LAYERS));
    if (layers != uint32_t(der.layers)) fail("%s: LAYERS reads %u, the model finds %d", c.name, layers, der.layers);

    // The edge table reads back with its links
    env.slot_write(c.slot, SPB_SLOT_EDGE_PTR, 0);
    for (size_t e = 0; e < prof.entry.size(); ++e) env.slot_read(c.slot, SPB_SLOT_EDGE_DATA);

    // Validation and commit events
    if (apb.rd(SPB_VALIDATE_DONE) != env.validate_done_expect)
      fail("%s: VALIDATE_DONE reads 0x%02x, 0x%02x expected", c.name, apb.rd(SPB_VALIDATE_DONE), env.validate_done_expect);
    if (apb.rd(SPB_SHADOW_FREE) != env.shadow_free_expect)
      fail("%s: SHADOW_FREE reads 0x%02x, 0x%02x expected", c.name, apb.rd(SPB_SHADOW_FREE), env.shadow_free_expect);
    env.clear_w1c();
    env.commit(c.slot);
    env.check_slot(c.slot, strf("%s committed", c.name));
    if (apb.rd(SPB_SHADOW_FREE) != env.shadow_free_expect)
      fail("%s: SHADOW_FREE reads 0x%02x after COMMIT, 0x%02x expected", c.name, apb.rd(SPB_SHADOW_FREE),
           env.shadow_free_expect);
    if (apb.rd(SPB_IRQ_STATUS) != env.irq_expect)
      fail("%s: IRQ_STATUS reads 0x%02x after COMMIT, 0x%02x expected", c.name, apb.rd(SPB_IRQ_STATUS), env.irq_expect);
    env.clear_w1c();
  }

  // The DIRTY shadow left behind cannot be committed; load it and flip twice
  env.slot_write(0, SPB_SLOT_CMD, SPB_SLOT_CMD_COMMIT);
  env.write_profile(0, case_profile("testcode"));
  env.validate(0);
  env.commit(0);
  env.commit(0);
  env.check_slot(0, "slot 0 after back-to-back commits of two good copies");

  // Generations count commits modulo 256
  for (int i = 0; i < 256; ++i) env.commit(0);
  env.check_slot(0, "slot 0 after 256 more commits");

  // One bad profile per validation rule
  const spb::Profile& base = case_profile("small64");
  for (int cause = spb::PROF_FIELD; cause <= spb::PROF_PIVOT; ++cause) {
    const spb::Profile bad = bad_profile(base, cause);
    const int model = spb::validate(bad).cause;
    if (model != cause) fail("bad profile for %s: the model reports %s", spb::prof_cause_name(cause), spb::prof_cause_name(model));
    const int s = (cause + 1) % kSlots;
    env.write_profile(s, bad);
    const int got = env.validate(s);
    if (got != cause)
      fail("bad profile for %s: the design reports cause %d (%s)", spb::prof_cause_name(cause), got,
           spb::prof_cause_name(got));

    // A bad shadow can be committed and shows as a bad active copy
    env.commit(s);
    env.check_slot(s, strf("bad profile for %s committed", spb::prof_cause_name(cause)));
    env.clear_w1c();
  }

  // A header write returns a validated shadow to DIRTY
  env.write_profile(1, base);
  env.validate(1);
  env.slot_write(1, SPB_SLOT_DECODE, spb::header_regs(base)[spb::HDR_DECODE]);
  env.check_slot(1, "slot 1 after a header write to a GOOD shadow");
  env.slot_write(1, SPB_SLOT_CMD, SPB_SLOT_CMD_COMMIT);
  env.validate(1);
  env.slot_write(1, SPB_SLOT_EDGE_PTR, 9);
  env.slot_write(1, SPB_SLOT_EDGE_DATA, base.entry[9]);
  env.check_slot(1, "slot 1 after an edge write to a GOOD shadow");
  env.validate(1);

  // Validations of several slots run one after another
  for (int s : {4, 5, 6}) env.write_profile(s, base);
  for (int s : {4, 5, 6}) env.slot_write(s, SPB_SLOT_CMD, SPB_SLOT_CMD_VALIDATE);
  const uint64_t start = bench.cycle();
  while ((apb.rd(SPB_VALIDATE_DONE) & 0x70) != 0x70)
    if (bench.cycle() - start > 600000) fail("three queued validations did not all finish");
  for (int s : {4, 5, 6}) {
    env.slot[s].finish_validation();
    env.check_slot(s, strf("slot %d after a queued validation", s));
  }
  if (!(apb.rd(SPB_STATUS) & SPB_STATUS_IDLE)) fail("STATUS.IDLE clear after every validation ended");
}

// -----------------------------------------------------------------------------
// Commit refusals with jobs in flight
// -----------------------------------------------------------------------------
SPB_TEST(commit_refusals, 3000000) {
  Env env(bench);
  Apb& apb = env.apb;
  bench.reset();
  const spb::Profile& prof = case_profile("small64");
  const spb::Derived der = spb::validate(prof);

  // Both copies of slot 0 good: active (gen 1) and shadow
  env.load(0, prof);
  env.write_profile(0, prof);
  env.validate(0);
  env.clear_w1c();
  env.enable();
  if (kOffload) env.setup_ring(0, 4, 4);

  // A job on the active copy, held in flight by its input
  auto make_job = [&](int tag) {
    const int rv = bench.range(0, 3);
    const auto info = random_bits(bench.rng(), spb::info_bit_count(prof));
    return decode_job(prof, 0, rv, 3, true, tag, clean_llr(prof, der, rv, info, 40));
  };
#if defined(SPB_BUILD_INLINE)
  bool accepted = false;
  bench.source().stall(false);
  {
    spb::Job job = make_job(0x100);
    AxisBurst burst;
    burst.header = Env::burst_header(job);
    burst.llr = job.input;
    burst.on_accept = [&, job](uint64_t) {
      env.sb.accept(job, env.slot[0].accept(), 0);
      bench.source().stall(true);
      accepted = true;
    };
    bench.source().push(burst);
  }
  bench.wait_until([&] { return accepted; }, 20000, "job not accepted");
#else
  bench.mem().hold_reads(false);
  bench.mem().on_read_done = [&](uint64_t addr, int, int) {
    if (addr >= env.ring[0].sq_base && addr < env.ring[0].sq_base + 32 * env.ring[0].sq_size())
      bench.mem().hold_reads(true);
  };
  env.send(make_job(0x100), 0);
  {
    const uint64_t start = bench.cycle();
    while (apb.rd(SPB_ACCEPTED) == 0)
      if (bench.cycle() - start > 20000) fail("job not accepted within 20000 cycles");
  }
#endif

  // COMMIT flips to the good shadow; the held job keeps the old copy
  env.commit(0);
  env.check_slot(0, "slot 0 after COMMIT with a job in flight");
  const uint32_t refcnt = apb.rd(reg::slot(0, SPB_SLOT_REFCNT));
  if (refcnt != 0x100) fail("REFCNT reads 0x%08x with one job on the shadow copy, 0x100 expected", refcnt);

  // Back-to-back COMMIT, VALIDATE and shadow writes are refused
  const uint32_t status = apb.rd(reg::slot(0, SPB_SLOT_STATUS));
  for (int i = 0; i < 3; ++i) apb.write(reg::slot(0, SPB_SLOT_CMD), SPB_SLOT_CMD_COMMIT, Resp::ERR);
  apb.write(reg::slot(0, SPB_SLOT_CMD), SPB_SLOT_CMD_VALIDATE, Resp::ERR);
  apb.write(reg::slot(0, SPB_SLOT_DECODE), 0, Resp::ERR);
  apb.write(reg::slot(0, SPB_SLOT_EDGE_PTR), 0, Resp::OK);
  apb.write(reg::slot(0, SPB_SLOT_EDGE_DATA), 0, Resp::ERR);
  apb.read(reg::slot(0, SPB_SLOT_EDGE_DATA), Resp::ERR);
  for (int i = 0; i < 3; ++i) env.slot_write(0, SPB_SLOT_CMD, SPB_SLOT_CMD_COMMIT);
  env.slot_write(0, SPB_SLOT_EDGE_PTR, 0);
  if (apb.rd(reg::slot(0, SPB_SLOT_STATUS)) != status) fail("slot 0 STATUS changed by refused commands");
  env.check_slot(0, "slot 0 after refused commands");
  if (apb.rd(SPB_SHADOW_FREE) != 0) fail("SHADOW_FREE set while the shadow is referenced");

  // Let the job finish: its result comes from the copy it was accepted on
#if defined(SPB_BUILD_INLINE)
  bench.source().stall(false);
#else
  bench.mem().on_read_done = nullptr;
  bench.mem().hold_reads(false);
#endif
  env.drain(env.job_limit, "held job");
  if (!(apb.rd(SPB_SHADOW_FREE) & 1)) fail("SHADOW_FREE of slot 0 not set after the job released its copy");
  if (!(apb.rd(SPB_IRQ_STATUS) >> SPB_IRQ_SHADOW_FREE & 1)) fail("SHADOW_FREE cause not raised");
  env.check_slot(0, "slot 0 after the job completed");

  // The shadow is free again: COMMIT goes through and the next job sees the new generation
  env.commit(0);
  env.send(make_job(0x101), 0);
  env.drain(env.job_limit, "job after the refusals");
  env.check_slot(0, "slot 0 at the end");
  env.check_counters();
}
