// =============================================================================
// test_perf.cpp : throughput and code changes at the top level
// =============================================================================
#include <algorithm>
#include <cstdio>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "apb_driver.h"
#include "cn_array_probe.h"
#include "env.h"
#include "tests.h"
#if defined(SPB_BUILD_OFFLOAD)
#include "axi_mem.h"
#else
#include "axis_sink.h"
#include "axis_source.h"
#endif

using namespace tb;

namespace {

constexpr double kCyclesPerCodeword = 3600.0;
constexpr uint64_t kSwitchIdleLimit = 64;
constexpr int kMessagePages = 32;
constexpr int kPageWords = 256;
constexpr int kMemoryLatency = 200;

// -----------------------------------------------------------------------------
// Stimulus
// -----------------------------------------------------------------------------
// Offload: fixed memory latency, no gaps or stalls. Inline: bursts at one beat
// per cycle and no output backpressure.
void full_rate_traffic(Bench& bench, int latency) {
  bench.apb().set_max_gap(0);
#if defined(SPB_BUILD_OFFLOAD)
  AxiMem& mem = bench.mem();
  mem.traffic.valid_gap = 0;
  mem.traffic.ready_stall = 0;
  mem.min_latency = latency;
  mem.max_latency = 0;
#else
  (void)latency;
  bench.source().traffic.valid_gap = 0;
  bench.sink().traffic.ready_stall = 0;
#endif
}

// Test code parameters (GF(64), N 256, rate 1/2, column weight 2, row weight
// 4, n_m 16) on a random structure. Column c sits in layer c mod 16 and in
// the next or the one after, so neighbouring layers share columns and the
// hazard rules stall issue.
spb::Profile random_structure_code(uint64_t seed) {
  spb::Profile prof;
  prof.name = "random_n256";
  prof.m = 6;
  prof.poly = 0x43;
  prof.n = 256;
  prof.mrows = 128;
  prof.nm = 16;
  prof.budget = 32;
  prof.offset = 6;
  prof.iter_limit = 10;
  prof.encodable = false;

  const int layers = 16;
  const int rows = 8;
  const int weight = 4;
  std::mt19937_64 rng(seed);
  std::vector<std::vector<int>> columns(layers);
  for (int col = 0; col < prof.n; ++col) {
    const int first = col % layers;
    const int second = (first + 1 + (col / layers) % 2) % layers;
    columns[size_t(first)].push_back(col);
    columns[size_t(second)].push_back(col);
  }
  std::uniform_int_distribution<int> coef(1, 63);
  for (int layer = 0; layer < layers; ++layer) {
    std::shuffle(columns[size_t(layer)].begin(), columns[size_t(layer)].end(), rng);
    for (int row = 0; row < rows; ++row)
      for (int e = 0; e < weight; ++e) {
        const bool row_last = e == weight - 1;
        prof.entry.push_back(spb::make_edge(columns[size_t(layer)][size_t(row * weight + e)], coef(rng), row_last,
                                            row_last && row == rows - 1));
      }
  }
  prof.edges = int(prof.entry.size());
  return prof;
}

spb::Profile variant(const spb::Profile& base, int nm, int poly, int iters) {
  spb::Profile prof = base;
  prof.nm = nm;
  prof.budget = 2 * nm;
  if (poly) prof.poly = poly;
  prof.iter_limit = iters;
  prof.name = base.name + "_nm" + std::to_string(nm) + (poly ? strf("_poly%x", poly) : "") + "_it" +
              std::to_string(iters);
  return prof;
}

// Message pages of a frame (Microarchitecture, Section 2.1)
int pages(const spb::Profile& prof) {
  const int words = (prof.n + prof.edges) * (prof.nm > 16 ? 2 : 1);
  return (words + kPageWords - 1) / kPageWords;
}

std::vector<int8_t> random_llr(int count, std::mt19937_64& rng) {
  std::uniform_int_distribution<int> value(-60, 60);
  std::vector<int8_t> llr(static_cast<size_t>(count));
  for (auto& x : llr) x = int8_t(value(rng));
  return llr;
}

// LLRs the model decodes through the whole iteration limit without converging
std::vector<int8_t> full_run_llr(const spb::Profile& prof, const spb::Derived& der, int rv, std::mt19937_64& rng) {
  for (int attempt = 0; attempt < 20; ++attempt) {
    std::vector<int8_t> llr = random_llr(spb::tx_bit_count(prof, rv), rng);
    const spb::DecodeResult r = spb::decode(prof, der, spb::depuncture(prof, rv, llr));
    if (r.status == spb::ST_FAILED && r.iters == prof.iter_limit) return llr;
  }
  fail("%s: no random frame within 20 draws runs all %d iterations in the model", prof.name.c_str(), prof.iter_limit);
}

void load_slot(Env& env, int slot, const spb::Profile& prof) {
  const spb::Derived der = spb::validate(prof);
  if (der.cause != spb::PROF_OK)
    fail("harness: %s fails validation with cause %s", prof.name.c_str(), spb::prof_cause_name(der.cause));
  env.load(slot, prof);
}

void start(Env& env, int latency = kMemoryLatency) {
  env.bench.reset(4);
  full_rate_traffic(env.bench, latency);
}

void open_traffic(Env& env) {
  env.clear_w1c();
  env.enable();
  if (kOffload) env.setup_ring(0, 5, 5, 0);
}

// -----------------------------------------------------------------------------
// Back-to-back run
// -----------------------------------------------------------------------------
struct Done {
  uint64_t accepted = 0;
  uint64_t cycle = 0;
  int status = 0;
  int iters = 0;
};

std::vector<Done> run_jobs(Env& env, const std::vector<spb::Job>& jobs) {
  std::vector<Done> done;
  auto previous = env.sb.on_complete;
  env.sb.on_complete = [&env, &done, previous](const Expected& e) {
    if (previous) previous(e);
    done.push_back({e.accept_cycle, env.bench.cycle(), e.cpl.status, e.cpl.iters});
  };
  for (const spb::Job& job : jobs) env.send(job, 0);
  env.drain(env.job_limit, "");
  env.sb.on_complete = previous;
  env.check_counters();
  if (done.size() != jobs.size()) fail("%zu of %zu jobs completed", done.size(), jobs.size());
  return done;
}

// Cycles per codeword, every frame running all its iterations. The first two
// completions fill the pipeline and are left out. With combine set, the jobs
// take eight HARQ processes in turn and every job after the first eight is a
// retransmission, which reads its process's buffer and writes it back.
void throughput(Bench& bench, const spb::Profile& prof, bool bounded, int latency = kMemoryLatency,
                bool combine = false) {
  CnArrayProbe probe;
  Env env(bench);
  start(env, latency);
  load_slot(env, 0, prof);
  open_traffic(env);

  const int frames = std::stoi(bench.option("frames", "22"));
  const int rv = 0;
  const int processes = combine ? 8 : 16;
  if (frames < 4) fail("harness: --frames %d, at least 4 needed", frames);
  const spb::Derived der = spb::validate(prof);
  std::vector<spb::Job> jobs;
  for (int i = 0; i < frames; ++i) {
    const bool new_data = !combine || i < processes;
    jobs.push_back(decode_job(prof, 0, rv, i % processes, new_data, 0x200 + i,
                              full_run_llr(prof, der, rv, bench.rng())));
  }

  const std::vector<Done> done = run_jobs(env, jobs);
  const std::vector<CnArrayJob>& seen = probe.jobs();
  if (seen.size() != done.size())
    fail("the check node array monitor saw %zu jobs start, %zu completed", seen.size(), done.size());
  for (size_t i = 0; i < done.size(); ++i)
    if (done[i].status != spb::ST_FAILED || done[i].iters != prof.iter_limit)
      fail("frame %zu: the model gives %s after %d iterations, a full run of %d expected", i,
           spb::status_name(done[i].status), done[i].iters, prof.iter_limit);

  const double average = double(done.back().cycle - done[1].cycle) / double(frames - 2);
  const std::string memory = kOffload ? strf(", memory latency %d cycles", latency) : "";
  const std::string figure =
      strf("%s: %.1f cycles per codeword over %d frames back to back, %d iterations each%s%s (%s)",
           prof.name.c_str(), average, frames - 2, prof.iter_limit, memory.c_str(),
           combine ? strf(", %d retransmissions combining", frames - processes).c_str() : "",
           bounded ? "target 3600" : "no bound");
  std::printf("%s\n", figure.c_str());

  // Frame timeline at the check node array
  const uint64_t offset = bench.cycle() - probe.cycles();
  double span = 0, turn = 0, tail = 0;
  for (size_t i = 2; i + 2 < done.size(); ++i) {
    span += double(seen[i].last_edge - seen[i].first_edge);
    turn += double(seen[i + 2].first_edge - seen[i].last_edge);
    tail += double(done[i].cycle - (seen[i].last_edge + offset));
  }
  const double counted = double(done.size() - 4);
  if (counted > 0)
    std::printf("%s: per frame %.1f cycles from first to last edge, %.1f from its last edge to the first edge of the "
                "frame two jobs on, %.1f from its last edge to its completion\n",
                prof.name.c_str(), span / counted, turn / counted, tail / counted);
  if (bounded && average > kCyclesPerCodeword) fail("%s exceeds the target", figure.c_str());
  bench.set_summary(figure);
}

// -----------------------------------------------------------------------------
// Code changes
// -----------------------------------------------------------------------------
// A cycle is idle for a waiting job when no lane takes an edge into the check
// node array, a decoding slot is held by no frame, and the job, accepted and
// with its input fully arrived at the block's port, has not yet had its first
// edge taken, whatever it waits for. Each such cycle is charged to the oldest
// waiting job. The count is held to the limit at every code change whose new
// frame and the frame it decodes beside when it enters its slot fit in the
// message memory together, and printed for every other job.
struct SwitchFigures {
  uint64_t worst_fit = 0;
  uint64_t worst_over = 0;
  int changes = 0;
  int over = 0;
  size_t worst_fit_job = 0;
  std::vector<uint64_t> idle;      // per job
  std::vector<uint64_t> emptied;   // per job, first cycle charged to it, 0 if none
  std::vector<bool> fits;          // per job, fits beside the frame it decodes with
};

SwitchFigures code_changes(const CnArrayProbe& probe, const std::vector<spb::Profile>& job_prof,
                           const std::vector<Done>& done, const std::vector<uint64_t>& arrived, uint64_t offset) {
  const std::vector<CnArrayJob>& seen = probe.jobs();
  const std::vector<SlotStart>& starts = probe.slot_starts();
  if (seen.size() != job_prof.size())
    fail("the check node array monitor saw %zu jobs start, %zu were sent", seen.size(), job_prof.size());
  if (starts.size() != job_prof.size())
    fail("the slot monitor saw %zu frames take a decoding slot, %zu jobs were sent", starts.size(), job_prof.size());
  if (arrived.size() != job_prof.size())
    fail("the input of %zu jobs was recorded, %zu were sent", arrived.size(), job_prof.size());
  for (size_t i = 0; i < seen.size(); ++i) {
    if (seen[i].gf256 != (job_prof[i].m == 8) || seen[i].nm != job_prof[i].nm)
      fail("job %zu reached the check node array as GF(%d) n_m %d, %s expected", i, seen[i].gf256 ? 256 : 64,
           seen[i].nm, job_prof[i].name.c_str());
    if (starts[i].frame != seen[i].frame)
      fail("job %zu reached the array as frame %d, and frame %d took the slot in its turn", i, seen[i].frame,
           starts[i].frame);
    if (arrived[i] == 0 || arrived[i] < offset) fail("the input of job %zu was never seen to arrive", i);
    std::printf("job %zu (%s): accepted at cycle %llu, input arrived at %llu, slot %d at %llu, edges at the array "
                "from %llu to %llu, completed at %llu\n",
                i, job_prof[i].name.c_str(), (unsigned long long)done[i].accepted, (unsigned long long)arrived[i],
                starts[i].slot, (unsigned long long)(starts[i].cycle + offset),
                (unsigned long long)(seen[i].first_edge + offset), (unsigned long long)(seen[i].last_edge + offset),
                (unsigned long long)done[i].cycle);
  }

  SwitchFigures figures;
  figures.idle.assign(seen.size(), 0);
  figures.emptied.assign(seen.size(), 0);
  figures.fits.assign(seen.size(), true);

  // Jobs reach the array in order, so the oldest waiting job is the first
  // whose first edge is still to come
  size_t oldest = 0;
  const uint64_t end = seen.back().first_edge;
  for (uint64_t c = 0; c < end; ++c) {
    while (oldest < seen.size() && seen[oldest].first_edge <= c) oldest++;
    if (oldest == seen.size() || arrived[oldest] - offset > c) continue;
    if (probe.no_entry(c) && probe.slot_empty(c)) {
      if (figures.idle[oldest] == 0) figures.emptied[oldest] = c;
      figures.idle[oldest]++;
    }
  }

  for (size_t i = 1; i < seen.size(); ++i) {
    // The frame in the other slot when this one took its slot
    int beside = -1;
    if (starts[i].other_frame >= 0)
      for (size_t j = i; j-- > 0;)
        if (seen[j].frame == starts[i].other_frame) {
          beside = int(j);
          break;
        }
    const int together = pages(job_prof[i]) + (beside >= 0 ? pages(job_prof[size_t(beside)]) : 0);
    const bool change = job_prof[i].name != job_prof[i - 1].name;
    const bool fits = together <= kMessagePages;
    figures.fits[i] = fits;
    std::printf("job %zu: %s -> %s, %s%s (%d pages together): %llu idle cycles at the array with a slot empty while "
                "it waited%s\n",
                i, job_prof[i - 1].name.c_str(), job_prof[i].name.c_str(),
                beside >= 0 ? "beside " : "alone", beside >= 0 ? job_prof[size_t(beside)].name.c_str() : "", together,
                (unsigned long long)figures.idle[i],
                !change ? ", no code change" : fits ? "" : ", more than the message memory together");
    if (!change) continue;
    figures.changes++;
    if (fits) {
      if (figures.idle[i] >= figures.worst_fit) figures.worst_fit_job = i;
      figures.worst_fit = std::max(figures.worst_fit, figures.idle[i]);
    } else {
      figures.over++;
      figures.worst_over = std::max(figures.worst_over, figures.idle[i]);
    }
  }
  return figures;
}

// Every failure gets its own FAIL line, so that a listed failure is known only
// when each of them is the listed one. The last ends the test.
[[noreturn]] void fail_each(const Bench& bench, const std::vector<std::string>& failures) {
  for (size_t i = 0; i + 1 < failures.size(); ++i)
    std::printf("FAIL %s: %s\n", bench.test().c_str(), failures[i].c_str());
  std::fflush(stdout);
  fail("%s", failures.back().c_str());
}

// Ceilings of listed waits from --pinned job:cycles[,job:cycles]
std::map<size_t, uint64_t> pinned_waits(const Bench& bench) {
  std::map<size_t, uint64_t> pinned;
  std::string list = bench.option("pinned", "");
  while (!list.empty()) {
    const size_t comma = list.find(',');
    const std::string item = list.substr(0, comma);
    list = comma == std::string::npos ? "" : list.substr(comma + 1);
    const size_t colon = item.find(':');
    if (colon == std::string::npos) fail("harness: --pinned item '%s', job:cycles expected", item.c_str());
    pinned[size_t(std::stoul(item.substr(0, colon)))] = std::stoull(item.substr(colon + 1));
  }
  return pinned;
}

// Jobs named in clean decode a codeword without noise, the others random LLRs.
// For a waiting job, the earlier frames must have freed pages to cover it
// before a slot empties, and its idle count is held to the limit too. A change
// named in --pinned is one of the waits that a change does not cause, and is
// held to its ceiling instead, with its own message.
void run_switches(Bench& bench, const std::vector<spb::Profile>& slots, const std::vector<int>& order,
                  const std::vector<bool>& clean = {}, int waiting = -1) {
  CnArrayProbe probe;
  Env env(bench);
  start(env);
  for (size_t s = 0; s < slots.size(); ++s) load_slot(env, int(s), slots[s]);
  open_traffic(env);
#ifdef SPB_BUILD_OFFLOAD
  auto prior_read = bench.mem().on_read_done;
  bench.mem().on_read_done = [&env, prior_read](uint64_t addr, int beats, int resp) {
    if (prior_read) prior_read(addr, beats, resp);
    env.note_read(addr, beats);
  };
#endif

  const int rv = 0;
  std::vector<spb::Job> jobs;
  std::vector<spb::Profile> job_prof;
  for (size_t i = 0; i < order.size(); ++i) {
    const spb::Profile& prof = slots[size_t(order[i])];
    const bool codeword = i < clean.size() && clean[i];
    const std::vector<int8_t> llr =
        codeword ? clean_llr(prof, spb::validate(prof), rv, random_bits(bench.rng(), spb::info_bit_count(prof)), 40)
                 : random_llr(spb::tx_bit_count(prof, rv), bench.rng());
    jobs.push_back(decode_job(prof, order[i], rv, int(i % 16), true, 0x300 + int(i), llr));
    job_prof.push_back(prof);
  }
  const size_t first_sent = env.input_arrived.size();
  const std::vector<Done> done = run_jobs(env, jobs);
#ifdef SPB_BUILD_OFFLOAD
  bench.mem().on_read_done = prior_read;
#endif
  const std::vector<uint64_t> arrived(env.input_arrived.begin() + long(first_sent), env.input_arrived.end());

  // Both the bench and the monitors count every cycle out of reset
  const uint64_t offset = bench.cycle() - probe.cycles();
  const SwitchFigures f = code_changes(probe, job_prof, done, arrived, offset);
  const std::string figure =
      strf("at most %llu idle cycles at the check node array with a slot empty at %d code changes of frames that "
           "fit together (limit %llu); at most %llu at %d changes past the message memory",
           (unsigned long long)f.worst_fit, f.changes - f.over, (unsigned long long)kSwitchIdleLimit,
           (unsigned long long)f.worst_over, f.over);
  std::printf("%s\n", figure.c_str());
  if (f.changes - f.over > 0)
    std::printf("largest idle at a change that fits: job %zu, %s -> %s\n", f.worst_fit_job,
                job_prof[f.worst_fit_job - 1].name.c_str(), job_prof[f.worst_fit_job].name.c_str());

  // Every change that fits, against the limit or its pinned ceiling
  const std::map<size_t, uint64_t> pinned = pinned_waits(bench);
  std::vector<std::string> failures;
  for (const auto& item : pinned)
    if (item.first == 0 || item.first >= job_prof.size() || job_prof[item.first].name == job_prof[item.first - 1].name)
      fail("harness: --pinned names job %zu, which is no code change", item.first);
  for (size_t i = 1; i < job_prof.size(); ++i) {
    if (job_prof[i].name == job_prof[i - 1].name || !f.fits[i]) continue;
    const auto listed = pinned.find(i);
    const std::string change = strf("job %zu, %s -> %s: %llu idle cycles at the check node array with a slot empty",
                                    i, job_prof[i - 1].name.c_str(), job_prof[i].name.c_str(),
                                    (unsigned long long)f.idle[i]);
    if (listed == pinned.end()) {
      if (f.idle[i] > kSwitchIdleLimit)
        failures.push_back(strf("%s (limit %llu)", change.c_str(), (unsigned long long)kSwitchIdleLimit));
    } else if (f.idle[i] > listed->second) {
      failures.push_back(strf("%s, above the pinned ceiling of %llu of its listed wait (limit %llu)", change.c_str(),
                              (unsigned long long)listed->second, (unsigned long long)kSwitchIdleLimit));
    } else if (f.idle[i] > kSwitchIdleLimit) {
      failures.push_back(strf("%s (limit %llu, listed wait pinned at %llu)", change.c_str(),
                              (unsigned long long)kSwitchIdleLimit, (unsigned long long)listed->second));
    } else {
      std::printf("job %zu: listed wait of %llu cycles within the limit, remove it from --pinned\n", i,
                  (unsigned long long)f.idle[i]);
    }
  }

  if (waiting > 0) {
    // Pages of the earlier frames come back no sooner than their last edges
    const size_t job = size_t(waiting);
    const std::vector<CnArrayJob>& seen = probe.jobs();
    std::vector<uint64_t> ends;
    for (size_t j = 0; j < job; ++j) ends.push_back(seen[j].last_edge);
    std::sort(ends.begin(), ends.end());
    int held = 0;
    for (size_t j = 0; j < job; ++j) held += pages(job_prof[j]);
    uint64_t cover = 0;
    for (size_t k = 0; k < ends.size() && kMessagePages - held < pages(job_prof[job]); ++k) {
      for (size_t j = 0; j < job; ++j)
        if (seen[j].last_edge == ends[k]) held -= pages(job_prof[j]);
      cover = ends[k];
    }
    const uint64_t emptied = f.emptied[job];
    const uint64_t idle = f.idle[job];
    const std::string first_idle = idle ? std::to_string(emptied + offset) : std::string("none");
    std::printf("job %zu (%s, %d pages): the earlier frames free enough pages by %llu, the first idle cycle with a "
                "slot empty at %s, first edge %llu, %llu idle cycles at the array while it waits with a slot empty\n",
                job, job_prof[job].name.c_str(), pages(job_prof[job]), (unsigned long long)(cover + offset),
                first_idle.c_str(), (unsigned long long)(seen[job].first_edge + offset), (unsigned long long)idle);
    if (kMessagePages - held < pages(job_prof[job]) || (idle > 0 && cover >= emptied))
      failures.push_back(strf("job %zu does not find its pages free before a decoding slot empties", job));
    if (idle > kSwitchIdleLimit && !pinned.count(job))
      failures.push_back(strf("the check node array idles %llu cycles while job %zu (%d pages) waits with a slot "
                              "empty after the earlier frames freed enough pages (limit %llu)",
                              (unsigned long long)idle, job, pages(job_prof[job]),
                              (unsigned long long)kSwitchIdleLimit));
  }
  if (f.changes - f.over == 0) failures.push_back("no code change between frames that fit together");
  if (!failures.empty()) fail_each(bench, failures);
  bench.set_summary(figure);
}

// -----------------------------------------------------------------------------
// Code changes in running traffic
// -----------------------------------------------------------------------------
// A stream runs segments of frames per code, at least four, and a control
// stream of the same length runs the first code alone. For the change to job
// k, the count is the cycles without an edge between the last edge of the
// old-code frames and the first edge of job k, plus the cycles charged to jobs
// k and k + 1, the two frames that take the slots across the change. A cycle
// is charged to the oldest job whose input has been offered and whose first
// edge is still to come, when a decoding slot is held by no frame.
struct ChangeCount {
  size_t job = 0;        // within the stream
  uint64_t gap = 0;      // no edge from the last old-code edge to the first new-code edge
  uint64_t empty = 0;    // slot empty while jobs k and k + 1 wait
  uint64_t before = 0;   // the same for the two old-code jobs ahead
  uint64_t total() const { return gap + empty; }
};

std::vector<uint64_t> charge_waits(const CnArrayProbe& probe, const std::vector<uint64_t>& offered) {
  const std::vector<CnArrayJob>& seen = probe.jobs();
  std::vector<uint64_t> charged(seen.size(), 0);
  size_t oldest = 0;
  for (uint64_t c = 0; c < seen.back().first_edge; ++c) {
    while (oldest < seen.size() && seen[oldest].first_edge <= c) oldest++;
    if (oldest < seen.size() && offered[oldest] <= c && probe.slot_empty(c)) charged[oldest]++;
  }
  return charged;
}

ChangeCount count_change(const CnArrayProbe& probe, const std::vector<uint64_t>& charged, size_t first, size_t k) {
  const std::vector<CnArrayJob>& seen = probe.jobs();
  ChangeCount count;
  count.job = k;
  uint64_t last_old = 0;
  for (size_t j = first; j < first + k; ++j) last_old = std::max(last_old, seen[j].last_edge);
  for (uint64_t c = last_old + 1; c < seen[first + k].first_edge; ++c) count.gap += probe.no_entry(c);
  count.empty = charged[first + k] + charged[first + k + 1];
  count.before = charged[first + k - 2] + charged[first + k - 1];
  return count;
}

std::vector<spb::Job> stream_jobs(Bench& bench, const std::vector<spb::Profile>& prof, const std::vector<int>& slot,
                                  int tag) {
  std::vector<spb::Job> jobs;
  for (size_t i = 0; i < prof.size(); ++i)
    jobs.push_back(decode_job(prof[i], slot[i], 0, int(i % 16), true, tag + int(i),
                              random_llr(spb::tx_bit_count(prof[i], 0), bench.rng())));
  return jobs;
}

void steady_changes(Bench& bench, const std::vector<spb::Profile>& codes, const std::vector<int>& sequence) {
  const int per_code = std::stoi(bench.option("per_code", "4"));
  if (per_code < 4) fail("harness: --per_code %d, at least four frames of the old code needed", per_code);

  CnArrayProbe probe;
  Env env(bench);
  start(env);
  for (size_t s = 0; s < codes.size(); ++s) load_slot(env, int(s), codes[s]);
  open_traffic(env);

  // Control stream first, then the changes
  std::vector<spb::Profile> control_prof, stream_prof;
  std::vector<int> control_slot, stream_slot;
  for (int code : sequence)
    for (int i = 0; i < per_code; ++i) {
      control_prof.push_back(codes[0]);
      control_slot.push_back(0);
      stream_prof.push_back(codes[size_t(code)]);
      stream_slot.push_back(code);
    }
  run_jobs(env, stream_jobs(bench, control_prof, control_slot, 0x400));
  run_jobs(env, stream_jobs(bench, stream_prof, stream_slot, 0x500));

  // Both the bench and the monitors count every cycle out of reset
  const uint64_t offset = bench.cycle() - probe.cycles();
  const size_t total = control_prof.size() + stream_prof.size();
  const std::vector<CnArrayJob>& seen = probe.jobs();
  const std::vector<SlotStart>& starts = probe.slot_starts();
  if (seen.size() != total) fail("the check node array monitor saw %zu jobs start, %zu were sent", seen.size(), total);
  if (starts.size() != total)
    fail("the slot monitor saw %zu frames take a decoding slot, %zu jobs were sent", starts.size(), total);
  if (env.input_offered.size() != total)
    fail("the input of %zu jobs was offered, %zu were sent", env.input_offered.size(), total);

  auto profile_of = [&](size_t i) -> const spb::Profile& {
    return i < control_prof.size() ? control_prof[i] : stream_prof[i - control_prof.size()];
  };
  std::vector<uint64_t> offered;
  for (size_t i = 0; i < total; ++i) {
    const spb::Profile& prof = profile_of(i);
    if (seen[i].gf256 != (prof.m == 8) || seen[i].nm != prof.nm)
      fail("job %zu reached the check node array as GF(%d) n_m %d, %s expected", i, seen[i].gf256 ? 256 : 64,
           seen[i].nm, prof.name.c_str());
    if (starts[i].frame != seen[i].frame)
      fail("job %zu reached the array as frame %d, and frame %d took the slot in its turn", i, seen[i].frame,
           starts[i].frame);
    if (env.input_offered[i] < offset) fail("the input of job %zu was never seen offered", i);
    offered.push_back(env.input_offered[i] - offset);
  }
  const std::vector<uint64_t> charged = charge_waits(probe, offered);
  for (size_t i = 0; i < total; ++i)
    std::printf("%s job %zu (%s): offered at %llu, slot %d at %llu%s, edges from %llu to %llu, %llu cycles with a "
                "slot empty while it waited\n",
                i < control_prof.size() ? "control" : "stream", i < control_prof.size() ? i : i - control_prof.size(),
                profile_of(i).name.c_str(), (unsigned long long)env.input_offered[i], starts[i].slot,
                (unsigned long long)(starts[i].cycle + offset),
                starts[i].other_frame >= 0 ? " beside a frame" : " alone",
                (unsigned long long)(seen[i].first_edge + offset), (unsigned long long)(seen[i].last_edge + offset),
                (unsigned long long)charged[i]);

  // Both streams at every change
  const size_t stream_first = control_prof.size();
  std::vector<std::string> problems;
  std::vector<ChangeCount> changes, controls;
  for (size_t k = 1; k < stream_prof.size(); ++k) {
    if (stream_prof[k].name == stream_prof[k - 1].name) continue;
    const ChangeCount change = count_change(probe, charged, stream_first, k);
    const ChangeCount control = count_change(probe, charged, 0, k);
    changes.push_back(change);
    controls.push_back(control);
    std::printf("change at job %zu, %s -> %s: %llu cycles without an edge between the codes, %llu with a slot empty "
                "while jobs %zu and %zu wait, %llu in all (limit %llu); %llu with a slot empty at the two jobs "
                "ahead; control stream %llu at the same jobs\n",
                k, stream_prof[k - 1].name.c_str(), stream_prof[k].name.c_str(), (unsigned long long)change.gap,
                (unsigned long long)change.empty, k, k + 1, (unsigned long long)change.total(),
                (unsigned long long)kSwitchIdleLimit, (unsigned long long)change.before,
                (unsigned long long)control.total());

    // The old code ran with both slots busy and the new input offered ahead
    for (size_t j = stream_first + k - 3; j < stream_first + k; ++j)
      if (starts[j].other_frame < 0)
        problems.push_back(strf("job %zu took its slot alone, so the frames ahead of the change at job %zu do not keep "
                                "both slots busy", j - stream_first, k));
    if (offered[stream_first + k] >= seen[stream_first + k - 2].last_edge)
      problems.push_back(strf("the input of job %zu was offered at %llu, after the last edge of job %zu", k,
                              (unsigned long long)(offered[stream_first + k] + offset), k - 2));
  }
  if (changes.empty()) fail("harness: the stream has no code change");
  if (!problems.empty()) fail_each(bench, problems);

  std::string figures, control_figures;
  for (size_t i = 0; i < changes.size(); ++i) {
    figures += strf("%s%llu", i ? ", " : "", (unsigned long long)changes[i].total());
    control_figures += strf("%s%llu", i ? ", " : "", (unsigned long long)controls[i].total());
  }
  const std::string figure = strf("%zu code changes after %d frames each: %s cycles (limit %llu); control stream %s",
                                  changes.size(), per_code, figures.c_str(), (unsigned long long)kSwitchIdleLimit,
                                  control_figures.c_str());
  std::printf("%s\n", figure.c_str());
  for (const ChangeCount& change : changes)
    if (change.total() > kSwitchIdleLimit)
      fail("change at job %zu, %s -> %s: %llu idle cycles at the check node array (limit %llu)", change.job,
           stream_prof[change.job - 1].name.c_str(), stream_prof[change.job].name.c_str(),
           (unsigned long long)change.total(), (unsigned long long)kSwitchIdleLimit);
  bench.set_summary(figure);
}

}  // namespace

