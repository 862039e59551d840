// =============================================================================
// tb_pm.h : bench of the registers and profile manager
// =============================================================================
#pragma once

#include <verilated.h>

#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <algorithm>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_profile_mgr.h"
#include "../../../sw/spb_regs.h"
#include "../../model/spb_model.h"
#include "../../model/spb_profile.h"

namespace pm {

constexpr int kSlots     = SPB_SLOT_COUNT;
constexpr int kCopies    = 2 * kSlots;
constexpr int kEtPorts   = 3;
constexpr int kRelPorts  = 2;
constexpr int kWordBits  = 256;
constexpr int kWordU32   = kWordBits / 32;
constexpr int kEtabDepth = spb::kEtabDepth;

using Word = std::array<uint32_t, kWordU32>;

[[noreturn]] void fail(const char* format, ...);
void note(const char* format, ...);

// -----------------------------------------------------------------------------
// What happened in one cycle, sampled before the clock edge
// -----------------------------------------------------------------------------
struct Cycle {
  uint64_t n = 0;
  bool acc_fire = false;
  int acc_slot = 0;
  int acc_op = 0;
  int acc_copy = 0;
  int acc_gen = 0;
  int acc_cause = 0;
  bool acc_ok = false;
  bool apb_done = false;
  bool apb_write = false;
  uint32_t apb_addr = 0;
  uint32_t apb_wdata = 0;
  uint32_t apb_rdata = 0;
  bool apb_err = false;
  bool rel[kRelPorts] = {false, false};
  int rel_copy[kRelPorts] = {0, 0};
  uint8_t shadow_free = 0;
  uint8_t validate_done = 0;
  bool apb_inline = false;
  uint8_t irq_evt = 0;
  bool accepted_inc = false;
  bool completed_inc = false;
  bool error_valid = false;
  uint8_t error_info = 0;
  uint8_t in_flight = 0;
  bool core_idle = true;
  bool prof_idle = true;
  bool irq = false;
  bool irq_inline = false;
  bool abort_valid = false;
  int abort_ring = 0;
  int abort_tag = 0;
  bool ctrl_enable = false;
  bool rst = false;
};

struct ApbResult {
  bool err = false;
  uint32_t rdata = 0;
  int waits = 0;
};

// Edge-table read in flight
struct EtRead {
  int copy = 0;
  int addr = 0;
  uint64_t issued = 0;
};

// -----------------------------------------------------------------------------
// Bench
// -----------------------------------------------------------------------------
class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed);
  ~Bench();

  Vtb_profile_mgr* top;
  std::mt19937_64 rng;
  uint64_t cycle = 0;
  uint64_t limit = 20000000;

  // Set port inputs for the coming edge; called every cycle
  std::function<void()> drive;
  // Sees every cycle, in order
  std::function<void(const Cycle&)> monitor;

  void reset(int low_cycles = 3);
  void assert_reset();
  void release_reset();
  void step();
  void idle(int cycles);

  // APB
  ApbResult apb(uint32_t addr, bool write, uint32_t data, bool inline_block = false);
  uint32_t rd(uint32_t addr);
  void wr(uint32_t addr, uint32_t data);
  ApbResult try_rd(uint32_t addr) { return apb(addr, false, 0); }
  ApbResult try_wr(uint32_t addr, uint32_t data) { return apb(addr, true, data); }
  uint32_t slot_rd(int slot, uint32_t offset) { return rd(SPB_SLOT_ADDR(slot, offset)); }
  void slot_wr(int slot, uint32_t offset, uint32_t data) { wr(SPB_SLOT_ADDR(slot, offset), data); }

  int edge_data_waits = 0;   // most wait states of an EDGE_DATA access

  // Ring register stub
  int ring_waits = 0;
  bool ring_err = false;
  uint32_t ring_rdata = 0;
  uint32_t ring_last_addr = 0;
  uint32_t ring_last_wdata = 0;
  bool ring_last_write = false;
  int ring_requests = 0;

  // Jobs and references
  struct Accept {
    int copy = 0;
    int gen = 0;
    int cause = 0;
    bool ok = false;
  };
  Accept accept(int slot, int op = SPB_OP_DECODE);
  void release(int copy);
  void release_two(int copy0, int copy1);

  // Edge table through read ports
  std::vector<Word> read_copy(int copy, int port = 0);
  Word read_word(int copy, int addr, int port = 0);

  std::deque<std::pair<EtRead, Word>>& et_done(int port) { return et_done_[port]; }

  // Events seen since the last take
  uint8_t shadow_free_seen = 0;
  uint8_t validate_done_seen = 0;
  std::vector<int> validate_order;
  uint64_t last_validate_done = 0;

  // Slot helpers
  void load(int slot, const spb::Profile& prof);
  void write_header(int slot, const spb::Profile& prof);
  int wait_validate(int slot, uint64_t max_cycles = 200000);
  uint32_t slot_status(int slot) { return slot_rd(slot, SPB_SLOT_STATUS); }

 private:
  VerilatedContext* context_;
  std::deque<EtRead> et_pending_[kEtPorts];
  std::deque<std::pair<EtRead, Word>> et_done_[kEtPorts];
  ApbResult apb_result_;
  bool apb_seen_ = false;
  bool reset_seen_ = false;   // state is defined from the first reset on
  int ring_wait_left_ = -1;

  void eval() { top->eval(); }
  void sample(Cycle& c);
  void check_et();
};

