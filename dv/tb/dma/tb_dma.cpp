// =============================================================================
// tb_dma.cpp : DMA against an AXI4 memory model
// =============================================================================
// Each client channel works in its own address region, so every burst on the
// bus belongs to the current command of one channel. Read data comes from a
// hash of the address; writes land in a byte map checked at each completion.
#include <deque>
#include <map>
#include <string>
#include <unordered_map>

#include "Vtb_dma.h"
#include "../common/spb_engine_tb.h"

namespace {

std::string test_name;
tb::Rng rng;

constexpr int kChannels = 3;
constexpr int kMaxReads = 8;
constexpr int kMaxWrites = 8;

struct Options {
  int commands  = 300;   // per channel
  int bp        = 0;     // percent hold-off on every AXI channel and client port
  int latency   = 8;     // largest extra response latency
  int min_latency = 0;   // fixed part of every response latency
  int expect_reads = 0;  // reads in flight that must be reached, 0 for no check
  int max_len   = 600;
  int near_4k   = 20;    // percent of commands placed across a 4 KB boundary
  int errors    = 0;     // percent of bursts answered with an error
};

Options options;

uint64_t region(bool write, int c) { return (uint64_t(write ? 4 + c : 1 + c) << 32) | 0x10000000ull; }

uint8_t read_byte(uint64_t addr) {
  uint64_t x = addr * 0x9E3779B97F4A7C15ull;
  x ^= x >> 29;
  return uint8_t(x * 0xBF58476D1CE4E5B9ull >> 56);
}

int channel_of(uint64_t addr, bool* write) {
  const int r = int(addr >> 32);
  *write = r >= 4;
  return *write ? r - 4 : r - 1;
}

// -----------------------------------------------------------------------------
// AXI subordinate
// -----------------------------------------------------------------------------
struct RBurst {
  uint64_t addr;
  int beats;
  int sent = 0;
  uint64_t ready_at;
  bool err;
  int resp = 0;
};

struct WBurst {
  uint64_t addr;
  int beats;
  int got = 0;
  bool err;
};

struct BResp {
  uint64_t ready_at;
  bool err;
  uint64_t addr;
};

std::deque<RBurst> reads;
std::deque<WBurst> writes;
std::deque<BResp> bresps;
std::unordered_map<uint64_t, uint8_t> written;
int reads_out = 0;
int writes_out = 0;
bool r_valid = false;
bool b_valid = false;
bool read_err_seen[kChannels];
bool write_err_seen[kChannels];

int latency() { return options.min_latency + tb::pick(rng, 0, options.latency); }

void check_burst(const char* ch, uint64_t addr, int len, int size, int burst, int id, int cache, int prot) {
  const std::string what = std::string(ch) + " burst at " + std::to_string(addr);
  if (addr & 15) tb::fail(test_name, what + " not 16-byte aligned");
  if (len > 15) tb::fail(test_name, what + " longer than 16 beats");
  if (size != 4 || burst != 1 || id != 0 || cache != 3 || prot != 0) tb::fail(test_name, what + " attributes");
  if ((addr & 0xFFF) + uint64_t(len + 1) * 16 > 4096) tb::fail(test_name, what + " crosses 4 KB");
}

// -----------------------------------------------------------------------------
// Clients
// -----------------------------------------------------------------------------
struct RCmd {
  uint64_t addr;
  int len;
  int beats_seen = 0;
  bool err = false;
};

struct WCmd {
  uint64_t addr;
  int len;
  std::vector<uint8_t> data;
  int beats_sent = 0;
  bool err = false;
};

std::deque<RCmd> rcmds[kChannels];     // front is the current command
std::deque<WCmd> wcmds[kChannels];
int rcmd_left[kChannels];
int wcmd_left[kChannels];
bool rcmd_driving[kChannels];
bool wcmd_driving[kChannels];
RCmd rnext[kChannels];
WCmd wnext[kChannels];
bool wdata_valid[kChannels];

int random_len() {
  const int roll = int(rng() % 10);
  if (roll < 3) return tb::pick(rng, 1, 17);
  if (roll < 8) return tb::pick(rng, 1, options.max_len);
  return tb::pick(rng, 1, 4200);
}

// Writes of one channel take pages in turn, so commands in flight never overlap
uint64_t write_page[kChannels];

uint64_t random_addr(bool write, int c, int len) {
  uint64_t page = rng() % 64;
  if (write) {
    page = write_page[c];
    write_page[c] = (write_page[c] + 3) % 96;
  }
  uint64_t base = region(write, c) + (page << 12);
  uint64_t offset;
  if (tb::chance(rng, options.near_4k)) {
    const int before = tb::pick(rng, 1, std::min(len + 15, 300));
    offset = 4096 - uint64_t(before);
  } else {
    offset = rng() % 4096;
  }
  uint64_t addr = base + offset;
  if (write) addr &= ~15ull;
  return addr;
}

void set_lane(uint32_t* words, int lane, int width, uint64_t value) { tb::put_bits(words, lane * width, width, value); }

}  // namespace

