// ============================================================================
// tb_gfinv.cpp : pen_gfinv testbench against the reference model
// ============================================================================

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <fstream>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_gfinv.h"
#include "pen_model.h"
#include "pen_ram_flip.h"
#include "verilated.h"

namespace {

constexpr int LANES = 4;
constexpr int CODEWORD_BITS = 39;  // 32 data bits and 7 check bits
constexpr uint64_t WATCHDOG = 200000;
constexpr uint64_t LOC_WATCHDOG = 20000;

// syndromes of a location phase
enum { LOC_OFF, LOC_SYN_ONE, LOC_SYN_TWO, LOC_SYN_ZERO };

// results of a location phase, as loc_match_e
enum { MATCH_NONE, MATCH_ONE, MATCH_MANY };
const char *match_name(int match) { return match == MATCH_ONE ? "ONE" : match == MATCH_MANY ? "MANY" : "NONE"; }

std::string g_cases = "dv/tests/cases";
std::string g_out = "build/gfinv";

// ============================================================================
// GF(2^8) elimination of the testbench
// ============================================================================

// Log and antilog tables over x^8 + x^4 + x^3 + x^2 + 1
struct Field {
  uint8_t exp[512];
  int log[256];
  Field() {
    int x = 1;
    for (int i = 0; i < 255; ++i) {
      exp[i] = exp[i + 255] = static_cast<uint8_t>(x);
      log[x] = i;
      x <<= 1;
      if (x & 0x100) x ^= 0x11d;
    }
    exp[510] = exp[511] = 0;
    log[0] = -1;
  }
  uint8_t mul(uint8_t a, uint8_t b) const { return (a && b) ? exp[log[a] + log[b]] : 0; }
  uint8_t inv(uint8_t a) const { return exp[(255 - log[a]) % 255]; }
};

const Field gf;

// Gauss-Jordan over all r rows with the first unused non-zero row as pivot.
// Row t of coef is target t: erased targets, then the residual checks, each
// over all n segments.
struct Solution {
  bool ok = false;
  uint32_t e = 0;
  uint32_t s = 0;
  std::vector<uint32_t> erased;
  std::vector<uint32_t> received;
  std::vector<std::vector<uint8_t>> coef;
};

Solution solve(const pen::Code &code, const std::vector<uint8_t> &erased) {
  Solution sol;
  uint32_t r = code.n - code.k;
  for (uint32_t j = 0; j < code.n; ++j) (erased[j] ? sol.erased : sol.received).push_back(j);
  sol.e = sol.erased.size();
  if (sol.e > r) return sol;
  std::vector<std::vector<uint8_t>> a(r, std::vector<uint8_t>(sol.e)), x(r, std::vector<uint8_t>(r, 0));
  for (uint32_t i = 0; i < r; ++i) {
    x[i][i] = 1;
    for (uint32_t t = 0; t < sol.e; ++t) a[i][t] = code.h[i][sol.erased[t]];
  }
  std::vector<bool> used(r, false);
  std::vector<uint32_t> rows;
  for (uint32_t c = 0; c < sol.e; ++c) {
    uint32_t p = 0;
    while (p < r && (used[p] || !a[p][c])) ++p;
    if (p == r) return sol;
    uint8_t scale = gf.inv(a[p][c]);
    for (auto &v : a[p]) v = gf.mul(v, scale);
    for (auto &v : x[p]) v = gf.mul(v, scale);
    for (uint32_t i = 0; i < r; ++i) {
      uint8_t f = a[i][c];
      if (i == p || !f) continue;
      for (uint32_t t = 0; t < sol.e; ++t) a[i][t] ^= gf.mul(f, a[p][t]);
      for (uint32_t t = 0; t < r; ++t) x[i][t] ^= gf.mul(f, x[p][t]);
    }
    used[p] = true;
    rows.push_back(p);
  }
  for (uint32_t i = 0; i < r; ++i)
    if (!used[i]) rows.push_back(i);
  sol.ok = true;
  sol.s = r - sol.e;
  sol.coef.assign(r, std::vector<uint8_t>(code.n, 0));
  for (uint32_t t = 0; t < r; ++t)
    for (uint32_t j = 0; j < code.n; ++j)
      for (uint32_t i = 0; i < r; ++i) sol.coef[t][j] ^= gf.mul(x[rows[t]][i], code.h[i][j]);
  return sol;
}

// ============================================================================
// Ports and jobs
// ============================================================================

struct Knobs {
  int var_ready_pct = 100;
  int var_lat = 3;
  int tab_ready_pct = 100;
  int tab_lat = 2;
  int tab_jitter = 0;  // extra response delay, order kept
};

struct Job {
  std::string name;
  const pen::Code *code = nullptr;
  std::string code_name;
  std::vector<uint8_t> erased;
  int profile = 0;
  bool check = false;
  int var_ecc_at = -1;   // variable state response flagged uncorrectable
  int tab_ecc_at = -1;   // table response flagged uncorrectable
  int reset_after = -1;  // cycles after the start at which reset is applied
  int abort_after = -1;  // cycles after the start at which the abort rises
  int m_flips = 0;       // bits flipped in one recovery matrix word after done
  bool measure = false;
  bool readback = true;     // recovery matrix read back before the location
  bool galois = true;       // solutions checked by galois, for tables of case files
  Knobs knobs;

