// =============================================================================
// test_soak.cpp : profile reconfiguration under job traffic
// =============================================================================
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <string>
#include <vector>

#include "apb_driver.h"
#include "env.h"
#include "prof_monitor.h"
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
constexpr int kAgainPercent        = 25;     // events that commit the same slot again at once
constexpr int kBadPercent          = 8;      // default of --bad-percent
constexpr int kNotEncodablePercent = 5;
constexpr int kTopUpPercent        = 80;     // commits that post frames just before and wait for one in flight
constexpr int kPriorityPercent     = 25;     // events that give an Offload ring a new priority
constexpr int kPageWords           = 256;
constexpr uint64_t kCyclesPerFrame = 6000;   // watchdog allowance

// Codes drawn for a full rewrite, in percent of the draws
struct Code {
  const char* name;
  int percent;
};
constexpr Code kCodes[] = {
    {"small64", 20},  {"rate56", 10},   {"testcode", 20},
    {"short256", 15}, {"small256", 20}, {"gf256_n512", 15},
};

// A short run (--short 1) loads codes of one message page at every n_m
// before the traffic, and its full rewrites under traffic draw from the
// other field than the slot's active copy, at the shares above
constexpr Code kSmallCodes64[] = {{"small64", 100}};
constexpr Code kSmallCodes256[] = {{"short256", 40}, {"small256", 60}};
constexpr Code kCodes64[] = {{"small64", 40}, {"rate56", 20}, {"testcode", 40}};
constexpr Code kCodes256[] = {{"short256", 30}, {"small256", 40}, {"gf256_n512", 30}};
constexpr const Code* kSmallCodes[2] = {kSmallCodes64, kSmallCodes256};
constexpr const Code* kFieldCodes[2] = {kCodes64, kCodes256};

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
  int wait_modes[3] = {};
  int refused_writes = 0;
  int commits_with_queued = 0;
  int commits_with_in_flight = 0;
  int commits_by_pages[3] = {};   // one page, two to five, six or more
  int priority_changes = 0;
  int repeat_commits = 0;
  int releases = 0;
  uint64_t max_accept_lag = 0;
};

enum class WaitMode { STATUS, SHADOW_FREE, RETRY };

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
  Soak(Bench& bench, int frames, int bad_percent, bool short_run, bool trace)
      : bench_(bench),
        env_(bench),
        apb_(env_.apb),
        frames_(frames),
        bad_percent_(bad_percent),
        short_run_(short_run),
        trace_(trace) {}
  ~Soak() {
    profile_monitor().on_accept = nullptr;
    profile_monitor().on_release = nullptr;
#if defined(SPB_BUILD_OFFLOAD)
    bench_.mem().on_read_done = nullptr;
    bench_.mem().read_gate = nullptr;
#endif
  }

  void run();

 private:
  void shape_traffic();
  void service();
  template <class Cond>
  void wait_for(Cond cond, const std::string& what);

  // Copy references as the profile manager takes and gives them back
  void on_monitor_accept(int slot, int copy);
  void on_monitor_release(int copy);
  void on_completion(const Expected& e);
  void note_event(int copy, int delta);
  int count_at(int slot, int copy, uint64_t cycle) const;
  void note_shadow_free(int s, uint64_t cycle);

  spb::Profile pick_profile(int s, bool allow_bad);
  void pick_decode(spb::Profile& prof);
  void write_shadow(int s, Rewrite kind);
  ApbResult slot_write(int s, uint32_t offset, uint32_t data);
  void validate(int s);
  void commit(int s, bool refused);
  void check_slot(int s, const std::string& when, bool held);
  void check_shadow_free(const std::string& when);
  void wait_shadow_free(int s);
  void drain(const std::string& what);
  void reconfigure();
  void reconfigure_slot(int s, bool allow_hold);
  void hold_and_commit(int s);

  spb::Job make_frame(int s, int tag, bool allow_encode = true);
  void send_frame(int slot = -1);
  JobBuffers post_frame(const spb::Job& job, int r);
  void on_read(uint64_t addr, int beats);
  int queued() const;
  void top_up();
  void pace();
  void report();

  Bench& bench_;
  Env env_;
  Apb& apb_;
  const int frames_;
  const int bad_percent_;
  const bool short_run_;
  const bool trace_;
  int load_field_ = -1;   // short run: field of the next copy loaded before the traffic, -1 once it runs
  Stats stats_;
  std::vector<int> slots_;
  bool written_[kSlots][2] = {};   // every field of a copy was written since reset
  HarqUse harq_[16];
  int next_harq_ = 0;
  int tag_base_ = 0;
  int queue_depth_ = 2;

  // Offload jobs posted per ring with their submission index, and jobs
  // whose descriptor fetch has completed, in fetch order. The profile
  // manager takes jobs in fetch order, which the sequence numbers of the
  // completion records confirm.
  struct Submitted {
    Env::Posted posted;
    uint32_t index = 0;
  };
  std::deque<Submitted> posted_[kRings];
  std::deque<Env::Posted> fetched_;
  int posted_count_ = 0;
  int monitor_accepts_ = 0;

  // Offload held job: its input read data waits while holding_ is set
  bool holding_ = false;
  int held_tag_ = -1;
  bool held_accepted_ = false;
  uint64_t held_lo_ = 0;
  uint64_t held_hi_ = 0;

  // Per copy {slot, copy bit}: releases and completions since reset, and the
  // accept (+1) and release (-1) events of the latest clock edges
  int releases_[2 * kSlots] = {};
  int completions_[2 * kSlots] = {};
  struct EdgeEvent {
    uint64_t cycle;
    int copy;
    int delta;
  };
  std::deque<EdgeEvent> events_;

  // SHADOW_FREE per slot: cycle of the last event the model expects and of
  // the last W1C clear, -1 for none
  int64_t free_event_[kSlots];
  int64_t free_clear_[kSlots];
  int64_t irq_free_event_ = -1;
};