// -----------------------------------------------------------------------------
// Tests
// -----------------------------------------------------------------------------
// Test code, back to back, every frame to the iteration limit
SPB_TEST(throughput_testcode, 3000000) { throughput(bench, case_profile("testcode"), true); }

#if defined(SPB_BUILD_OFFLOAD)
// The same with a slower memory, and with HARQ combining on most jobs
SPB_TEST(throughput_testcode_lat500, 3000000) { throughput(bench, case_profile("testcode"), true, 500); }
SPB_TEST(throughput_testcode_harq, 3000000) {
  throughput(bench, case_profile("testcode"), true, kMemoryLatency, true);
}
#endif

// Random structure with the test code's parameters, figure only
SPB_TEST(throughput_random, 3000000) { throughput(bench, random_structure_code(2601), false); }

// Random changes of field, size and n_m between consecutive jobs
SPB_TEST(code_switch_random, 4000000) {
  const int iters = std::stoi(bench.option("iters", "6"));
  const int jobs = std::stoi(bench.option("jobs", "14"));
  const spb::Profile random_code = random_structure_code(2601);
  const std::vector<spb::Profile> slots = {
      variant(case_profile("testcode"), 16, 0, iters),
      variant(case_profile("gf256_n512"), 8, 0, iters),
      variant(case_profile("gf256_n512"), 32, 0, iters),
      variant(case_profile("testcode"), 32, 0, iters),
      variant(case_profile("gf64_n682_nm32"), 24, 0, iters),
      variant(case_profile("gf256_n512"), 16, 0x12B, iters),
      variant(random_code, 20, 0, iters),
      variant(case_profile("gf64_n682_nm32"), 12, 0, iters),
  };
  std::vector<int> order;
  int previous = -1;
  for (int i = 0; i < jobs; ++i) {
    int slot;
    do {
      slot = bench.range(0, int(slots.size()) - 1);
    } while (slot == previous);
    order.push_back(slot);
    previous = slot;
  }
  run_switches(bench, slots, order);
}