  // location after the structure phase
  int locate = LOC_OFF;
  bool syn_junk = false;    // bytes at and above s are not zero
  int wrong_seg = -1;       // column of a one-column syndrome, random when negative
  int loc_abort_after = -1;
  int loc_reset_after = -1;
  int loc_flips = 0;        // bits flipped in one residual word before the phase
  bool loc_measure = false;
};

struct Pending {
  uint64_t due;
  uint32_t data;
  bool ecc;
};

// Byte columns of one codeword, for the solution dump
struct Codeword {
  std::vector<std::vector<uint8_t>> symbols;  // [column][segment]
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed) {
    ctx_ = std::make_unique<VerilatedContext>();
    top_ = std::make_unique<Vtb_gfinv>(ctx_.get());
  }

  void args(int argc, char **argv) { ctx_->commandArgs(argc, argv); }

  void reset(int cycles) {
    top_->i_rst_n = 0;
    var_q_.clear();
    tab_q_.clear();
    for (int i = 0; i < cycles; ++i) {
      idle_inputs();
      top_->i_clk = 0;
      top_->eval();
      if (top_->o_var_req_valid || top_->o_tab_req_valid || top_->o_done || top_->o_m_rsp_valid)
        reset_fault_ = true;
      top_->i_clk = 1;
      top_->eval();
      ctx_->timeInc(1);
      cycle_++;
    }
    top_->i_rst_n = 1;
  }

  bool run(const Job &job, std::ofstream &dump);
  void locate(const Job &job, const Solution &sol);

  void write_coverage() {
#if VM_COVERAGE
    ctx_->coveragep()->write("coverage.dat");
#endif
  }

 private:
  int pct() { return std::uniform_int_distribution<int>(0, 99)(rng_); }

  void idle_inputs() {
    top_->i_start = 0;
    top_->i_abort = 0;
    top_->i_var_req_ready = 0;
    top_->i_var_rsp_valid = 0;
    top_->i_var_erased = 0;
    top_->i_var_ordinal = 0;
    top_->i_var_rsp_ecc = 0;
    top_->i_tab_req_ready = 0;
    top_->i_tab_rsp_valid = 0;
    top_->i_tab_data = 0;
    top_->i_tab_ecc = 0;
    top_->i_m_req_valid = 0;
    top_->i_m_column = 0;
    top_->i_m_group = 0;
    top_->i_locate = 0;
  }

  void set_syn(const std::vector<uint8_t> &syn) {
    for (int w = 0; w < 8; ++w) {
      uint32_t word = 0;
      for (int b = 0; b < 4; ++b) word |= uint32_t(syn[4 * w + b]) << (8 * b);
      top_->i_syn[w] = word;
    }
  }

  void job_inputs(const Job &job) {
    top_->i_n = job.code->n;
    top_->i_k = job.code->k;
    top_->i_profile = job.profile;
    top_->i_seq = seq_;
    top_->i_check = job.check;
  }

  // One clock: inputs from the models, outputs sampled before the edge
  void step(const Job &job, bool abort) {
    const pen::Code &code = *job.code;
    idle_inputs();
    top_->i_n = code.n;
    top_->i_k = code.k;
    top_->i_profile = job.profile;
    top_->i_seq = seq_;
    top_->i_check = job.check;
    top_->i_abort = abort;
    top_->i_var_req_ready = pct() < job.knobs.var_ready_pct;
    top_->i_tab_req_ready = pct() < job.knobs.tab_ready_pct;
    bool var_rsp = !var_q_.empty() && var_q_.front().due <= cycle_;
    if (var_rsp) {
      top_->i_var_rsp_valid = 1;
      top_->i_var_erased = var_q_.front().data & 1;
      top_->i_var_ordinal = var_q_.front().data >> 1;
      top_->i_var_rsp_ecc = var_q_.front().ecc;
    }
    bool tab_rsp = !tab_q_.empty() && tab_q_.front().due <= cycle_;
    if (tab_rsp) {
      top_->i_tab_rsp_valid = 1;
      top_->i_tab_data = tab_q_.front().data;
      top_->i_tab_ecc = tab_q_.front().ecc;
    }
    top_->i_clk = 0;
    top_->eval();

    if (top_->o_var_req_valid && top_->i_var_req_ready) {
      uint32_t v = top_->o_var_req;
      if (v >= code.n) fail("variable read " + std::to_string(v) + " beyond n");
      uint32_t ordinal = 0;
      for (uint32_t u = 0; u < v && u < code.n; ++u) ordinal += job.erased[u];
      bool ecc = var_count_++ == job.var_ecc_at;
      var_q_.push_back({cycle_ + job.knobs.var_lat, (ordinal << 1) | (v < code.n ? job.erased[v] : 0u), ecc});
      if (var_q_.size() > 4) fail("more than four variable state reads outstanding");
    }
    if (top_->o_tab_req_valid && top_->i_tab_req_ready) {
      uint32_t offset = top_->o_tab_offset;
      uint32_t half = (code.n + 1) / 2;
      uint32_t row = offset / half, word = offset % half;
      uint32_t data = 0;
      if (top_->o_tab_slot != job.profile) fail("table read on the wrong slot");
      if (row >= code.n - code.k) {
        fail("table read at offset " + std::to_string(offset) + " beyond the table");
      } else {
        data = code.h[row][2 * word];
        if (2 * word + 1 < code.n) data |= uint32_t(code.h[row][2 * word + 1]) << 8;
      }
      uint64_t due = cycle_ + job.knobs.tab_lat;
      if (job.knobs.tab_jitter) due += std::uniform_int_distribution<int>(0, job.knobs.tab_jitter)(rng_);
      if (!tab_q_.empty()) due = std::max(due, tab_q_.back().due + 1);
      bool ecc = tab_count_++ == job.tab_ecc_at;
      tab_q_.push_back({due, data, ecc});
      table_reads_++;
    }
    if (var_rsp) var_q_.pop_front();
    if (tab_rsp) tab_q_.pop_front();
    done_seen_ |= top_->o_done;

    top_->i_clk = 1;
    top_->eval();
    ctx_->timeInc(1);
    cycle_++;
  }