void Soak::shape_traffic() {
  auto pick = [&] { return bench_.chance(20) ? 0 : bench_.range(5, 60); };
  bench_.apb().set_max_gap(bench_.range(0, 4));
#if defined(SPB_BUILD_OFFLOAD)
  bench_.mem().traffic.valid_gap = pick();
  bench_.mem().traffic.ready_stall = pick();
  bench_.mem().max_latency = bench_.range(0, 30);
  if (bench_.chance(kPriorityPercent)) {
    const int r = bench_.range(0, kRings - 1);
    Ring& g = env_.ring[r];
    if (g.enabled) {
      g.priority = bench_.range(0, 3);
      apb_.wr(reg::ring(r, SPB_RING_CTRL), SPB_RING_CTRL_ENABLE | SPB_SET(SPB_RING_CTRL_PRIORITY, g.priority));
      ++stats_.priority_changes;
    }
  }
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
  int accepted = monitor_accepts_;
  int completed = env_.sb.completed();
  uint64_t progress = bench_.cycle();
  while (!cond()) {
    service();
    bench_.step();
    if (monitor_accepts_ != accepted || env_.sb.completed() != completed) {
      accepted = monitor_accepts_;
      completed = env_.sb.completed();
      progress = bench_.cycle();
    }
    if (bench_.cycle() - progress > env_.job_limit)
      fail("%s: no job accepted or completed for %llu cycles (%d accepted, %d completed)", what.c_str(),
           (unsigned long long)env_.job_limit, accepted, completed);
  }
}

// -----------------------------------------------------------------------------
// Copy references
// -----------------------------------------------------------------------------
// Offload jobs are predicted here, at the edge where the profile manager takes
// them, on the copy the model holds active then. A COMMIT whose APB transfer
// completes at the same edge is applied to the model afterwards, so the job
// keeps the old copy. Inline jobs were predicted at their header beat, which
// the profile manager must follow on the same copy.
void Soak::on_monitor_accept(int slot, int copy) {
  const int index = monitor_accepts_++;
#if defined(SPB_BUILD_OFFLOAD)
  if (fetched_.empty()) fail("profile manager accepted a job on slot %d with no descriptor fetched", slot);
  const Env::Posted posted = fetched_.front();
  fetched_.pop_front();
  if (posted.job.slot != slot)
    fail("job %d (tag 0x%04x, ring %d) names slot %d, the profile manager accepted it on slot %d", index,
         posted.job.tag, posted.ring, posted.job.slot, slot);
  const spb::CopyView view = env_.slot[slot].accept();
  env_.accept_posted(posted, view);
  if (holding_ && posted.job.tag == held_tag_) held_accepted_ = true;
  if (trace_)
    std::printf("cycle %llu: accept tag 0x%04x ring %d slot %d copy %d gen %d\n", (unsigned long long)bench_.cycle(),
                posted.job.tag, posted.ring, slot, view.copy, view.gen);
#else
  const Expected* e = nullptr;
  for (size_t i = 0; (e = env_.sb.at(0, i)) != nullptr; ++i)
    if (e->order == uint64_t(index)) break;
  if (!e) fail("profile manager accepted job %d on slot %d before its header beat", index, slot);
  stats_.max_accept_lag = std::max(stats_.max_accept_lag, bench_.cycle() - e->accept_cycle);
  if (e->job.slot != slot)
    fail("job %d (tag 0x%04x) names slot %d, the profile manager accepted it on slot %d", index, e->job.tag,
         e->job.slot, slot);
#endif
  const Expected* job = nullptr;
  for (int q = 0; q < Scoreboard::kQueues && !job; ++q)
    for (size_t i = 0; (job = env_.sb.at(q, i)) != nullptr; ++i)
      if (job->order == uint64_t(index)) break;
  if (!job) fail("harness: accepted job %d has no expected result", index);
  if ((copy >> 1) != slot || (copy & 1) != job->copy)
    fail("job tag 0x%04x on slot %d took copy %d of slot %d, the copy active at its acceptance is %d", job->job.tag,
         slot, copy & 1, copy >> 1, job->copy);
  if (kOffload) note_event(copy, +1);
}

