// =============================================================================
// tb_burst_fe.cpp : burst front end against its own bookkeeping
// =============================================================================
#include <deque>
#include <string>

#include "Vtb_burst_fe.h"
#include "../common/spb_io_tb.h"
#include "../common/spb_slots_tb.h"

namespace {

using tb::HdrImage;
using tb::JobRec;
using tb::Slot;
using tb::slot_cause;

std::string test_name;
tb::Rng rng;

struct Options {
  int bursts      = 400;
  int bp          = 0;     // percent of cycles each ready or valid is held low
  int mismatch    = 0;     // percent of bursts with a length disagreement
  int bad_profile = 0;     // percent of bursts on a bad or uncommitted slot
  int aborts      = 0;     // percent of good bursts aborted while held
  int max_bits    = 4096;
  int drain_stall = 0;     // cycles of each stall of the burst data reader
};

Slot slots[tb::kSlots];
constexpr int kBufferWords = 128;  // burst buffer depth of the front end, four beats a word

// -----------------------------------------------------------------------------
// Bursts
// -----------------------------------------------------------------------------
struct Burst {
  int tag = 0;
  int slot = 0;
  int rv = 0;
  int harq = 0;
  bool new_data = false;
  int llr_count = 0;
  std::vector<uint64_t> beats;   // TLAST on the last
  bool abort = false;