  // Word 8 j + g of the recovery matrix, with the SEC-DED event counts
  uint32_t read_m(const Job &job, uint32_t column, uint32_t group, bool &ecc, int &ce, int &ue) {
    ecc = false;
    ce = ue = 0;
    uint32_t data = 0;
    for (int i = 0; i < 4; ++i) {
      idle_inputs();
      top_->i_n = job.code->n;
      top_->i_k = job.code->k;
      top_->i_profile = job.profile;
      top_->i_seq = seq_;
      top_->i_check = job.check;
      if (i == 0) {
        top_->i_m_req_valid = 1;
        top_->i_m_column = column;
        top_->i_m_group = group;
      }
      top_->i_clk = 0;
      top_->eval();
      if (top_->o_m_rsp_valid) {
        if (i != 2) fail("recovery matrix response not two cycles after its request");
        data = top_->o_m_coef;
        ecc = top_->o_m_ecc;
      }
      ce += top_->o_ecc_ce;
      ue += top_->o_ecc_ue;
      if (top_->o_var_req_valid || top_->o_tab_req_valid) fail("request after done");
      top_->i_clk = 1;
      top_->eval();
      ctx_->timeInc(1);
      cycle_++;
    }
    return data;
  }

  void fail(const std::string &why) {
    if (failures_++ < 8) std::printf("    %s\n", why.c_str());
  }

  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vtb_gfinv> top_;
  std::deque<Pending> var_q_;
  std::deque<Pending> tab_q_;
  uint64_t cycle_ = 0;
  uint32_t seq_ = 0;
  int var_count_ = 0;
  int tab_count_ = 0;
  uint64_t table_reads_ = 0;
  int failures_ = 0;
  bool done_seen_ = false;
  bool reset_fault_ = false;
  bool loc_reset_ = false;
  std::map<std::string, Codeword> codewords_;

 public:
  const Codeword &codeword(const Job &job);
};

// Four byte columns of a codeword, parity from the model's recovery matrix
const Codeword &Bench::codeword(const Job &job) {
  auto it = codewords_.find(job.code_name);
  if (it != codewords_.end()) return it->second;
  const pen::Code &code = *job.code;
  std::vector<uint8_t> parity(code.n, 0);
  for (uint32_t j = code.k; j < code.n; ++j) parity[j] = 1;
  pen::RsStructure enc = pen::rs_structure(code, parity);
  Codeword cw;
  for (int column = 0; column < 4; ++column) {
    std::vector<uint8_t> x(code.n, 0);
    for (uint32_t j = 0; j < code.k; ++j) x[j] = static_cast<uint8_t>(rng_());
    for (size_t e = 0; e < enc.erased.size(); ++e)
      for (size_t r = 0; r < enc.received.size(); ++r)
        x[enc.erased[e]] ^= pen::gf_mul(enc.recovery[e][r], x[enc.received[r]]);
    cw.symbols.push_back(x);
  }
  return codewords_[job.code_name] = cw;
}

