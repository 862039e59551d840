// =============================================================================
// tb_sym_former.cpp : symbol former against the reference model
// =============================================================================
#include <deque>
#include <map>

#include "Vtb_sym_former.h"
#include "../common/spb_engine_tb.h"

namespace {

std::string test_name = "sym_former";
tb::Rng rng;

constexpr int kFrameIds = 8;
constexpr int kLlrsPerBeat = 8;

enum Style { RANDOM, ERASED, PART_ERASED, SATURATED, TIES, CHANNEL, STYLES };
const char* kStyleName[STYLES] = {"random", "erased", "part-erased", "saturated", "ties", "channel"};

enum Ending { NORMAL, EARLY_LAST, LONG_STREAM, ENDINGS };
const char* kEndingName[ENDINGS] = {"", ", early last beat", ", long stream"};

struct Frame {
  int id = 0;
  int m = 6;
  int poly = 0x43;
  int nm = 16;
  int offset = 0;
  int n = 0;
  int style = RANDOM;
  bool abort = false;
  int ending = NORMAL;
  std::vector<int8_t> llr;          // what the stream carries
  std::vector<spb::Msg> expected;   // per column
  std::vector<bool> seen;
  int received = 0;
  int inv_next = 1;
  bool primitive = true;
  uint64_t start = 0;
  uint64_t done = 0;
  std::string name() const {
    char text[128];
    std::snprintf(text, sizeof text, "frame id %d GF(%d) N=%d n_m=%d offset %d %s%s%s", id, 1 << m, n, nm, offset,
                  kStyleName[style], abort ? ", aborted" : "", kEndingName[ending]);
    return text;
  }
};

struct Beat {
  uint64_t data = 0;
  bool last = false;
  bool abort = false;
};

struct Options {
  int frames = 24;
  int backpressure = 30;   // percent of cycles with an output ready low
  int gaps = 20;           // percent of cycles without an LLR beat
  int measure = 0;         // staging measurement mode
  int m = 0;               // field of the random frames, 0 for both
  int nm = 0;              // n_m of the random frames, 0 for any
  int n_max = 140;         // largest N of the random frames
};

// -----------------------------------------------------------------------------
// Stimulus
// -----------------------------------------------------------------------------
int8_t draw_llr(int style) {
  switch (style) {
    case ERASED:
      return 0;
    case SATURATED: {
      const int8_t values[] = {-128, -127, 127, 126, -126, 127, -128};
      return values[rng() % 7];
    }
    case TIES:
      return int8_t(tb::pick(rng, -3, 3));
    case CHANNEL: {
      // BPSK through noise: mostly reliable, some weak or wrong
      int value = tb::pick(rng, 10, 60) - (tb::chance(rng, 10) ? tb::pick(rng, 40, 90) : 0);
      return int8_t(tb::chance(rng, 50) ? value : -value);
    }
    default:
      return int8_t(rng() & 0xFF);
  }
}

Frame make_frame(int id, int m, int n, int nm, int style) {
  Frame f;
  f.id = id;
  f.m = m;
  f.n = n;
  f.nm = nm;
  f.style = style;
  f.poly = m == 6 ? tb::kPolys64[rng() % tb::kPolys64.size()] : tb::kPolys256[rng() % tb::kPolys256.size()];
  switch (rng() % 4) {
    case 0: f.offset = 0; break;
    case 1: f.offset = tb::kCostMax; break;
    default: f.offset = tb::pick(rng, 1, 40); break;
  }
  f.llr.resize(size_t(n) * m);
  for (int j = 0; j < n; ++j) {
    const bool erase = style == PART_ERASED && tb::chance(rng, 30);
    for (int i = 0; i < m; ++i) f.llr[size_t(j) * m + i] = erase ? 0 : draw_llr(style == PART_ERASED ? RANDOM : style);
  }
  return f;
}

// Expected messages from the LLRs the former will see: missing LLRs of an
// early last beat read as zero, and LLRs past N.m are dropped.
void expect(Frame& f) {
  const spb::Gf gf(f.m, f.poly);
  f.primitive = gf.primitive();
  spb::EngineCfg cfg;
  cfg.m = f.m;
  cfg.nm = f.nm;
  cfg.offset = f.offset;
  std::vector<int8_t> seen(size_t(f.n) * f.m, 0);
  for (size_t i = 0; i < seen.size() && i < f.llr.size(); ++i) seen[i] = f.llr[i];
  f.expected.resize(f.n);
  for (int j = 0; j < f.n; ++j) f.expected[j] = spb::former(&seen[size_t(j) * f.m], cfg);
  f.seen.assign(f.n, false);
}

void add_beats(const Frame& f, std::deque<Beat>& beats) {
  const size_t count = (f.llr.size() + kLlrsPerBeat - 1) / kLlrsPerBeat;
  for (size_t b = 0; b < count; ++b) {
    Beat beat;
    beat.data = rng();   // unused bytes of the last beat stay random
    for (int byte = 0; byte < kLlrsPerBeat; ++byte) {
      const size_t at = b * kLlrsPerBeat + byte;
      if (at >= f.llr.size()) break;
      beat.data &= ~(uint64_t(0xFF) << (8 * byte));
      beat.data |= uint64_t(uint8_t(f.llr[at])) << (8 * byte);
    }
    beat.last = b + 1 == count;
    beat.abort = beat.last ? f.abort : tb::chance(rng, 50);
    beats.push_back(beat);
  }
}

// -----------------------------------------------------------------------------
// Run
// -----------------------------------------------------------------------------
class Run {
 public:
  Run(tb::Bench<Vtb_sym_former>& bench, const Options& options) : bench_(bench), options_(options) {}