// A release must meet a reference; the model gives it back at this edge
void Soak::on_monitor_release(int copy) {
  const int s = copy >> 1;
  spb::SlotModel& model = env_.slot[s];
  if (model.refcnt(copy & 1) <= 0)
    fail("slot %d copy %d released with no reference open", s, copy & 1);
  model.release(copy & 1);
  ++releases_[copy];
  ++stats_.releases;
  note_event(copy, -1);
  if (model.take_shadow_free()) note_shadow_free(s, int64_t(bench_.cycle()));
  if (trace_)
    std::printf("cycle %llu: release slot %d copy %d, %d open\n", (unsigned long long)bench_.cycle(), s, copy & 1,
                model.refcnt(copy & 1));
}

// A completion that software can see holds no reference
void Soak::on_completion(const Expected& e) {
  const int copy = (e.job.slot & 7) * 2 + e.copy;
  ++completions_[copy];
  if (releases_[copy] < completions_[copy])
    fail("tag 0x%04x completed on slot %d copy %d before its reference was released (%d releases, %d completions)",
         e.cpl.tag, e.job.slot & 7, e.copy, releases_[copy], completions_[copy]);
  env_.irq_expect |= 1u << SPB_IRQ_COMPLETION;
}

void Soak::note_event(int copy, int delta) {
  const uint64_t now = bench_.cycle();
  while (!events_.empty() && events_.front().cycle + 4 < now) events_.pop_front();
  events_.push_back({now, copy, delta});
}

// References of a copy as an APB access that completed at the given edge saw
// them, before the events of that edge. Inline jobs count from their header
// beat, as the specification defines their acceptance.
int Soak::count_at(int slot, int copy, uint64_t cycle) const {
  int count = env_.slot[slot].refcnt(copy);
  for (const EdgeEvent& event : events_)
    if (event.cycle == cycle && event.copy == slot * 2 + copy) count -= event.delta;
#if defined(SPB_BUILD_INLINE)
  const Expected* e = nullptr;
  for (size_t i = 0; (e = env_.sb.at(0, i)) != nullptr; ++i)
    if (e->accept_cycle == cycle && (e->job.slot & 7) == slot && e->copy == copy) --count;
#endif
  return count;
}

void Soak::note_shadow_free(int s, uint64_t cycle) {
  free_event_[s] = int64_t(cycle);
  irq_free_event_ = int64_t(cycle);
  env_.shadow_free_expect |= 1u << s;
  env_.irq_expect |= 1u << SPB_IRQ_SHADOW_FREE;
}

// -----------------------------------------------------------------------------
// Profiles
// -----------------------------------------------------------------------------
spb::Profile Soak::pick_profile(int s, bool allow_bad) {
  // Half the codes are GF(64), half GF(256), of one to twelve pages
  const Code* code = kCodes;
  if (load_field_ >= 0) {
    code = kSmallCodes[load_field_];
  } else if (short_run_) {
    const spb::SlotModel& model = env_.slot[s];
    code = kFieldCodes[model.profile(model.active()).m == 8 ? 0 : 1];
  }
  int draw = bench_.range(0, 99);
  while (draw >= code->percent) draw -= (code++)->percent;
  spb::Profile prof = case_profile(code->name);

  // Decoder settings differ between commits of one code
  pick_decode(prof);
  if (bench_.chance(kNotEncodablePercent)) prof.encodable = false;

  // A coefficient of zero fails rule COEF
  if (allow_bad && bench_.chance(bad_percent_)) {
    const int e = bench_.range(0, prof.edges - 1);
    prof.entry[e] &= ~(0xFFu << 10);
  }
  return prof;
}

