// =============================================================================
// tb_ring_fe.cpp : Offload I/O block with rings, memory and a core stand-in
// =============================================================================
// The testbench plays software (descriptors, ring registers, completion
// records), system memory (AXI subordinate with latency and error injection)
// and the decoder core (checks every job and stream against the reference
// model, answers with results). Completion records, output buffers and HARQ
// buffers are checked against the model and the testbench's own bookkeeping.
#include <algorithm>
#include <deque>
#include <functional>
#include <map>
#include <string>

#include "Vtb_ring_fe.h"
#include "../common/spb_axi_tb.h"
#include "../common/spb_io_tb.h"

namespace {

using tb::HdrImage;
using tb::JobRec;

std::string test_name;
tb::Rng rng;

constexpr int kRings = 4;
constexpr int kRingJobs = 16;
constexpr uint64_t kSqRegion = 0x100000000ull;
constexpr uint64_t kCqRegion = 0x200000000ull;
constexpr uint64_t kInRegion = 0x300000000ull;
constexpr uint64_t kOutRegion = 0x400000000ull;
constexpr uint64_t kHarqRegion = 0x500000000ull;
constexpr uint32_t kRingBase = 0x400;

enum RingReg {
  SQ_BASE_LO = 0x00, SQ_BASE_HI = 0x04, SQ_SIZE = 0x08, SQ_TAIL = 0x0C, SQ_HEAD = 0x10,
  CQ_BASE_LO = 0x14, CQ_BASE_HI = 0x18, CQ_SIZE = 0x1C, CQ_HEAD = 0x20, CQ_TAIL = 0x24,
  CTRL = 0x28, STATUS = 0x2C
};

struct Options {
  int jobs        = 40;    // per ring
  int bp          = 0;
  int latency     = 8;
  int core_bp     = 0;
  std::string mode = "mix";
  int bad         = 0;
  int length      = 0;
  int encode      = 20;
  int rd_err      = 0;
  int wr_err      = 0;
  int aborts      = 0;
  int procs       = 4;
  int max_bits    = 1024;
  int rd_old      = 0;
  int late        = 0;
  int abort_failed = 0;
  int land = 1;             // cplland and cplfour: 1 SLVERR that lands, 2 OKAY with a non-zero BID
};
Options options;

// -----------------------------------------------------------------------------
// Slots
// -----------------------------------------------------------------------------
struct Slot {
  bool committed = false;
  bool good = false;
  bool encodable = false;
  int gen = 0;
  int copy = 0;
  spb::Profile prof;
  HdrImage hdr;
  uint32_t derived = 0;
};
Slot slots[8];

int acc_cause_of(const Slot& s, int op) {
  if (!s.committed) return spb::CAUSE_NOT_COMMITTED;
  if (!s.good) return spb::CAUSE_PROFILE_BAD;
  if (op == spb::OP_ENCODE && !s.encodable) return spb::CAUSE_NOT_ENCODABLE;
  return spb::CAUSE_NONE;
}

// -----------------------------------------------------------------------------
// Jobs
// -----------------------------------------------------------------------------
enum Kind { NORMAL, BAD, LENGTH, RD_ERR, WR_HARQ, WR_OUT, ABORT_PRE, ABORT_MID, RD_OLD, ABORT_CORE, ABORT_LATE };

struct Job {
  int index = 0;
  int ring = 0;
  Kind kind = NORMAL;
  int tag = 0;
  int op = 0;
  int slot = 0;
  int rv = 0;
  int harq = 0;
  bool new_data = false;
  int length = 0;
  uint64_t in_addr = 0;
  uint64_t out_addr = 0;
  uint64_t harq_addr = 0;
  std::vector<uint8_t> input;

  bool accepted = false;
  int seq = -1;
  JobRec rec;
  spb::Profile prof;
  HdrImage hdr;
  uint32_t derived = 0;

  bool in_core = false;
  bool stream = false;
  int job_cause = 0;
  bool erased = false;
  std::vector<int8_t> combined;
  size_t seen = 0;
  bool stream_done = false;
  bool stream_aborted = false;
  bool core_aborted = false;
  int core_abort_cause = 0;
  bool abort_sent = false;
  int abort_hold = 0;
  uint64_t abort_at = 0;
  bool harq_written = false;
  uint64_t harq_written_at = 0;
  bool abort_failed = false;     // a job that failed a check is aborted, which changes nothing
  bool abort_in_core = false;
  bool result_made = false;
  spb::Completion cpl;
  bool record_seen = false;
  bool read_by_sw = false;
};

std::vector<Job> jobs;
std::map<int, int> by_seq;

struct Proc {
  bool valid = false;
  bool unknown = false;
  int slot = 0;
  int gen = 0;
  std::vector<int8_t> llr;
};
Proc procs[16];

struct Ring {
  int sq_log2 = 5;
  int cq_log2 = 5;
  int prio = 0;
  uint64_t sq_base = 0;
  uint64_t cq_base = 0;
  std::deque<int> to_submit;
  std::deque<int> submitted;    // in the ring, not yet accepted
  std::deque<int> waiting;      // accepted, record not yet seen
  int sq_tail = 0;
  int cq_next = 0;              // index of the next record
  int phase = 1;
  bool stall = false;           // software stops reading the completion ring
  int consumed = 0;
  int records = 0;

  // Record monitor: after a failed write, the responses of the later writes
  // in flight are dropped until the rewrite of the failed index
  bool dropping = false;
  int drop_from = 0;
  int dropped = 0;

  // Software that follows the phase instead of the monitor
  bool follow = false;
  std::deque<int> unread;
  int sw_head = 0;
  int sw_phase = 1;
  bool head_owed = false;
  bool error_set = false;
  bool clear_queued = false;
  int beyond_tail = 0;          // records consumed beyond CQ_TAIL at the restart
  bool read_hold = false;       // software reads no record for a while
  std::map<int, int> unread_at; // index to the job whose record is there and unread

  int submit_limit = -1;
  int submitted_total = 0;
};
Ring rings[kRings];

int sq_size(const Ring& r) { return 1 << r.sq_log2; }
int cq_size(const Ring& r) { return 1 << r.cq_log2; }

std::vector<uint8_t> descriptor(const Job& j) {
  std::vector<uint32_t> w(8);
  w[0] = uint32_t(j.op & 1) | uint32_t(j.slot & 7) << 1 | uint32_t(j.rv & 3) << 4 | uint32_t(j.harq & 15) << 6 |
         uint32_t(j.new_data) << 10 | (uint32_t(rng()) & 0xF800u) | uint32_t(j.tag & 0xFFFF) << 16;
  w[1] = uint32_t(j.in_addr);
  w[2] = uint32_t(j.in_addr >> 32) | (uint32_t(rng()) & 0xFFFFFF00u);
  w[3] = uint32_t(j.length) | (uint32_t(rng()) & 0xFFFF0000u);
  w[4] = uint32_t(j.out_addr);
  w[5] = uint32_t(j.out_addr >> 32) | (uint32_t(rng()) & 0xFFFFFF00u);
  w[6] = uint32_t(j.harq_addr);
  w[7] = uint32_t(j.harq_addr >> 32) | (uint32_t(rng()) & 0xFFFFFF00u);
  std::vector<uint8_t> bytes;
  for (uint32_t x : w)
    for (int b = 0; b < 4; ++b) bytes.push_back(uint8_t(x >> (8 * b)));
  return bytes;
}

// -----------------------------------------------------------------------------
// Register port
// -----------------------------------------------------------------------------
struct RegOp {
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  int expect_err = 0;       // 1 error, 0 none, -1 either
  std::function<void(uint32_t)> done;
};
std::deque<RegOp> reg_ops;

uint32_t ring_addr(int r, int off) { return kRingBase + 0x40u * uint32_t(r) + uint32_t(off); }

void reg_write(int r, int off, uint32_t data, int expect_err = 0) {
  reg_ops.push_back(RegOp{true, ring_addr(r, off), data, expect_err, nullptr});
}
void reg_read(int r, int off, std::function<void(uint32_t)> done) {
  reg_ops.push_back(RegOp{false, ring_addr(r, off), 0, 0, std::move(done)});
}

// -----------------------------------------------------------------------------
// Expected combined stream
// -----------------------------------------------------------------------------
void combine(Job& j) {
  Proc& p = procs[j.harq];
  if (p.unknown && !j.new_data) tb::fail(test_name, "testbench: retransmission on a process of unknown state");
  std::vector<int8_t> tx(j.input.begin(), j.input.end());
  const std::vector<int8_t> stream = spb::depuncture(j.prof, j.rv, tx);
  const size_t bits = size_t(j.prof.n) * size_t(j.prof.m);
  const bool match = p.valid && p.slot == j.slot && p.gen == j.rec.gen && p.llr.size() == bits;
  std::vector<int8_t> buffer = p.llr;
  j.erased = false;
  if (j.new_data) {
    spb::harq_combine(buffer, stream, true);
  } else if (match) {
    spb::harq_combine(buffer, stream, false);
  } else {
    buffer.assign(bits, 0);
    spb::harq_combine(buffer, stream, false);
    j.erased = true;
  }
  j.combined = buffer;
}

}  // namespace