  void queue(Frame f) {
    expect(f);
    pending_.push_back(f);
  }

  // Runs until every queued frame is done
  void finish() {
    while (!pending_.empty() || !started_.empty()) step();
  }

  const std::vector<Frame>& completed() const { return completed_; }

 private:
  void step() {
    Vtb_sym_former* top = bench_.operator->();

    // Frame start, once its id is free
    bool offer_frame = false;
    if (!pending_.empty() && !id_open_[pending_.front().id]) {
      const Frame& f = pending_.front();
      offer_frame = true;
      top->frame_id = f.id;
      top->frame_gf256 = f.m == 8;
      top->frame_poly = f.poly;
      top->frame_nm = f.nm;
      top->frame_offset = f.offset;
      top->frame_n = f.n;
    }
    top->frame_valid = offer_frame;

    // LLR beats, held until taken
    if (!beat_offered_ && !beats_.empty() && !tb::chance(rng, options_.gaps)) beat_offered_ = true;
    top->llr_valid = beat_offered_;
    if (beat_offered_) {
      top->llr_data = beats_.front().data;
      top->llr_last = beats_.front().last;
      top->llr_abort = beats_.front().abort;
    }

    top->msg_ready = !tb::chance(rng, options_.backpressure);
    top->inv_ready = !tb::chance(rng, options_.backpressure);
    top->done_ready = !tb::chance(rng, options_.backpressure);
    bench_.settle();

    if (top->msg_valid && top->msg_ready) take_msg();
    if (top->inv_valid && top->inv_ready) take_inv();
    if (top->done_valid && top->done_ready) take_done();
    if (offer_frame && top->frame_ready) {
      Frame f = pending_.front();
      pending_.pop_front();
      f.start = bench_.cycle();
      id_open_[f.id] = true;
      started_.push_back(f);
      add_beats(f, beats_);
    }
    if (beat_offered_ && top->llr_ready) {
      beats_.pop_front();
      beat_offered_ = false;
    }
    bench_.tick();
  }

  Frame& open_frame(int id, const char* what) {
    for (Frame& f : started_)
      if (f.id == id) return f;
    tb::fail(test_name, std::string(what) + " for frame id " + std::to_string(id) + ", which is not open");
  }

  void take_msg() {
    Vtb_sym_former* top = bench_.operator->();
    Frame& f = open_frame(int(top->msg_frame), "message");
    const int col = int(top->msg_col);
    if (col >= f.n) tb::fail(test_name, f.name() + ": column " + std::to_string(col) + " out of range");
    if (f.seen[col]) tb::fail(test_name, f.name() + ": column " + std::to_string(col) + " twice");
    const spb::Msg got = tb::unpack_msg(top->msg_data.data(), f.nm);
    const spb::Msg& want = f.expected[col];
    if (!tb::msg_equal(got, want)) {
      std::string text = f.name() + ": column " + std::to_string(col) + "\n  LLRs";
      for (int i = 0; i < f.m; ++i) {
        const size_t at = size_t(col) * f.m + i;
        text += " " + std::to_string(at < f.llr.size() ? int(f.llr[at]) : 0);
      }
      text += "\n  expected " + tb::msg_text(want) + "\n  seen     " + tb::msg_text(got);
      tb::fail(test_name, text);
    }
    if (int(top->msg_best) != want.e[0].sym) tb::fail(test_name, f.name() + ": best symbol of column " + std::to_string(col));
    f.seen[col] = true;
    ++f.received;
    ++messages_;
  }