bool Bench::run(const Job &job, std::ofstream &dump) {
  const pen::Code &code = *job.code;
  failures_ = 0;
  var_count_ = 0;
  tab_count_ = 0;
  table_reads_ = 0;
  done_seen_ = false;
  seq_++;

  // start pulse
  idle_inputs();
  top_->i_n = code.n;
  top_->i_k = code.k;
  top_->i_profile = job.profile;
  top_->i_seq = seq_;
  top_->i_check = job.check;
  top_->i_start = 1;
  top_->i_clk = 0;
  top_->eval();
  top_->i_clk = 1;
  top_->eval();
  ctx_->timeInc(1);
  uint64_t start = cycle_++;

  bool aborted = false;
  while (!done_seen_ && cycle_ - start < WATCHDOG) {
    uint64_t elapsed = cycle_ - start;
    if (job.reset_after >= 0 && elapsed == uint64_t(job.reset_after)) {
      reset(3);
      std::printf("%-36s reset after %d cycles\n", job.name.c_str(), job.reset_after);
      return !reset_fault_;
    }
    bool abort = job.abort_after >= 0 && elapsed >= uint64_t(job.abort_after);
    aborted |= abort;
    step(job, abort);
  }
  uint64_t cycles = cycle_ - start;
  if (!done_seen_) fail("no done within " + std::to_string(WATCHDOG) + " cycles");
  if (!var_q_.empty() || !tab_q_.empty()) fail("done with reads still out");

  pen::RsStructure model = pen::rs_structure(code, job.erased);
  uint32_t e = model.erased_count;
  bool ok = top_->o_ok, ecc = top_->o_ecc_error;
  bool injected = (job.var_ecc_at >= 0 && var_count_ > job.var_ecc_at) ||
                  (job.tab_ecc_at >= 0 && tab_count_ > job.tab_ecc_at);
  bool check_matrix = false;
  if (injected) {
    if (ok || !ecc) fail("uncorrectable read not reported");
  } else if (aborted) {
    if (ok || ecc) fail("abort reported ok or an ECC error");
  } else {
    if (ecc) fail("ECC error without an injected one");
    if (ok != model.determined)
      fail(std::string("ok is ") + (ok ? "set" : "clear") + ", model " + (model.determined ? "determined" : "not"));
    check_matrix = ok && model.determined && job.readback;
  }

  // residual count and the testbench's own solution
  Solution sol = solve(code, job.erased);
  uint32_t rows = code.n - code.k;
  uint32_t residual = top_->o_residual;
  uint32_t want_residual = (ok && job.check) ? sol.s : 0;
  if (residual != want_residual)
    fail("residual " + std::to_string(residual) + ", expected " + std::to_string(want_residual));
  if (!injected && !aborted && sol.ok != model.determined) fail("testbench solution and model disagree on ok");
  if (sol.ok) {
    for (uint32_t t = 0; t < rows; ++t)
      for (uint32_t j : sol.erased)
        if (sol.coef[t][j] != (t < sol.e && j == sol.erased[t])) fail("testbench solution is not reduced");
    for (uint32_t t = 0; t < e && t < sol.e; ++t)
      for (size_t r = 0; r < model.received.size(); ++r)
        if (sol.coef[t][model.received[r]] != model.recovery[t][r]) fail("testbench recovery differs from the model");
  }

  // recovery matrix against the model, lanes past e read as zero
  std::vector<std::vector<uint8_t>> m(e, std::vector<uint8_t>(model.received.size(), 0));
  if (check_matrix) {
    uint32_t targets = job.check ? rows : e;
    uint32_t groups = (targets + LANES - 1) / LANES;
    int mismatches = 0;
    for (size_t r = 0; r < model.received.size(); ++r) {
      for (uint32_t g = 0; g < groups; ++g) {
        bool word_ecc;
        int ce, ue;
        uint32_t word = read_m(job, model.received[r], g, word_ecc, ce, ue);
        if (word_ecc || ce || ue) fail("SEC-DED event on an unflipped word");
        for (int l = 0; l < LANES; ++l) {
          uint32_t t = g * LANES + l;
          uint8_t got = (word >> (8 * l)) & 0xff;
          uint8_t want = t < targets ? sol.coef[t][model.received[r]] : 0;
          if (t < e) m[t][r] = got;
          if (got != want && mismatches++ < 4)
            fail("M[" + std::to_string(t) + "][" + std::to_string(model.received[r]) + "] = " +
                 std::to_string(got) + ", model " + std::to_string(want));
        }
      }
    }
  }

  // corrected and uncorrectable words of the recovery matrix
  if (check_matrix && job.m_flips) {
    pen::RsStructure &mm = model;
    int array = pen_ram_find("u_m_ram");
    if (array < 0) {
      fail("recovery matrix RAM not registered");
    } else {
      uint32_t j = mm.received[std::uniform_int_distribution<size_t>(0, mm.received.size() - 1)(rng_)];
      uint32_t addr = 8 * j;
      int first = std::uniform_int_distribution<int>(0, CODEWORD_BITS - 1)(rng_);
      int second = (first + 1 + std::uniform_int_distribution<int>(0, CODEWORD_BITS - 2)(rng_)) % CODEWORD_BITS;
      pen_ram_flip(array, addr, first);
      if (job.m_flips == 2) pen_ram_flip(array, addr, second);
      bool word_ecc;
      int ce, ue;
      uint32_t word = read_m(job, j, 0, word_ecc, ce, ue);
      size_t r = std::find(mm.received.begin(), mm.received.end(), j) - mm.received.begin();
      uint32_t want = 0;
      for (int l = 0; l < LANES; ++l)
        if (uint32_t(l) < e) want |= uint32_t(mm.recovery[l][r]) << (8 * l);
      if (job.m_flips == 1 && (word != want || word_ecc || ce != 1 || ue != 0))
        fail("single flip not corrected and counted");
      if (job.m_flips == 2 && (!word_ecc || ue != 1 || ce != 0)) fail("double flip not reported uncorrectable");
      pen_ram_flip(array, addr, first);
      if (job.m_flips == 2) pen_ram_flip(array, addr, second);
    }
  }

  // solutions for the galois check: the unit's matrix applied to codewords
  if (!injected && !aborted && e > 0 && job.galois) {
    const Codeword &cw = codeword(job);
    dump << "case " << job.code_name << ".code " << code.n << " " << code.k << "\nerased";
    for (uint32_t v : model.erased) dump << " " << v;
    dump << "\nstatus " << (ok ? "complete" : "partial") << "\n";
    for (const auto &x : cw.symbols) {
      dump << "received";
      for (uint32_t j = 0; j < code.n; ++j) dump << " " << unsigned(job.erased[j] ? 0 : x[j]);
      dump << "\nmodel";
      std::vector<uint8_t> solved(x);
      if (ok) {
        for (uint32_t t = 0; t < e; ++t) {
          uint8_t sum = 0;
          for (size_t r = 0; r < model.received.size(); ++r) sum ^= pen::gf_mul(m[t][r], x[model.received[r]]);
          solved[model.erased[t]] = sum;
        }
      }
      for (uint32_t j = 0; j < code.n; ++j) dump << " " << unsigned(solved[j]);
      dump << "\n";
    }
    dump << "end\n";
  }

  if (job.locate != LOC_OFF) {
    if (injected || aborted || !ok || sol.s < 3)
      fail("location case without ok and three residual checks");
    else
      locate(job, sol);
    if (loc_reset_) {
      loc_reset_ = false;
      return failures_ == 0 && !reset_fault_;
    }
  }

  if (job.measure) {
    std::printf("MEASURE gfinv_%u_%u_e%u cycles=%llu table_reads=%llu (make test-gfinv)\n", code.n, code.k, e,
                static_cast<unsigned long long>(cycles), static_cast<unsigned long long>(table_reads_));
  }
  if (reset_fault_) fail("a port was active during reset");
  std::printf("%-36s %s e=%u ok=%d s=%u cycles=%llu\n", job.name.c_str(), failures_ ? "FAIL" : "pass", e, ok,
              residual, static_cast<unsigned long long>(cycles));
  return failures_ == 0;
}