// n_m above 16 doubles the message words of a frame (Microarchitecture,
// Section 2.1), so one code changes its page count between commits
void Soak::pick_decode(spb::Profile& prof) {
  static const int nm[] = {8, 8, 8, 12, 12, 16, 16, 24, 32};
  prof.nm = nm[bench_.range(0, int(sizeof nm / sizeof nm[0]) - 1)];
  prof.budget = bench_.range(prof.nm, 2 * prof.nm);
  prof.offset = bench_.range(0, 6);
  prof.iter_limit = bench_.range(3, 12);
}

void Soak::write_shadow(int s, Rewrite kind) {
  spb::SlotModel& model = env_.slot[s];
  const int copy = model.shadow();
  ++stats_.rewrites[int(kind)];

  switch (kind) {
    case Rewrite::FULL: {
      const spb::Profile prof = pick_profile(s, true);
      env_.write_profile(s, prof);
      written_[s][copy] = true;
      break;
    }
    case Rewrite::DECODE: {
      spb::Profile prof = model.profile(copy);
      pick_decode(prof);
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

// Slot register write checked against the model at the edge that completes
// it, so a release in the cycles of the transfer is accounted for
ApbResult Soak::slot_write(int s, uint32_t offset, uint32_t data) {
  spb::SlotModel& model = env_.slot[s];
  const ApbResult got = apb_.write(reg::slot(s, offset), data, Resp::ANY);
  const bool busy = count_at(s, model.shadow(), got.done_cycle) != 0 || model.validating();
  if (got.error != busy)
    fail("slot %d write of 0x%08x to 0x%02x %s, the shadow is %s", s, data, offset,
         got.error ? "refused with PSLVERR" : "accepted", busy ? "referenced or VALIDATING" : "writable");
  if (!got.error) {
    model.write(offset, data);
    if (model.take_shadow_free()) note_shadow_free(s, got.done_cycle);
  }
  return got;
}

// VALIDATE with traffic running; the result is compared with the model
void Soak::validate(int s) {
  apb_.wr(SPB_VALIDATE_DONE, 1u << s);
  if (env_.slot_write(s, SPB_SLOT_CMD, SPB_SLOT_CMD_VALIDATE).error) fail("slot %d: VALIDATE refused", s);
  wait_for([&] { return (apb_.rd(SPB_VALIDATE_DONE) >> s & 1) != 0; }, strf("slot %d validation", s));
  env_.slot[s].finish_validation();
  env_.slot[s].take_validate_done();
  if (env_.slot[s].take_shadow_free()) note_shadow_free(s, apb_.last().done_cycle);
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

  // A held job is left out of the jobs in flight
  const size_t queued = size_t(this->queued());
  const size_t in_flight = env_.sb.outstanding() - (holding_ ? 1 : 0);
  const ApbResult got = apb_.write(reg::slot(s, SPB_SLOT_CMD), SPB_SLOT_CMD_COMMIT, refused ? Resp::ERR : Resp::OK);
  model.write(SPB_SLOT_CMD, SPB_SLOT_CMD_COMMIT);
  if (model.take_shadow_free()) note_shadow_free(s, got.done_cycle);
  if (refused) {
    ++stats_.refusals;
    return;
  }

  ++stats_.commits;
  if (queued) ++stats_.commits_with_queued;
  if (in_flight) ++stats_.commits_with_in_flight;
  const int active = model.active();
  if (trace_)
    std::printf("cycle %llu: slot %d commit gen %d copy %d %s m %d n %d, %zu queued, %zu in flight\n",
                (unsigned long long)bench_.cycle(), s, model.gen(), active,
                model.state(active) == spb::SHADOW_BAD ? "bad" : "good", model.profile(active).m,
                model.profile(active).n, queued, in_flight);
  if (model.state(active) == spb::SHADOW_BAD) {
    ++stats_.bad_commits;
    return;
  }
  const spb::Profile& prof = model.profile(active);
  if (prof.m == 8)
    ++stats_.gf256_commits;
  else
    ++stats_.gf64_commits;
  const int words = (prof.n + prof.edges) * (prof.nm > 16 ? 2 : 1);
  const int pages = (words + kPageWords - 1) / kPageWords;
  ++stats_.commits_by_pages[pages == 1 ? 0 : pages < 6 ? 1 : 2];
}

// STATUS and REFCNT as the model has them at the edge of each read
void Soak::check_slot(int s, const std::string& when, bool held) {
  spb::SlotModel& model = env_.slot[s];
  const ApbResult status = apb_.read(reg::slot(s, SPB_SLOT_STATUS));
  const bool writable = count_at(s, model.shadow(), status.done_cycle) == 0 && !model.validating();
  const uint32_t want =
      (model.status_reg() & ~uint32_t(SPB_SLOT_STATUS_SHADOW_WRITABLE)) | (writable ? SPB_SLOT_STATUS_SHADOW_WRITABLE : 0);
  if (status.rdata != want)
    fail("%s: slot %d STATUS reads 0x%08x, expected 0x%08x", when.c_str(), s, status.rdata, want);
  if (held && writable) fail("harness: %s: slot %d shadow writable while a held job keeps it", when.c_str(), s);

  const ApbResult refcnt = apb_.read(reg::slot(s, SPB_SLOT_REFCNT));
  const int active_count = count_at(s, model.active(), refcnt.done_cycle);
  const int shadow_count = count_at(s, model.shadow(), refcnt.done_cycle);
  const uint32_t want_refcnt = SPB_SET(SPB_SLOT_REFCNT_ACTIVE, uint32_t(active_count)) |
                               SPB_SET(SPB_SLOT_REFCNT_SHADOW, uint32_t(shadow_count));
  if (refcnt.rdata != want_refcnt)
    fail("%s: slot %d REFCNT reads 0x%08x, expected %d active and %d shadow references (0x%08x)", when.c_str(), s,
         refcnt.rdata, active_count, shadow_count, want_refcnt);

  static const uint32_t header[] = {SPB_SLOT_FIELD,   SPB_SLOT_SIZE,  SPB_SLOT_DECODE,   SPB_SLOT_PUNCT01,
                                    SPB_SLOT_PUNCT23, SPB_SLOT_EDGES, SPB_SLOT_EDGE_PTR, SPB_SLOT_LAYERS};
  for (uint32_t offset : header) env_.slot_read(s, offset);
}

// Every SHADOW_FREE event the model expects shows in the register and the
// interrupt cause from two cycles on, unless software cleared it since
void Soak::check_shadow_free(const std::string& when) {
  const ApbResult bits = apb_.read(SPB_SHADOW_FREE);
  const int64_t seen = int64_t(bits.done_cycle);
  for (int s = 0; s < kSlots; ++s) {
    const bool expected = free_event_[s] >= 0 && free_event_[s] >= free_clear_[s] && free_event_[s] + 2 < seen;
    if (expected && !(bits.rdata >> s & 1))
      fail("%s: SHADOW_FREE reads 0x%02x, bit %d expected since cycle %lld", when.c_str(), bits.rdata, s,
           (long long)free_event_[s]);
  }
  const ApbResult irq = apb_.read(SPB_IRQ_STATUS);
  if (irq_free_event_ >= 0 && irq_free_event_ + 2 < int64_t(irq.done_cycle) && !(irq.rdata >> SPB_IRQ_SHADOW_FREE & 1))
    fail("%s: IRQ_STATUS reads 0x%08x, SHADOW_FREE cause expected since cycle %lld", when.c_str(), irq.rdata,
         (long long)irq_free_event_);
}

// Software learns that the shadow is free from STATUS, from SHADOW_FREE or
// by retrying a header write that PSLVERR refuses; the model must agree at
// the edge of the read that showed it
void Soak::wait_shadow_free(int s) {
  spb::SlotModel& model = env_.slot[s];
  const WaitMode mode = WaitMode(bench_.range(0, 2));
  ++stats_.wait_modes[int(mode)];
  bool waited = false;
  auto status_free = [&] {
    const ApbResult status = apb_.read(reg::slot(s, SPB_SLOT_STATUS));
    const bool writable = status.rdata & SPB_SLOT_STATUS_SHADOW_WRITABLE;
    const int open = count_at(s, model.shadow(), status.done_cycle);
    if (writable && (open != 0 || model.validating()))
      fail("slot %d STATUS 0x%08x shows the shadow writable, the model has %d references open%s", s, status.rdata,
           open, model.validating() ? " and VALIDATING" : "");
    if (!writable && open == 0 && !model.validating())
      fail("slot %d STATUS 0x%08x shows the shadow not writable, the model has no reference open", s, status.rdata);
    return writable;
  };

  switch (mode) {
    case WaitMode::STATUS:
      if (!status_free()) {
        waited = true;
        wait_for(status_free, strf("slot %d shadow free in STATUS", s));
      }
      break;
    case WaitMode::SHADOW_FREE:
      apb_.wr(SPB_SHADOW_FREE, 1u << s);
      free_clear_[s] = int64_t(apb_.last().done_cycle);
      if (!status_free()) {
        waited = true;
        wait_for([&] { return (apb_.rd(SPB_SHADOW_FREE) >> s & 1) != 0; }, strf("slot %d SHADOW_FREE", s));
        if (!status_free()) fail("slot %d: SHADOW_FREE set, STATUS shows the shadow not writable", s);
      }
      break;
    case WaitMode::RETRY: {
      const uint32_t field = model.read(SPB_SLOT_FIELD).rdata;
      while (slot_write(s, SPB_SLOT_FIELD, field).error) {
        ++stats_.refused_writes;
        waited = true;
        const uint64_t until = bench_.cycle() + uint64_t(bench_.range(20, 200));
        wait_for([&] { return bench_.cycle() >= until; }, strf("slot %d header write retry", s));
      }
      break;
    }
  }
  if (waited) ++stats_.shadow_waits;
}

void Soak::drain(const std::string& what) {
  wait_for(
      [&] {
#if defined(SPB_BUILD_INLINE)
        if (!bench_.source().idle()) return false;
#endif
        return queued() == 0 && env_.sb.empty();
      },
      what);
  service();
}

// -----------------------------------------------------------------------------
// Reconfiguration
// -----------------------------------------------------------------------------
// A quarter of the events commit the slot a second time after a few more
// frames on it, so software waits for the jobs on the copy it leaves behind
void Soak::reconfigure() {
  shape_traffic();
  const int s = slots_[size_t(bench_.range(0, int(slots_.size()) - 1))];
  const bool again = bench_.chance(kAgainPercent);
  if (again)
    for (int i = bench_.range(1, 3); i > 0 && stats_.frames < frames_; --i) send_frame(s);
  reconfigure_slot(s, true);
  if (!again) return;

  for (int i = bench_.range(1, 4); i > 0 && stats_.frames < frames_; --i) send_frame(s);
  ++stats_.repeat_commits;
  reconfigure_slot(s, false);
}

void Soak::reconfigure_slot(int s, bool allow_hold) {
  spb::SlotModel& model = env_.slot[s];

  wait_shadow_free(s);
  check_shadow_free(strf("before reconfiguring slot %d", s));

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
  if (allow_hold && active_good && bench_.chance(kHeldPercent)) {
    hold_and_commit(s);
  } else {
    // A short run has few commits, so each of them meets frames in flight
    if (short_run_ || bench_.chance(kTopUpPercent)) top_up();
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
  holding_ = true;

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
  // Read data stops at the job's input, so the jobs ahead of it run on while
  // the reads behind it wait. The gate is set once the descriptor is posted,
  // many cycles before the input can be read.
  held_tag_ = tag;
  held_accepted_ = false;
  const JobBuffers buf = post_frame(job, bench_.range(0, kRings - 1));
  held_lo_ = buf.in & ~uint64_t(15);
  held_hi_ = buf.in + std::max<uint64_t>(job.input.size(), 1);
  ++stats_.frames;
  wait_for([&] { return held_accepted_; }, strf("held job tag 0x%04x accepted", tag));
#endif

  commit(s, false);
  ++stats_.held_commits;
  check_slot(s, strf("slot %d committed over held job tag 0x%04x", s, tag), true);

  // The old copy is now the shadow and referenced
  const uint32_t status = apb_.rd(reg::slot(s, SPB_SLOT_STATUS));
  const spb::Profile prof = model.profile(model.shadow());
  const uint32_t decode = spb::header_regs(prof)[spb::HDR_DECODE];
  if (!slot_write(s, SPB_SLOT_DECODE, decode ^ 1u).error) fail("slot %d: header write accepted", s);
  env_.slot_write(s, SPB_SLOT_EDGE_PTR, 0);
  if (!slot_write(s, SPB_SLOT_EDGE_DATA, prof.entry[0]).error) fail("slot %d: EDGE_DATA write accepted", s);
  apb_.read(reg::slot(s, SPB_SLOT_EDGE_DATA), Resp::ERR);
  if (!slot_write(s, SPB_SLOT_CMD, SPB_SLOT_CMD_VALIDATE).error) fail("slot %d: VALIDATE accepted", s);
  commit(s, true);
  stats_.refusals += 4;
  if (apb_.rd(reg::slot(s, SPB_SLOT_STATUS)) != status) fail("slot %d: STATUS changed by refused accesses", s);
  check_slot(s, strf("slot %d after refused accesses", s), true);

  // SHADOW_FREE rises only once the held job has released its copy
  apb_.wr(SPB_SHADOW_FREE, 1u << s);
  free_clear_[s] = int64_t(apb_.last().done_cycle);
  if (apb_.rd(SPB_SHADOW_FREE) >> s & 1) fail("slot %d: SHADOW_FREE set while a held job keeps the shadow", s);

#if defined(SPB_BUILD_INLINE)
  bench_.source().stall(false);
#endif
  holding_ = false;
  held_tag_ = -1;
  held_lo_ = held_hi_ = 0;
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

void Soak::send_frame(int slot) {
  const int s = slot >= 0 ? slot : slots_[size_t(bench_.range(0, int(slots_.size()) - 1))];
  const int tag = (tag_base_ + stats_.frames) & 0xFFFF;
  pace();
  const spb::Job job = make_frame(s, tag);
  if (trace_)
    std::printf("cycle %llu: post tag 0x%04x slot %d op %d rv %d harq %d new_data %d\n",
                (unsigned long long)bench_.cycle(), tag, s, job.op, job.rv, job.harq, int(job.new_data));
#if defined(SPB_BUILD_OFFLOAD)
  post_frame(job, bench_.range(0, kRings - 1));
#else
  env_.send(job, 0);
#endif
  ++stats_.frames;
}

// Offload only. The submission index is taken before the descriptor is
// written, because the post waits for room in a full ring.
JobBuffers Soak::post_frame(const spb::Job& job, int r) {
  Submitted entry;
  entry.posted = env_.post(job, r);
  entry.index = (env_.ring[r].sq_tail + env_.ring[r].sq_size() - 1) % env_.ring[r].sq_size();
  posted_[r].push_back(entry);
  ++posted_count_;
  return entry.posted.buf;
}

// Descriptor fetches complete in the order the profile manager takes their
// jobs. A fetch must read the oldest descriptor not yet fetched of its ring.
void Soak::on_read(uint64_t addr, int beats) {
  for (int r = 0; r < kRings; ++r) {
    const Ring& g = env_.ring[r];
    if (!g.enabled || addr < g.sq_base || addr >= g.sq_base + uint64_t(SPB_DESC_BYTES) * g.sq_size()) continue;
    const int count = std::max(1, beats * 16 / SPB_DESC_BYTES);
    for (int i = 0; i < count; ++i) {
      const uint32_t index = uint32_t((addr - g.sq_base) / SPB_DESC_BYTES + uint64_t(i)) % g.sq_size();
      if (posted_[r].empty()) fail("ring %d: descriptor %u fetched with none posted", r, index);
      if (posted_[r].front().index != index)
        fail("ring %d: descriptor %u fetched, the oldest one not fetched is %u", r, index, posted_[r].front().index);
      fetched_.push_back(posted_[r].front().posted);
      posted_[r].pop_front();
    }
    return;
  }
}

// Jobs posted or sent and not yet accepted
int Soak::queued() const {
#if defined(SPB_BUILD_OFFLOAD)
  int count = int(fetched_.size());
  for (const auto& ring : posted_) count += int(ring.size());
  return count;
#else
  return int(bench_.source().queued());
#endif
}

// A few more frames, and the commit waits until one of the jobs is in flight
void Soak::top_up() {
  for (int i = bench_.range(1, 3); i > 0 && stats_.frames < frames_; --i) send_frame();
  if (queued() > 0 || env_.sb.outstanding() > 0)
    wait_for([&] { return env_.sb.outstanding() > 0; }, "a job in flight before COMMIT");
}

// -----------------------------------------------------------------------------
// Main sequence
// -----------------------------------------------------------------------------
void Soak::run() {
  for (int s = 0; s < kSlots; ++s) free_event_[s] = free_clear_[s] = -1;
  profile_monitor().on_accept = [this](int slot, int copy) { on_monitor_accept(slot, copy); };
  profile_monitor().on_release = [this](int copy) { on_monitor_release(copy); };
  env_.sb.on_complete = [this](const Expected& e) {
    on_completion(e);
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
  // A short run loads one copy of each slot, of a one-page code with the
  // fields taking turns by slot, so that its cycles go to the traffic and the
  // commits under it. Loading and validating a multi-page code takes
  // thousands of cycles. The first commit of each slot under traffic is then
  // a full rewrite.
  if (short_run_) load_field_ = bench_.range(0, 1);
  for (int s : slots_) {
    for (int copy = 0; copy < (short_run_ ? 1 : 2); ++copy) {
      write_shadow(s, Rewrite::FULL);
      validate(s);
      if (copy == 0) commit(s, false);
    }
    if (short_run_) load_field_ ^= 1;
  }
  load_field_ = -1;
  env_.clear_w1c();
  for (int s = 0; s < kSlots; ++s) free_clear_[s] = int64_t(apb_.last().done_cycle);
  irq_free_event_ = -1;

  // The figures count from here, so the loading commits are left out
  stats_ = Stats();
  env_.enable();
#if defined(SPB_BUILD_OFFLOAD)
  for (int r = 0; r < kRings; ++r) env_.setup_ring(r, bench_.range(3, 5), bench_.range(2, 5), bench_.range(0, 3));
  bench_.mem().on_read_done = [this](uint64_t addr, int beats, int) { on_read(addr, beats); };
  bench_.mem().read_gate = [this](uint64_t lo, uint64_t hi) { return holding_ && lo < held_hi_ && hi > held_lo_; };
#endif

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

  drain("end of soak");
  report();
  check_shadow_free("end of soak");
  env_.check_counters();
  for (int s : slots_) {
    check_slot(s, strf("slot %d at the end", s), false);
    env_.check_slot(s, strf("slot %d at the end", s));
  }
  for (int copy = 0; copy < 2 * kSlots; ++copy)
    if (releases_[copy] != completions_[copy])
      fail("slot %d copy %d: %d releases for %d completed jobs", copy >> 1, copy & 1, releases_[copy],
           completions_[copy]);
  if (env_.sb.completed() != stats_.frames)
    fail("%d frames posted, %d completions checked", stats_.frames, env_.sb.completed());

  // Commits must meet traffic, not an idle block
  if (stats_.commits == 0) fail("no commit under traffic in %d frames", stats_.frames);
  if (2 * stats_.commits_with_in_flight < stats_.commits)
    fail("%d of %d commits landed with a frame in flight, at least half expected", stats_.commits_with_in_flight,
         stats_.commits);
}

void Soak::report() {
  const auto& n = env_.sb.by_status;
  std::printf("frames %d: converged %d failed %d aborted %d bad_profile %d, harq_erased %d\n", env_.sb.completed(),
              n[0], n[1], n[2], n[3], env_.sb.harq_erased);
  std::printf("commits %d (%d over a held job, %d with jobs queued, %d with jobs in flight besides a held one, %d GF(64), %d GF(256), "
              "%d bad), refused accesses %d\n",
              stats_.commits, stats_.held_commits, stats_.commits_with_queued, stats_.commits_with_in_flight,
              stats_.gf64_commits, stats_.gf256_commits, stats_.bad_commits, stats_.refusals);
  std::printf("second commits of a slot at once %d, shadow waits %d (STATUS %d, SHADOW_FREE %d, retried writes %d "
              "with %d refused), %d releases\n",
              stats_.repeat_commits, stats_.shadow_waits, stats_.wait_modes[0], stats_.wait_modes[1],
              stats_.wait_modes[2], stats_.refused_writes, stats_.releases);
  std::printf("rewrites: full %d, decode settings %d, coefficients %d, unchanged %d\n", stats_.rewrites[0],
              stats_.rewrites[1], stats_.rewrites[2], stats_.rewrites[3]);
  std::printf("good commits by message pages: 1 page %d, 2 to 5 pages %d, 6 to 12 pages %d\n",
              stats_.commits_by_pages[0], stats_.commits_by_pages[1], stats_.commits_by_pages[2]);
  if (kOffload) {
    std::printf("ring priorities changed %d times, now", stats_.priority_changes);
    for (int r = 0; r < kRings; ++r) std::printf(" %d", env_.ring[r].priority);
    std::printf(", cycles %llu\n", (unsigned long long)bench_.cycle());
  } else {
    std::printf("cycles %llu\n", (unsigned long long)bench_.cycle());
  }
  if (!kOffload)
    std::printf("profile manager acceptance up to %llu cycles after the header beat\n",
                (unsigned long long)stats_.max_accept_lag);
}

int int_option(const Bench& bench, const std::string& key, int fallback, int lo, int hi) {
  const std::string text = bench.option(key);
  if (text.empty()) return fallback;
  char* end = nullptr;
  const long value = std::strtol(text.c_str(), &end, 10);
  if (*end || value < lo || value > hi) fail("bad --%s '%s'", key.c_str(), text.c_str());
  return int(value);
}

bool short_run(const Bench& bench) { return int_option(bench, "short", 0, 0, 1) == 1; }

}  // namespace

// -----------------------------------------------------------------------------
// Tests
// -----------------------------------------------------------------------------
// --frames N sets the frame count (the budget follows it), --bad-percent P
// the share of full rewrites that commit a bad profile, --short 1 makes a
// short run, and --trace 1 lists every post, commit and completion
SPB_TEST(soak, 2000000) {
  Soak soak(bench, int_option(bench, "frames", 300, 1, 1000000), int_option(bench, "bad-percent", kBadPercent, 0, 100),
            short_run(bench), bench.option("trace") == "1");
  soak.run();
}

// Half the full rewrites commit a bad profile, so jobs on bad copies and the
// commits that leave those copies behind come early
SPB_TEST(soak_bad, 2000000) {
  Soak soak(bench, int_option(bench, "frames", 100, 1, 1000000), int_option(bench, "bad-percent", 50, 0, 100),
            short_run(bench), bench.option("trace") == "1");
  soak.run();
}