  void take_inv() {
    Vtb_sym_former* top = bench_.operator->();
    Frame& f = open_frame(int(top->inv_frame), "inverse pair");
    const int q = 1 << f.m;
    const int a = int(top->inv_sym);
    if (a != f.inv_next) tb::fail(test_name, f.name() + ": inverse pair of " + std::to_string(a) + ", expected " +
                                             std::to_string(f.inv_next));
    if (f.primitive) {
      const int want = spb::Gf(f.m, f.poly).inv(uint8_t(a));
      if (int(top->inv_value) != want)
        tb::fail(test_name, f.name() + ": inverse of " + std::to_string(a) + " is " + std::to_string(want) + ", seen " +
                            std::to_string(int(top->inv_value)));
    }
    if (bool(top->inv_last) != (a == q - 1)) tb::fail(test_name, f.name() + ": inverse last flag at " + std::to_string(a));
    ++f.inv_next;
  }

  void take_done() {
    Vtb_sym_former* top = bench_.operator->();
    if (started_.empty()) tb::fail(test_name, "done without a frame");
    Frame f = started_.front();
    if (int(top->done_frame) != f.id)
      tb::fail(test_name, "done for frame id " + std::to_string(int(top->done_frame)) + ", expected " + f.name());
    if (f.received != f.n) tb::fail(test_name, f.name() + ": done after " + std::to_string(f.received) + " messages");
    if (f.inv_next != (1 << f.m)) tb::fail(test_name, f.name() + ": done before the inverse table ended");
    if (bool(top->done_abort) != f.abort) tb::fail(test_name, f.name() + ": abort flag");
    if (bool(top->done_bad_poly) != !f.primitive) tb::fail(test_name, f.name() + ": bad polynomial flag");
    f.done = bench_.cycle();
    started_.pop_front();
    id_open_[f.id] = false;
    completed_.push_back(f);
  }

  tb::Bench<Vtb_sym_former>& bench_;
  Options options_;
  std::deque<Frame> pending_;
  std::deque<Frame> started_;
  std::vector<Frame> completed_;
  std::deque<Beat> beats_;
  bool beat_offered_ = false;
  bool id_open_[kFrameIds] = {};
  long messages_ = 0;
};

// -----------------------------------------------------------------------------
// Staging time, nothing held back
// -----------------------------------------------------------------------------
// Frame start to done of one frame alone, and the average spacing of done
// reports over frames sent back to back
void staging(tb::Bench<Vtb_sym_former>& bench, int m, int n, int nm, uint64_t* alone, uint64_t* spacing) {
  Options quiet;
  quiet.backpressure = 0;
  quiet.gaps = 0;
  constexpr int kFrames = 5;
  Run run(bench, quiet);
  for (int i = 0; i < kFrames; ++i) {
    run.queue(make_frame(i % kFrameIds, m, n, nm, CHANNEL));
    if (i == 0) run.finish();
  }
  run.finish();
  const std::vector<Frame>& done = run.completed();
  *alone = done.front().done - done.front().start;
  *spacing = (done.back().done - done[1].done) / (kFrames - 2);
}

}  // namespace

