// =============================================================================
// spb_model.h : decoder, encoder, job and slot reference model
// =============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "spb_alg.h"
#include "spb_profile.h"

namespace spb {

// -----------------------------------------------------------------------------
// Codes
// -----------------------------------------------------------------------------
enum Status { ST_CONVERGED = 0, ST_FAILED = 1, ST_ABORTED = 2, ST_BAD_PROFILE = 3 };

enum JobCause {
  CAUSE_NONE          = 0,
  CAUSE_PROFILE_BAD   = 1,
  CAUSE_NOT_COMMITTED = 2,
  CAUSE_LENGTH        = 3,
  CAUSE_SW_ABORT      = 4,
  CAUSE_AXI_READ      = 5,
  CAUSE_AXI_WRITE     = 6,
  CAUSE_NOT_ENCODABLE = 7
};

enum Op { OP_DECODE = 0, OP_ENCODE = 1 };

const char* status_name(int status);
const char* job_cause_name(int cause);

// -----------------------------------------------------------------------------
// Decoder
// -----------------------------------------------------------------------------
struct TraceEdge {
  int iter = 0;       // 1-based
  int layer = 0;
  int row = 0;
  int edge = 0;
  int col = 0;
  Msg u;              // variable-to-check, column domain
  Msg c2v;            // new check-to-variable, column domain
  uint8_t decision = 0;
};

struct TraceRow {
  int iter = 0;
  int layer = 0;
  int row = 0;
  bool satisfied = false;
  bool unchanged = false;
  int counter = 0;    // after this row
};

struct DecodeHooks {
  std::function<void(const TraceEdge&)> edge;
  std::function<void(const TraceRow&)> row;
  std::function<void(int iter, int layer, int counter)> layer_end;
};

struct DecodeResult {
  int status = ST_FAILED;
  int iters = 0;
  std::vector<uint8_t> decision;    // N symbols
  std::vector<uint8_t> info_bits;   // K.m bits, one per element
};

// llr: N.m combined LLRs in codeword order; der must be a good profile
DecodeResult decode(const Profile& prof, const Derived& der, const std::vector<int8_t>& llr,
                    const DecodeHooks* hooks = nullptr);

// -----------------------------------------------------------------------------
// Rate recovery and encoder
// -----------------------------------------------------------------------------
int tx_bit_count(const Profile& prof, int rv);   // (N - P(RV)).m
int info_bit_count(const Profile& prof);         // K.m

std::vector<int8_t> depuncture(const Profile& prof, int rv, const std::vector<int8_t>& tx);
void harq_combine(std::vector<int8_t>& buffer, const std::vector<int8_t>& in, bool new_data);
std::vector<int8_t> puncture(const Profile& prof, int rv, const std::vector<int8_t>& codeword_llr);

// False when the profile has no pivot structure; bits are one per element
bool encode(const Profile& prof, const Derived& der, const std::vector<uint8_t>& info_bits, int rv,
            std::vector<uint8_t>* tx_bits, std::vector<uint8_t>* codeword_bits = nullptr);
bool codeword_ok(const Profile& prof, const Derived& der, const std::vector<uint8_t>& codeword_bits);

std::vector<uint8_t> pack_bits(const std::vector<uint8_t>& bits);
std::vector<uint8_t> unpack_bits(const std::vector<uint8_t>& bytes, int count);

// -----------------------------------------------------------------------------
// Jobs
// -----------------------------------------------------------------------------
// The slot's active copy as a job sees it at acceptance
struct CopyView {
  int slot = 0;
  int copy = 0;
  bool committed = false;
  bool bad = false;
  int prof_cause = PROF_OK;
  int gen = 0;
  long commits = 0;            // commits of the slot, without the wrap of gen
  Profile prof;
  Derived der;
};

// A buffer combines only under the copy that wrote it. Commits are counted
// without a wrap, so a tag 256 commits old never matches.
struct HarqProc {
  bool valid = false;
  int slot = 0;
  int gen = 0;
  long commits = 0;
  std::vector<int8_t> llr;   // N.m in codeword order
};

struct Job {
  int op = OP_DECODE;
  int slot = 0;
  int rv = 0;
  int harq = 0;
  bool new_data = true;
  int tag = 0;
  int length = 0;              // descriptor length (bytes) or burst llr_count
  bool burst_mismatch = false; // TLAST on another beat than the header announces
  std::vector<uint8_t> input;  // LLR bytes (decode) or packed info bits (encode)
};

struct Completion {
  int tag = 0;
  int op = OP_DECODE;
  int slot = 0;
  int status = ST_ABORTED;
  int iters = 0;
  int gen = 0;
  int cause = CAUSE_NONE;
  bool harq_erased = false;
  bool harq_written = false;   // the process took the combined buffer
  int out_bits = 0;            // information bits (decode) or transmitted bits (encode)
  std::vector<uint8_t> out;    // packed output, ceil(out_bits / 8) bytes
};

int expected_length(const Profile& prof, int op, int rv);
Completion run_job(const Job& job, const CopyView& copy, HarqProc* harq, const DecodeHooks* hooks = nullptr);

// Completion of a job that software or an AXI error aborted
Completion aborted_job(const Job& job, const CopyView& copy, int cause);

std::array<uint32_t, 4> completion_record(const Completion& cpl, int seq, int phase);
std::vector<uint64_t> output_packet(const Completion& cpl);
std::vector<uint8_t> pad_to_beats(const std::vector<uint8_t>& bytes);   // whole 16-byte beats

// -----------------------------------------------------------------------------
// Slot registers, copies and reference counts
// -----------------------------------------------------------------------------
enum ShadowState { SHADOW_DIRTY = 0, SHADOW_VALIDATING = 1, SHADOW_GOOD = 2, SHADOW_BAD = 3 };

enum SlotReg {
  SREG_CMD       = 0x00,
  SREG_STATUS    = 0x04,
  SREG_REFCNT    = 0x08,
  SREG_FIELD     = 0x0C,
  SREG_SIZE      = 0x10,
  SREG_DECODE    = 0x14,
  SREG_PUNCT01   = 0x18,
  SREG_PUNCT23   = 0x1C,
  SREG_EDGES     = 0x20,
  SREG_EDGE_PTR  = 0x24,
  SREG_EDGE_DATA = 0x28,
  SREG_LAYERS    = 0x2C
};

struct ApbResult {
  bool error = false;
  uint32_t rdata = 0;
  uint32_t known = 0xFFFFFFFFu;   // read data bits the model can predict
};

class SlotModel {
 public:
  explicit SlotModel(int slot = 0);
  void reset();

