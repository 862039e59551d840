// =============================================================================
// h_check.cpp : converged frames and encoder outputs against H
// =============================================================================
#include "h_check.h"

#include <cstdio>
#include <cstdlib>
#include <filesystem>
#include <string>
#include <vector>

#include "bench.h"

namespace tb {

namespace {

struct Word {
  int profile = 0;
  int op = spb::OP_DECODE;
  int rv = 0;
  int tag = 0;
  int out_bits = 0;
  std::vector<uint8_t> out;
  std::vector<uint8_t> symbols;
};

std::vector<spb::Profile> g_profiles;
std::vector<Word> g_words;
int g_missed = 0;

bool same_profile(const spb::Profile& a, const spb::Profile& b) {
  return a.m == b.m && a.poly == b.poly && a.n == b.n && a.mrows == b.mrows && a.nm == b.nm &&
         a.budget == b.budget && a.offset == b.offset && a.iter_limit == b.iter_limit && a.edges == b.edges &&
         a.encodable == b.encodable && a.punct[0] == b.punct[0] && a.punct[1] == b.punct[1] &&
         a.punct[2] == b.punct[2] && a.punct[3] == b.punct[3] && a.entry == b.entry;
}

int profile_index(const spb::Profile& prof) {
  for (size_t i = 0; i < g_profiles.size(); ++i)
    if (same_profile(g_profiles[i], prof)) return int(i);
  g_profiles.push_back(prof);
  g_profiles.back().name = "p" + std::to_string(g_profiles.size() - 1);
  return int(g_profiles.size() - 1);
}

std::string hex(const std::vector<uint8_t>& bytes) {
  std::string text;
  char pair[3];
  for (uint8_t b : bytes) {
    std::snprintf(pair, sizeof pair, "%02x", b);
    text += pair;
  }
  return text.empty() ? "-" : text;
}

}  // namespace

// -----------------------------------------------------------------------------
// Recording
// -----------------------------------------------------------------------------
void h_check_prepare(Expected& e, const spb::CopyView& copy, const spb::HarqProc* harq) {
  if (e.cpl.status != spb::ST_CONVERGED) return;
  const spb::Profile& prof = copy.prof;
  std::vector<uint8_t> symbols;

  if (e.job.op == spb::OP_ENCODE) {
    const std::vector<uint8_t> info = spb::unpack_bits(e.job.input, spb::info_bit_count(prof));
    std::vector<uint8_t> tx, bits;
    if (!spb::encode(prof, copy.der, info, e.job.rv & 3, &tx, &bits))
      fail("h check: the model cannot encode tag 0x%04x again", e.job.tag);
    symbols.assign(size_t(prof.n), 0);
    for (size_t b = 0; b < bits.size(); ++b) symbols[b / size_t(prof.m)] |= uint8_t((bits[b] & 1) << (b % prof.m));
  } else {
    if (!harq) return;
    const spb::DecodeResult r = spb::decode(prof, copy.der, harq->llr);
    if (r.status != spb::ST_CONVERGED || spb::pack_bits(r.info_bits) != e.cpl.out)
      fail("h check: a second model decode of tag 0x%04x differs from the first", e.job.tag);
    symbols = r.decision;
  }
  e.h_profile = profile_index(prof);
  e.codeword = symbols;
}

void h_check_record(const Expected& e) {
  if (e.cpl.status != spb::ST_CONVERGED) return;
  if (e.h_profile < 0 || e.codeword.empty()) {
    g_missed++;
    return;
  }
  Word w;
  w.profile = e.h_profile;
  w.op = e.job.op;
  w.rv = e.job.rv & 3;
  w.tag = e.cpl.tag;
  w.out_bits = e.cpl.out_bits;
  w.out = e.cpl.out;
  w.symbols = e.codeword;
  g_words.push_back(std::move(w));
}

// -----------------------------------------------------------------------------
// Check
// -----------------------------------------------------------------------------
void h_check_run(const std::string& test) {
  if (g_missed) fail("h check: %d converged completions have no model codeword", g_missed);
  if (g_words.empty()) {
    std::printf("h check: no converged frame or encoder output to check\n");
    return;
  }
  const char* build = std::getenv("SPB_BUILD_DIR");
  const std::filesystem::path folder =
      std::filesystem::path(build && *build ? build : "build") / "h_check" / test;
  std::error_code error;
  std::filesystem::remove_all(folder, error);
  std::filesystem::create_directories(folder, error);
  if (error) fail("h check: cannot create %s: %s", folder.string().c_str(), error.message().c_str());

  for (const spb::Profile& prof : g_profiles) spb::write_prof((folder / (prof.name + ".prof")).string(), prof);
  const std::string list = (folder / "words.txt").string();
  FILE* file = std::fopen(list.c_str(), "w");
  if (!file) fail("h check: cannot write %s", list.c_str());
  std::fprintf(file, "# op profile rv tag out_bits out codeword\n");
  for (const Word& w : g_words)
    std::fprintf(file, "%s %s %d 0x%04x %d %s %s\n", w.op == spb::OP_ENCODE ? "encode" : "decode",
                 g_profiles[size_t(w.profile)].name.c_str(), w.rv, w.tag, w.out_bits, hex(w.out).c_str(),
                 hex(w.symbols).c_str());
  std::fclose(file);

  // The script's verdict is its exit code; its lines are shown indented
  const char* python = std::getenv("SPB_PYTHON");
  const std::string command =
      std::string(python && *python ? python : "python3") + " dv/scripts/h_check.py " + folder.string() + " 2>&1";
  FILE* pipe = popen(command.c_str(), "r");
  if (!pipe) fail("h check: cannot run '%s'", command.c_str());
  char line[512];
  std::string last;
  while (std::fgets(line, sizeof line, pipe)) {
    std::printf("  %s", line);
    last = line;
  }
  const int status = pclose(pipe);
  std::fflush(stdout);
  if (status != 0) {
    while (!last.empty() && (last.back() == '\n' || last.back() == '\r')) last.pop_back();
    fail("h check of %zu words failed (exit status %d): %s", g_words.size(), status, last.c_str());
  }
}

}  // namespace tb
