// =============================================================================
// scoreboard.cpp : expected completions per queue from the job model
// =============================================================================
#include "scoreboard.h"

#include "bench.h"
#include "h_check.h"

namespace tb {

std::string describe(const spb::Completion& cpl) {
  return strf("tag 0x%04x slot %d op %d %s/%s iters %d gen %d harq_erased %d out_bits %d", cpl.tag, cpl.slot, cpl.op,
              spb::status_name(cpl.status), spb::job_cause_name(cpl.cause), cpl.iters, cpl.gen, int(cpl.harq_erased),
              cpl.out_bits);
}

Expected& Scoreboard::accept(const spb::Job& job, const spb::CopyView& copy, int queue) {
  Expected e;
  e.job = job;
  e.copy = copy.copy;
  e.queue = queue;
  e.seq = accepted_ & 0xFFFF;
  e.accept_cycle = bench_.cycle();
  e.order = uint64_t(accepted_);
  spb::HarqProc* proc = job.op == spb::OP_DECODE ? &harq[job.harq & (kHarq - 1)] : nullptr;
  e.cpl = spb::run_job(job, copy, proc);
  if (e.cpl.harq_written) {
    e.harq_image.assign(proc->llr.begin(), proc->llr.end());
    e.harq_image = spb::pad_to_beats(e.harq_image);
  }
  h_check_prepare(e, copy, proc);
  ++accepted_;
  queue_[queue].push_back(e);
  return queue_[queue].back();
}

Expected* Scoreboard::find(int queue, int tag) {
  for (Expected& e : queue_[queue])
    if (e.job.tag == tag) return &e;
  return nullptr;
}

bool Scoreboard::later_job_on_harq(const Expected& e) const {
  if (e.job.op != spb::OP_DECODE) return false;
  for (const auto& q : queue_)
    for (const Expected& other : q)
      if (other.order > e.order && other.job.op == spb::OP_DECODE && other.job.harq == e.job.harq)
        return true;
  return false;
}

bool Scoreboard::empty() const {
  for (const auto& q : queue_)
    if (!q.empty()) return false;
  return true;
}

size_t Scoreboard::outstanding() const {
  size_t n = 0;
  for (const auto& q : queue_) n += q.size();
  return n;
}

void Scoreboard::reset() {
  for (auto& q : queue_) q.clear();
  for (auto& h : harq) h = spb::HarqProc();
  accepted_ = 0;
  completed_ = 0;
  done_log.clear();
}

// -----------------------------------------------------------------------------
// Inline output packet
// -----------------------------------------------------------------------------
const Expected& Scoreboard::check_packet(const std::vector<uint64_t>& packet, uint64_t cycle) {
  if (queue_[0].empty())
    fail("cycle %llu: output packet with header 0x%016llx and no job outstanding", (unsigned long long)cycle,
         (unsigned long long)packet[0]);
  const Expected& e = queue_[0].front();
  const std::vector<uint64_t> want = spb::output_packet(e.cpl);
  if (packet[0] != want[0])
    fail("cycle %llu: packet header 0x%016llx, expected 0x%016llx (%s)", (unsigned long long)cycle,
         (unsigned long long)packet[0], (unsigned long long)want[0], describe(e.cpl).c_str());
  if (packet.size() != want.size())
    fail("cycle %llu: packet of tag 0x%04x has %zu beats, expected %zu", (unsigned long long)cycle, e.cpl.tag,
         packet.size(), want.size());
  for (size_t i = 1; i < want.size(); ++i)
    if (packet[i] != want[i])
      fail("cycle %llu: packet of tag 0x%04x beat %zu is 0x%016llx, expected 0x%016llx (%s)",
           (unsigned long long)cycle, e.cpl.tag, i, (unsigned long long)packet[i], (unsigned long long)want[i],
           describe(e.cpl).c_str());

  done_ = e;
  done_log.push_back({0, e.cpl.tag, e.seq});
  queue_[0].pop_front();
  ++completed_;
  ++by_status[done_.cpl.status & 3];
  harq_erased += done_.cpl.harq_erased;
  h_check_record(done_);
  if (on_complete) on_complete(done_);
  return done_;
}

// -----------------------------------------------------------------------------
// Offload completion record
// -----------------------------------------------------------------------------
const Expected& Scoreboard::check_record(int ring, const std::array<uint32_t, 4>& words, int phase, uint64_t cycle) {
  if (queue_[ring].empty())
    fail("cycle %llu: ring %d completion record 0x%08x %08x %08x %08x with no job outstanding",
         (unsigned long long)cycle, ring, words[3], words[2], words[1], words[0]);
  const Expected& e = queue_[ring].front();
  const auto want = spb::completion_record(e.cpl, e.seq, phase);
  for (int w = 0; w < 4; ++w)
    if (words[w] != want[w] && (exact_seq || w != 2))
      fail("cycle %llu: ring %d record word %d is 0x%08x, expected 0x%08x (%s seq %d phase %d)",
           (unsigned long long)cycle, ring, w, words[w], want[w], describe(e.cpl).c_str(), e.seq, phase);

  done_ = e;
  done_log.push_back({ring, e.cpl.tag, int(words[2] & 0xFFFF)});
  queue_[ring].pop_front();
  ++completed_;
  ++by_status[done_.cpl.status & 3];
  harq_erased += done_.cpl.harq_erased;
  h_check_record(done_);
  if (on_complete) on_complete(done_);
  return done_;
}

}  // namespace tb