// Frames of two GF(64) codes in turn behind a long GF(256) frame. The core
// holds eight frames, and the frames that finish behind the GF(256) frame
// keep their places until their outputs leave after it.
SPB_TEST(code_switch_behind_gf256, 4000000) {
  const std::vector<spb::Profile> slots = {
      variant(case_profile("gf256_n512"), 16, 0, 10),
      variant(case_profile("testcode"), 16, 0, 10),
      variant(random_structure_code(2601), 16, 0, 10),
  };
  run_switches(bench, slots, {0, 1, 2, 1, 2, 1, 2, 1});
}

// Field, size and n_m in running traffic: the test code to GF(256) N = 512 at
// n_m 16 and back, then n_m 16 to 32 and back. Test-code frames run three
// iterations and the long frames two. At two iterations the test-code frames
// end before a GF(256) frame is staged (500 cycles at the Inline top).
SPB_TEST(code_switch_field, 6000000) {
  const int iters = std::stoi(bench.option("iters", "3"));
  const int long_iters = std::stoi(bench.option("long_iters", "2"));
  const std::vector<spb::Profile> codes = {
      variant(case_profile("testcode"), 16, 0, iters),
      variant(case_profile("gf256_n512"), 16, 0, long_iters),
      variant(case_profile("testcode"), 32, 0, iters),
  };
  steady_changes(bench, codes, {0, 1, 0, 2, 0});
}

