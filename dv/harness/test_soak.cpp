// =============================================================================
// test_soak.cpp : profile reconfiguration under job traffic
// =============================================================================
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "apb_driver.h"
#include "env.h"
#include "regmap.h"
#include "tests.h"
#if defined(SPB_BUILD_OFFLOAD)
#include "axi_mem.h"
#else
#include "axis_sink.h"
#include "axis_source.h"
#endif

using namespace tb;

namespace {

// -----------------------------------------------------------------------------
// Settings
// -----------------------------------------------------------------------------
constexpr int kTrafficSlots        = 4;
constexpr int kEventGapMin         = 20;     // frames between reconfigurations
constexpr int kEventGapMax         = 80;
constexpr int kCleanPercent        = 70;
constexpr int kNoisyPercent        = 27;     // the rest carry random LLRs
constexpr double kNoiseSigma       = 0.55;
constexpr double kNoiseScale       = 4.0;
constexpr int kRetransmitPercent   = 20;
constexpr int kEncodePercent       = 10;     // Offload only
constexpr int kHeldPercent         = 30;     // events that hold a job across the commit
constexpr int kFlipPercent         = 10;     // events that commit the shadow unchanged
constexpr int kBadPercent          = 8;      // default of --bad-percent
constexpr int kNotEncodablePercent = 5;
constexpr uint64_t kCyclesPerFrame = 6000;   // watchdog allowance

enum class Rewrite { FULL, DECODE, COEF, FLIP };

struct Stats {
  int frames = 0;
  int commits = 0;
  int held_commits = 0;
  int refusals = 0;
  int bad_commits = 0;
  int rewrites[4] = {};
  int gf256_commits = 0;
  int gf64_commits = 0;
  int shadow_waits = 0;
};

struct HarqUse {
  bool used = false;
  int slot = 0;
  int rv = 0;
  std::vector<uint8_t> info;
};

// -----------------------------------------------------------------------------
// Soak run
// -----------------------------------------------------------------------------
class Soak {
 public:
  Soak(Bench& bench, int frames, int bad_percent, bool trace)
      : bench_(bench), env_(bench), apb_(env_.apb), frames_(frames), bad_percent_(bad_percent), trace_(trace) {}

  void run();

 private:
  void shape_traffic();
  void service();
  template <class Cond>
  void wait_for(Cond cond, const std::string& what);

  spb::Profile pick_profile(bool allow_bad);
  void write_shadow(int s, Rewrite kind);
  void validate(int s);
  void commit(int s, bool refused);
  void check_slot(int s, const std::string& when, bool held);
  void wait_shadow_free(int s);
  void wait_all_accepted();
  void reconfigure();
  void hold_and_commit(int s);
  void check_pending_free();

  spb::Job make_frame(int s, int tag, bool allow_encode = true);
  void send_frame();
  void pace();
  void report();

  Bench& bench_;
  Env env_;
  Apb& apb_;
  const int frames_;
  const int bad_percent_;
  const bool trace_;
  Stats stats_;
  std::vector<int> slots_;
  bool written_[kSlots][2] = {};   // every field of a copy was written since reset
  HarqUse harq_[16];
  int next_harq_ = 0;
  int tag_base_ = 0;
  int queue_depth_ = 2;

