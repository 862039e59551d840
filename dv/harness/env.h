// =============================================================================
// env.h : register model, profile loader and job traffic
// =============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "apb_driver.h"
#include "bench.h"
#include "scoreboard.h"
#include "spb_model.h"

namespace tb {

constexpr int kSlots = 8;
constexpr int kRings = 4;

// Record write between its AW and its response
struct RecordWrite {
  uint64_t addr = 0;
  int beats = 0;
  bool drop = false;         // issued before a failed record write of the ring
};

// Offload ring as software keeps it
struct Ring {
  bool enabled = false;
  uint64_t sq_base = 0;
  int sq_log2 = 0;
  uint32_t sq_tail = 0;
  uint64_t cq_base = 0;
  int cq_log2 = 0;
  uint32_t cq_head = 0;      // last value written to CQ_HEAD
  uint32_t cq_next = 0;      // next record software expects
  uint32_t cq_aw = 0;        // next record whose address the design sends
  int phase = 1;
  int priority = 0;
  bool consume = true;       // software moves CQ_HEAD on
  std::deque<RecordWrite> records;   // record writes in issue order
  bool cpl_error = false;    // a record write failed and no record went again yet
  bool cleared = false;      // software has cleared CPL_ERROR since
  uint32_t sq_size() const { return 1u << sq_log2; }
  uint32_t cq_size() const { return 1u << cq_log2; }
};

// Buffers of one Offload job
struct JobBuffers {
  uint64_t in = 0;
  uint64_t out = 0;
  uint64_t harq = 0;
};

class Env {
 public:
  explicit Env(Bench& bench);

  Bench& bench;
  Apb& apb;
  Scoreboard sb;
  spb::SlotModel slot[kSlots];

  // Expected sticky bits of the W1C registers
  uint32_t irq_expect = 0;
  uint32_t shadow_free_expect = 0;
  uint32_t validate_done_expect = 0;

  // Slot registers through the slot model
  ApbResult slot_write(int s, uint32_t offset, uint32_t data);
  uint32_t slot_read(int s, uint32_t offset);
  void check_slot(int s, const std::string& when);

  // Profiles
  void write_profile(int s, const spb::Profile& prof);
  int validate(int s, uint64_t max_cycles = 200000);
  void request_validation(int s);
  int await_validation(int s, uint64_t max_cycles = 200000);
  void commit(int s);
  void load(int s, const spb::Profile& prof);
  void clear_w1c();

  // Software's view after a reset of the design
  void forget_state();

  // Jobs, both builds
  void enable(bool on = true);
  void send(const spb::Job& job, int ring = 0, int beats = -1);
  void drain(uint64_t max_cycles_per_job, const std::string& what);
  void check_counters();

  // Offload: a job posted now and predicted when the design accepts it
  struct Posted {
    spb::Job job;
    int ring = 0;
    JobBuffers buf;
  };
  Posted post(const spb::Job& job, int ring = 0);
  Expected& accept_posted(const Posted& posted, const spb::CopyView& copy);

  // Offload rings and memory
  void setup_ring(int r, int sq_log2, int cq_log2, int priority = 0);
  // W1C of STATUS error bits, which restarts a stopped ring
  void restart_ring(int r, uint32_t bits);
  uint64_t alloc(uint64_t bytes, uint64_t align, uint64_t misalign = 0);
  Ring ring[kRings];

  // Inline job header on TUSER
  static uint64_t burst_header(const spb::Job& job);

  uint64_t job_limit = 200000;   // cycles for one job to make progress

  // Cycle at which the input of every job sent had fully arrived at the block
  // (last LLR beat taken in Inline, last read data beat of the input buffer in
  // Offload), in send order, 0 until then. Offload tests that read it pass
  // their read completions to note_read.
  std::vector<uint64_t> input_arrived;
  void note_read(uint64_t addr, int beats);

  // Cycle at which the input of every job sent was offered: its header beat
  // first driven in Inline, its descriptor and input written to memory in
  // Offload. In send order, 0 until then.
  std::vector<uint64_t> input_offered;

 private:
  Posted write_descriptor(const spb::Job& job, int ring);
  void doorbell(int ring);
  void on_record_aw(uint64_t addr, int beats);
  void check_before_record(int r, const Expected& e);
  void on_record_done(uint64_t addr, int beats, int resp);
  int ring_of_cq(uint64_t addr) const;
  void service_rings();

  uint64_t next_addr_ = 0;
  uint64_t harq_buffer_[16] = {};
  std::vector<uint8_t> harq_before_[16];   // contents at allocation
  size_t harq_extent_[16] = {};             // bytes jobs may have written
  uint64_t last_progress_ = 0;
  std::vector<uint64_t> input_end_;   // last input byte of every job sent, Offload
};

// -----------------------------------------------------------------------------
// Stimulus
// -----------------------------------------------------------------------------
extern std::string cases_dir;
const spb::Profile& case_profile(const std::string& name);
std::vector<uint8_t> random_bits(std::mt19937_64& rng, int count);
std::vector<uint8_t> to_bytes(const std::vector<int8_t>& llr);

// Transmitted LLRs of an encoded frame: +magnitude for a 0 bit, -magnitude for a 1
std::vector<int8_t> clean_llr(const spb::Profile& prof, const spb::Derived& der, int rv,
                              const std::vector<uint8_t>& info, int magnitude);

// BPSK over AWGN, LLR 2y/sigma^2 times scale, rounded and clamped to 8 bits
std::vector<int8_t> awgn_llr(const spb::Profile& prof, const spb::Derived& der, int rv,
                             const std::vector<uint8_t>& info, double sigma, double scale, std::mt19937_64& rng);

spb::Job decode_job(const spb::Profile& prof, int slot, int rv, int harq, bool new_data, int tag,
                    const std::vector<int8_t>& llr);

}  // namespace tb