  // Filled at acceptance
  JobRec job;
  HdrImage hdr;
  uint32_t derived = 0;
  bool fail = false;
  int cause = 0;
  bool has_data = false;
  bool burst_error = false;
};

Burst make_burst(const Options& options) {
  Burst b;
  b.tag = int(rng() & 0xFFFF);
  b.rv = int(rng() & 3);
  b.harq = int(rng() & 15);
  b.new_data = tb::chance(rng, 50);
  if (tb::chance(rng, options.bad_profile)) {
    b.slot = tb::chance(rng, 50) ? 6 : 7;
  } else {
    b.slot = tb::pick(rng, 0, 5);
  }
  const Slot& slot = slots[b.slot];
  const int expect = slot.committed ? spb::expected_length(slot.prof, spb::OP_DECODE, b.rv) : 0;
  b.llr_count = expect;
  int announced = (b.llr_count + 7) / 8;
  int beats = announced;

  if (tb::chance(rng, options.mismatch)) {
    switch (rng() % 5) {
      case 0:   // TLAST early
        if (announced > 1) beats = tb::pick(rng, 1, announced - 1);
        else beats = announced + 1;
        break;
      case 1:   // TLAST late
        beats = announced + tb::pick(rng, 1, 6);
        break;
      case 2:   // count above the profile
        b.llr_count = std::min(8191, expect + tb::pick(rng, 1, 40));
        announced = (b.llr_count + 7) / 8;
        beats = announced;
        break;
      case 3:   // count below the profile
        b.llr_count = std::max(0, expect - tb::pick(rng, 1, 40));
        announced = (b.llr_count + 7) / 8;
        beats = std::max(1, announced);
        break;
      default:  // count far above, TLAST where announced
        b.llr_count = tb::pick(rng, 4097, 8191);
        announced = (b.llr_count + 7) / 8;
        beats = announced;
        break;
    }
  }
  if (beats == 0) beats = 1;
  b.beats.resize(size_t(beats));
  for (uint64_t& beat : b.beats) beat = rng();
  b.abort = tb::chance(rng, options.aborts);
  return b;
}

// Expected outcome from the slot seen at acceptance
void accept(Burst& b, int seq) {
  const Slot& slot = slots[b.slot];
  b.job.seq = seq;
  b.job.op = 0;
  b.job.ring = 0;
  b.job.tag = b.tag;
  b.job.slot = b.slot;
  b.job.copy = slot.copy;
  b.job.gen = slot.gen;
  b.job.copy_ok = slot_cause(slot) == spb::CAUSE_NONE;
  b.job.copy_cause = slot_cause(slot);
  b.job.rv = b.rv;
  b.job.harq = b.harq;
  b.job.new_data = b.new_data;
  b.hdr = slot.hdr;
  b.derived = slot.derived;

  const int announced = (b.llr_count + 7) / 8;
  const bool tlast_bad = int(b.beats.size()) != announced;
  const bool count_bad = b.job.copy_ok && b.llr_count != spb::expected_length(slot.prof, spb::OP_DECODE, b.rv);
  b.burst_error = tlast_bad || count_bad;
  if (!b.job.copy_ok) {
    b.fail = true;
    b.cause = b.job.copy_cause;
  } else if (tlast_bad || count_bad) {
    b.fail = true;
    b.cause = spb::CAUSE_LENGTH;
  } else {
    b.fail = false;
    b.cause = 0;
  }
  b.has_data = !b.fail;
}

// -----------------------------------------------------------------------------
// Run
// -----------------------------------------------------------------------------
void run(tb::Bench<Vtb_burst_fe>& bench, const Options& options) {
  std::deque<Burst> to_send;
  for (int i = 0; i < options.bursts; ++i) to_send.push_back(make_burst(options));

  std::deque<Burst> held;        // accepted, job not yet out
  std::deque<Burst> data;        // committed bursts to read
  Burst current;
  bool sending = false;
  int beat = 0;
  bool valid = false;
  int seq = 0;
  int jobs_done = 0;
  size_t data_beat = 0;
  int data_checked = 0;
  int data_expected = 0;
  int abort_wait = -1;           // cycles until the abort of the held job
  uint64_t quiet = 0;
  bool current_has_data = false;
  int max_words = 0;

  bool acc_waited = false;   // ready follows a cycle of acc_valid, as in the profile manager
  while (jobs_done < options.bursts || data_checked < data_expected) {
    // Source
    if (!sending && !to_send.empty()) {
      current = to_send.front();
      to_send.pop_front();
      sending = true;
      beat = 0;
      // A commit between bursts now and then
      if (tb::chance(rng, 3)) tb::commit_slot(slots, tb::pick(rng, 0, 5), rng, options.max_bits, true);
    }
    if (sending && !valid && !tb::chance(rng, options.bp)) valid = true;
    bench->axis_in_tvalid = valid;
    bench->axis_in_tdata = sending ? current.beats[size_t(beat)] : rng();
    bench->axis_in_tuser = beat == 0 && sending ? tb::burst_tuser(current) : rng() & 0xFFFFFFFFFFFFull;
    bench->axis_in_tlast = sending && beat == int(current.beats.size()) - 1;
    bench->enable = !tb::chance(rng, options.bp / 4);

    // Profile manager answers for the slot on the header
    const Slot& slot = slots[sending ? current.slot : 0];
    bench->acc_ready = acc_waited && !tb::chance(rng, options.bp);
    tb::drive_acc(bench.operator->(), slot);

    // Consumers
    bench->job_ready = !tb::chance(rng, options.bp);
    bench->buf_ready = !tb::chance(rng, options.bp * 2 > 95 ? 95 : options.bp * 2);
    if (options.drain_stall && (bench.cycle() / uint64_t(options.drain_stall)) % 2 == 1) bench->buf_ready = 0;
    bench->buf_last = !data.empty() && data_beat == (size_t(data.front().llr_count) + 7) / 8 - 1;

    // Abort of the held job while it is still being received or checked
    bench->abort_held = 0;
    if (!held.empty() && held.front().abort && !held.front().fail && bench->busy && !bench->job_valid) {
      if (abort_wait < 0) abort_wait = tb::pick(rng, 0, 30);
      if (abort_wait-- == 0) {
        bench->abort_held = 1;
        Burst& b = held.front();
        b.fail = true;
        b.cause = spb::CAUSE_SW_ABORT;
        b.has_data = false;
        b.abort = false;
        data.pop_back();
        --data_expected;
        current_has_data = false;
        abort_wait = -1;
      }
    }

    bench.settle();

    // Header packing self-check
    if (sending && beat == 0) {
      if (bench->probe_m != slot.prof.m || bench->probe_n != slot.prof.n ||
          bench->probe_punct3 != slot.prof.punct[3] || bench->probe_k != slot.prof.n - slot.prof.mrows)
        tb::fail(test_name, "testbench header packing disagrees with the package");
    }

    const bool beat_fire = bench->axis_in_tvalid && bench->axis_in_tready;
    const bool acc_fire = bench->acc_valid && bench->acc_ready;
    acc_waited = bench->acc_valid && !acc_fire;
    if (bench->acc_valid && !(bench->axis_in_tvalid && sending && beat == 0))
      tb::fail(test_name, "acc_valid without a header beat");
    if (acc_fire != (beat_fire && beat == 0))
      tb::fail(test_name, "header beat taken in another cycle than the acceptance");
    if (bench->accepted != acc_fire) tb::fail(test_name, "accepted pulse disagrees with the acceptance");
    if (acc_fire && bench->acc_slot != current.slot) tb::fail(test_name, "acc_slot differs from the header");
    if (acc_fire && bench->acc_op != 0) tb::fail(test_name, "acc_op not decode");

    if (acc_fire) {
      accept(current, seq);
      if (bench->next_seq != (seq & 0xFFFF)) tb::fail(test_name, "next_seq out of step");
      ++seq;
      held.push_back(current);
      if (current.has_data) {
        data.push_back(current);
        ++data_expected;
      }
      current_has_data = current.has_data;
    }
    if (beat_fire) {
      valid = false;
      ++beat;
      if (beat == int(current.beats.size())) sending = false;
      quiet = 0;
    }

    // Jobs in order
    if (bench->job_valid && bench->job_ready) {
      if (held.empty()) tb::fail(test_name, "job out without an accepted burst");
      const Burst& b = held.front();
      const JobRec got = tb::unpack_job(bench->job);
      if (!tb::same_job(got, b.job))
        tb::fail(test_name, "job record of seq " + std::to_string(b.job.seq) + " differs (tag " +
                                std::to_string(got.tag) + " seq " + std::to_string(got.seq) + ")");
      if (!tb::same_hdr(b.hdr, bench->job_hdr.data())) tb::fail(test_name, "job header differs");
      if (bench->job_derived != b.derived) tb::fail(test_name, "job derived fields differ");
      if (bench->job_llrs != uint32_t(b.llr_count)) tb::fail(test_name, "job llr count differs");
      if (bool(bench->job_fail) != b.fail || (b.fail && bench->job_cause != b.cause))
        tb::fail(test_name, "seq " + std::to_string(b.job.seq) + ": fail " + std::to_string(bench->job_fail) +
                                " cause " + std::to_string(bench->job_cause) + ", expected fail " +
                                std::to_string(b.fail) + " cause " + std::to_string(b.cause));
      if (bool(bench->job_has_data) != b.has_data) tb::fail(test_name, "has_data differs");
      if (bool(bench->burst_error) != b.burst_error)
        tb::fail(test_name, "seq " + std::to_string(b.job.seq) + ": burst_error " +
                                std::to_string(bench->burst_error) + ", expected " + std::to_string(b.burst_error));
      held.pop_front();
      ++jobs_done;
      quiet = 0;
    } else if (bench->burst_error) {
      tb::fail(test_name, "burst_error outside a job handshake");
    }

    // Committed data in order
    if (bench->buf_valid && bench->buf_ready) {
      if (data.empty()) tb::fail(test_name, "burst data without a committed burst");
      const Burst& b = data.front();
      if (bench->buf_data != b.beats[data_beat])
        tb::fail(test_name, "data of seq " + std::to_string(b.job.seq) + " beat " + std::to_string(data_beat));
      if (bench->buf_last) {
        data.pop_front();
        data_beat = 0;
        ++data_checked;
      } else {
        ++data_beat;
      }
      quiet = 0;
    }

    // Words held for the reader, four beats each, every burst from a new word
    int words = 0;
    for (size_t i = 0; i < data.size(); ++i) {
      const bool receiving = sending && current_has_data && i + 1 == data.size();
      const int beats = receiving ? beat : int(data[i].beats.size());
      words += (beats + 3) / 4 - (i == 0 ? int(data_beat) / 4 : 0);
    }
    max_words = std::max(max_words, words);

    if (++quiet > 5000) tb::fail(test_name, "no progress for 5000 cycles");
    bench.tick();
  }

  for (int i = 0; i < 20; ++i) {
    bench.settle();
    if (bench->buf_valid) tb::fail(test_name, "burst data left after the last committed burst");
    bench.tick();
  }
  std::printf("%d bursts, %d committed, %llu cycles, at most %d words held\n", options.bursts, data_checked,
              (unsigned long long)bench.cycle(), max_words);
  if (options.drain_stall && max_words < kBufferWords)
    tb::fail(test_name, "the reader stalls never filled the " + std::to_string(kBufferWords) + "-word burst buffer");
}

}  // namespace