// ============================================================================
// Location
// ============================================================================

void Bench::locate(const Job &job, const Solution &sol) {
  const pen::Code &code = *job.code;
  uint32_t e = sol.e, s = sol.s, rows = code.n - code.k;
  auto pick_index = [&](size_t size) { return std::uniform_int_distribution<size_t>(0, size - 1)(rng_); };

  // syndrome: one or two received columns with random multiples
  std::vector<uint8_t> syn(32, 0);
  std::vector<uint32_t> wrong;
  int columns = job.locate == LOC_SYN_ONE ? 1 : job.locate == LOC_SYN_TWO ? 2 : 0;
  while (int(wrong.size()) < columns) {
    uint32_t j = sol.received[pick_index(sol.received.size())];
    if (job.wrong_seg >= 0) j = uint32_t(job.wrong_seg);
    if (std::find(wrong.begin(), wrong.end(), j) != wrong.end()) continue;
    wrong.push_back(j);
    uint8_t y = static_cast<uint8_t>(std::uniform_int_distribution<int>(1, 255)(rng_));
    for (uint32_t q = 0; q < s; ++q) syn[q] ^= gf.mul(y, sol.coef[e + q][j]);
  }
  if (job.syn_junk)
    for (uint32_t q = s; q < 32; ++q) syn[q] = static_cast<uint8_t>(rng_() | 1);

  // expected result: columns proportional to the syndrome
  int anchor = -1;
  for (uint32_t q = 0; q < s && anchor < 0; ++q)
    if (syn[q]) anchor = q;
  int matches = 0;
  uint32_t located = 0;
  for (uint32_t j : sol.received) {
    if (anchor < 0) break;
    uint8_t ha = sol.coef[e + anchor][j];
    bool match = ha != 0;
    for (uint32_t q = 0; q < s && match; ++q)
      match = gf.mul(syn[q], ha) == gf.mul(syn[anchor], sol.coef[e + q][j]);
    if (match && matches++ == 0) located = j;
  }
  int want = matches == 0 ? MATCH_NONE : matches == 1 ? MATCH_ONE : MATCH_MANY;
  if (job.locate == LOC_SYN_ONE && (want != MATCH_ONE || located != wrong[0]) && matches < 2)
    fail("testbench finds no single match for a one-column syndrome");

  // flipped bits in a residual word of the located column, or of any received one
  int array = -1, first_bit = 0, second_bit = 0;
  uint32_t flip_addr = 0;
  if (job.loc_flips) {
    array = pen_ram_find("u_m_ram");
    if (array < 0) {
      fail("recovery matrix RAM not registered");
    } else {
      uint32_t j = (job.loc_flips == 1 && want == MATCH_ONE) ? located : sol.received[pick_index(sol.received.size())];
      uint32_t lo = e / LANES, hi = (rows - 1) / LANES;
      flip_addr = 8 * j + lo + uint32_t(pick_index(hi - lo + 1));
      first_bit = int(pick_index(CODEWORD_BITS));
      second_bit = (first_bit + 1 + int(pick_index(CODEWORD_BITS - 1))) % CODEWORD_BITS;
      pen_ram_flip(array, flip_addr, first_bit);
      if (job.loc_flips == 2) pen_ram_flip(array, flip_addr, second_bit);
    }
  }
  bool want_ecc = job.loc_flips == 2 && array >= 0;
  if (want_ecc) want = MATCH_NONE;

  // start pulse, then the syndrome held for the whole phase
  idle_inputs();
  job_inputs(job);
  set_syn(syn);
  top_->i_locate = 1;
  top_->i_clk = 0;
  top_->eval();
  top_->i_clk = 1;
  top_->eval();
  ctx_->timeInc(1);
  uint64_t start = cycle_++;

  int marks = 0, ce = 0, ue = 0;
  uint32_t mark_seg = 0;
  uint64_t mark_cycle = 0, done_cycle = 0;
  bool done = false, aborted = false;
  while (!done && cycle_ - start < LOC_WATCHDOG) {
    uint64_t elapsed = cycle_ - start;
    if (job.loc_reset_after >= 0 && elapsed == uint64_t(job.loc_reset_after)) {
      reset(3);
      if (array >= 0) {
        pen_ram_flip(array, flip_addr, first_bit);
        if (job.loc_flips == 2) pen_ram_flip(array, flip_addr, second_bit);
      }
      std::printf("%-36s reset after %d cycles of location\n", job.name.c_str(), job.loc_reset_after);
      loc_reset_ = true;
      return;
    }
    idle_inputs();
    job_inputs(job);
    set_syn(syn);
    bool abort = job.loc_abort_after >= 0 && elapsed >= uint64_t(job.loc_abort_after);
    top_->i_abort = abort;
    top_->i_clk = 0;
    top_->eval();
    if (top_->o_mark_valid) {
      if (marks++ == 0) mark_cycle = cycle_;
      mark_seg = top_->o_mark_seg;
    }
    if (top_->o_done) {
      done = true;
      done_cycle = cycle_;
    }
    aborted |= abort && !done && !marks;
    if (top_->o_m_rsp_valid) fail("recovery matrix response to the data phase during location");
    if (top_->o_var_req_valid || top_->o_tab_req_valid) fail("variable or table read during location");
    ce += top_->o_ecc_ce;
    ue += top_->o_ecc_ue;
    top_->i_clk = 1;
    top_->eval();
    ctx_->timeInc(1);
    cycle_++;
  }
  uint64_t cycles = cycle_ - start;
  if (array >= 0) {
    pen_ram_flip(array, flip_addr, first_bit);
    if (job.loc_flips == 2) pen_ram_flip(array, flip_addr, second_bit);
  }
  if (!done) {
    fail("no location done within " + std::to_string(LOC_WATCHDOG) + " cycles");
    return;
  }

  // an abort taken before the mark gives no location
  int got = top_->o_loc_match;
  if (aborted) want = MATCH_NONE;
  if (got != want) fail(std::string("location ") + match_name(got) + ", expected " + match_name(want));
  if (want == MATCH_ONE && top_->o_loc_seg != located)
    fail("located " + std::to_string(top_->o_loc_seg) + ", expected " + std::to_string(located));
  if (bool(top_->o_loc_ecc) != want_ecc) fail(want_ecc ? "uncorrectable word not reported" : "ECC error reported");
  if (want == MATCH_ONE) {
    if (marks != 1) fail("marked " + std::to_string(marks) + " times");
    if (mark_seg != located) fail("marked segment " + std::to_string(mark_seg));
    if (marks && mark_cycle >= done_cycle) fail("mark not ahead of done");
  } else if (marks) {
    fail("segment marked without a single match");
  }
  if (job.loc_flips == 1 && (ce != 1 || ue != 0)) fail("corrected word not counted once");
  if (want_ecc && ue != 1) fail("uncorrectable word counted " + std::to_string(ue) + " times");
  if (!job.loc_flips && (ce || ue)) fail("SEC-DED event without a flip");

  // the result holds after done
  for (int i = 0; i < 3; ++i) {
    idle_inputs();
    job_inputs(job);
    top_->i_clk = 0;
    top_->eval();
    if (top_->o_loc_match != got || top_->o_mark_valid || top_->o_done) fail("location result not held");
    top_->i_clk = 1;
    top_->eval();
    ctx_->timeInc(1);
    cycle_++;
  }

  if (job.loc_measure)
    std::printf("MEASURE gfinv_locate_%u_%u_e%u cycles=%llu (make test-gfinv)\n", code.n, code.k, e,
                static_cast<unsigned long long>(cycles));
  std::printf("%-36s location %s a=%d matches=%d cycles=%llu\n", job.name.c_str(), match_name(got), anchor, matches,
              static_cast<unsigned long long>(cycles));
}