// -----------------------------------------------------------------------------
// Scoreboard: every cycle against the slot model and the register map
// -----------------------------------------------------------------------------
// Per cycle the model takes, in this order: validations whose end the design
// shows this cycle, the acceptance, the APB completion, the releases. That is
// the order the design evaluates them in from the state before the edge.
class Score {
 public:
  explicit Score(const Bench* bench);
  void reset();
  void on_cycle(const Cycle& c);

  spb::SlotModel slot[kSlots];
  uint64_t apb_checked = 0;
  uint64_t acc_checked = 0;
  uint64_t release_checked = 0;
  uint64_t events_checked = 0;

 private:
  const Bench* bench_;
  uint32_t ctrl_ = 0;
  uint32_t irq_enable_ = 0;
  uint32_t irq_status_ = 0;
  uint32_t shadow_free_ = 0;
  uint32_t validate_done_ = 0;
  uint32_t accepted_ = 0;
  uint32_t completed_ = 0;
  uint32_t error_info_ = 0;
  uint8_t shadow_free_next_ = 0;
  bool abort_next_ = false;
  int abort_ring_ = 0;
  int abort_tag_ = 0;

  void check_accept(const Cycle& c);
  void check_apb(const Cycle& c);
  void check_global(const Cycle& c);
};

// -----------------------------------------------------------------------------
// Wide port fields
// -----------------------------------------------------------------------------
uint64_t bits(const uint32_t* words, int lsb, int width);
Word et_word(const Vtb_profile_mgr* top, int port);

struct Header {
  int m, poly, n, mrows, nm, budget, offset, iter_limit, punct[4], edges;
  bool encodable;
};
Header acc_header(const Vtb_profile_mgr* top);
int acc_layers(const Vtb_profile_mgr* top);
int acc_k(const Vtb_profile_mgr* top);

// -----------------------------------------------------------------------------
// Model helpers
// -----------------------------------------------------------------------------
spb::Profile load_case(const std::string& name);
std::string case_dir();
void compare_image(const std::string& what, const std::vector<Word>& got, const spb::Derived& der,
                   int edges);
std::string word_text(const Word& w);

// Tests
using TestFn = void (*)(Bench&);
struct TestEntry {
  const char* name;
  TestFn fn;
};
const std::vector<TestEntry>& tests();

extern std::string g_test;
extern std::string g_case;
extern long g_count;   // +count=, length of the random tests

}  // namespace pm