  // offset within the slot window (0x00 to 0x3C)
  ApbResult write(uint32_t offset, uint32_t data);
  ApbResult read(uint32_t offset);

  bool validating() const;
  void finish_validation();

  // A reference goes back at the release that the design makes before the
  // job's completion; a testbench that does not watch the release gives it
  // back at the completion, where no reference can be left
  CopyView accept();
  void release(int copy);

  int slot() const { return slot_; }
  int active() const { return active_; }
  int shadow() const { return 1 - active_; }
  int refcnt(int copy) const { return copy_[copy].refcnt; }
  int state(int copy) const { return copy_[copy].state; }
  int gen() const { return gen_; }
  bool committed() const { return committed_; }
  bool shadow_writable() const;
  uint32_t status_reg() const;
  const Profile& profile(int copy) const { return copy_[copy].prof; }
  const Derived& derived(int copy) const { return copy_[copy].der; }

  // Events since the last take: SHADOW_FREE and VALIDATE_DONE
  bool take_shadow_free();
  bool take_validate_done();

 private:
  struct Copy {
    std::array<uint32_t, HDR_COUNT> regs{};
    std::vector<uint32_t> table;     // 2,728 entries
    std::vector<uint32_t> known;     // predictable bits per entry
    int state = SHADOW_DIRTY;
    int cause = PROF_OK;
    int refcnt = 0;
    int layers = 0;
    int gen = 0;
    long commits = 0;
    Profile prof;
    Derived der;
  };

  Profile build_profile(const Copy& copy) const;

  int slot_;
  Copy copy_[2];
  int active_ = 0;
  int gen_ = 0;
  long commits_ = 0;
  bool committed_ = false;
  uint32_t edge_ptr_ = 0;
  bool shadow_free_ = false;
  bool validate_done_ = false;
};

}  // namespace spb
