// =============================================================================
// axi_mem.h : AXI4 subordinate memory with latency and error injection
// =============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <string>
#include <unordered_map>
#include <vector>

#include "bench.h"

namespace tb {

constexpr int kAxiBeatBytes = 16;
constexpr int kAxiMaxBeats = 16;
constexpr int kAxiRespOkay = 0;
constexpr int kAxiRespSlverr = 2;
constexpr int kAxiRespDecerr = 3;

// An error response for bursts that touch [lo, hi), or for the burst with the
// given number (0 is the first read or write burst since reset), on the next
// count matching bursts, or on every one when count is negative. A non-zero
// id is returned as RID or BID of the burst instead of 0. Write data reaches
// memory only with an OKAY response, or with land set.
struct AxiErrorRule {
  bool write = false;
  uint64_t lo = 0;
  uint64_t hi = ~0ull;
  int64_t burst = -1;
  int resp = kAxiRespSlverr;
  int count = 1;
  int id = 0;
  bool land = false;
};

struct AxiRegion {
  uint64_t lo = 0;
  uint64_t hi = 0;
  std::string name;
};

class AxiMem : public Agent {
 public:
  explicit AxiMem(Bench& bench);

  // Backdoor
  void poke(uint64_t addr, const std::vector<uint8_t>& bytes);
  void poke32(uint64_t addr, uint32_t value);
  std::vector<uint8_t> peek(uint64_t addr, size_t count);
  uint32_t peek32(uint64_t addr);
  void fill_random(uint64_t addr, size_t count);

  // Regions the design may read or write; any other access fails the test
  void allow_read(uint64_t lo, uint64_t hi, const std::string& name);
  void allow_write(uint64_t lo, uint64_t hi, const std::string& name);
  void clear_regions();

  void add_error(const AxiErrorRule& rule) { errors_.push_back(rule); }
  void clear_errors() { errors_.clear(); }

  // Traffic shape
  Traffic traffic;
  int max_latency = 12;
  int min_latency = 0;  // fixed part of every read and write latency
  void hold_reads(bool hold) { hold_reads_ = hold; }
  void hold_writes(bool hold) { hold_writes_ = hold; }
  // Read data of a burst on [lo, hi) waits while the gate returns true
  std::function<bool(uint64_t lo, uint64_t hi)> read_gate;
  // So does the write response of a burst on [lo, hi), and every later one
  std::function<bool(uint64_t lo, uint64_t hi)> write_gate;

  // Write bursts accepted on AW whose response has not been handshaken
  bool writes_pending(uint64_t lo, uint64_t hi) const;
  bool idle() const;

  // Hooks
  std::function<void(uint64_t addr, int beats)> on_aw;
  std::function<void(uint64_t addr, int beats, int resp)> on_write_done;
  std::function<void(uint64_t addr, int beats, int resp)> on_read_done;

  uint64_t read_bursts = 0;
  uint64_t write_bursts = 0;

  void drive() override;
  void sample() override;
  void on_reset() override;

 private:
  struct Burst {
    uint64_t addr = 0;     // beat-aligned start
    uint64_t raw_addr = 0;
    int beats = 0;
    int done = 0;
    int resp = kAxiRespOkay;
    int id = 0;
    bool land = false;
    uint64_t ready_at = 0;
  };
  struct WBeat {
    std::array<uint8_t, kAxiBeatBytes> data;
    uint32_t strb = 0;
    bool last = false;
  };
  struct Held {
    bool valid = false;
    std::vector<uint64_t> payload;
  };

  uint8_t* byte_at(uint64_t addr);
  bool in_regions(const std::vector<AxiRegion>& regions, uint64_t lo, uint64_t hi) const;
  int error_for(bool write, uint64_t lo, uint64_t hi, uint64_t number, int* id, bool* land = nullptr);
  void check_address(const char* channel, uint64_t addr, int len, int size, int burst, int id, int cache, int prot);
  void check_stable(Held& held, bool valid, bool ready, const std::vector<uint64_t>& payload, const char* channel);
  void apply_w(const WBeat& beat);
  int latency();

  Bench& bench_;
  std::unordered_map<uint64_t, std::vector<uint8_t>> pages_;
  std::vector<AxiRegion> read_regions_;
  std::vector<AxiRegion> write_regions_;
  std::vector<AxiErrorRule> errors_;

  std::deque<Burst> reads_;
  std::deque<Burst> writes_;       // accepted on AW, data not complete
  std::deque<Burst> responses_;    // data complete, response to send
  std::deque<WBeat> early_w_;      // data ahead of its address
  std::vector<Burst> pending_;     // accepted on AW, no response yet

  bool r_valid_ = false;
  std::array<uint32_t, 4> r_data_{};
  bool b_valid_ = false;
  bool hold_reads_ = false;
  bool hold_writes_ = false;
  Held ar_held_, aw_held_, w_held_;
};

}  // namespace tb
