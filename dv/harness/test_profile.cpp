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

const char* const kShadowStateName[] = {"DIRTY", "VALIDATING", "GOOD", "BAD"};

int shadow_state(uint32_t status) { return int(SPB_GET(status, SPB_SLOT_STATUS_SHADOW_STATE)); }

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
// Derived data of a shadow that is not GOOD
// -----------------------------------------------------------------------------
SPB_TEST(profile_shadow_derived, 1000000) {
  Env env(bench);
  Apb& apb = env.apb;
  bench.reset();
  const int slot = 2;
  const spb::Profile& prof = case_profile("rate56");
  const spb::Derived der = spb::validate(prof);
  if (der.cause != spb::PROF_OK || der.layers < 3)
    fail("rate56: the model finds cause %s and %d layers, a good profile of three or more expected",
         spb::prof_cause_name(der.cause), der.layers);
  int linked = -1;
  for (int e = 0; e < prof.edges && linked < 0; ++e)
    if (der.entry[e] >> 20) linked = e;
  if (linked < 0) fail("rate56: the model derives no non-zero link");
  const int rewritten = linked == 0 ? 1 : 0;
  const auto regs = spb::header_regs(prof);

  // LAYERS and the linked entry checked against the rule, then through the slot model
  auto check_derived = [&](int state, const std::string& when, bool table_written = true) {
    const int seen = shadow_state(apb.rd(reg::slot(slot, SPB_SLOT_STATUS)));
    if (seen != state)
      fail("%s: shadow_state reads %s, %s expected", when.c_str(), kShadowStateName[seen], kShadowStateName[state]);
    const bool good = state == SPB_SHADOW_GOOD;

    const uint32_t layers = apb.rd(reg::slot(slot, SPB_SLOT_LAYERS));
    const uint32_t want_layers = good ? uint32_t(der.layers) : 0u;
    if (layers != want_layers)
      fail("%s: LAYERS reads %u while the shadow is %s, %u expected", when.c_str(), layers, kShadowStateName[state],
           want_layers);

    env.slot_write(slot, SPB_SLOT_EDGE_PTR, uint32_t(linked));
    const uint32_t entry = apb.rd(reg::slot(slot, SPB_SLOT_EDGE_DATA));
    const uint32_t want_entry = good ? der.entry[linked] : prof.entry[linked] & spb::kEdgeSwMask;
    const uint32_t mask = table_written ? 0xFFFFFFFFu : ~spb::kEdgeSwMask;
    if ((entry & mask) != (want_entry & mask))
      fail("%s: EDGE_DATA %d reads 0x%08x while the shadow is %s, 0x%08x expected", when.c_str(), linked, entry,
           kShadowStateName[state], want_entry & mask);

    env.slot_write(slot, SPB_SLOT_EDGE_PTR, uint32_t(linked));
    env.slot_read(slot, SPB_SLOT_EDGE_DATA);
    env.check_slot(slot, when);
  };

  // Loaded and validated
  env.write_profile(slot, prof);
  check_derived(SPB_SHADOW_DIRTY, "rate56 written");
  if (env.validate(slot) != spb::PROF_OK) fail("rate56: the design finds the profile bad");
  check_derived(SPB_SHADOW_GOOD, "rate56 validated");

  // Second validation: LAYERS read between two STATUS reads that show VALIDATING
  env.request_validation(slot);
  int inside = 0;
  const uint64_t start = bench.cycle();
  for (;;) {
    const int before = shadow_state(apb.rd(reg::slot(slot, SPB_SLOT_STATUS)));
    const uint32_t layers = apb.rd(reg::slot(slot, SPB_SLOT_LAYERS));
    const int after = shadow_state(apb.rd(reg::slot(slot, SPB_SLOT_STATUS)));
    if (before != SPB_SHADOW_VALIDATING || after != SPB_SHADOW_VALIDATING) break;
    if (layers != 0)
      fail("second validation of rate56: LAYERS reads %u while the shadow is VALIDATING, 0 expected", layers);
    ++inside;
    if (bench.cycle() - start > 200000) fail("second validation of rate56 still running after 200000 cycles");
  }
  if (inside == 0) fail("second validation of rate56: no LAYERS read fell between two VALIDATING reads of STATUS");
  if (env.await_validation(slot) != spb::PROF_OK) fail("rate56: the design finds the profile bad at revalidation");
  check_derived(SPB_SHADOW_GOOD, "rate56 validated again");

  // Header and edge writes of the old values
  env.slot_write(slot, SPB_SLOT_DECODE, regs[spb::HDR_DECODE]);
  check_derived(SPB_SHADOW_DIRTY, "DECODE rewritten on a GOOD shadow");
  env.validate(slot);
  check_derived(SPB_SHADOW_GOOD, "rate56 validated after the DECODE write");
  env.slot_write(slot, SPB_SLOT_EDGE_PTR, uint32_t(rewritten));
  env.slot_write(slot, SPB_SLOT_EDGE_DATA, prof.entry[rewritten] & spb::kEdgeSwMask);
  check_derived(SPB_SHADOW_DIRTY, strf("EDGE_DATA %d rewritten on a GOOD shadow", rewritten));

  // One row more than the table holds
  spb::Profile bad = prof;
  bad.mrows += 1;
  const int bad_cause = spb::validate(bad).cause;
  if (bad_cause != spb::PROF_ROW_COUNT)
    fail("rate56 with %d rows: the model reports %s, ROW_COUNT expected", bad.mrows, spb::prof_cause_name(bad_cause));
  env.slot_write(slot, SPB_SLOT_SIZE, spb::header_regs(bad)[spb::HDR_SIZE]);
  const int cause = env.validate(slot);
  if (cause != spb::PROF_ROW_COUNT)
    fail("rate56 with %d rows: the design reports cause %d (%s)", bad.mrows, cause, spb::prof_cause_name(cause));
  check_derived(SPB_SHADOW_BAD, strf("rate56 with %d rows validated", bad.mrows));

  // rate56 committed, then small64 committed over it
  env.slot_write(slot, SPB_SLOT_SIZE, regs[spb::HDR_SIZE]);
  env.validate(slot);
  check_derived(SPB_SHADOW_GOOD, "rate56 validated with its own SIZE");
  env.commit(slot);
  check_derived(SPB_SHADOW_DIRTY, "rate56 committed, shadow never loaded", false);
  const spb::Profile& other = case_profile("small64");
  const int other_layers = spb::validate(other).layers;
  env.write_profile(slot, other);
  if (env.validate(slot) != spb::PROF_OK) fail("small64: the design finds the profile bad");
  const uint32_t layers = apb.rd(reg::slot(slot, SPB_SLOT_LAYERS));
  if (layers != uint32_t(other_layers))
    fail("small64 validated: LAYERS reads %u while the shadow is GOOD, %d expected", layers, other_layers);
  env.commit(slot);
  check_derived(SPB_SHADOW_GOOD, "small64 committed over rate56");

  // Events
  if (apb.rd(SPB_VALIDATE_DONE) != env.validate_done_expect)
    fail("VALIDATE_DONE reads 0x%02x, 0x%02x expected", apb.rd(SPB_VALIDATE_DONE), env.validate_done_expect);
  if (apb.rd(SPB_SHADOW_FREE) != env.shadow_free_expect)
    fail("SHADOW_FREE reads 0x%02x, 0x%02x expected", apb.rd(SPB_SHADOW_FREE), env.shadow_free_expect);
  if (apb.rd(SPB_IRQ_STATUS) != env.irq_expect)
    fail("IRQ_STATUS reads 0x%02x, 0x%02x expected", apb.rd(SPB_IRQ_STATUS), env.irq_expect);
  for (int s = 0; s < kSlots; ++s) env.check_slot(s, strf("slot %d at the end", s));
  if (!(apb.rd(SPB_STATUS) & SPB_STATUS_IDLE)) fail("STATUS.IDLE clear after every validation ended");
  bench.set_summary(strf("%d LAYERS reads inside the second validation", inside));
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