int main(int argc, char** argv) {
  rng.seed(tb::seed_arg(argc, argv));
  test_name = tb::plusarg_text(argc, argv, "test", "sym_former");
  Options options;
  options.frames = int(tb::plusarg(argc, argv, "frames", options.frames));
  options.backpressure = int(tb::plusarg(argc, argv, "backpressure", options.backpressure));
  options.gaps = int(tb::plusarg(argc, argv, "gaps", options.gaps));
  options.measure = int(tb::plusarg(argc, argv, "measure", 0));
  options.m = int(tb::plusarg(argc, argv, "m", 0));
  options.nm = int(tb::plusarg(argc, argv, "nm", 0));
  options.n_max = int(tb::plusarg(argc, argv, "nmax", options.n_max));
  tb::check_polys(test_name);

  tb::Bench<Vtb_sym_former> bench(argc, argv, test_name, 3000000);
  bench->frame_valid = 0;
  bench->llr_valid = 0;
  bench->msg_ready = 1;
  bench->inv_ready = 1;
  bench->done_ready = 1;
  bench.reset(4);

  if (options.measure) {
    // Test code and a full-length GF(256) frame
    uint64_t small, small_spacing, large, large_spacing, large16, large16_spacing;
    staging(bench, 6, 256, 16, &small, &small_spacing);
    staging(bench, 8, 512, 32, &large, &large_spacing);
    staging(bench, 8, 512, 16, &large16, &large16_spacing);
    std::printf("staging GF(64) N=256 n_m=16: %llu cycles alone, %llu per frame back to back\n",
                (unsigned long long)small, (unsigned long long)small_spacing);
    std::printf("staging GF(256) N=512 n_m=32: %llu cycles alone, %llu per frame back to back\n",
                (unsigned long long)large, (unsigned long long)large_spacing);
    std::printf("staging GF(256) N=512 n_m=16: %llu cycles alone, %llu per frame back to back\n",
                (unsigned long long)large16, (unsigned long long)large16_spacing);
    const uint64_t small_limit = tb::plusarg(argc, argv, "limit64", 600);
    const uint64_t large_limit = tb::plusarg(argc, argv, "limit256", 2200);
    if (small > small_limit) tb::fail(test_name, "GF(64) staging above " + std::to_string(small_limit) + " cycles");
    if (large > large_limit) tb::fail(test_name, "GF(256) staging above " + std::to_string(large_limit) + " cycles");
    std::printf("PASS %s\n", test_name.c_str());
    return 0;
  }

  // Fixed cases first, then random frames of both fields back to back
  Run run(bench, options);
  int id = 0;
  auto next_id = [&]() { return id++ % kFrameIds; };
  const int nms[] = {8, 16, 32};
  for (int m : {6, 8}) {
    for (int nm : nms) {
      run.queue(make_frame(next_id(), m, 40, nm, RANDOM));
      run.queue(make_frame(next_id(), m, 24, nm, TIES));
    }
    run.queue(make_frame(next_id(), m, 33, 32, ERASED));
    run.queue(make_frame(next_id(), m, 41, 16, SATURATED));
    run.queue(make_frame(next_id(), m, 17, 8, PART_ERASED));
  }

  // Aborted frames, one cut short, one too long, and a bad polynomial
  {
    Frame f = make_frame(next_id(), 6, 50, 16, RANDOM);
    f.abort = true;
    f.ending = EARLY_LAST;
    // Cut at a beat boundary: the former cannot tell the unused bytes of an
    // early last beat from LLRs.
    f.llr.resize((f.llr.size() - 67) / kLlrsPerBeat * kLlrsPerBeat);
    run.queue(f);
    Frame g = make_frame(next_id(), 8, 20, 16, CHANNEL);
    g.abort = true;
    g.ending = LONG_STREAM;
    for (int i = 0; i < 29; ++i) g.llr.push_back(int8_t(rng()));
    run.queue(g);
    Frame h = make_frame(next_id(), 6, 9, 8, RANDOM);
    h.poly = 0x49;
    run.queue(h);
    Frame k = make_frame(next_id(), 8, 1, 32, RANDOM);
    k.abort = true;
    run.queue(k);
  }

  for (int i = 0; i < options.frames; ++i) {
    const int m = options.m ? options.m : (tb::chance(rng, 50) ? 6 : 8);
    const int n_max = std::min(options.n_max, m == 6 ? 682 : 512);
    const int n = tb::chance(rng, 20) ? tb::pick(rng, 1, 12) : tb::pick(rng, 20, n_max);
    int nm = options.nm;
    if (nm == 0) {
      switch (rng() % 4) {
        case 0: nm = 8; break;
        case 1: nm = 32; break;
        default: nm = tb::pick(rng, 8, 32); break;
      }
    }
    run.queue(make_frame(next_id(), m, n, nm, int(rng() % STYLES)));
  }
  run.finish();

  long columns = 0;
  for (const Frame& f : run.completed()) columns += f.n;
  std::printf("sym_former: %zu frames, %ld columns, %llu cycles\n", run.completed().size(), columns,
              (unsigned long long)bench.cycle());
  std::printf("PASS %s\n", test_name.c_str());
  return 0;
}