int main(int argc, char** argv) {
  test_name = tb::plusarg_text(argc, argv, "test", "ring_fe");
  rng.seed(tb::seed_arg(argc, argv));
  options.jobs = int(tb::plusarg(argc, argv, "jobs", 40));
  options.bp = int(tb::plusarg(argc, argv, "bp", 0));
  options.latency = int(tb::plusarg(argc, argv, "latency", 8));
  options.core_bp = int(tb::plusarg(argc, argv, "core_bp", 0));
  options.mode = tb::plusarg_text(argc, argv, "mode", "mix");
  options.bad = int(tb::plusarg(argc, argv, "bad", 0));
  options.length = int(tb::plusarg(argc, argv, "length", 0));
  options.encode = int(tb::plusarg(argc, argv, "encode", 20));
  options.rd_err = int(tb::plusarg(argc, argv, "rd_err", 0));
  options.wr_err = int(tb::plusarg(argc, argv, "wr_err", 0));
  options.aborts = int(tb::plusarg(argc, argv, "aborts", 0));
  options.procs = std::min(12, int(tb::plusarg(argc, argv, "procs", 4)));
  options.max_bits = int(tb::plusarg(argc, argv, "max_bits", 1024));
  options.rd_old = int(tb::plusarg(argc, argv, "rd_old", 0));
  options.late = int(tb::plusarg(argc, argv, "late", 0));
  options.abort_failed = int(tb::plusarg(argc, argv, "abort_failed", 0));
  options.land = int(tb::plusarg(argc, argv, "land", 1));
  const std::string& mode = options.mode;

  // Slots 0-4 good (0-2 encodable), 5 good without pivots, 6 bad, 7 never committed
  for (int s = 0; s < 8; ++s) {
    Slot& sl = slots[s];
    sl.copy = 2 * s;
    sl.prof = tb::random_shape(rng, options.max_bits);
    sl.hdr = tb::pack_hdr(sl.prof, rng);
    sl.derived = tb::pack_derived(sl.prof, tb::pick(rng, 1, 512));
    sl.committed = s != 7;
    sl.good = s != 6;
    sl.encodable = s <= 2;
    sl.gen = sl.committed ? tb::pick(rng, 1, 255) : 0;
  }

  // Rings
  for (int r = 0; r < kRings; ++r) {
    Ring& g = rings[r];
    g.sq_log2 = tb::pick(rng, 2, 6);
    g.cq_log2 = tb::pick(rng, 2, 6);
    g.prio = int(rng() % 4);
    g.sq_base = kSqRegion + uint64_t(r) * 0x10000;
    g.cq_base = kCqRegion + uint64_t(r) * 0x10000;
  }
  if (mode == "arb") {
    for (int r = 0; r < kRings; ++r) {
      rings[r].sq_log2 = 5;
      rings[r].cq_log2 = 6;
    }
  }
  const int full_ring = 1;
  const int err_ring = 2;
  const int resize_ring = 3;
  const bool landing = mode == "cplland" || mode == "cplfour";
  const bool four = mode == "cplfour" || mode == "cqmove";
  if (landing || mode == "cqmove") rings[err_ring].follow = true;
  if (mode == "cplfour") rings[err_ring].cq_log2 = 4;
  if (mode == "cqmove") rings[err_ring].cq_log2 = 3;
  if (mode == "resize") {
    rings[resize_ring].cq_log2 = 3;
    rings[resize_ring].submit_limit = 7;
  }
  if (mode == "full") {
    rings[full_ring].cq_log2 = 2;
    rings[full_ring].prio = 3;
    for (int r = 0; r < kRings; ++r)
      if (r != full_ring) rings[r].prio = int(rng() % 3);
  }

  // Jobs
  int index = 0;
  std::vector<int> next_must_be_new(16, 0);
  for (int r = 0; r < kRings; ++r) {
    const int count = mode == "arb" ? 12 : four && r != err_ring ? 0 : options.jobs;
    for (int i = 0; i < count; ++i) {
      Job j;
      j.index = index++;
      j.ring = r;
      j.tag = (j.index * 7 + r) & 0xFFFF;
      j.op = tb::chance(rng, options.encode) ? spb::OP_ENCODE : spb::OP_DECODE;
      j.slot = j.op == spb::OP_ENCODE ? tb::pick(rng, 0, 2) : tb::pick(rng, 0, 4);
      j.kind = NORMAL;
      if (tb::chance(rng, options.bad)) {
        j.kind = BAD;
        j.slot = 5 + int(rng() % 3);
        if (j.slot == 5 && j.op == spb::OP_DECODE) j.slot = 6;
      } else if (tb::chance(rng, options.length)) {
        j.kind = LENGTH;
      } else if (tb::chance(rng, options.rd_err)) {
        j.kind = RD_ERR;
      } else if (tb::chance(rng, options.wr_err)) {
        j.kind = j.op == spb::OP_DECODE && tb::chance(rng, 50) ? WR_HARQ : WR_OUT;
      } else if (tb::chance(rng, options.aborts)) {
        j.kind = j.op == spb::OP_DECODE && tb::chance(rng, 50) ? ABORT_MID : ABORT_PRE;
      } else if (options.rd_old > 0 && j.op == spb::OP_DECODE && tb::chance(rng, options.rd_old)) {
        j.kind = RD_OLD;
      } else if (options.late > 0 && tb::chance(rng, options.late)) {
        j.kind = tb::chance(rng, 50) ? ABORT_CORE : ABORT_LATE;
      }
      j.rv = int(rng() & 3);
      j.harq = tb::pick(rng, 0, options.procs - 1);
      j.new_data = tb::chance(rng, 30);
      // A read error leaves its buffer unknown, so those jobs keep processes of their own
      if (j.kind == RD_ERR) {
        j.harq = 12 + j.index % 4;
        j.new_data = true;
      }
      if (j.kind == RD_OLD) j.new_data = false;
      if (options.abort_failed > 0 && (j.kind == BAD || j.kind == LENGTH) && tb::chance(rng, options.abort_failed)) {
        j.abort_failed = true;
        j.abort_in_core = tb::chance(rng, 50);
      }
      const spb::Profile& p = slots[j.slot].prof;
      j.length = spb::expected_length(p, j.op, j.rv);
      // A length that cannot go down goes up, so that it always differs
      if (j.kind == LENGTH) {
        const bool up = tb::chance(rng, 50);
        const int delta = tb::pick(rng, 1, 20);
        j.length = up || j.length <= delta ? j.length + delta : j.length - delta;
      }
      j.in_addr = kInRegion + uint64_t(j.index) * 0x2000 + (rng() % 16);
      j.out_addr = kOutRegion + uint64_t(j.index) * 0x1000;
      j.harq_addr = kHarqRegion + uint64_t(j.harq) * 0x2000;
      if (j.op == spb::OP_DECODE) {
        const std::vector<int8_t> llr = tb::random_llrs(rng, j.length);
        j.input.assign(llr.begin(), llr.end());
      } else {
        j.input.resize(size_t(j.length));
        for (uint8_t& b : j.input) b = uint8_t(rng());
      }
      jobs.push_back(j);
      rings[r].to_submit.push_back(j.index);
    }
  }
  tb::Bench<Vtb_ring_fe> bench(argc, argv, test_name, 100000000);
  auto& top = *bench.operator->();
  tb::AxiSlave<Vtb_ring_fe> mem(test_name, rng);
  mem.bp = options.bp;
  mem.max_latency = options.latency;

  for (const Job& j : jobs) {
    mem.poke(j.in_addr, j.input);
  }

  top.enable = 0;
  top.commit_evt = 0;
  top.acc_ready = 0;
  top.core_job_ready = 0;
  top.core_llr_ready = 0;
  top.core_res_valid = 0;
  top.core_out_valid = 0;
  top.abort_valid = 0;
  top.rbus_valid = 0;
  // A falling edge on rst_n clears the reset synchronizer, which ends the
  // reset two edges after rst_n rises
  top.rst_n = 1;
  bench.settle();
  bench.reset(5);
  bench.tick();
  bench.tick();

  // Program the rings
  for (int r = 0; r < kRings; ++r) {
    Ring& g = rings[r];
    reg_write(r, SQ_BASE_LO, uint32_t(g.sq_base));
    reg_write(r, SQ_BASE_HI, uint32_t(g.sq_base >> 32));
    reg_write(r, SQ_SIZE, uint32_t(g.sq_log2));
    reg_write(r, CQ_BASE_LO, uint32_t(g.cq_base));
    reg_write(r, CQ_BASE_HI, uint32_t(g.cq_base >> 32));
    reg_write(r, CQ_SIZE, uint32_t(g.cq_log2));
    reg_write(r, CTRL, 1u | uint32_t(g.prio) << 1);
    reg_write(r, SQ_BASE_LO, 0, 1);   // refused while enabled
    reg_write(r, 0x30, 0, 1);         // unmapped
  }

  // Bookkeeping
  std::vector<int> fetch_order;
  int fetch_ring = -1;
  int seq = 0;
  std::deque<int> core_order;
  size_t next_result = 0;
  bool res_presenting = false;
  std::vector<uint64_t> res_beats;
  size_t out_beat = 0;
  bool out_phase = false;
  bool out_valid = false;
  int records = 0;
  int completion_events = 0;
  int desc_errors = 0;
  int cpl_errors = 0;
  int data_errors = 0;
  int expected_data_errors = 0;
  int held_max[kRings] = {0, 0, 0, 0};
  bool desc_error_armed = false;
  bool desc_error_seen = false;
  bool cpl_error_armed = false;
  bool cpl_error_seen = false;
  bool cpl_error_cleared = false;
  int cpl_error_records_before = 0;
  int others_done_while_stuck = 0;
  std::vector<int> last_on_proc(16, -1);
  int late_job = -1;
  int harq_read_errors = 0;
  int harq_read_armed = 0;
  int core_aborts_after_stream = 0;
  int aborts_after_result = 0;
  int aborts_in_write_back = 0;
  int failed_aborts = 0;
  uint64_t quiet = 0;
  const int total = int(jobs.size());
  bool enabled = false;
  bool hold_results = false;
  int four_state = 0;
  uint64_t four_since = 0;
  int resize_state = 0;

  // Record content against the model, phase included
  auto check_record = [&](int r, const Job& j, uint64_t addr, int phase, const std::string& what) {
    if (!j.result_made) tb::fail(test_name, what + " of job " + std::to_string(j.index) + " before its result");
    const std::array<uint32_t, 4> want = spb::completion_record(j.cpl, j.seq, phase);
    for (int w = 0; w < 4; ++w) {
      uint32_t got = 0;
      for (int b = 0; b < 4; ++b) got |= uint32_t(mem.peek(addr + uint64_t(w * 4 + b))) << (8 * b);
      if (got != want[size_t(w)])
        tb::fail(test_name, "ring " + std::to_string(r) + " " + what + " of job " + std::to_string(j.index) + " word " +
                                std::to_string(w) + " is " + std::to_string(got) + ", model " +
                                std::to_string(want[size_t(w)]));
    }
  };

  // A write-back belongs to the last stream on its process, since streams of
  // different processes overlap. A record counts at the OKAY response of its
  // index. After a failed write, the responses of the ring's later writes in
  // flight are dropped whatever they say, and the rewrite of the failed index
  // ends the drop (Interface Specification, Section 4.4).
  int dropped_records = 0;
  int landed_failures = 0;

  // Software that follows the phase must find every record it has not read
  // yet where it landed
  auto note_landed = [&](int r, int index_at, const Job& j) {
    Ring& g = rings[r];
    if (!g.follow) return;
    auto it = g.unread_at.find(index_at);
    if (it != g.unread_at.end() && it->second != j.index)
      tb::fail(test_name, "ring " + std::to_string(r) + " record of job " + std::to_string(j.index) + " written at index " +
                              std::to_string(index_at) + " over that of job " + std::to_string(it->second) +
                              ", which software has not read");
    if (!j.read_by_sw) g.unread_at[index_at] = j.index;
  };

  mem.on_write = [&](uint64_t addr, int beats, bool err) {
    if (addr >= kHarqRegion && addr < kHarqRegion + 16 * 0x2000) {
      const int owner = last_on_proc[size_t((addr - kHarqRegion) / 0x2000)];
      if (owner >= 0) {
        jobs[size_t(owner)].harq_written = true;
        jobs[size_t(owner)].harq_written_at = bench.cycle();
      }
    }
    if (addr < kCqRegion || addr >= kCqRegion + 0x40000) return;
    const int r = int((addr - kCqRegion) >> 16);
    Ring& g = rings[r];
    if (beats != 1) tb::fail(test_name, "completion record burst of more than one beat");
    const int index_at = int((addr - g.cq_base) / 16);
    const bool landed = mem.last_landed;

    // Dropped response of a later write
    if (g.dropping && index_at != g.drop_from) {
      const int offset = ++g.dropped;
      const int expect = (g.drop_from + offset) % cq_size(g);
      if (index_at != expect)
        tb::fail(test_name, "ring " + std::to_string(r) + " dropped record at index " + std::to_string(index_at) +
                                ", expected " + std::to_string(expect));
      if (offset > 3) tb::fail(test_name, "more than three record responses dropped after a failed write");
      if (size_t(offset) >= g.waiting.size()) tb::fail(test_name, "dropped record with no job waiting");
      const int phase = g.drop_from + offset >= cq_size(g) ? g.phase ^ 1 : g.phase;
      if (landed) {
        const Job& dj = jobs[size_t(g.waiting[size_t(offset)])];
        note_landed(r, index_at, dj);
        check_record(r, dj, addr, phase, "record beyond CQ_TAIL");
      }
      ++dropped_records;
      quiet = 0;
      return;
    }

    if (index_at != g.cq_next) tb::fail(test_name, "ring " + std::to_string(r) + " record at index " +
                                                  std::to_string(index_at) + ", expected " + std::to_string(g.cq_next));
    if (g.dropping) {
      if (g.error_set) tb::fail(test_name, "ring " + std::to_string(r) + " rewrote CQ_TAIL while CPL_ERROR was set");
      g.dropping = false;
      g.dropped = 0;
    }
    if (g.waiting.empty()) tb::fail(test_name, "record with no job waiting on ring " + std::to_string(r));
    Job& j = jobs[size_t(g.waiting.front())];
    if (landed) {
      note_landed(r, index_at, j);
      check_record(r, j, addr, g.phase, "record");
    }
    if (err) {
      ++cpl_errors;
      if (landed) ++landed_failures;
      g.dropping = true;
      g.drop_from = index_at;
      g.dropped = 0;
      return;
    }

    // Output buffer of a job with data
    if (j.cpl.status == spb::ST_CONVERGED || j.cpl.status == spb::ST_FAILED) {
      const std::vector<uint8_t> padded = spb::pad_to_beats(j.cpl.out);
      for (size_t i = 0; i < padded.size(); ++i)
        if (mem.peek(j.out_addr + i) != padded[i])
          tb::fail(test_name, "output byte " + std::to_string(i) + " of job " + std::to_string(j.index));
    }
    if (j.record_seen) tb::fail(test_name, "second record for one job");
    j.record_seen = true;
    g.waiting.pop_front();
    g.cq_next = (g.cq_next + 1) % cq_size(g);
    if (g.cq_next == 0) g.phase ^= 1;
    ++g.records;
    ++records;
    quiet = 0;
  };

  mem.on_read = [&](uint64_t addr, int beats, bool err) {
    (void)beats;
    if (addr >= kSqRegion && addr < kSqRegion + 0x40000) {
      const int r = int((addr - kSqRegion) >> 16);
      fetch_ring = err ? -1 : r;
      if (!err) fetch_order.push_back(r);
    }
  };

  auto unread_left = [&]() {
    size_t left = 0;
    for (const Ring& g : rings) left += g.unread.size();
    return left;
  };
  while (records < total || unread_left() != 0) {
    const uint64_t now = bench.cycle();

    // Software: submissions, completion ring reads, error recovery
    if (reg_ops.size() < 4) {
      for (int r = 0; r < kRings; ++r) {
        Ring& g = rings[r];
        int room = sq_size(g) - 1 - int(g.submitted.size());
        bool added = false;
        while (room > 0 && !g.to_submit.empty() && (mode != "arb" || !enabled) &&
               (g.submit_limit < 0 || g.submitted_total < g.submit_limit)) {
          const int idx = g.to_submit.front();
          g.to_submit.pop_front();
          ++g.submitted_total;
          mem.poke(g.sq_base + uint64_t(g.sq_tail) * 32, descriptor(jobs[size_t(idx)]));
          g.sq_tail = (g.sq_tail + 1) % sq_size(g);
          g.submitted.push_back(idx);
          --room;
          added = true;
          if (tb::chance(rng, 30)) break;
        }
        if (added) reg_write(r, SQ_TAIL, uint32_t(g.sq_tail));
        const bool stuck = mode == "full" && r == full_ring && others_done_while_stuck == 0;
        if (g.follow && g.head_owed) {
          reg_write(r, CQ_HEAD, uint32_t(g.sw_head));
          g.head_owed = false;
        } else if (!g.follow && !stuck && g.consumed != g.records) {
          g.consumed = g.records;
          reg_write(r, CQ_HEAD, uint32_t(g.cq_next));
        }
      }
    }
    // Software that follows the phase consumes every record that reads with
    // the phase it expects, at or beyond CQ_TAIL
    for (int r = 0; r < kRings; ++r) {
      Ring& g = rings[r];
      if (!g.follow || g.read_hold) continue;
      const uint64_t at = g.cq_base + uint64_t(g.sw_head) * 16;
      if ((mem.peek(at + 12) & 1) != g.sw_phase) continue;
      if (g.unread.empty()) tb::fail(test_name, "ring " + std::to_string(r) + " record read with no job outstanding");
      Job& rj = jobs[size_t(g.unread.front())];
      check_record(r, rj, at, g.sw_phase, "record read by software");
      rj.read_by_sw = true;
      g.unread_at.erase(g.sw_head);
      g.unread.pop_front();
      g.sw_head = (g.sw_head + 1) % cq_size(g);
      if (g.sw_head == 0) g.sw_phase ^= 1;
      g.head_owed = true;
      quiet = 0;
    }

    // Four records in flight at the failed write: jobs held with the ring
    // disabled, then all records issued while responses are held back
    if (four) {
      Ring& g = rings[err_ring];
      if (four_state == 0) {
        g.submit_limit = 8;
        g.read_hold = mode == "cqmove";
        hold_results = true;
        four_state = 1;
        four_since = now;
      } else if (four_state == 1 && enabled && reg_ops.empty() &&
                 (g.waiting.size() == 8 || (!g.waiting.empty() && now - four_since > 3000))) {
        reg_ops.push_back(RegOp{true, ring_addr(err_ring, CTRL), uint32_t(g.prio) << 1, 0,
                                [&](uint32_t) { four_state = 3; four_since = bench.cycle(); }});
        four_state = 2;
      } else if (four_state == 3) {
        hold_results = false;
        g.submit_limit = g.submitted_total;
        bool settled = !res_presenting && !out_phase && mem.idle();
        for (int idx : g.waiting) settled = settled && jobs[size_t(idx)].result_made;
        if (!settled) four_since = now;
        if (now - four_since > 300) {
          const size_t need = mode == "cqmove" ? 8 : 4;
          if (g.waiting.size() < need)
            tb::fail(test_name, "testbench: " + std::to_string(g.waiting.size()) + " records held, " +
                                    std::to_string(need) + " needed");
          mem.rules.push_back({true, g.cq_base, g.cq_base + 0x10000, 1,
                               options.land == 2 ? decltype(mem)::BAD_BID : decltype(mem)::SLVERR_LANDS});
          mem.hold_b = true;
          reg_write(err_ring, CTRL, 1u | uint32_t(g.prio) << 1);
          four_state = 4;
          four_since = now;
        }
      } else if (four_state == 4) {
        if (mem.responses_owed(g.cq_base, g.cq_base + 0x10000) == 4) {
          if (mode == "cplfour") {
            mem.hold_b = false;
            g.submit_limit = -1;
            four_state = 5;
          } else {
            reg_write(err_ring, CTRL, uint32_t(g.prio) << 1);
            reg_ops.push_back(RegOp{true, ring_addr(err_ring, CQ_SIZE), 2u, 0, [&](uint32_t) { four_state = 7; }});
            four_state = 6;
          }
        } else if (now - four_since > 20000) {
          tb::fail(test_name, "four record writes of the ring never in flight at once");
        }
      }

      // A resize while the four writes are held, the first of them failing.
      // Software then rewrites its record area without reading it, restarts
      // the ring and reads nothing for a while. Index 3 of the 4-entry ring
      // must wait for CQ_HEAD, since the rewrites at the new size skip no check
      // (Interface Specification, Section 4.4).
      if (four_state == 7) {
        g.cq_log2 = 2;
        mem.hold_b = false;
        four_state = 8;
      } else if (four_state == 8 && g.error_set && reg_ops.empty() &&
                 mem.responses_owed(g.cq_base, g.cq_base + 0x10000) == 0) {
        if (dropped_records != 3 || g.records != 0)
          tb::fail(test_name, "testbench: " + std::to_string(dropped_records) + " responses dropped and " +
                                  std::to_string(g.records) + " records written before the restart, expected 3 and 0");
        for (int i = 0; i < cq_size(g); ++i) {
          std::vector<uint8_t> blank(16, 0);
          blank[12] = uint8_t(g.sw_phase ^ 1);
          mem.poke(g.cq_base + uint64_t(i) * 16, blank);
        }
        g.unread_at.clear();
        reg_write(err_ring, CQ_HEAD, uint32_t(g.sw_head));
        reg_ops.push_back(RegOp{true, ring_addr(err_ring, STATUS), 2u, 0, [&](uint32_t) {
                                  rings[err_ring].error_set = false;
                                  cpl_error_cleared = true;
                                }});
        reg_ops.push_back(RegOp{true, ring_addr(err_ring, CTRL), 1u | uint32_t(g.prio) << 1, 0,
                                [&](uint32_t) { four_state = 10; four_since = bench.cycle(); }});
        four_state = 9;
      } else if (four_state == 10 && now - four_since > 2000 &&
                 mem.responses_owed(g.cq_base, g.cq_base + 0x10000) == 0) {
        if (g.records != 3)
          tb::fail(test_name, "ring " + std::to_string(err_ring) + " wrote " + std::to_string(g.records) +
                                  " records after the restart with CQ_HEAD = CQ_TAIL = 0 in a 4-entry ring, expected 3");
        g.read_hold = false;
        g.submit_limit = -1;
        four_state = 11;
      }
    }

    // CQ_SIZE: a shrink and a grow with nothing in flight, then a shrink that
    // takes CQ_TAIL to 0, with the phase kept both times
    if (mode == "resize" && reg_ops.empty()) {
      Ring& g = rings[resize_ring];
      const int want_records = resize_state == 0 ? 7 : 16;
      if (resize_state < 2 && g.records == want_records && g.waiting.empty() && g.submitted.empty()) {
        const int tail_before = g.cq_next;
        const int phase_before = g.phase;
        reg_write(resize_ring, CTRL, uint32_t(g.prio) << 1);
        reg_read(resize_ring, CQ_TAIL, [&, tail_before](uint32_t v) {
          if (int(v) != tail_before) tb::fail(test_name, "CQ_TAIL " + std::to_string(v) + " before the resize, expected " +
                                                             std::to_string(tail_before));
        });
        reg_write(resize_ring, CQ_SIZE, 2u);
        const int shrunk = tail_before % 4;
        reg_read(resize_ring, CQ_TAIL, [&, shrunk](uint32_t v) {
          if (int(v) != shrunk) tb::fail(test_name, "CQ_TAIL " + std::to_string(v) + " after a change to 4 entries, expected " +
                                                        std::to_string(shrunk));
        });
        if (resize_state == 0) {
          reg_write(resize_ring, CQ_SIZE, 3u);
          reg_read(resize_ring, CQ_TAIL, [&, shrunk](uint32_t v) {
            if (int(v) != shrunk)
              tb::fail(test_name, "CQ_TAIL " + std::to_string(v) + " after a change to 4 entries and back to 8, expected " +
                                      std::to_string(shrunk));
          });
        } else {
          g.cq_log2 = 2;
        }
        // Software rewrites its record area with the phase it does not expect
        for (int i = 0; i < cq_size(g); ++i) {
          std::vector<uint8_t> blank(16, 0);
          blank[12] = uint8_t(phase_before ^ 1);
          mem.poke(g.cq_base + uint64_t(i) * 16, blank);
        }
        g.cq_next = shrunk;
        g.consumed = g.records;
        reg_write(resize_ring, CQ_HEAD, uint32_t(shrunk));
        reg_write(resize_ring, CTRL, 1u | uint32_t(g.prio) << 1);
        g.submit_limit = resize_state == 0 ? 16 : -1;
        ++resize_state;
      }
    }

    if (!enabled && reg_ops.empty()) {
      bool all = true;
      for (int r = 0; r < kRings; ++r) all = all && (mode != "arb" || rings[r].to_submit.empty());
      enabled = all;
    }
    top.enable = enabled;

    // Error scenarios
    if (mode == "descerr" && !desc_error_armed && enabled && now > 200) {
      mem.rules.push_back({false, rings[0].sq_base, rings[0].sq_base + 0x10000, 1});
      desc_error_armed = true;
    }
    if (mode == "cplerr" && !cpl_error_armed && enabled) {
      mem.rules.push_back({true, rings[err_ring].cq_base, rings[err_ring].cq_base + 0x10000, 1});
      cpl_error_armed = true;
    }
    if (mode == "cplland" && !cpl_error_armed && enabled) {
      mem.rules.push_back({true, rings[err_ring].cq_base, rings[err_ring].cq_base + 0x10000, 1,
                           options.land == 2 ? decltype(mem)::BAD_BID : decltype(mem)::SLVERR_LANDS});
      cpl_error_armed = true;
    }

    // Register port
    top.rbus_valid = !reg_ops.empty();
    if (!reg_ops.empty()) {
      top.rbus_write = reg_ops.front().write;
      top.rbus_addr = reg_ops.front().addr;
      top.rbus_wdata = reg_ops.front().data;
    }

    // Profile manager answers for the held descriptor
    int acc_job = -1;
    if (fetch_ring >= 0 && !rings[fetch_ring].submitted.empty()) acc_job = rings[fetch_ring].submitted.front();
    {
      const Job* j = acc_job >= 0 ? &jobs[size_t(acc_job)] : nullptr;
      const Slot& s = slots[j ? j->slot : 0];
      top.acc_ready = !tb::chance(rng, options.bp / 2);
      top.acc_copy = uint8_t(s.copy);
      top.acc_gen = uint8_t(s.gen);
      for (int w = 0; w < tb::hdr_f::kWords; ++w) top.acc_hdr[w] = s.hdr.w[w];
      top.acc_derived = s.derived;
      const int cause = acc_cause_of(s, j ? j->op : 0);
      top.acc_ok = cause == spb::CAUSE_NONE;
      top.acc_cause = uint8_t(cause);
    }

    // Aborts: a marked job is held at the core until well after its abort
    top.abort_valid = 0;
    bool job_hold = false;
    if (top.core_job_valid) {
      const int s = int(tb::get(top.core_job, tb::job_f::kSeq));
      auto it = by_seq.find(s);
      if (it != by_seq.end()) {
        Job& j = jobs[size_t(it->second)];
        if (getenv("TBDBG")) std::printf("%llu core_job_valid seq %d job %d kind %d sent %d hold %d\n", (unsigned long long)now, s, j.index, int(j.kind), j.abort_sent, j.abort_hold);
        const bool at_port = j.kind == ABORT_PRE || (j.abort_failed && !j.abort_in_core);
        if (at_port && (!j.abort_sent || j.abort_hold > 0)) {
          job_hold = true;
          if (!j.abort_sent) {
            top.abort_valid = 1;
            top.abort_ring = uint8_t(j.ring);
            top.abort_tag = uint16_t(j.tag);
            j.abort_sent = true;
            j.abort_hold = 12;
            if (j.abort_failed) ++failed_aborts;
          } else {
            --j.abort_hold;
          }
        }
      }
    }
    top.core_job_ready = !job_hold && !tb::chance(rng, options.core_bp);

    int stream_job = -1;
    for (int idx : core_order) {
      const Job& j = jobs[size_t(idx)];
      if (j.rec.copy_ok && !j.stream_done) {
        stream_job = idx;
        break;
      }
    }
    bool llr_hold = false;
    if (stream_job >= 0) {
      Job& sj = jobs[size_t(stream_job)];
      if (sj.kind == ABORT_MID && sj.seen >= 64 && !sj.abort_sent) {
        llr_hold = true;
        if (!top.abort_valid) {
          top.abort_valid = 1;
          top.abort_ring = uint8_t(sj.ring);
          top.abort_tag = uint16_t(sj.tag);
          sj.abort_sent = true;
        }
      }
    }
    top.core_llr_ready = !llr_hold && !tb::chance(rng, options.core_bp);

    // An abort after the result has left the core comes before the job's
    // completion, whose output beats wait for it, so the job ends ABORTED
    // (Interface Specification, Section 5.4). Aborts that name no job do nothing.
    if (late_job >= 0 && !top.abort_valid) {
      Job& j = jobs[size_t(late_job)];
      top.abort_valid = 1;
      top.abort_ring = uint8_t(j.ring);
      top.abort_tag = uint16_t(j.tag);
      j.abort_sent = true;
      j.abort_at = now;
      if (j.cpl.status == spb::ST_CONVERGED || j.cpl.status == spb::ST_FAILED) {
        j.cpl.status = spb::ST_ABORTED;
        j.cpl.cause = spb::CAUSE_SW_ABORT;
        j.cpl.iters = 0;
        j.cpl.harq_erased = false;
      }
      late_job = -1;
      ++aborts_after_result;
    } else if (options.late > 0 && !top.abort_valid && tb::chance(rng, 1)) {
      top.abort_valid = 1;
      top.abort_ring = uint8_t(rng() % kRings);
      top.abort_tag = 0xFFFF;
    }

    // Results in order
    if (!res_presenting && !out_phase && !hold_results && next_result < core_order.size()) {
      Job& j = jobs[size_t(core_order[next_result])];
      bool ready = !j.rec.copy_ok || j.stream_done;
      // A failed job aborted in the core holds its result for a while after the abort
      if (j.abort_failed && j.abort_in_core) {
        if (!j.abort_sent && !top.abort_valid) {
          top.abort_valid = 1;
          top.abort_ring = uint8_t(j.ring);
          top.abort_tag = uint16_t(j.tag);
          j.abort_sent = true;
          j.abort_at = now;
          ++failed_aborts;
        }
        if (!j.abort_sent || now - j.abort_at < 12) ready = false;
      }
      // A job aborted in the core, after its stream, holds its result until the abort arrives
      if (j.kind == ABORT_CORE && ready && !j.core_aborted) {
        ready = false;
        if (!j.abort_sent && !top.abort_valid) {
          top.abort_valid = 1;
          top.abort_ring = uint8_t(j.ring);
          top.abort_tag = uint16_t(j.tag);
          j.abort_sent = true;
          j.abort_at = now;
        }
        if (j.abort_sent && now - j.abort_at > 50)
          tb::fail(test_name, "no core abort for job " + std::to_string(j.index) + " aborted after its stream");
      }
      if (ready && !tb::chance(rng, options.core_bp)) {
        // What the core reports
        spb::Completion c;
        c.tag = j.tag;
        c.op = j.op;
        c.slot = j.slot;
        c.gen = j.rec.gen;
        int bits = spb::info_bit_count(j.prof);
        res_beats.clear();
        if (!j.rec.copy_ok) {
          c.status = spb::ST_BAD_PROFILE;
          c.cause = j.rec.copy_cause;
        } else if (j.core_aborted) {
          c.status = spb::ST_ABORTED;
          c.cause = spb::CAUSE_SW_ABORT;
        } else if (j.stream_aborted) {
          c.status = spb::ST_ABORTED;
          c.cause = j.job_cause;
        } else {
          c.status = j.op == spb::OP_ENCODE || tb::chance(rng, 70) ? spb::ST_CONVERGED : spb::ST_FAILED;
          c.iters = j.op == spb::OP_ENCODE ? 0 : tb::pick(rng, 1, 63);
          c.harq_erased = j.erased;
          bits = j.op == spb::OP_ENCODE ? spb::tx_bit_count(j.prof, j.rv) : spb::info_bit_count(j.prof);
          std::vector<uint8_t> info(static_cast<size_t>(bits));
          for (uint8_t& b : info) b = uint8_t(rng() & 1);
          c.out_bits = bits;
          c.out = spb::pack_bits(info);
          for (int w = 0; w < (bits + 63) / 64; ++w) {
            uint64_t word = 0;
            for (int b = 0; b < 64; ++b) {
              const int at = w * 64 + b;
              word |= uint64_t(at < bits ? info[size_t(at)] : (rng() & 1)) << b;
            }
            res_beats.push_back(word);
          }
        }
        top.core_res_job = tb::pack_job(j.rec);
        top.core_res_status = uint8_t(c.status);
        top.core_res_iters = uint8_t(c.iters);
        top.core_res_cause = uint8_t(c.cause);
        top.core_res_bits = uint16_t(bits);

        // What the record must say: a write error aborts a job with data
        if ((j.kind == WR_HARQ || j.kind == WR_OUT) && (c.status == spb::ST_CONVERGED || c.status == spb::ST_FAILED)) {
          c.status = spb::ST_ABORTED;
          c.cause = spb::CAUSE_AXI_WRITE;
          c.iters = 0;
          c.harq_erased = false;
        }
        j.cpl = c;
        j.result_made = true;
        res_presenting = true;
        ++next_result;
      }
    }
    top.core_res_valid = res_presenting;
    bool out_hold = false;
    if (out_phase && next_result > 0) {
      const Job& oj = jobs[size_t(core_order[next_result - 1])];
      out_hold = oj.kind == ABORT_LATE && (!oj.abort_sent || now == oj.abort_at);
    }
    if (out_phase && !out_valid && !out_hold && !tb::chance(rng, options.core_bp)) out_valid = true;
    top.core_out_valid = out_valid;
    top.core_out_data = out_phase ? res_beats[out_beat] : 0;
    top.core_out_last = out_phase && out_beat + 1 == res_beats.size();

    mem.drive(top, now);
    bench.settle();
    mem.sample(top, now);

    // Register port
    if (top.rbus_valid && top.rbus_ready) {
      RegOp op = reg_ops.front();
      reg_ops.pop_front();
      if (op.expect_err >= 0 && bool(top.rbus_err) != bool(op.expect_err))
        tb::fail(test_name, "register 0x" + std::to_string(op.addr) + " error response " +
                                std::to_string(top.rbus_err));
      if (op.done) op.done(top.rbus_rdata);
    }

    // Acceptance
    if (top.acc_valid && top.acc_ready) {
      if (acc_job < 0) tb::fail(test_name, "acceptance without a fetched descriptor");
      Job& j = jobs[size_t(acc_job)];
      if (top.acc_slot != j.slot || top.acc_op != j.op) tb::fail(test_name, "acceptance slot or op differs");
      Ring& g = rings[j.ring];
      g.submitted.pop_front();
      g.waiting.push_back(j.index);
      if (g.follow) g.unread.push_back(j.index);
      if (four && four_state == 1) four_since = now;
      held_max[j.ring] = std::max(held_max[j.ring], int(g.waiting.size()));
      if (int(g.waiting.size()) > kRingJobs) tb::fail(test_name, "ring holds more than 16 jobs");
      const Slot& s = slots[j.slot];
      j.accepted = true;
      j.seq = seq++;
      by_seq[j.seq & 0xFFFF] = j.index;
      j.rec.seq = j.seq & 0xFFFF;
      j.rec.op = j.op;
      j.rec.ring = j.ring;
      j.rec.tag = j.tag;
      j.rec.slot = j.slot;
      j.rec.copy = s.copy;
      j.rec.gen = s.gen;
      j.rec.copy_cause = acc_cause_of(s, j.op);
      j.rec.copy_ok = j.rec.copy_cause == spb::CAUSE_NONE;
      j.rec.rv = j.rv;
      j.rec.harq = j.harq;
      j.rec.new_data = j.new_data;
      j.prof = s.prof;
      j.hdr = s.hdr;
      j.derived = s.derived;
      fetch_ring = -1;
    }

    // Jobs into the core
    if (top.core_job_valid && top.core_job_ready) {
      const JobRec got = tb::unpack_job(top.core_job);
      auto it = by_seq.find(got.seq);
      if (it == by_seq.end()) tb::fail(test_name, "core job for an unknown sequence number");
      Job& j = jobs[size_t(it->second)];
      if (!core_order.empty() && got.seq != ((jobs[size_t(core_order.back())].seq + 1) & 0xFFFF))
        tb::fail(test_name, "core jobs out of acceptance order");
      if (!tb::same_job(got, j.rec)) tb::fail(test_name, "core job record of job " + std::to_string(j.index));
      if (!tb::same_hdr(j.hdr, top.core_job_hdr.data())) tb::fail(test_name, "core job header differs");
      j.in_core = true;
      j.stream = j.rec.copy_ok;
      if (j.rec.copy_ok && j.kind != LENGTH) {
        // The previous stream on this process has released it, so its write-back is in memory
        const int previous = j.op == spb::OP_DECODE ? last_on_proc[size_t(j.harq)] : -1;
        if (previous >= 0) {
          const Job& pj = jobs[size_t(previous)];
          // An old-buffer read error invalidates the buffer only once the write-back has begun
          if (pj.kind == RD_OLD && pj.stream_aborted && pj.harq_written) procs[pj.harq].valid = false;
          // An abort after the last LLR beat but before the write-back has its response still
          // finds the job holding the lock
          if (pj.kind == ABORT_CORE && pj.op == spb::OP_DECODE && pj.abort_sent && pj.abort_at <= pj.harq_written_at) {
            procs[pj.harq].valid = false;
            ++aborts_in_write_back;
          }
          if (pj.op == spb::OP_DECODE && !pj.stream_aborted && pj.kind != WR_HARQ && pj.seen > 0) {
            const size_t n = pj.combined.size();
            for (size_t i = 0; i < ((n + 15) & ~size_t(15)); ++i) {
              const uint8_t want = i < n ? uint8_t(pj.combined[i]) : 0;
              if (mem.peek(pj.harq_addr + i) != want)
                tb::fail(test_name, "HARQ buffer byte " + std::to_string(i) + " after job " +
                                        std::to_string(pj.index));
            }
          }
        }
        if (j.op == spb::OP_DECODE) {
          last_on_proc[size_t(j.harq)] = j.index;
          combine(j);
          if (j.kind == ABORT_MID && j.combined.size() < 128) j.kind = NORMAL;
          if (j.kind == WR_HARQ) mem.rules.push_back({true, j.harq_addr, j.harq_addr + 0x2000, 1});
          if (j.kind == RD_OLD && (j.new_data || j.erased)) j.kind = NORMAL;
          if (j.kind == RD_OLD) {
            mem.rules.push_back({false, j.harq_addr, j.harq_addr + 0x2000, 1});
            ++harq_read_armed;
          }
        }
        if (j.kind == RD_ERR) {
          const uint64_t lo = j.length > 300 ? j.in_addr + 256 : j.in_addr;
          mem.rules.push_back({false, lo, j.in_addr + uint64_t(j.length), 1});
        }
        if (j.kind == WR_OUT) mem.rules.push_back({true, j.out_addr, j.out_addr + 0x1000, 1});
        if (j.kind == RD_ERR || j.kind == RD_OLD || j.kind == WR_HARQ || j.kind == WR_OUT) ++expected_data_errors;
      }
      core_order.push_back(j.index);
      quiet = 0;
    }

    // Core aborts
    if (top.core_abort_valid) {
      auto it = by_seq.find(int(top.core_abort_seq));
      if (it == by_seq.end()) tb::fail(test_name, "core abort of an unknown job");
      Job& j = jobs[size_t(it->second)];
      if (j.kind != ABORT_MID && j.kind != ABORT_CORE) tb::fail(test_name, "core abort of job " + std::to_string(j.index));
      if (!j.in_core) tb::fail(test_name, "core abort before the job reached the core");
      if (j.core_aborted) tb::fail(test_name, "second core abort of one job");
      j.core_aborted = true;
      if (j.kind == ABORT_CORE) ++core_aborts_after_stream;
    }

    // Stream into the core
    if (top.core_llr_valid && top.core_llr_ready) {
      if (stream_job < 0) tb::fail(test_name, "LLR beat with no streaming job");
      Job& j = jobs[size_t(stream_job)];
      if (top.core_llr_abort) {
        if (!top.core_llr_last) tb::fail(test_name, "abort beat without last");
        const int cause = top.core_llr_cause;
        if (j.kind == LENGTH) {
          if (cause != spb::CAUSE_LENGTH || j.seen != 0) tb::fail(test_name, "length job without a lone LENGTH beat");
        } else if (j.kind == RD_ERR) {
          if (cause != spb::CAUSE_AXI_READ) tb::fail(test_name, "read error stream without AXI_READ");
          if (j.op == spb::OP_DECODE) procs[j.harq].unknown = true;
        } else if (j.kind == RD_OLD) {
          if (cause != spb::CAUSE_AXI_READ) tb::fail(test_name, "HARQ read error stream without AXI_READ");
          ++harq_read_errors;
        } else if (j.kind == ABORT_PRE) {
          if (cause != spb::CAUSE_SW_ABORT || j.seen != 0) tb::fail(test_name, "aborted job without a lone SW_ABORT beat");
        } else if (j.kind == ABORT_MID) {
          if (cause != spb::CAUSE_SW_ABORT || !j.abort_sent || !j.core_aborted)
            tb::fail(test_name, "job aborted in its stream without SW_ABORT and a core abort");
          procs[j.harq].valid = false;
        } else {
          tb::fail(test_name, "stream of job " + std::to_string(j.index) + " aborted unasked");
        }
        j.job_cause = cause;
        j.stream_done = true;
        j.stream_aborted = true;
      } else {
        if (j.kind == LENGTH || j.kind == ABORT_PRE)
          tb::fail(test_name, "data beat of failed job " + std::to_string(j.index) + " seq " + std::to_string(j.seq) +
                                  " kind " + std::to_string(int(j.kind)) + " op " + std::to_string(j.op));
        if (j.op == spb::OP_DECODE) {
          for (int b = 0; b < 8; ++b) {
            const size_t at = j.seen + size_t(b);
            if (at >= j.combined.size() || j.kind == RD_ERR || j.kind == RD_OLD || j.kind == ABORT_PRE) break;
            if (int8_t(top.core_llr_data >> (8 * b)) != j.combined[at])
              tb::fail(test_name, "job " + std::to_string(j.index) + " LLR " + std::to_string(at));
          }
        } else {
          for (int b = 0; b < 8; ++b) {
            const size_t at = j.seen + size_t(b);
            const uint8_t want = at < j.input.size() ? j.input[at] : 0;
            if (j.kind != RD_ERR && uint8_t(top.core_llr_data >> (8 * b)) != want)
              tb::fail(test_name, "job " + std::to_string(j.index) + " information byte " + std::to_string(at));
          }
        }
        j.seen += 8;
        const size_t total_bytes = j.op == spb::OP_DECODE ? j.combined.size() : j.input.size();
        const bool last = j.seen >= total_bytes;
        if (bool(top.core_llr_last) != last)
          tb::fail(test_name, "stream last flag of job " + std::to_string(j.index) + " seq " + std::to_string(j.seq) +
                                  " kind " + std::to_string(int(j.kind)) + " op " + std::to_string(j.op) + " at " +
                                  std::to_string(j.seen) + " of " + std::to_string(total_bytes));
        if (last) {
          j.stream_done = true;
          if (j.kind == ABORT_PRE || j.kind == ABORT_MID || j.kind == RD_ERR || j.kind == RD_OLD)
            tb::fail(test_name, "aborted stream ran to its end");
          if (j.op == spb::OP_DECODE) {
            Proc& p = procs[j.harq];
            if (j.kind == WR_HARQ) {
              p.valid = false;
            } else {
              p.valid = true;
              p.unknown = false;
              p.slot = j.slot;
              p.gen = j.rec.gen;
              p.llr = j.combined;
            }
          }
        }
      }
      quiet = 0;
    }

    // Result and output beats
    if (top.core_res_valid && top.core_res_ready) {
      res_presenting = false;
      Job& rj = jobs[size_t(core_order[next_result - 1])];
      if (rj.kind == ABORT_LATE) late_job = rj.index;
      if (!res_beats.empty()) {
        out_phase = true;
        out_beat = 0;
      }
    }
    if (top.core_out_valid && top.core_out_ready) {
      out_valid = false;
      if (++out_beat == res_beats.size()) out_phase = false;
    }

    // Events
    const uint32_t evt = top.irq_evt;
    if (evt & 1) ++completion_events;
    if ((evt >> 3) & 1) {
      ++desc_errors;
      desc_error_seen = true;
      if (!top.error_info_valid || (top.error_info & 0x1F) != (0x08u | 0u)) tb::fail(test_name, "ERROR_INFO of a descriptor error");
    }
    if ((evt >> 4) & 1) {
      cpl_error_seen = true;
      rings[err_ring].error_set = true;
      cpl_error_records_before = rings[err_ring].records;
      if (!top.error_info_valid || (top.error_info & 0x1F) != (0x14u | uint32_t(err_ring)))
        tb::fail(test_name, "ERROR_INFO of a completion write error");
    }
    if ((evt >> 6) & 1) ++data_errors;
    if (evt & ~0x59u) tb::fail(test_name, "unexpected interrupt event");

    // Recovery: clear the error bits once the other rings have moved on
    if (mode == "descerr" && desc_error_seen && reg_ops.empty() && tb::chance(rng, 2)) {
      reg_write(0, STATUS, 1u);
      desc_error_seen = false;
    }
    if (mode == "cplerr" && cpl_error_seen && !cpl_error_cleared && reg_ops.empty()) {
      bool others = true;
      for (int r = 0; r < kRings; ++r)
        if (r != err_ring && !rings[r].waiting.empty()) others = false;
      if (others) {
        if (rings[err_ring].records != cpl_error_records_before)
          tb::fail(test_name, "ring with CPL_ERROR kept writing records");
        reg_read(err_ring, STATUS, [&](uint32_t v) {
          if ((v & 0x6u) != 0x6u) tb::fail(test_name, "STATUS of the failed ring lacks CPL_ERROR and stopped");
        });
        reg_ops.push_back(RegOp{true, ring_addr(err_ring, STATUS), 2u, 0,
                                [&](uint32_t) { rings[err_ring].error_set = false; }});
        cpl_error_cleared = true;
      }
    }
    // Software has read every record that reached memory, moved CQ_HEAD past
    // them and then clears CPL_ERROR once no write of the ring is owed
    if (landing) {
      Ring& g = rings[err_ring];
      const uint64_t at = g.cq_base + uint64_t(g.sw_head) * 16;
      const bool caught_up = (mem.peek(at + 12) & 1) != g.sw_phase;
      if (g.error_set && !g.clear_queued && caught_up && !g.head_owed && reg_ops.empty() &&
          mem.responses_owed(g.cq_base, g.cq_base + 0x10000) == 0) {
        g.beyond_tail = (g.sw_head - g.cq_next + cq_size(g)) % cq_size(g);
        reg_read(err_ring, STATUS, [&](uint32_t v) {
          if ((v & 0x6u) != 0x6u) tb::fail(test_name, "STATUS of the failed ring lacks CPL_ERROR and stopped");
        });
        reg_ops.push_back(RegOp{true, ring_addr(err_ring, STATUS), 2u, 0, [&](uint32_t) {
                                  rings[err_ring].error_set = false;
                                  cpl_error_cleared = true;
                                }});
        g.clear_queued = true;
      }
    }

    if (mode == "full" && others_done_while_stuck == 0) {
      bool others = true;
      for (int r = 0; r < kRings; ++r)
        if (r != full_ring && (!rings[r].waiting.empty() || !rings[r].to_submit.empty() || !rings[r].submitted.empty()))
          others = false;
      if (others) {
        others_done_while_stuck = 1;
        if (rings[full_ring].to_submit.empty() && rings[full_ring].waiting.empty())
          tb::fail(test_name, "full completion ring never filled");
      }
    }

    if (++quiet > 300000) {
      for (int r = 0; r < kRings; ++r)
        std::printf("ring %d: to submit %zu, submitted %zu, waiting %zu, records %d\n", r, rings[r].to_submit.size(),
                    rings[r].submitted.size(), rings[r].waiting.size(), rings[r].records);
      tb::fail(test_name, "no progress for 300000 cycles");
    }
    bench.tick();
  }

  // Arbitration order of a fully loaded start
  if (mode == "arb") {
    std::vector<int> left(kRings, 12);
    std::vector<int> rr(4, 0);
    std::vector<int> want;
    for (int n = 0; n < 4 * 12; ++n) {
      int top_prio = -1;
      for (int r = 0; r < kRings; ++r)
        if (left[size_t(r)] > 0) top_prio = std::max(top_prio, rings[r].prio);
      int pick = -1;
      for (int k = 0; k < kRings && pick < 0; ++k) {
        const int r = (rr[size_t(top_prio)] + k) % kRings;
        if (left[size_t(r)] > 0 && rings[r].prio == top_prio) pick = r;
      }
      want.push_back(pick);
      --left[size_t(pick)];
      rr[size_t(top_prio)] = (pick + 1) % kRings;
    }
    if (fetch_order != want) {
      std::printf("fetched:");
      for (int r : fetch_order) std::printf(" %d", r);
      std::printf("\nexpected:");
      for (int r : want) std::printf(" %d", r);
      std::printf("\n");
      tb::fail(test_name, "descriptor fetch order differs from priority and round robin");
    }
  }
  if (completion_events != records) tb::fail(test_name, "COMPLETION events differ from records written");
  // Buffer of the last job on each process
  for (const int last : last_on_proc) {
    if (last < 0) continue;
    const Job& pj = jobs[size_t(last)];
    if (pj.stream_aborted || pj.kind == WR_HARQ || pj.seen == 0) continue;
    const size_t n = pj.combined.size();
    for (size_t i = 0; i < ((n + 15) & ~size_t(15)); ++i) {
      const uint8_t want = i < n ? uint8_t(pj.combined[i]) : 0;
      if (mem.peek(pj.harq_addr + i) != want)
        tb::fail(test_name, "HARQ buffer byte " + std::to_string(i) + " at the end, job " + std::to_string(pj.index));
    }
  }
  // Two data errors of one cycle raise one event
  if (data_errors > expected_data_errors || (expected_data_errors > 0) != (data_errors > 0))
    tb::fail(test_name, "DATA_ERROR events " + std::to_string(data_errors) + ", expected up to " +
                            std::to_string(expected_data_errors));
  if (harq_read_errors != harq_read_armed)
    tb::fail(test_name, std::to_string(harq_read_armed) + " HARQ read errors injected, " +
                            std::to_string(harq_read_errors) + " streams ended with AXI_READ");
  if (options.rd_old >= 30 && harq_read_errors == 0) tb::fail(test_name, "no HARQ read error was injected");
  if (options.abort_failed > 0 && failed_aborts == 0) tb::fail(test_name, "no abort of a job that failed a check");
  if (options.late > 0 && (core_aborts_after_stream == 0 || aborts_after_result == 0))
    tb::fail(test_name, "no abort after a stream or after a result");
  if (mode == "descerr" && desc_errors != 1) tb::fail(test_name, "descriptor error not reported once");
  if (mode == "cplerr" && (cpl_errors != 1 || !cpl_error_cleared)) tb::fail(test_name, "completion write error not seen");
  if (landing) {
    const Ring& g = rings[err_ring];
    if (cpl_errors != 1 || landed_failures != 1 || !cpl_error_cleared)
      tb::fail(test_name, std::to_string(cpl_errors) + " completion write errors, " + std::to_string(landed_failures) +
                              " landed, expected one that landed and a restart");
    if (g.beyond_tail < 1) tb::fail(test_name, "no record was read at or beyond CQ_TAIL before the restart");
    if (mode == "cplfour" && (g.beyond_tail != 4 || dropped_records != 3))
      tb::fail(test_name, std::to_string(g.beyond_tail) + " records read beyond CQ_TAIL and " +
                              std::to_string(dropped_records) + " responses dropped, expected 4 and 3");
  }
  if (mode == "cqmove" && (cpl_errors != 1 || landed_failures != 1 || four_state != 11))
    tb::fail(test_name, std::to_string(cpl_errors) + " completion write errors, " + std::to_string(landed_failures) +
                            " landed, expected one that landed and a restart after the resize");
  if (mode == "resize" && resize_state != 2) tb::fail(test_name, "the resizes did not run");
  if (mode == "full" && held_max[full_ring] != kRingJobs) tb::fail(test_name, "full ring did not reach 16 held jobs");

  // Final register state
  for (int r = 0; r < kRings; ++r) {
    reg_read(r, SQ_HEAD, [&, r](uint32_t v) {
      if (int(v) != rings[r].sq_tail) tb::fail(test_name, "SQ_HEAD differs from SQ_TAIL at the end");
    });
    reg_read(r, CQ_TAIL, [&, r](uint32_t v) {
      if (int(v) != rings[r].cq_next) tb::fail(test_name, "CQ_TAIL differs from the records written");
    });
    reg_read(r, STATUS, [&](uint32_t v) {
      if (v != 0) tb::fail(test_name, "STATUS not clear at the end");
    });
  }
  for (int i = 0; i < 2000 && !reg_ops.empty(); ++i) {
    top.rbus_valid = 1;
    top.rbus_write = reg_ops.front().write;
    top.rbus_addr = reg_ops.front().addr;
    top.rbus_wdata = reg_ops.front().data;
    mem.drive(top, bench.cycle());
    bench.settle();
    mem.sample(top, bench.cycle());
    if (top.rbus_ready) {
      RegOp op = reg_ops.front();
      reg_ops.pop_front();
      if (op.done) op.done(top.rbus_rdata);
    }
    bench.tick();
  }
  top.rbus_valid = 0;

  std::printf("%d jobs, %d records, fetches per ring held at most %d/%d/%d/%d, %d data errors, "
              "%d HARQ read errors, %d aborts after the stream (%d before its write-back ended), %d after the result, "
              "%d aborts of failed jobs, "
              "%d reads outstanding at most, %llu cycles\n",
              total, records, held_max[0], held_max[1], held_max[2], held_max[3], data_errors, harq_read_errors,
              core_aborts_after_stream, aborts_in_write_back, aborts_after_result, failed_aborts, mem.max_reads_seen, (unsigned long long)bench.cycle());
  if (landing)
    std::printf("%d records read beyond CQ_TAIL at the restart, %d responses dropped\n", rings[err_ring].beyond_tail,
                dropped_records);
  std::printf("PASS %s\n", test_name.c_str());
  return 0;
}