// ============================================================================
// Erasure patterns
// ============================================================================

std::vector<uint8_t> pick(std::mt19937_64 &rng, uint32_t n, uint32_t lo, uint32_t hi, uint32_t count) {
  std::vector<uint32_t> pool;
  for (uint32_t j = lo; j < hi; ++j) pool.push_back(j);
  std::shuffle(pool.begin(), pool.end(), rng);
  std::vector<uint8_t> erased(n, 0);
  for (uint32_t i = 0; i < count && i < pool.size(); ++i) erased[pool[i]] = 1;
  return erased;
}

Knobs random_knobs(std::mt19937_64 &rng) {
  auto r = [&](int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); };
  Knobs k;
  k.var_ready_pct = r(40, 100);
  k.var_lat = r(2, 6);
  k.tab_ready_pct = r(40, 100);
  k.tab_lat = r(2, 4);
  k.tab_jitter = r(0, 3);
  return k;
}

}  // namespace

// ============================================================================
// Tests
// ============================================================================

int main(int argc, char **argv) {
  constexpr uint64_t SEED = 0x6766696eull;
  std::mt19937_64 rng(SEED);
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg.rfind("+cases=", 0) == 0) g_cases = arg.substr(7);
    if (arg.rfind("+out=", 0) == 0) g_out = arg.substr(5);
  }
  Bench bench(SEED ^ 0x9e3779b97f4a7c15ull);
  bench.args(argc, argv);
  bench.reset(4);
  std::ofstream dump(g_out + "/rs_cases.txt");
  if (!dump) {
    std::printf("FAIL cannot write %s/rs_cases.txt\n", g_out.c_str());
    return 1;
  }

  // Stop at the first failing test, for runs that only need a verdict
  const bool first_failure = std::find(argv + 1, argv + argc, std::string("+first_failure")) != argv + argc;
  int passed = 0, failed = 0;
  auto tally = [&](bool ok) {
    ok ? passed++ : failed++;
    if (!ok && first_failure) {
      std::printf("stopped at the first failure\n");
      std::exit(1);
    }
  };
  auto r = [&](int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); };

  std::map<std::string, pen::Code> codes;
  const char *names[] = {"rs_15_11_sys",   "rs_15_11_root",  "rs_64_56_sys",        "rs_64_56_root",
                         "rs_40_8_sys",    "rs_40_8_root",   "rs_255_223_sys",      "rs_255_223_root"};
  try {
    for (const char *name : names) codes[name] = pen::Code::load(g_cases + "/" + name + ".code");
  } catch (const std::exception &error) {
    std::printf("FAIL case file: %s\n0 passed, 1 failed\n", error.what());
    return 1;
  }

  auto job_for = [&](const std::string &name, const std::string &code_name, std::vector<uint8_t> erased) {
    Job job;
    job.name = name;
    job.code_name = code_name;
    job.code = &codes[code_name];
    job.erased = std::move(erased);
    job.profile = r(0, 3);
    job.knobs = random_knobs(rng);
    return job;
  };

  // every erased count from 1 to n - k + 1, mixed positions
  for (const char *name : names) {
    const pen::Code &code = codes[name];
    uint32_t rows = code.n - code.k;
    for (uint32_t e = 1; e <= rows + 1; ++e) {
      if (rows > 8 && e > 3 && e < rows - 1 && e % 5) continue;
      Job job = job_for(std::string(name) + "_mixed_e" + std::to_string(e), name, pick(rng, code.n, 0, code.n, e));
      tally(bench.run(job, dump));
    }

    // erasures only among parity, then only among sources
    uint32_t e = std::min<uint32_t>(rows, code.k);
    tally(bench.run(job_for(std::string(name) + "_parity_only", name, pick(rng, code.n, code.k, code.n, r(1, rows))),
                    dump));
    tally(bench.run(job_for(std::string(name) + "_source_only", name, pick(rng, code.n, 0, code.k, r(1, e))), dump));
  }

  // systematic table whose first rows are singular on the erased columns
  {
    std::vector<uint8_t> erased(255, 0);
    erased[0] = erased[230] = 1;
    tally(bench.run(job_for("dr7_sys_0_230", "rs_255_223_sys", erased), dump));
    erased.assign(255, 0);
    erased[250] = erased[254] = 1;
    tally(bench.run(job_for("sys_last_parity_rows", "rs_255_223_sys", erased), dump));
    erased.assign(15, 0);
    erased[14] = 1;
    tally(bench.run(job_for("sys_one_parity_last_row", "rs_15_11_sys", erased), dump));
  }

  // acceptance shape with ideal ports
  {
    Job job = job_for("rate_255_223_e32", "rs_255_223_sys", pick(rng, 255, 0, 255, 32));
    job.knobs = Knobs();
    job.measure = true;
    tally(bench.run(job, dump));
  }

  // corrected and uncorrectable words of the recovery matrix
  for (int bits = 1; bits <= 2; ++bits) {
    Job job = job_for("m_ram_flip" + std::to_string(bits), "rs_64_56_sys", pick(rng, 64, 0, 64, r(5, 8)));
    job.m_flips = bits;
    tally(bench.run(job, dump));
  }

  // uncorrectable variable state and table words
  for (int i = 0; i < 3; ++i) {
    Job job = job_for("var_ecc_" + std::to_string(i), "rs_40_8_root", pick(rng, 40, 0, 40, r(1, 32)));
    job.var_ecc_at = r(0, 39);
    tally(bench.run(job, dump));
  }
  for (int i = 0; i < 3; ++i) {
    uint32_t e = r(2, 32);
    Job job = job_for("tab_ecc_" + std::to_string(i), "rs_255_223_root", pick(rng, 255, 0, 255, e));
    job.tab_ecc_at = i == 0 ? r(0, 32 * e - 1) : 32 * e + r(0, 32 * (255 - e) - 1);
    tally(bench.run(job, dump));
  }

  // abort in each stretch of the phase
  for (int after : {40, 600, 1500, 6000}) {
    Job job = job_for("abort_" + std::to_string(after), "rs_255_223_sys", pick(rng, 255, 0, 255, 32));
    job.abort_after = after;
    tally(bench.run(job, dump));
  }

  // reset in the walk, the load, the elimination and the build, then a checked job
  for (int after : {100, 700, 1800, 7000}) {
    Job job = job_for("reset_mid_" + std::to_string(after), "rs_255_223_root", pick(rng, 255, 0, 255, 32));
    job.knobs = Knobs();
    job.reset_after = after;
    bool ok = bench.run(job, dump);
    ok = bench.run(job_for("after_reset_" + std::to_string(after), "rs_64_56_root", pick(rng, 64, 0, 64, r(1, 8))),
                   dump) &&
         ok;
    tally(ok);
  }

  // random shapes and ports, back to back
  for (int i = 0; i < 40; ++i) {
    const char *name = names[r(0, 7)];
    const pen::Code &code = codes[name];
    uint32_t e = r(1, code.n - code.k + 1);
    tally(bench.run(job_for("random_" + std::to_string(i), name, pick(rng, code.n, 0, code.n, e)), dump));
  }

  // residual checks: no erasure, small and large s, s = 0, past capacity
  for (const char *name : names) {
    const pen::Code &code = codes[name];
    uint32_t rows = code.n - code.k;
    std::vector<uint32_t> counts = {0, 1, rows / 2, rows - 3, rows - 2, rows - 1, rows, rows + 1};
    for (uint32_t e : counts) {
      if (e > rows + 1 || (e == rows - 3 && rows < 3)) continue;
      Job job = job_for(std::string(name) + "_check_e" + std::to_string(e), name, pick(rng, code.n, 0, code.n, e));
      job.check = true;
      tally(bench.run(job, dump));
    }
    Job job = job_for(std::string(name) + "_check_parity", name, pick(rng, code.n, code.k, code.n, r(1, rows)));
    job.check = true;
    tally(bench.run(job, dump));
  }

  // residual checks of a systematic table whose first rows are singular
  {
    std::vector<uint8_t> erased(255, 0);
    erased[0] = erased[230] = 1;
    Job job = job_for("check_dr7_sys_0_230", "rs_255_223_sys", erased);
    job.check = true;
    tally(bench.run(job, dump));
  }

  // abort and reset in each stretch of a CHECK structure phase
  for (int after : {30, 300, 1200, 3000}) {
    Job job = job_for("check_abort_" + std::to_string(after), "rs_64_56_root", pick(rng, 64, 0, 64, r(0, 5)));
    job.check = true;
    job.abort_after = after;
    tally(bench.run(job, dump));
  }
  for (int after : {50, 400, 2000}) {
    Job job = job_for("check_reset_" + std::to_string(after), "rs_64_56_sys", pick(rng, 64, 0, 64, r(0, 5)));
    job.check = true;
    job.knobs = Knobs();
    job.reset_after = after;
    bool ok = bench.run(job, dump);
    Job next = job_for("check_after_reset_" + std::to_string(after), "rs_15_11_root", pick(rng, 15, 0, 15, r(0, 3)));
    next.check = true;
    tally(bench.run(next, dump) && ok);
  }

  // random CHECK jobs between plain ones
  for (int i = 0; i < 24; ++i) {
    const char *name = names[r(0, 7)];
    const pen::Code &code = codes[name];
    Job job = job_for("check_random_" + std::to_string(i), name,
                      pick(rng, code.n, 0, code.n, r(0, code.n - code.k + 1)));
    job.check = i % 3 != 2;
    tally(bench.run(job, dump));
  }

  // location: one, two and no wrong columns, s = 3, 22 and 32
  auto located_job = [&](const std::string &name, const std::string &code_name, uint32_t e, int kind) {
    const pen::Code &code = codes[code_name];
    Job job = job_for(name, code_name, pick(rng, code.n, 0, code.n, e));
    job.check = true;
    job.locate = kind;
    return job;
  };
  for (const char *name : {"rs_255_223_sys", "rs_255_223_root"}) {
    std::string base = std::string(name) + "_loc";
    for (uint32_t e : {29u, 10u, 0u}) {
      Job job = located_job(base + "_one_e" + std::to_string(e), name, e, LOC_SYN_ONE);
      job.loc_measure = (e != 0) && std::string(name) == "rs_255_223_sys";
      if (job.loc_measure) job.knobs = Knobs();
      tally(bench.run(job, dump));
    }
    tally(bench.run(located_job(base + "_two_e20", name, 20, LOC_SYN_TWO), dump));
    tally(bench.run(located_job(base + "_two_e29", name, 29, LOC_SYN_TWO), dump));
    tally(bench.run(located_job(base + "_zero_e12", name, 12, LOC_SYN_ZERO), dump));
  }
  for (const char *name : {"rs_40_8_sys", "rs_40_8_root"}) {
    tally(bench.run(located_job(std::string(name) + "_loc_one_e0", name, 0, LOC_SYN_ONE), dump));
    tally(bench.run(located_job(std::string(name) + "_loc_two_e5", name, 5, LOC_SYN_TWO), dump));
  }
  for (const char *name : {"rs_64_56_sys", "rs_15_11_root"}) {
    const pen::Code &code = codes[name];
    uint32_t rows = code.n - code.k;
    tally(bench.run(located_job(std::string(name) + "_loc_one_s3", name, rows - 3, LOC_SYN_ONE), dump));
    tally(bench.run(located_job(std::string(name) + "_loc_two_s3", name, rows - 3, LOC_SYN_TWO), dump));
  }
  {
    Job job = located_job("loc_syn_junk", "rs_64_56_root", 3, LOC_SYN_ONE);
    job.syn_junk = true;
    tally(bench.run(job, dump));
  }

  // two proportional columns of a systematic table
  {
    pen::Code twin = codes["rs_64_56_sys"];
    for (uint32_t i = 0; i < twin.n - twin.k; ++i) twin.h[i][41] = gf.mul(0x53, twin.h[i][17]);
    codes["rs_64_56_twin"] = twin;
    std::vector<uint8_t> erased(64, 0);
    erased[3] = erased[60] = 1;
    Job job = job_for("loc_many_twin", "rs_64_56_twin", erased);
    job.check = true;
    job.locate = LOC_SYN_ONE;
    job.wrong_seg = 41;
    job.galois = false;
    tally(bench.run(job, dump));
  }

  // flipped RAM bits during location
  for (int bits = 1; bits <= 2; ++bits) {
    for (const char *name : {"rs_255_223_sys", "rs_64_56_root"}) {
      Job job = located_job(std::string("loc_flip") + std::to_string(bits) + "_" + name, name, r(0, 5), LOC_SYN_ONE);
      job.loc_flips = bits;
      tally(bench.run(job, dump));
    }
  }

  // abort in setup, in the scan and late in the scan
  for (int after : {0, 2, 40, 900}) {
    Job job = located_job("loc_abort_" + std::to_string(after), "rs_255_223_root", 10, LOC_SYN_ONE);
    job.loc_abort_after = after;
    tally(bench.run(job, dump));
  }

  // back to back: each location follows a new structure phase
  for (int i = 0; i < 3; ++i) {
    Job job = located_job("loc_back_to_back_" + std::to_string(i), "rs_64_56_sys", r(0, 5), LOC_SYN_ONE);
    job.knobs = Knobs();
    job.readback = false;
    job.galois = false;
    tally(bench.run(job, dump));
  }

  // reset in mid-location, then a structure phase in the first cycle after it
  for (int after : {1, 30, 500}) {
    Job job = located_job("loc_reset_" + std::to_string(after), "rs_255_223_sys", 12, LOC_SYN_ONE);
    job.loc_reset_after = after;
    bool ok = bench.run(job, dump);
    Job next = located_job("loc_after_reset_" + std::to_string(after), "rs_64_56_root", r(0, 5), LOC_SYN_ONE);
    next.knobs = Knobs();
    tally(bench.run(next, dump) && ok);
  }

  // random locations between plain jobs
  for (int i = 0; i < 30; ++i) {
    const char *name = names[r(0, 7)];
    const pen::Code &code = codes[name];
    uint32_t rows = code.n - code.k;
    Job job = located_job("loc_random_" + std::to_string(i), name, r(0, rows - 3), r(LOC_SYN_ONE, LOC_SYN_ZERO));
    job.syn_junk = r(0, 3) == 0;
    tally(bench.run(job, dump));
    if (i % 4 == 3) tally(bench.run(job_for("plain_" + std::to_string(i), name, pick(rng, code.n, 0, code.n, r(1, rows))), dump));
  }

  bench.write_coverage();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