// Another primitive polynomial of GF(64), then another N and column weights
// (N = 682, weight-4 columns, 14 pages at n_m 16) and back
SPB_TEST(code_switch_code, 6000000) {
  const int iters = std::stoi(bench.option("iters", "3"));
  const int long_iters = std::stoi(bench.option("long_iters", "2"));
  const std::vector<spb::Profile> codes = {
      variant(case_profile("testcode"), 16, 0, iters),
      variant(case_profile("testcode"), 16, 0x67, iters),
      variant(case_profile("gf64_n682_w4"), 16, 0, long_iters),
  };
  steady_changes(bench, codes, {0, 1, 2, 0});
}

// A short frame between two long ones in page order ends first, so its pages
// and the pages behind the last staged frame are free in two runs. The last
// job fits their total but neither run. Both long frames issue long enough
// after that for it to stage beside them.
SPB_TEST(code_switch_fragment, 4000000) {
  const int long_iters = std::stoi(bench.option("long_iters", "6"));
  const spb::Profile& gf256 = case_profile("gf256_n512");
  const std::vector<spb::Profile> slots = {
      variant(gf256, gf256.nm, 0, long_iters),
      case_profile("gf64_n682_nm32"),
      case_profile("testcode"),
      case_profile("gf64_n682_w4"),
  };
  run_switches(bench, slots, {0, 1, 2, 3}, {false, true, false, true}, 3);
}