int main(int argc, char** argv) {
  test_name = tb::plusarg_text(argc, argv, "test", "burst_fe");
  rng.seed(tb::seed_arg(argc, argv));

  Options options;
  options.bursts = int(tb::plusarg(argc, argv, "bursts", 400));
  options.bp = int(tb::plusarg(argc, argv, "bp", 0));
  options.mismatch = int(tb::plusarg(argc, argv, "mismatch", 0));
  options.bad_profile = int(tb::plusarg(argc, argv, "bad", 0));
  options.aborts = int(tb::plusarg(argc, argv, "aborts", 0));
  options.max_bits = int(tb::plusarg(argc, argv, "max_bits", 4096));
  options.drain_stall = int(tb::plusarg(argc, argv, "drain_stall", 0));

  tb::init_slots(slots, rng, options.max_bits);
  slots[7].derived = tb::pack_derived(slots[7].prof, 0);

  tb::Bench<Vtb_burst_fe> bench(argc, argv, test_name, 20000000);
  bench->axis_in_tvalid = 0;
  bench->acc_ready = 0;
  bench->job_ready = 0;
  bench->buf_ready = 0;
  bench->abort_held = 0;
  bench->enable = 1;
  bench.reset(5);

  run(bench, options);
  std::printf("PASS %s\n", test_name.c_str());
  return 0;
}
