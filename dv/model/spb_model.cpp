// =============================================================================
// spb_model.cpp : decoder, encoder, job and slot reference model
// =============================================================================
#include "spb_model.h"

#include <algorithm>
#include <stdexcept>

namespace spb {

const char* status_name(int status) {
  static const char* const names[] = {"CONVERGED", "FAILED", "ABORTED", "BAD_PROFILE"};
  return status >= 0 && status <= 3 ? names[status] : "?";
}

const char* job_cause_name(int cause) {
  static const char* const names[] = {"NONE",     "PROFILE_BAD", "NOT_COMMITTED", "LENGTH",
                                      "SW_ABORT", "AXI_READ",    "AXI_WRITE",     "NOT_ENCODABLE"};
  return cause >= 0 && cause <= 7 ? names[cause] : "?";
}

// -----------------------------------------------------------------------------
// Decoder
// -----------------------------------------------------------------------------
DecodeResult decode(const Profile& prof, const Derived& der, const std::vector<int8_t>& llr,
                    const DecodeHooks* hooks) {
  if (der.cause != PROF_OK) throw std::invalid_argument("decode: profile is not good");
  const int n = prof.n;
  const int m = prof.m;
  const int k = der.k;
  if (int(llr.size()) != n * m) throw std::invalid_argument("decode: LLR count is not N.m");

  const EngineCfg cfg = engine_cfg(prof);
  const Gf gf(m, prof.poly);

  // Channel messages and first decisions
  std::vector<Msg> channel(n);
  std::vector<uint8_t> stored(n);
  for (int v = 0; v < n; ++v) {
    channel[v] = former(&llr[size_t(v) * m], cfg);
    stored[v] = channel[v].e[0].sym;
  }

  std::vector<Msg> c2v(der.entry.size());
  int counter = 0;
  DecodeResult res;
  res.status = ST_FAILED;
  res.iters = prof.iter_limit;

  for (int iter = 1; iter <= prof.iter_limit && res.status != ST_CONVERGED; ++iter) {
    for (int layer = 0; layer < der.layers; ++layer) {
      const int row_end = der.layer_first_row[layer] + der.layer_rows[layer];
      for (int row = der.layer_first_row[layer]; row < row_end; ++row) {
        const int first = der.row_first_edge[row];
        const int dc = der.row_degree[row];

        // Variable-to-check messages
        std::vector<Msg> u(dc), u_check(dc);
        for (int i = 0; i < dc; ++i) {
          const int e = first + i;
          const uint32_t x = der.entry[e];
          Msg msg = channel[edge_col(x)];
          for (int s = edge_link(x); s != e; s = edge_link(der.entry[s])) {
            if (iter == 1 && der.edge_layer[s] > layer) continue;
            msg = vn(msg, c2v[s], cfg);
          }
          u[i] = msg;
          u_check[i] = permute(msg, uint8_t(edge_coef(x)), gf, false);
        }

        // Check node, decisions and row result
        std::vector<Msg> v_check = fb_row(u_check, cfg);
        uint8_t syndrome = 0;
        bool unchanged = true;
        std::vector<uint8_t> decision(dc);
        for (int i = 0; i < dc; ++i) {
          const int e = first + i;
          const uint32_t x = der.entry[e];
          const uint8_t coef = uint8_t(edge_coef(x));
          c2v[e] = permute(v_check[i], coef, gf, true);
          decision[i] = decide(u[i], c2v[e], cfg);
          syndrome ^= gf.mul(coef, decision[i]);
          if (decision[i] != stored[edge_col(x)]) unchanged = false;
          if (hooks && hooks->edge) {
            TraceEdge t;
            t.iter = iter, t.layer = layer, t.row = row, t.edge = e, t.col = edge_col(x);
            t.u = u[i], t.c2v = c2v[e], t.decision = decision[i];
            hooks->edge(t);
          }
        }
        for (int i = 0; i < dc; ++i) stored[edge_col(der.entry[first + i])] = decision[i];

        const bool satisfied = syndrome == 0;
        counter = satisfied && unchanged ? std::min(counter + 1, prof.mrows) : 0;
        if (hooks && hooks->row) {
          TraceRow t;
          t.iter = iter, t.layer = layer, t.row = row;
          t.satisfied = satisfied, t.unchanged = unchanged, t.counter = counter;
          hooks->row(t);
        }
      }

      if (hooks && hooks->layer_end) hooks->layer_end(iter, layer, counter);
      if (counter >= prof.mrows) {
        res.status = ST_CONVERGED;
        res.iters = iter;
        break;
      }
    }
  }

  res.decision = stored;
  res.info_bits.resize(size_t(k) * m);
  for (int j = 0; j < k; ++j)
    for (int i = 0; i < m; ++i) res.info_bits[size_t(j) * m + i] = (stored[j] >> i) & 1;
  return res;
}

// -----------------------------------------------------------------------------
// Rate recovery
// -----------------------------------------------------------------------------
int tx_bit_count(const Profile& prof, int rv) { return (prof.n - prof.punct[rv & 3]) * prof.m; }

int info_bit_count(const Profile& prof) { return (prof.n - prof.mrows) * prof.m; }

namespace {

int llr_value(int8_t x) { return x == -128 ? -127 : x; }

bool punctured(const Profile& prof, int rv, int col) {
  const int k = prof.n - prof.mrows;
  return col >= k && col < k + prof.punct[rv & 3];
}

}  // namespace

std::vector<int8_t> depuncture(const Profile& prof, int rv, const std::vector<int8_t>& tx) {
  if (int(tx.size()) != tx_bit_count(prof, rv)) throw std::invalid_argument("depuncture: length");
  std::vector<int8_t> out(size_t(prof.n) * prof.m, 0);
  size_t at = 0;
  for (int v = 0; v < prof.n; ++v) {
    if (punctured(prof, rv, v)) continue;
    for (int i = 0; i < prof.m; ++i) out[size_t(v) * prof.m + i] = tx[at++];
  }
  return out;
}

std::vector<int8_t> puncture(const Profile& prof, int rv, const std::vector<int8_t>& cw) {
  std::vector<int8_t> out;
  for (int v = 0; v < prof.n; ++v) {
    if (punctured(prof, rv, v)) continue;
    for (int i = 0; i < prof.m; ++i) out.push_back(cw[size_t(v) * prof.m + i]);
  }
  return out;
}

void harq_combine(std::vector<int8_t>& buffer, const std::vector<int8_t>& in, bool new_data) {
  if (new_data) buffer.assign(in.size(), 0);
  if (buffer.size() != in.size()) throw std::invalid_argument("harq_combine: length");
  for (size_t i = 0; i < in.size(); ++i) {
    int sum = llr_value(buffer[i]) + llr_value(in[i]);
    buffer[i] = int8_t(std::max(-127, std::min(127, sum)));
  }
}

// -----------------------------------------------------------------------------
// Encoder
// -----------------------------------------------------------------------------
bool encode(const Profile& prof, const Derived& der, const std::vector<uint8_t>& info_bits, int rv,
            std::vector<uint8_t>* tx_bits, std::vector<uint8_t>* codeword_bits) {
  if (!der.pivots_ok) return false;
  const int n = prof.n, m = prof.m, k = prof.n - prof.mrows;
  if (int(info_bits.size()) != k * m) throw std::invalid_argument("encode: info bit count");
  const Gf gf(m, prof.poly);

  std::vector<uint8_t> c(n, 0);
  for (int j = 0; j < k; ++j)
    for (int i = 0; i < m; ++i) c[j] |= uint8_t((info_bits[size_t(j) * m + i] & 1) << i);

  for (int j = k; j < n; ++j) {
    const int r = der.pivot_row[j - k];
    uint8_t sum = 0;
    uint8_t own = 0;
    for (int i = 0; i < der.row_degree[r]; ++i) {
      const uint32_t x = prof.entry[der.row_first_edge[r] + i];
      if (edge_col(x) == j)
        own = uint8_t(edge_coef(x));
      else
        sum ^= gf.mul(uint8_t(edge_coef(x)), c[edge_col(x)]);
    }
    c[j] = gf.mul(gf.inv(own), sum);
  }

  std::vector<uint8_t> bits(size_t(n) * m);
  for (int v = 0; v < n; ++v)
    for (int i = 0; i < m; ++i) bits[size_t(v) * m + i] = (c[v] >> i) & 1;
  if (codeword_bits) *codeword_bits = bits;
  if (tx_bits) {
    tx_bits->clear();
    for (int v = 0; v < n; ++v) {
      if (punctured(prof, rv, v)) continue;
      for (int i = 0; i < m; ++i) tx_bits->push_back(bits[size_t(v) * m + i]);
    }
  }
  return true;
}

bool codeword_ok(const Profile& prof, const Derived& der, const std::vector<uint8_t>& bits) {
  const Gf gf(prof.m, prof.poly);
  for (size_t r = 0; r < der.row_first_edge.size(); ++r) {
    uint8_t sum = 0;
    for (int i = 0; i < der.row_degree[r]; ++i) {
      const uint32_t x = prof.entry[der.row_first_edge[r] + i];
      uint8_t sym = 0;
      for (int b = 0; b < prof.m; ++b) sym |= uint8_t((bits[size_t(edge_col(x)) * prof.m + b] & 1) << b);
      sum ^= gf.mul(uint8_t(edge_coef(x)), sym);
    }
    if (sum) return false;
  }
  return true;
}

std::vector<uint8_t> pack_bits(const std::vector<uint8_t>& bits) {
  std::vector<uint8_t> bytes((bits.size() + 7) / 8, 0);
  for (size_t b = 0; b < bits.size(); ++b)
    if (bits[b] & 1) bytes[b / 8] |= uint8_t(1u << (b % 8));
  return bytes;
}

std::vector<uint8_t> unpack_bits(const std::vector<uint8_t>& bytes, int count) {
  std::vector<uint8_t> bits(count, 0);
  for (int b = 0; b < count && size_t(b / 8) < bytes.size(); ++b) bits[b] = (bytes[b / 8] >> (b % 8)) & 1;
  return bits;
}

// -----------------------------------------------------------------------------
// Jobs
// -----------------------------------------------------------------------------
int expected_length(const Profile& prof, int op, int rv) {
  if (op == OP_ENCODE) return (info_bit_count(prof) + 7) / 8;
  return tx_bit_count(prof, rv);
}

namespace {

Completion base_completion(const Job& job, const CopyView& copy) {
  Completion c;
  c.tag = job.tag;
  c.op = job.op;
  c.slot = job.slot;
  c.gen = copy.gen;
  return c;
}

}  // namespace

Completion aborted_job(const Job& job, const CopyView& copy, int cause) {
  Completion c = base_completion(job, copy);
  c.status = ST_ABORTED;
  c.cause = cause;
  return c;
}

Completion run_job(const Job& job, const CopyView& copy, HarqProc* harq, const DecodeHooks* hooks) {
  Completion c = base_completion(job, copy);

  // Profile checks come before the length check
  if (!copy.committed) {
    c.status = ST_BAD_PROFILE, c.cause = CAUSE_NOT_COMMITTED;
    return c;
  }
  if (copy.bad) {
    c.status = ST_BAD_PROFILE, c.cause = CAUSE_PROFILE_BAD;
    return c;
  }
  const Profile& prof = copy.prof;
  if (job.op == OP_ENCODE && !prof.encodable) {
    c.status = ST_BAD_PROFILE, c.cause = CAUSE_NOT_ENCODABLE;
    return c;
  }
  const int rv = job.rv & 3;
  if (job.burst_mismatch || job.length != expected_length(prof, job.op, rv)) {
    c.status = ST_ABORTED, c.cause = CAUSE_LENGTH;
    return c;
  }
  if (int(job.input.size()) < job.length) throw std::invalid_argument("run_job: input shorter than its length");

  if (job.op == OP_ENCODE) {
    std::vector<uint8_t> info = unpack_bits(job.input, info_bit_count(prof));
    std::vector<uint8_t> tx;
    if (!encode(prof, copy.der, info, rv, &tx)) throw std::logic_error("run_job: encodable profile without pivots");
    c.status = ST_CONVERGED;
    c.iters = 0;
    c.out_bits = int(tx.size());
    c.out = pack_bits(tx);
    return c;
  }

  // Rate recovery and HARQ
  if (!harq) throw std::invalid_argument("run_job: decode needs a HARQ process");
  std::vector<int8_t> tx(job.input.begin(), job.input.begin() + job.length);
  std::vector<int8_t> stream = depuncture(prof, rv, tx);
  const size_t bits = size_t(prof.n) * prof.m;
  const bool match = harq->valid && harq->slot == job.slot && harq->gen == copy.gen && harq->commits == copy.commits &&
                     harq->llr.size() == bits;
  if (job.new_data) {
    harq_combine(harq->llr, stream, true);
  } else if (match) {
    harq_combine(harq->llr, stream, false);
  } else {
    harq->llr.assign(bits, 0);
    harq_combine(harq->llr, stream, false);
    c.harq_erased = true;
  }
  harq->valid = true;
  harq->slot = job.slot;
  harq->gen = copy.gen;
  harq->commits = copy.commits;
  c.harq_written = true;

  DecodeResult res = decode(prof, copy.der, harq->llr, hooks);
  c.status = res.status;
  c.iters = res.iters;
  c.out_bits = int(res.info_bits.size());
  c.out = pack_bits(res.info_bits);
  return c;
}

std::array<uint32_t, 4> completion_record(const Completion& cpl, int seq, int phase) {
  std::array<uint32_t, 4> w{};
  w[0] = uint32_t(cpl.tag & 0xFFFF) | uint32_t(cpl.status & 3) << 16 | uint32_t(cpl.iters & 0x3F) << 18 |
         uint32_t(cpl.gen & 0xFF) << 24;
  w[1] = uint32_t(cpl.cause & 0xF) | uint32_t(cpl.harq_erased) << 4 | uint32_t(cpl.op & 1) << 5 |
         uint32_t(cpl.slot & 7) << 6;
  w[2] = uint32_t(seq & 0xFFFF);
  w[3] = uint32_t(phase & 1);
  return w;
}

std::vector<uint64_t> output_packet(const Completion& cpl) {
  const bool data = cpl.status == ST_CONVERGED || cpl.status == ST_FAILED;
  const uint64_t info = data ? uint64_t(cpl.out_bits) : 0;
  uint64_t head = uint64_t(cpl.tag & 0xFFFF) | uint64_t(cpl.status & 3) << 16 | uint64_t(cpl.iters & 0x3F) << 18 |
                  uint64_t(cpl.gen & 0xFF) << 24 | uint64_t(cpl.cause & 0xF) << 32 |
                  uint64_t(cpl.harq_erased) << 36 | uint64_t(cpl.slot & 7) << 37 | (info & 0x1FFF) << 40;
  std::vector<uint64_t> beats{head};
  if (!data) return beats;
  const int count = (cpl.out_bits + 63) / 64;
  for (int beat = 0; beat < count; ++beat) {
    uint64_t word = 0;
    for (int byte = 0; byte < 8; ++byte) {
      size_t at = size_t(beat) * 8 + byte;
      if (at < cpl.out.size()) word |= uint64_t(cpl.out[at]) << (8 * byte);
    }
    beats.push_back(word);
  }
  return beats;
}

std::vector<uint8_t> pad_to_beats(const std::vector<uint8_t>& bytes) {
  std::vector<uint8_t> out = bytes;
  out.resize((bytes.size() + 15) / 16 * 16, 0);
  return out;
}

// -----------------------------------------------------------------------------
// Slot model
// -----------------------------------------------------------------------------
SlotModel::SlotModel(int slot) : slot_(slot) { reset(); }

void SlotModel::reset() {
  for (Copy& c : copy_) {
    c = Copy();
    c.table.assign(kEMax, 0);
    c.known.assign(kEMax, 0);   // RAM contents survive reset
  }
  active_ = 0;
  gen_ = 0;
  commits_ = 0;
  committed_ = false;
  edge_ptr_ = 0;
  shadow_free_ = false;
  validate_done_ = false;
}

bool SlotModel::validating() const { return copy_[shadow()].state == SHADOW_VALIDATING; }

bool SlotModel::shadow_writable() const { return copy_[shadow()].refcnt == 0 && !validating(); }

uint32_t SlotModel::status_reg() const {
  const Copy& act = copy_[active_];
  const Copy& sh = copy_[shadow()];
  const bool active_bad = committed_ && act.state == SHADOW_BAD;
  uint32_t v = uint32_t(gen_ & 0xFF);
  v |= uint32_t(committed_) << 8;
  v |= uint32_t(active_bad) << 9;
  v |= uint32_t(active_bad ? act.cause & 0xF : 0) << 10;
  v |= uint32_t(shadow_writable()) << 14;
  v |= uint32_t(sh.state & 3) << 16;
  v |= uint32_t(sh.state == SHADOW_BAD ? sh.cause & 0xF : 0) << 18;
  v |= uint32_t(active_ & 1) << 22;
  return v;
}

Profile SlotModel::build_profile(const Copy& copy) const {
  Profile p;
  p.name = "slot" + std::to_string(slot_);
  for (int r = 0; r < HDR_COUNT; ++r) apply_header_reg(p, r, copy.regs[r]);
  const int count = std::min(p.edges, kEMax);
  for (int e = 0; e < count; ++e) p.entry.push_back(copy.table[e] & kEdgeSwMask);
  return p;
}

ApbResult SlotModel::write(uint32_t offset, uint32_t data) {
  ApbResult res;
  res.known = 0;
  Copy& sh = copy_[shadow()];
  const bool busy = sh.refcnt != 0 || sh.state == SHADOW_VALIDATING;

  switch (offset) {
    case SREG_CMD: {
      const uint32_t cmd = data & 3;
      if (cmd == 1) {
        if (busy) return res.error = true, res;
        sh.state = SHADOW_VALIDATING;
      } else if (cmd == 2) {
        if (busy || sh.state == SHADOW_DIRTY) return res.error = true, res;
        active_ = shadow();
        gen_ = (gen_ + 1) & 0xFF;
        copy_[active_].gen = gen_;
        copy_[active_].commits = ++commits_;
        committed_ = true;
        if (copy_[shadow()].refcnt == 0) shadow_free_ = true;
      } else {
        res.error = true;
      }
      return res;
    }
    case SREG_FIELD:
    case SREG_SIZE:
    case SREG_DECODE:
    case SREG_PUNCT01:
    case SREG_PUNCT23:
    case SREG_EDGES: {
      if (busy) return res.error = true, res;
      const int reg = int(offset - SREG_FIELD) / 4;
      sh.regs[reg] = data & header_reg_mask(reg);
      sh.state = SHADOW_DIRTY;
      return res;
    }
    case SREG_EDGE_PTR:
      edge_ptr_ = data & 0xFFF;
      return res;
    case SREG_EDGE_DATA:
      if (busy || edge_ptr_ >= uint32_t(kEMax)) return res.error = true, res;
      sh.table[edge_ptr_] = data & kEdgeSwMask;
      sh.known[edge_ptr_] = 0xFFFFFFFFu;
      sh.state = SHADOW_DIRTY;
      ++edge_ptr_;
      return res;
    case SREG_STATUS:
    case SREG_REFCNT:
    case SREG_LAYERS:
      return res;   // read-only, write ignored
    default:
      res.error = true;
      return res;
  }
}

ApbResult SlotModel::read(uint32_t offset) {
  ApbResult res;
  Copy& sh = copy_[shadow()];
  switch (offset) {
    case SREG_CMD:
      res.rdata = 0;
      return res;
    case SREG_STATUS:
      res.rdata = status_reg();
      return res;
    case SREG_REFCNT:
      res.rdata = uint32_t(copy_[active_].refcnt & 0xFF) | uint32_t(sh.refcnt & 0xFF) << 8;
      return res;
    case SREG_FIELD:
    case SREG_SIZE:
    case SREG_DECODE:
    case SREG_PUNCT01:
    case SREG_PUNCT23:
    case SREG_EDGES:
      res.rdata = sh.regs[(offset - SREG_FIELD) / 4];
      return res;
    case SREG_EDGE_PTR:
      res.rdata = edge_ptr_;
      return res;
    case SREG_EDGE_DATA:
      if (sh.refcnt != 0 || sh.state == SHADOW_VALIDATING || edge_ptr_ >= uint32_t(kEMax)) {
        res.error = true;
        res.rdata = 0;
        return res;
      }
      res.rdata = sh.table[edge_ptr_] & sh.known[edge_ptr_];
      res.known = sh.known[edge_ptr_];
      if (sh.state != SHADOW_GOOD) {
        res.rdata &= kEdgeSwMask;
        res.known |= ~kEdgeSwMask;
      }
      ++edge_ptr_;
      return res;
    case SREG_LAYERS:
      res.rdata = sh.state == SHADOW_GOOD ? uint32_t(sh.layers & 0x3FF) : 0;
      return res;
    default:
      res.error = true;
      res.rdata = 0;
      return res;
  }
}

void SlotModel::finish_validation() {
  Copy& sh = copy_[shadow()];
  if (sh.state != SHADOW_VALIDATING) return;
  sh.prof = build_profile(sh);
  sh.der = validate(sh.prof);
  sh.cause = sh.der.cause;
  sh.layers = sh.der.layers;
  sh.state = sh.cause == PROF_OK ? SHADOW_GOOD : SHADOW_BAD;

  // Links are written back for a good table only
  const int count = std::min(sh.prof.edges, kEMax);
  for (int e = 0; e < count; ++e) {
    if (sh.state == SHADOW_GOOD) {
      sh.table[e] = sh.der.entry[e];
      sh.known[e] = 0xFFFFFFFFu;
    } else {
      sh.known[e] &= kEdgeSwMask;
    }
  }
  validate_done_ = true;
  if (sh.refcnt == 0) shadow_free_ = true;
}

CopyView SlotModel::accept() {
  Copy& act = copy_[active_];
  CopyView v;
  v.slot = slot_;
  v.copy = active_;
  v.committed = committed_;
  v.bad = committed_ && act.state == SHADOW_BAD;
  v.prof_cause = act.cause;
  v.gen = committed_ ? act.gen : gen_;
  v.commits = committed_ ? act.commits : commits_;
  if (committed_) {
    v.prof = act.prof;
    v.der = act.der;
  }
  ++act.refcnt;
  return v;
}

void SlotModel::release(int copy) {
  Copy& c = copy_[copy & 1];
  if (c.refcnt == 0) throw std::logic_error("SlotModel::release: count already zero");
  --c.refcnt;
  if (c.refcnt == 0 && (copy & 1) == shadow()) shadow_free_ = true;
}

bool SlotModel::take_shadow_free() {
  bool v = shadow_free_;
  shadow_free_ = false;
  return v;
}

bool SlotModel::take_validate_done() {
  bool v = validate_done_;
  validate_done_ = false;
  return v;
}

}  // namespace spb