int main(int argc, char** argv) {
  test_name = tb::plusarg_text(argc, argv, "test", "dma");
  rng.seed(tb::seed_arg(argc, argv));
  options.commands = int(tb::plusarg(argc, argv, "commands", 300));
  options.bp = int(tb::plusarg(argc, argv, "bp", 0));
  options.latency = int(tb::plusarg(argc, argv, "latency", 8));
  options.max_len = int(tb::plusarg(argc, argv, "max_len", 600));
  options.near_4k = int(tb::plusarg(argc, argv, "near_4k", 20));
  options.errors = int(tb::plusarg(argc, argv, "errors", 0));
  options.min_latency = int(tb::plusarg(argc, argv, "min_latency", 0));
  options.expect_reads = int(tb::plusarg(argc, argv, "expect_reads", 0));

  tb::Bench<Vtb_dma> bench(argc, argv, test_name, 50000000);
  auto& top = *bench.operator->();
  top.rd_cmd_valid = 0;
  top.wr_cmd_valid = 0;
  top.rd_ready = 0;
  top.wr_valid = 0;
  top.axi_awready = 0;
  top.axi_wready = 0;
  top.axi_bvalid = 0;
  top.axi_arready = 0;
  top.axi_rvalid = 0;
  // A falling edge on rst_n clears the synchronizer before the first clock
  top.rst_n = 1;
  bench.settle();
  top.rst_n = 0;
  bench.settle();
  bench.tick();
  if (top.axi_rready || top.axi_bready) tb::fail(test_name, "RREADY or BREADY high in reset");
  // The testbench's reset synchronizer ends the reset on the second edge
  bench.reset(5);
  for (int i = 0; i < 2; ++i) {
    if (top.axi_rready || top.axi_bready) tb::fail(test_name, "RREADY or BREADY high before the reset ends");
    bench.tick();
  }
  if (!top.axi_rready || !top.axi_bready) tb::fail(test_name, "RREADY or BREADY low in the first cycle after reset");
  if (!top.idle) tb::fail(test_name, "idle low after reset");

  for (int c = 0; c < kChannels; ++c) {
    rcmd_left[c] = c == 2 ? options.commands / 2 : options.commands;
    wcmd_left[c] = c == 2 ? options.commands / 2 : options.commands;
    rcmd_driving[c] = false;
    wcmd_driving[c] = false;
    wdata_valid[c] = false;
    read_err_seen[c] = false;
    write_err_seen[c] = false;
  }

  int reads_done = 0;
  int writes_done = 0;
  int total = 0;
  for (int c = 0; c < kChannels; ++c) total += rcmd_left[c];
  const int total_reads = total;
  const int total_writes = total;
  uint64_t quiet = 0;
  uint64_t r_bursts = 0;
  uint64_t w_bursts = 0;
  int max_reads_out = 0;

  while (reads_done < total_reads || writes_done < total_writes) {
    const uint64_t now = bench.cycle();

    // Read commands: the descriptor channel reads 32-byte aligned records
    for (int c = 0; c < kChannels; ++c) {
      if (!rcmd_driving[c] && rcmd_left[c] > 0 && !tb::chance(rng, options.bp)) {
        RCmd cmd;
        if (c == 2) {
          cmd.len = 32;
          cmd.addr = random_addr(false, c, 32) & ~31ull;
        } else {
          cmd.len = random_len();
          cmd.addr = random_addr(false, c, cmd.len);
        }
        rnext[c] = cmd;
        rcmd_driving[c] = true;
      }
      top.rd_cmd_valid = (top.rd_cmd_valid & ~(1u << c)) | (uint32_t(rcmd_driving[c]) << c);
      set_lane(top.rd_cmd_addr.data(), c, 40, rnext[c].addr);
      set_lane(reinterpret_cast<uint32_t*>(&top.rd_cmd_len), c, 16, uint64_t(rnext[c].len));
    }
    uint32_t rd_ready = 0;
    for (int c = 0; c < kChannels; ++c)
      if (!tb::chance(rng, options.bp)) rd_ready |= 1u << c;
    top.rd_ready = rd_ready;

    // Write commands and data
    for (int c = 0; c < kChannels; ++c) {
      if (!wcmd_driving[c] && wcmd_left[c] > 0 && !tb::chance(rng, options.bp)) {
        WCmd cmd;
        cmd.len = c == 2 ? 16 : random_len();
        cmd.addr = random_addr(true, c, cmd.len);
        cmd.data.resize(size_t(cmd.len));
        for (uint8_t& b : cmd.data) b = uint8_t(rng());
        wnext[c] = cmd;
        wcmd_driving[c] = true;
      }
      top.wr_cmd_valid = (top.wr_cmd_valid & ~(1u << c)) | (uint32_t(wcmd_driving[c]) << c);
      set_lane(top.wr_cmd_addr.data(), c, 40, wnext[c].addr);
      set_lane(reinterpret_cast<uint32_t*>(&top.wr_cmd_len), c, 16, uint64_t(wnext[c].len));

      // Data of the oldest command still sending
      WCmd* sending = nullptr;
      for (WCmd& w : wcmds[c])
        if (w.beats_sent < (w.len + 7) / 8) {
          sending = &w;
          break;
        }
      if (sending && !wdata_valid[c] && !tb::chance(rng, options.bp)) wdata_valid[c] = true;
      if (!sending) wdata_valid[c] = false;
      uint64_t word = rng();
      if (sending) {
        word = 0;
        for (int b = 0; b < 8; ++b) {
          const size_t at = size_t(sending->beats_sent) * 8 + size_t(b);
          const uint64_t byte = at < sending->data.size() ? sending->data[at] : 0xA5;
          word |= byte << (8 * b);
        }
      }
      top.wr_valid = (top.wr_valid & ~(1u << c)) | (uint32_t(wdata_valid[c]) << c);
      set_lane(top.wr_data.data(), c, 64, word);
    }

    // AXI subordinate
    top.axi_arready = !tb::chance(rng, options.bp);
    top.axi_awready = !tb::chance(rng, options.bp);
    top.axi_wready = !tb::chance(rng, options.bp);
    if (!r_valid && !reads.empty() && reads.front().ready_at <= now && !tb::chance(rng, options.bp)) r_valid = true;
    top.axi_rvalid = r_valid;
    if (r_valid) {
      RBurst& rb = reads.front();
      const uint64_t beat_addr = rb.addr + uint64_t(rb.sent) * 16;
      for (int w = 0; w < 4; ++w) {
        uint32_t v = 0;
        for (int b = 0; b < 4; ++b) {
          const uint8_t byte = read_byte(beat_addr + uint64_t(w * 4 + b));
          v |= uint32_t(rb.err ? uint8_t(byte ^ 0x5A) : byte) << (8 * b);
        }
        top.axi_rdata[w] = v;
      }
      top.axi_rlast = rb.sent == rb.beats - 1;
      top.axi_rresp = uint8_t(rb.resp);
      top.axi_rid = 0;
    }
    if (!b_valid && !bresps.empty() && bresps.front().ready_at <= now && !tb::chance(rng, options.bp)) b_valid = true;
    top.axi_bvalid = b_valid;
    if (b_valid) {
      top.axi_bresp = bresps.front().err ? 2 : 0;
      top.axi_bid = 0;
    }

    bench.settle();
    if (top.idle && (!reads.empty() || !writes.empty() || !bresps.empty()))
      tb::fail(test_name, "idle high with bursts outstanding");

    // AXI handshakes
    if (top.axi_arvalid && top.axi_arready) {
      check_burst("read", top.axi_araddr, top.axi_arlen, top.axi_arsize, top.axi_arburst, top.axi_arid,
                  top.axi_arcache, top.axi_arprot);
      bool write = false;
      const int c = channel_of(top.axi_araddr, &write);
      if (write || c < 0 || c >= kChannels || rcmds[c].empty()) tb::fail(test_name, "read burst outside a command");
      RCmd& cmd = rcmds[c].front();
      const uint64_t lo = cmd.addr & ~15ull;
      const uint64_t hi = (cmd.addr + uint64_t(cmd.len) + 15) & ~15ull;
      if (top.axi_araddr < lo || top.axi_araddr + uint64_t(top.axi_arlen + 1) * 16 > hi)
        tb::fail(test_name, "read burst beyond its command");
      RBurst rb{top.axi_araddr, top.axi_arlen + 1, 0, now + uint64_t(latency()), tb::chance(rng, options.errors)};
      rb.resp = rb.err ? (tb::chance(rng, 50) ? 2 : 3) : 0;
      if (rb.err) cmd.err = true;
      reads.push_back(rb);
      ++reads_out;
      max_reads_out = std::max(max_reads_out, reads_out);
      if (reads_out > kMaxReads) tb::fail(test_name, "more than eight reads outstanding");
      ++r_bursts;
    }
    if (top.axi_rvalid && top.axi_rready) {
      RBurst& rb = reads.front();
      r_valid = false;
      if (++rb.sent == rb.beats) {
        reads.pop_front();
        --reads_out;
      }
    } else if (r_valid && !top.axi_rready) {
      // R held: payload is rebuilt from the same burst and beat next cycle
    }
    if (top.axi_awvalid && top.axi_awready) {
      check_burst("write", top.axi_awaddr, top.axi_awlen, top.axi_awsize, top.axi_awburst, top.axi_awid,
                  top.axi_awcache, top.axi_awprot);
      bool write = false;
      const int c = channel_of(top.axi_awaddr, &write);
      if (!write || c < 0 || c >= kChannels) tb::fail(test_name, "write burst outside the write regions");
      bool inside = false;
      for (const WCmd& w : wcmds[c]) {
        const uint64_t hi = w.addr + ((uint64_t(w.len) + 15) & ~15ull);
        if (top.axi_awaddr >= w.addr && top.axi_awaddr + uint64_t(top.axi_awlen + 1) * 16 <= hi) inside = true;
      }
      if (!inside) tb::fail(test_name, "write burst beyond its command");
      writes.push_back(WBurst{top.axi_awaddr, top.axi_awlen + 1, 0, tb::chance(rng, options.errors)});
      ++writes_out;
      if (writes_out > kMaxWrites) tb::fail(test_name, "too many writes outstanding");
      ++w_bursts;
    }
    if (top.axi_wvalid && top.axi_wready) {
      WBurst* wb = nullptr;
      for (WBurst& w : writes)
        if (w.got < w.beats) {
          wb = &w;
          break;
        }
      if (!wb) tb::fail(test_name, "write data ahead of its address");
      if (top.axi_wstrb != 0xFFFF) tb::fail(test_name, "partial write strobes");
      if (bool(top.axi_wlast) != (wb->got == wb->beats - 1)) tb::fail(test_name, "WLAST on the wrong beat");
      const uint64_t beat_addr = wb->addr + uint64_t(wb->got) * 16;
      for (int b = 0; b < 16; ++b) written[beat_addr + uint64_t(b)] = uint8_t(top.axi_wdata[b / 4] >> (8 * (b % 4)));
      if (++wb->got == wb->beats) {
        bresps.push_back(BResp{now + uint64_t(latency()), wb->err, wb->addr});
      }
    }
    if (top.axi_bvalid && top.axi_bready) {
      b_valid = false;
      const BResp resp = bresps.front();
      bresps.pop_front();
      for (auto it = writes.begin(); it != writes.end(); ++it)
        if (it->addr == resp.addr && it->got == it->beats) {
          bool write = false;
          const int c = channel_of(it->addr, &write);
          if (it->err) {
            for (WCmd& w : wcmds[c]) {
              const uint64_t hi = w.addr + ((uint64_t(w.len) + 15) & ~15ull);
              if (it->addr >= w.addr && it->addr < hi) w.err = true;
            }
          }
          writes.erase(it);
          break;
        }
      --writes_out;
    }

    // Client handshakes
    for (int c = 0; c < kChannels; ++c) {
      if (((top.rd_cmd_valid & top.rd_cmd_ready) >> c) & 1) {
        rcmds[c].push_back(rnext[c]);
        rcmd_driving[c] = false;
        --rcmd_left[c];
      }
      if (((top.rd_valid & top.rd_ready) >> c) & 1) {
        if (rcmds[c].empty()) tb::fail(test_name, "read data without a command");
        RCmd& cmd = rcmds[c].front();
        const uint64_t word = tb::get_bits(top.rd_data.data(), c * 64, 64);
        const int beats = (cmd.len + 7) / 8;
        const bool last = cmd.beats_seen == beats - 1;
        const bool err = (top.rd_err >> c) & 1;
        if (bool((top.rd_last >> c) & 1) != last) tb::fail(test_name, "read last flag on channel " + std::to_string(c));
        if (err && !cmd.err) tb::fail(test_name, "read error flag without an error response");
        if (last && cmd.err && !err) tb::fail(test_name, "read error not reported on the last beat");
        if (!cmd.err) {
          for (int b = 0; b < 8; ++b) {
            const int at = cmd.beats_seen * 8 + b;
            const uint8_t got = uint8_t(word >> (8 * b));
            const uint8_t want = at < cmd.len ? read_byte(cmd.addr + uint64_t(at)) : 0;
            if (got != want)
              tb::fail(test_name, "channel " + std::to_string(c) + " read byte " + std::to_string(at) + " of " +
                                      std::to_string(cmd.len) + " at address offset " +
                                      std::to_string(cmd.addr & 0xFFF));
          }
        }
        ++cmd.beats_seen;
        if (last) {
          if (cmd.err) read_err_seen[c] = true;
          rcmds[c].pop_front();
          ++reads_done;
          quiet = 0;
        }
      }
      if (((top.wr_cmd_valid & top.wr_cmd_ready) >> c) & 1) {
        wcmds[c].push_back(wnext[c]);
        wcmd_driving[c] = false;
        --wcmd_left[c];
      }
      if (((top.wr_valid & top.wr_ready) >> c) & 1) {
        WCmd* sending = nullptr;
        for (WCmd& w : wcmds[c])
          if (w.beats_sent < (w.len + 7) / 8) {
            sending = &w;
            break;
          }
        if (!sending) tb::fail(test_name, "write data taken with no command");
        ++sending->beats_sent;
        wdata_valid[c] = false;
      }
      if ((top.wr_done >> c) & 1) {
        if (wcmds[c].empty()) tb::fail(test_name, "write done without a command");
        WCmd& cmd = wcmds[c].front();
        if (cmd.beats_sent != (cmd.len + 7) / 8) tb::fail(test_name, "write done before all data was given");
        const bool err = (top.wr_err >> c) & 1;
        if (err != cmd.err) tb::fail(test_name, "write error flag on channel " + std::to_string(c));
        if (!cmd.err) {
          const int span = (cmd.len + 15) & ~15;
          for (int i = 0; i < span; ++i) {
            auto it = written.find(cmd.addr + uint64_t(i));
            const uint8_t want = i < cmd.len ? cmd.data[size_t(i)] : 0;
            if (it == written.end() || it->second != want)
              tb::fail(test_name, "channel " + std::to_string(c) + " written byte " + std::to_string(i) + " of " +
                                      std::to_string(cmd.len));
          }
        } else {
          write_err_seen[c] = true;
        }
        wcmds[c].pop_front();
        ++writes_done;
        quiet = 0;
      }
    }

    if (++quiet > 20000) tb::fail(test_name, "no progress for 20000 cycles");
    bench.tick();
  }

  for (int i = 0; i < 50; ++i) {
    top.rd_cmd_valid = 0;
    top.wr_cmd_valid = 0;
    top.axi_rvalid = 0;
    top.axi_bvalid = 0;
    bench.settle();
    if (top.axi_arvalid || top.axi_awvalid || top.axi_wvalid || top.rd_valid) tb::fail(test_name, "activity after the end");
    bench.tick();
  }
  if (!reads.empty() || !writes.empty() || !bresps.empty()) tb::fail(test_name, "bursts left open");
  if (!top.idle) tb::fail(test_name, "idle low after every command ended");
  if (options.expect_reads > 0 && max_reads_out != options.expect_reads)
    tb::fail(test_name, std::to_string(max_reads_out) + " reads outstanding at most, " +
                            std::to_string(options.expect_reads) + " required");
  std::printf("%d read and %d write commands, %llu read and %llu write bursts, %d reads outstanding at most, "
              "%llu cycles\n",
              total_reads, total_writes, (unsigned long long)r_bursts, (unsigned long long)w_bursts, max_reads_out,
              (unsigned long long)bench.cycle());
  std::printf("PASS %s\n", test_name.c_str());
  return 0;
}