  // Slots whose shadow was cleared in SHADOW_FREE while a held job kept it,
  // with the acceptance index of that job
  int pending_free_[kSlots];
};

void Soak::shape_traffic() {
  auto pick = [&] { return bench_.chance(20) ? 0 : bench_.range(5, 60); };
  bench_.apb().set_max_gap(bench_.range(0, 4));
#if defined(SPB_BUILD_OFFLOAD)
  bench_.mem().traffic.valid_gap = pick();
  bench_.mem().traffic.ready_stall = pick();
  bench_.mem().max_latency = bench_.range(0, 30);
#else
  bench_.source().traffic.valid_gap = pick();
  bench_.sink().traffic.ready_stall = pick();
#endif
  queue_depth_ = bench_.range(1, 4);
}

// Completion records are consumed as they arrive
void Soak::service() {
#if defined(SPB_BUILD_OFFLOAD)
  for (int r = 0; r < kRings; ++r) {
    Ring& g = env_.ring[r];
    if (g.enabled && g.cq_head != g.cq_next) {
      const uint32_t next = g.cq_next;
      apb_.wr(reg::ring(r, SPB_RING_CQ_HEAD), next);
      g.cq_head = next;
    }
  }
#endif
}

// Steps until the condition holds; fails after job_limit cycles without a
// job being accepted or completed
template <class Cond>
void Soak::wait_for(Cond cond, const std::string& what) {
  int accepted = env_.sb.accepted();
  int completed = env_.sb.completed();
  uint64_t progress = bench_.cycle();
  while (!cond()) {
    service();
    bench_.step();
    if (env_.sb.accepted() != accepted || env_.sb.completed() != completed) {
      accepted = env_.sb.accepted();
      completed = env_.sb.completed();
      progress = bench_.cycle();
    }
    if (bench_.cycle() - progress > env_.job_limit)
      fail("%s: no job accepted or completed for %llu cycles (%d accepted, %d completed)", what.c_str(),
           (unsigned long long)env_.job_limit, accepted, completed);
  }
}

// -----------------------------------------------------------------------------
// Profiles
// -----------------------------------------------------------------------------
spb::Profile Soak::pick_profile(bool allow_bad) {
  // Half the codes are GF(64), half GF(256)
  spb::Profile prof = case_profile(bench_.chance(50) ? "small64" : bench_.chance(50) ? "short256" : "small256");

  // Decoder settings differ between commits of one code
  prof.nm = bench_.chance(80) ? 8 : 12;
  prof.budget = bench_.range(prof.nm, 2 * prof.nm);
  prof.offset = bench_.range(0, 6);
  prof.iter_limit = bench_.range(3, 12);
  if (bench_.chance(kNotEncodablePercent)) prof.encodable = false;

  // A coefficient of zero fails rule COEF
  if (allow_bad && bench_.chance(bad_percent_)) {
    const int e = bench_.range(0, prof.edges - 1);
    prof.entry[e] &= ~(0xFFu << 10);
  }
  return prof;
}

void Soak::write_shadow(int s, Rewrite kind) {
  spb::SlotModel& model = env_.slot[s];
  const int copy = model.shadow();
  ++stats_.rewrites[int(kind)];

  switch (kind) {
    case Rewrite::FULL: {
      const spb::Profile prof = pick_profile(true);
      env_.write_profile(s, prof);
      written_[s][copy] = true;
      break;
    }
    case Rewrite::DECODE: {
      spb::Profile prof = model.profile(copy);
      prof.nm = bench_.chance(80) ? 8 : 12;
      prof.budget = bench_.range(prof.nm, 2 * prof.nm);
      prof.offset = bench_.range(0, 6);
      prof.iter_limit = bench_.range(3, 12);
      env_.slot_write(s, SPB_SLOT_DECODE, spb::header_regs(prof)[spb::HDR_DECODE]);
      break;
    }
    case Rewrite::COEF: {
      // New nonzero coefficients on a few edges keep the structure and pivots
      const spb::Profile& prof = model.profile(copy);
      const int q = 1 << prof.m;
      for (int i = bench_.range(1, 3); i > 0; --i) {
        const int e = bench_.range(0, prof.edges - 1);
        const uint32_t entry = (prof.entry[e] & ~(0xFFu << 10)) | uint32_t(bench_.range(1, q - 1)) << 10;
        env_.slot_write(s, SPB_SLOT_EDGE_PTR, uint32_t(e));
        env_.slot_write(s, SPB_SLOT_EDGE_DATA, entry & 0xFFFFFu);
      }
      break;
    }
    case Rewrite::FLIP:
      break;
  }
}

// VALIDATE with traffic running; the result is compared with the model
void Soak::validate(int s) {
  apb_.wr(SPB_VALIDATE_DONE, 1u << s);
  if (env_.slot_write(s, SPB_SLOT_CMD, SPB_SLOT_CMD_VALIDATE).error) fail("slot %d: VALIDATE refused", s);
  wait_for([&] { return (apb_.rd(SPB_VALIDATE_DONE) >> s & 1) != 0; }, strf("slot %d validation", s));
  env_.slot[s].finish_validation();
  env_.slot[s].take_validate_done();
  env_.slot[s].take_shadow_free();
  check_slot(s, strf("slot %d after validation", s), false);
}

// The model flips after the APB write completes, so a job accepted in the
// completion cycle keeps the old copy and the next one takes the new copy
void Soak::commit(int s, bool refused) {
  spb::SlotModel& model = env_.slot[s];
  const bool model_refuses =
      model.refcnt(model.shadow()) != 0 || model.validating() || model.state(model.shadow()) == spb::SHADOW_DIRTY;
  if (model_refuses != refused)
    fail("harness: COMMIT of slot %d %s expected, the model %s it", s, refused ? "refusal" : "acceptance",
         model_refuses ? "refuses" : "accepts");

  apb_.write(reg::slot(s, SPB_SLOT_CMD), SPB_SLOT_CMD_COMMIT, refused ? Resp::ERR : Resp::OK);
  model.write(SPB_SLOT_CMD, SPB_SLOT_CMD_COMMIT);
  model.take_shadow_free();
  if (refused) {
    ++stats_.refusals;
    return;
  }

  ++stats_.commits;
  const int active = model.active();
  if (trace_)
    std::printf("cycle %llu: slot %d commit gen %d copy %d %s m %d n %d\n", (unsigned long long)bench_.cycle(), s,
                model.gen(), active, model.state(active) == spb::SHADOW_BAD ? "bad" : "good", model.profile(active).m,
                model.profile(active).n);
  if (model.state(active) == spb::SHADOW_BAD) {
    ++stats_.bad_commits;
  } else if (model.profile(active).m == 8) {
    ++stats_.gf256_commits;
  } else {
    ++stats_.gf64_commits;
  }
}

// Reference counts of jobs in flight may already be released in the design,
// which releases a copy at the end of decoding and not at the completion, so
// counts may read lower than the model's and shadow_writable may read high
void Soak::check_slot(int s, const std::string& when, bool held) {
  spb::SlotModel& model = env_.slot[s];
  const uint32_t status = apb_.rd(reg::slot(s, SPB_SLOT_STATUS));
  const uint32_t want = model.status_reg();
  if ((status ^ want) & ~SPB_SLOT_STATUS_SHADOW_WRITABLE)
    fail("%s: slot %d STATUS reads 0x%08x, expected 0x%08x apart from shadow_writable", when.c_str(), s, status, want);
  const bool writable = status & SPB_SLOT_STATUS_SHADOW_WRITABLE;
  if (model.shadow_writable() && !writable)
    fail("%s: slot %d STATUS 0x%08x shows the shadow not writable, no job holds it", when.c_str(), s, status);
  if ((held || model.validating()) && writable)
    fail("%s: slot %d STATUS 0x%08x shows the shadow writable while it is held or VALIDATING", when.c_str(), s,
         status);

  const uint32_t refcnt = apb_.rd(reg::slot(s, SPB_SLOT_REFCNT));
  const int active_count = int(SPB_GET(refcnt, SPB_SLOT_REFCNT_ACTIVE));
  const int shadow_count = int(SPB_GET(refcnt, SPB_SLOT_REFCNT_SHADOW));
  if (active_count > model.refcnt(model.active()) || shadow_count > model.refcnt(model.shadow()))
    fail("%s: slot %d REFCNT reads 0x%08x, at most %d active and %d shadow references are open", when.c_str(), s,
         refcnt, model.refcnt(model.active()), model.refcnt(model.shadow()));
  if (held && shadow_count == 0)
    fail("%s: slot %d REFCNT reads 0x%08x, a held job keeps a shadow reference", when.c_str(), s, refcnt);

  static const uint32_t header[] = {SPB_SLOT_FIELD,   SPB_SLOT_SIZE,  SPB_SLOT_DECODE,   SPB_SLOT_PUNCT01,
                                    SPB_SLOT_PUNCT23, SPB_SLOT_EDGES, SPB_SLOT_EDGE_PTR, SPB_SLOT_LAYERS};
  for (uint32_t offset : header) env_.slot_read(s, offset);
}

// Software waits for the jobs on the shadow copy; the model releases a copy
// at the completion, never before the design
void Soak::wait_shadow_free(int s) {
  spb::SlotModel& model = env_.slot[s];
  if (model.refcnt(model.shadow()) == 0) return;
  ++stats_.shadow_waits;
  wait_for([&] { return model.refcnt(model.shadow()) == 0; }, strf("slot %d shadow release", s));
}

// Offload jobs are accepted some time after their descriptor is posted. A
// commit waits until ACCEPTED counts every posted job, so the copy each job
// takes is known exactly.
void Soak::wait_all_accepted() {
  if (!kOffload) return;
  const uint32_t posted = uint32_t(env_.sb.accepted());
  const uint64_t start = bench_.cycle();
  while (apb_.rd(SPB_ACCEPTED) != posted) {
    service();
    if (bench_.cycle() - start > env_.job_limit)
      fail("ACCEPTED stays at %u of %u posted jobs for %llu cycles", apb_.rd(SPB_ACCEPTED), posted,
           (unsigned long long)env_.job_limit);
  }
}

void Soak::check_pending_free() {
  for (int s = 0; s < kSlots; ++s) {
    if (pending_free_[s] < 0 || env_.sb.completed() <= pending_free_[s]) continue;
    const uint32_t free_bits = apb_.rd(SPB_SHADOW_FREE);
    if (!(free_bits >> s & 1))
      fail("slot %d: SHADOW_FREE reads 0x%02x after the held job completed, bit %d expected", s, free_bits, s);
    pending_free_[s] = -1;
  }
}

// -----------------------------------------------------------------------------
// Reconfiguration
// -----------------------------------------------------------------------------
void Soak::reconfigure() {
  shape_traffic();
  const int s = slots_[size_t(bench_.range(0, int(slots_.size()) - 1))];
  spb::SlotModel& model = env_.slot[s];

  wait_shadow_free(s);
  check_pending_free();
  if (pending_free_[s] >= 0) fail("harness: slot %d shadow free with its held job outstanding", s);

  const int copy = model.shadow();
  const bool known = written_[s][copy] && model.state(copy) != spb::SHADOW_DIRTY;
  Rewrite kind = Rewrite::FULL;
  if (known) {
    const int pick = bench_.range(0, 99);
    if (pick < kFlipPercent)
      kind = Rewrite::FLIP;
    else if (pick < 35)
      kind = Rewrite::DECODE;
    else if (pick < 60)
      kind = Rewrite::COEF;
  }
  write_shadow(s, kind);
  if (kind != Rewrite::FLIP) validate(s);

  const int active = model.active();
  const bool active_good = model.committed() && model.state(active) == spb::SHADOW_GOOD;
  if (active_good && bench_.chance(kHeldPercent)) {
    hold_and_commit(s);
  } else {
    wait_all_accepted();
    commit(s, false);
    check_slot(s, strf("slot %d after COMMIT", s), false);
  }
}

// A job on the active copy is held in flight by its input, the slot is
// committed over it, and every shadow access that the referenced copy must
// refuse is tried
void Soak::hold_and_commit(int s) {
  spb::SlotModel& model = env_.slot[s];
  const int tag = (tag_base_ + stats_.frames) & 0xFFFF;
  const spb::Job job = make_frame(s, tag, false);
  const int order = env_.sb.accepted();

#if defined(SPB_BUILD_INLINE)
  bool accepted = false;
  AxisBurst burst;
  burst.header = Env::burst_header(job);
  burst.llr = job.input;
  burst.on_accept = [this, job, &accepted](uint64_t) {
    env_.sb.accept(job, env_.slot[job.slot & 7].accept(), 0);
    bench_.source().stall(true);
    accepted = true;
  };
  bench_.source().push(std::move(burst));
  ++stats_.frames;
  wait_for([&] { return accepted; }, strf("held job tag 0x%04x", tag));
#else
  // Read data stops after the job's descriptor, so its input never arrives
  env_.drain(env_.job_limit, "before a held job");
  const Ring& g = env_.ring[0];
  const uint64_t desc = g.sq_base + uint64_t(SPB_DESC_BYTES) * g.sq_tail;
  bench_.mem().on_read_done = [this, desc](uint64_t addr, int, int) {
    if (addr >= desc && addr < desc + SPB_DESC_BYTES) bench_.mem().hold_reads(true);
  };
  env_.send(job, 0);
  ++stats_.frames;
  wait_all_accepted();
#endif

  commit(s, false);
  ++stats_.held_commits;
  check_slot(s, strf("slot %d committed over held job tag 0x%04x", s, tag), true);

  // The old copy is now the shadow and referenced
  const uint32_t status = apb_.rd(reg::slot(s, SPB_SLOT_STATUS));
  const spb::Profile prof = model.profile(model.shadow());
  const uint32_t decode = spb::header_regs(prof)[spb::HDR_DECODE];
  if (!env_.slot_write(s, SPB_SLOT_DECODE, decode ^ 1u).error) fail("slot %d: header write accepted", s);
  env_.slot_write(s, SPB_SLOT_EDGE_PTR, 0);
  if (!env_.slot_write(s, SPB_SLOT_EDGE_DATA, prof.entry[0]).error) fail("slot %d: EDGE_DATA write accepted", s);
  apb_.read(reg::slot(s, SPB_SLOT_EDGE_DATA), Resp::ERR);
  if (!env_.slot_write(s, SPB_SLOT_CMD, SPB_SLOT_CMD_VALIDATE).error) fail("slot %d: VALIDATE accepted", s);
  commit(s, true);
  stats_.refusals += 4;
  if (apb_.rd(reg::slot(s, SPB_SLOT_STATUS)) != status) fail("slot %d: STATUS changed by refused accesses", s);
  check_slot(s, strf("slot %d after refused accesses", s), true);

  // SHADOW_FREE rises only once the held job has released its copy
  apb_.wr(SPB_SHADOW_FREE, 1u << s);
  if (apb_.rd(SPB_SHADOW_FREE) >> s & 1) fail("slot %d: SHADOW_FREE set while a held job keeps the shadow", s);
  pending_free_[s] = order;

#if defined(SPB_BUILD_INLINE)
  bench_.source().stall(false);
#else
  bench_.mem().on_read_done = nullptr;
  bench_.mem().hold_reads(false);
#endif
}

// -----------------------------------------------------------------------------
// Frames
// -----------------------------------------------------------------------------
// Software builds frames for the copy active when it posts them. A commit
// between posting and acceptance (Inline) gives a frame for the old code,
// which the model then predicts from the copy the job took.
spb::Job Soak::make_frame(int s, int tag, bool allow_encode) {
  spb::SlotModel& model = env_.slot[s];
  const int active = model.active();
  const bool good = model.committed() && model.state(active) == spb::SHADOW_GOOD;
  const spb::Profile& prof = good ? model.profile(active) : case_profile("small64");
  const spb::Derived der = good ? model.derived(active) : spb::validate(prof);
  const int info_bits = spb::info_bit_count(prof);

  if (kOffload && allow_encode && bench_.chance(kEncodePercent)) {
    spb::Job job;
    job.op = spb::OP_ENCODE;
    job.slot = s;
    job.rv = bench_.range(0, 3);
    job.tag = tag;
    job.input = spb::pack_bits(random_bits(bench_.rng(), info_bits));
    job.length = int(job.input.size());
    return job;
  }

  // Retransmission on a process this slot used last, or new data
  int h = -1;
  if (bench_.chance(kRetransmitPercent)) {
    for (int i = 0; i < 16 && h < 0; ++i) {
      const int at = (next_harq_ + 15 - i) % 16;
      if (harq_[at].used && harq_[at].slot == s) h = at;
    }
  }
  bool new_data = h < 0;
  HarqUse& use = harq_[new_data ? next_harq_ : h];
  if (new_data) {
    h = next_harq_;
    next_harq_ = (next_harq_ + 1) % 16;
    use.used = true;
    use.slot = s;
    use.rv = bench_.range(0, 3);
    use.info = random_bits(bench_.rng(), info_bits);
  } else {
    use.rv = (use.rv + bench_.range(1, 3)) & 3;
    if (int(use.info.size()) != info_bits) use.info = random_bits(bench_.rng(), info_bits);
  }

  std::vector<int8_t> llr;
  const int kind = bench_.range(0, 99);
  if (kind < kCleanPercent) {
    llr = clean_llr(prof, der, use.rv, use.info, bench_.range(8, 60));
  } else if (kind < kCleanPercent + kNoisyPercent) {
    llr = awgn_llr(prof, der, use.rv, use.info, kNoiseSigma, kNoiseScale, bench_.rng());
  } else {
    llr.resize(size_t(spb::tx_bit_count(prof, use.rv)));
    for (auto& x : llr) x = int8_t(bench_.rand32());
  }
  return decode_job(prof, s, use.rv, h, new_data, tag, llr);
}

// Inline bursts queue in the source only a few deep, so commits meet jobs
// that are posted but not yet accepted
void Soak::pace() {
#if defined(SPB_BUILD_INLINE)
  const size_t depth = size_t(queue_depth_);
  wait_for([&] { return bench_.source().queued() < depth; }, "burst queue");
#else
  service();
#endif
}

void Soak::send_frame() {
  const int s = slots_[size_t(bench_.range(0, int(slots_.size()) - 1))];
  const int tag = (tag_base_ + stats_.frames) & 0xFFFF;
  pace();
  const spb::Job job = make_frame(s, tag);
  if (trace_)
    std::printf("cycle %llu: post tag 0x%04x slot %d op %d rv %d harq %d new_data %d\n",
                (unsigned long long)bench_.cycle(), tag, s, job.op, job.rv, job.harq, int(job.new_data));
  env_.send(job, 0);
  ++stats_.frames;
}

// -----------------------------------------------------------------------------
// Main sequence
// -----------------------------------------------------------------------------
void Soak::run() {
  for (int& p : pending_free_) p = -1;
  auto complete = env_.sb.on_complete;
  env_.sb.on_complete = [this, complete](const Expected& e) {
    complete(e);
    if (trace_)
      std::printf("cycle %llu: %s copy %d\n", (unsigned long long)bench_.cycle(), describe(e.cpl).c_str(), e.copy);
    if (env_.sb.completed() % 1000 == 0)
      std::printf("%d frames completed at cycle %llu\n", env_.sb.completed(), (unsigned long long)bench_.cycle());
    std::fflush(stdout);
  };
  bench_.set_budget(uint64_t(frames_) * kCyclesPerFrame + 2000000);
  env_.job_limit = 100000;
  bench_.reset(bench_.range(2, 10));
  shape_traffic();
  tag_base_ = bench_.range(0, 0xFFFF);

  // Slots in use: both copies loaded, the active one committed
  std::vector<int> all = {0, 1, 2, 3, 4, 5, 6, 7};
  std::shuffle(all.begin(), all.end(), bench_.rng());
  slots_.assign(all.begin(), all.begin() + kTrafficSlots);
  for (int s : slots_) {
    for (int copy = 0; copy < 2; ++copy) {
      write_shadow(s, Rewrite::FULL);
      validate(s);
      if (copy == 0) commit(s, false);
    }
  }
  env_.clear_w1c();
  env_.enable();
  if (kOffload) env_.setup_ring(0, bench_.range(3, 5), bench_.range(2, 5), bench_.range(0, 3));

  // Frames with a reconfiguration every 20 to 80 of them
  int next_event = bench_.range(kEventGapMin, kEventGapMax);
  while (stats_.frames < frames_) {
    if (stats_.frames >= next_event) {
      reconfigure();
      next_event = stats_.frames + bench_.range(kEventGapMin, kEventGapMax);
      continue;
    }
    send_frame();
  }

  env_.drain(env_.job_limit, "end of soak");
  report();
  check_pending_free();
  env_.check_counters();
  for (int s : slots_) env_.check_slot(s, strf("slot %d at the end", s));
  if (env_.sb.completed() != stats_.frames)
    fail("%d frames posted, %d completions checked", stats_.frames, env_.sb.completed());
}

void Soak::report() {
  const auto& n = env_.sb.by_status;
  std::printf("frames %d: converged %d failed %d aborted %d bad_profile %d, harq_erased %d\n", env_.sb.completed(),
              n[0], n[1], n[2], n[3], env_.sb.harq_erased);
  std::printf("commits %d (%d over a held job, %d GF(64), %d GF(256), %d bad), refused accesses %d, "
              "shadow waits %d\n",
              stats_.commits, stats_.held_commits, stats_.gf64_commits, stats_.gf256_commits, stats_.bad_commits,
              stats_.refusals, stats_.shadow_waits);
  std::printf("rewrites: full %d, decode settings %d, coefficients %d, unchanged %d\n", stats_.rewrites[0],
              stats_.rewrites[1], stats_.rewrites[2], stats_.rewrites[3]);
}

int int_option(const Bench& bench, const std::string& key, int fallback, int lo, int hi) {
  const std::string text = bench.option(key);
  if (text.empty()) return fallback;
  char* end = nullptr;
  const long value = std::strtol(text.c_str(), &end, 10);
  if (*end || value < lo || value > hi) fail("bad --%s '%s'", key.c_str(), text.c_str());
  return int(value);
}

}  // namespace

// -----------------------------------------------------------------------------
// Tests
// -----------------------------------------------------------------------------
// --frames N sets the frame count (the budget follows it), --bad-percent P
// the share of full rewrites that commit a bad profile, and --trace 1 lists
// every post, commit and completion
SPB_TEST(soak, 2000000) {
  Soak soak(bench, int_option(bench, "frames", 300, 1, 1000000), int_option(bench, "bad-percent", kBadPercent, 0, 100),
            bench.option("trace") == "1");
  soak.run();
}

// Half the full rewrites commit a bad profile, so jobs on bad copies and the
// commits that leave those copies behind come early
SPB_TEST(soak_bad, 2000000) {
  Soak soak(bench, int_option(bench, "frames", 100, 1, 1000000), int_option(bench, "bad-percent", 50, 0, 100),
            bench.option("trace") == "1");
  soak.run();
}
