// ============================================================================
// tb_peel.cpp : pen_peel testbench with an independent peeling model
// ============================================================================

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_peel.h"
#include "pen_ram_flip.h"
#include "verilated.h"
#ifdef PEEL_TRACE
#include "verilated_vcd_c.h"
#endif

namespace {

// ============================================================================
// Codes and the reference peeling model
// ============================================================================

constexpr int OPC_DECODE = 2;
constexpr int OPC_ENCODE = 3;
constexpr int ERASED_MAX = 4096;
constexpr int BEAT_BITS = 128;

struct Code {
  int n = 0;
  int k = 0;
  int m = 0;
  std::vector<std::vector<int>> cols;  // checks of each variable
  std::vector<std::vector<int>> rows;  // variables of each check
  int edges() const {
    int e = 0;
    for (const auto &c : cols) e += static_cast<int>(c.size());
    return e;
  }
};

void pick_checks(std::mt19937_64 &rng, int m, int degree, std::vector<int> &out) {
  std::uniform_int_distribution<int> pick(0, m - 1);
  degree = std::min(degree, m);
  while (static_cast<int>(out.size()) < degree) {
    int c = pick(rng);
    if (std::find(out.begin(), out.end(), c) == out.end()) out.push_back(c);
  }
}

// Irregular LDPC: every variable of degree 2 to 4 on random checks
Code make_ldpc(std::mt19937_64 &rng, int n, int k) {
  Code code;
  code.n = n;
  code.k = k;
  code.m = n - k;
  code.cols.resize(n);
  std::uniform_int_distribution<int> deg(2, 4);
  for (int v = 0; v < n; ++v) pick_checks(rng, code.m, deg(rng), code.cols[v]);
  code.rows.resize(code.m);
  for (int v = 0; v < n; ++v)
    for (int c : code.cols[v]) code.rows[c].push_back(v);
  return code;
}

// IRA: source columns of degree 3 to 6, parity columns as a staircase
Code make_ira(std::mt19937_64 &rng, int n, int k) {
  Code code;
  code.n = n;
  code.k = k;
  code.m = n - k;
  code.cols.resize(n);
  std::uniform_int_distribution<int> deg(3, 6);
  for (int v = 0; v < k; ++v) pick_checks(rng, code.m, deg(rng), code.cols[v]);
  for (int i = 0; i < code.m; ++i) {
    code.cols[k + i].push_back(i);
    if (i + 1 < code.m) code.cols[k + i].push_back(i + 1);
  }
  code.rows.resize(code.m);
  for (int v = 0; v < n; ++v)
    for (int c : code.cols[v]) code.rows[c].push_back(v);
  return code;
}

struct Expect {
  int erased = 0;
  int resolved_count = 0;
  std::vector<int> ordinal;
  std::vector<uint8_t> resolved;
};

// Sequential peeling to its fixpoint, written from the peeling rule alone
Expect peel_model(const Code &code, const std::vector<uint8_t> &erased) {
  Expect ex;
  ex.ordinal.assign(code.n, -1);
  ex.resolved.assign(code.n, 0);
  for (int v = 0; v < code.n; ++v)
    if (erased[v]) ex.ordinal[v] = ex.erased++;
  std::vector<int> unknown(code.m, 0);
  for (int c = 0; c < code.m; ++c)
    for (int v : code.rows[c])
      if (erased[v]) unknown[c]++;
  std::deque<int> ripple;
  for (int c = 0; c < code.m; ++c)
    if (unknown[c] == 1) ripple.push_back(c);
  while (!ripple.empty()) {
    int c = ripple.front();
    ripple.pop_front();
    if (unknown[c] != 1) continue;
    int target = -1;
    for (int v : code.rows[c])
      if (erased[v] && !ex.resolved[v]) target = v;
    ex.resolved[target] = 1;
    ex.resolved_count++;
    for (int d : code.cols[target]) {
      unknown[d]--;
      if (unknown[d] == 1) ripple.push_back(d);
    }
  }
  return ex;
}

// ============================================================================
// Bench
// ============================================================================

struct Knobs {
  int rd_ready_pct = 100;
  int rd_gap_pct = 0;
  int rd_lat = 4;
  int col_ready_pct = 100;
  int col_gap_pct = 0;
  int col_lat = 4;
  int port_pct = 100;
};

struct Job {
  std::string name;
  const Code *code = nullptr;
  bool encode = false;
  std::vector<uint8_t> erased;
  uint64_t erasure_addr = 0;
  int profile = 0;
  int err_beat = -1;     // bitmap beat answered with SLVERR
  int col_ecc_at = -1;   // lookup entry flagged uncorrectable
  int ecc_beat = -1;     // bitmap beat flagged uncorrectable
  int reset_after = -1;  // cycles after start at which reset is applied
  int chk_flips = 0;     // bits flipped in every check word once peeling starts
  int var_flips = 0;     // the same in every variable word
  bool readback_flips = false;  // flips in the record and variable RAMs after done
  bool measure = false;
  bool crc_erase = false;        // a retry: segments that failed their CRC are erased
  std::vector<int> crc_failed;   // failures reported by the data phase before the start
  Knobs knobs;
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed) {
    ctx_ = std::make_unique<VerilatedContext>();
    top_ = std::make_unique<Vtb_peel>(ctx_.get());
#ifdef PEEL_TRACE
    ctx_->traceEverOn(true);
    vcd_ = std::make_unique<VerilatedVcdC>();
    top_->trace(vcd_.get(), 99);
    vcd_->open("tb_peel.vcd");
#endif
  }

#ifdef PEEL_TRACE
  ~Bench() { vcd_->close(); }
#endif

  void args(int argc, char **argv) { ctx_->commandArgs(argc, argv); }

  void reset(int cycles) {
    top_->i_rst_n = 0;
    clear_models();
    for (int i = 0; i < cycles; ++i) {
      idle_inputs();
      top_->i_clk = 0;
      top_->eval();
      if (top_->o_rd_req_valid || top_->o_col_req_valid || top_->o_rd_rsp_ready ||
          top_->o_col_rsp_ready || top_->o_done || top_->o_rec_req_ready ||
          top_->o_var_req_ready || top_->o_rec_rsp_valid || top_->o_var_rsp_valid)
        reset_fault_ = true;
      top_->i_clk = 1;
      top_->eval();
      ctx_->timeInc(1);
    }
    top_->i_rst_n = 1;
  }

  bool run(const Job &job);
  uint64_t cycles() const { return cycle_; }

  void write_coverage() {
#if VM_COVERAGE
    ctx_->coveragep()->write("coverage.dat");
#endif
  }

 private:
  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vtb_peel> top_;
#ifdef PEEL_TRACE
  std::unique_ptr<VerilatedVcdC> vcd_;
#endif
  uint64_t cycle_ = 0;
  bool reset_fault_ = false;

  // read port model
  bool rd_active_ = false;
  bool rd_present_ = false;
  int rd_beats_ = 0;
  int rd_sent_ = 0;
  int rd_wait_ = 0;
  int rd_cmds_ = 0;
  uint64_t rd_addr_ = 0;
  std::vector<std::vector<uint32_t>> bitmap_;  // beats of four words

  // lookup port model
  std::deque<std::pair<int, uint64_t>> col_queue_;  // variable, cycle its list is ready
  std::vector<int> col_list_;
  bool col_active_ = false;
  bool col_present_ = false;
  int col_pos_ = 0;
  int col_entries_ = 0;
  std::vector<int> col_log_;
  std::vector<uint8_t> fail_store_;
  size_t peel_req_index_ = 0;
  uint64_t first_peel_cycle_ = 0;

  // data-phase reader
  std::deque<int> rec_out_, var_out_;
  int rec_next_ = 0, var_next_ = 0;
  bool rec_req_on_ = false, var_req_on_ = false;

  void dump() {
#ifdef PEEL_TRACE
    vcd_->dump(ctx_->time());
    vcd_->flush();
#endif
  }

  bool pct(int p) { return std::uniform_int_distribution<int>(0, 99)(rng_) < p; }

  void clear_models() {
    rd_active_ = rd_present_ = false;
    col_queue_.clear();
    col_active_ = col_present_ = false;
    rec_out_.clear();
    var_out_.clear();
    rec_req_on_ = var_req_on_ = false;
  }

  void idle_inputs() {
    top_->i_start = 0;
    top_->i_crc_fail_valid = 0;
    top_->i_rd_req_ready = 0;
    top_->i_rd_rsp_valid = 0;
    top_->i_col_req_ready = 0;
    top_->i_col_rsp_valid = 0;
    top_->i_rec_req_valid = 0;
    top_->i_var_req_valid = 0;
  }

  void drive(const Job &job);
  // request fields sampled before the clock edge
  uint64_t req_rd_addr_ = 0;
  int req_rd_beats_ = 0;
  int req_col_index_ = 0;
  int req_col_slot_ = 0;
  bool slot_fault_ = false;
  uint64_t ecc_ce_ = 0;
  uint64_t ecc_ue_ = 0;

  void sample_requests() {
    req_rd_addr_ = top_->o_rd_addr;
    req_rd_beats_ = top_->o_rd_beats;
    req_col_index_ = top_->o_col_index;
    req_col_slot_ = top_->o_col_slot;
  }
  void update(const Job &job, bool rd_req_fire, bool rd_rsp_fire, bool col_req_fire,
              bool col_rsp_fire, bool rec_fire, bool var_fire);
  void tick(const Job &job);
  void readback(const Job &job, int rec_len, std::vector<std::pair<int, int>> &recs,
                std::vector<uint32_t> &vars, std::vector<uint8_t> &rec_ecc,
                std::vector<uint8_t> &var_ecc, bool &timeout);
  void flip_words(const char *ram, int words, int bits) {
    int array = pen_ram_find(ram);
    if (array < 0) {
      std::printf("FAIL no RAM named %s\n", ram);
      std::exit(1);
    }
    for (int w = 0; w < words; ++w)
      for (int b = 0; b < bits; ++b) pen_ram_flip(array, w, 3 * b + 1);
  }
  uint32_t var_word() const {
    return (top_->o_var_erased << 31) | (top_->o_var_resolved << 30) |
           (top_->o_var_inactive << 29) | (top_->o_var_zero_vec << 28) |
           (static_cast<uint32_t>(top_->o_var_ordinal) << 14) | top_->o_var_rec_index;
  }
};

void Bench::drive(const Job &job) {
  const Knobs &kn = job.knobs;

  top_->i_rd_req_ready = !rd_active_ && pct(kn.rd_ready_pct);
  if (rd_active_ && !rd_present_) {
    if (rd_wait_ > 0) {
      rd_wait_--;
    } else if (!pct(kn.rd_gap_pct)) {
      rd_present_ = true;
    }
  }
  top_->i_rd_rsp_valid = rd_present_;
  if (rd_present_) {
    size_t beat = static_cast<size_t>((rd_addr_ - job.erasure_addr) / 16) + rd_sent_;
    for (int w = 0; w < 4; ++w) top_->i_rd_data[w] = beat < bitmap_.size() ? bitmap_[beat][w] : 0xdeadbeef;
    top_->i_rd_bus_error = (rd_sent_ == job.err_beat);
    top_->i_rd_ecc_error = (rd_sent_ == job.ecc_beat);
    top_->i_rd_last = (rd_sent_ == rd_beats_ - 1);
  }

  top_->i_col_req_ready = col_queue_.size() < 6 && pct(kn.col_ready_pct);
  // Lookups are pipelined: a list is ready a fixed latency after its request
  // and follows the previous list without a gap.
  if (!col_active_ && !col_queue_.empty() && cycle_ >= col_queue_.front().second) {
    int v = col_queue_.front().first;
    col_queue_.pop_front();
    col_list_ = job.code->cols[v];
    std::shuffle(col_list_.begin(), col_list_.end(), rng_);
    col_active_ = true;
    col_pos_ = 0;
  }
  if (col_active_ && !col_present_ && !pct(kn.col_gap_pct)) col_present_ = true;
  top_->i_col_rsp_valid = col_present_;
  if (col_present_) {
    bool empty = col_list_.empty();
    top_->i_col_index = empty ? 0x2aaa : col_list_[col_pos_];
    top_->i_col_empty = empty;
    top_->i_col_last = empty || col_pos_ == static_cast<int>(col_list_.size()) - 1;
    top_->i_col_ecc = (col_entries_ == job.col_ecc_at);
  }

  if (!rec_req_on_ && rec_out_.size() < 4 && rec_next_ >= 0 && pct(kn.port_pct)) rec_req_on_ = true;
  if (!var_req_on_ && var_out_.size() < 4 && var_next_ >= 0 && pct(kn.port_pct)) var_req_on_ = true;
  top_->i_rec_req_valid = rec_req_on_;
  top_->i_rec_req = rec_next_ < 0 ? 0 : rec_next_;
  top_->i_var_req_valid = var_req_on_;
  top_->i_var_req = var_next_ < 0 ? 0 : var_next_;
}

void Bench::update(const Job &job, bool rd_req_fire, bool rd_rsp_fire, bool col_req_fire,
                   bool col_rsp_fire, bool rec_fire, bool var_fire) {
  if (rd_req_fire) {
    rd_active_ = true;
    rd_addr_ = req_rd_addr_;
    rd_beats_ = req_rd_beats_;
    rd_sent_ = 0;
    rd_wait_ = job.knobs.rd_lat;
    rd_cmds_++;
  }
  if (rd_rsp_fire) {
    rd_present_ = false;
    if (++rd_sent_ == rd_beats_) rd_active_ = false;
  }
  if (col_req_fire) {
    if (col_log_.size() == peel_req_index_) first_peel_cycle_ = cycle_;
    if (req_col_slot_ != job.profile || req_col_index_ >= job.code->n) slot_fault_ = true;
    col_queue_.push_back({std::min(req_col_index_, job.code->n - 1), cycle_ + job.knobs.col_lat});
    col_log_.push_back(req_col_index_);
  }
  if (col_rsp_fire) {
    col_present_ = false;
    col_entries_++;
    if (col_list_.empty() || ++col_pos_ == static_cast<int>(col_list_.size())) col_active_ = false;
  }
  if (rec_fire) {
    rec_out_.push_back(rec_next_);
    rec_req_on_ = false;
    rec_next_ = -1;
  }
  if (var_fire) {
    var_out_.push_back(var_next_);
    var_req_on_ = false;
    var_next_ = -1;
  }
}

void Bench::tick(const Job &job) {
  drive(job);
  top_->i_clk = 0;
  top_->eval();
  bool rd_req_fire = top_->o_rd_req_valid && top_->i_rd_req_ready;
  bool rd_rsp_fire = top_->i_rd_rsp_valid && top_->o_rd_rsp_ready;
  bool col_req_fire = top_->o_col_req_valid && top_->i_col_req_ready;
  bool col_rsp_fire = top_->i_col_rsp_valid && top_->o_col_rsp_ready;
  bool rec_fire = top_->i_rec_req_valid && top_->o_rec_req_ready;
  bool var_fire = top_->i_var_req_valid && top_->o_var_req_ready;
  sample_requests();
  ecc_ce_ += top_->o_ecc_ce;
  ecc_ue_ += top_->o_ecc_ue;
  top_->i_clk = 1;
  top_->eval();
  dump();
  ctx_->timeInc(1);
  cycle_++;
  update(job, rd_req_fire, rd_rsp_fire, col_req_fire, col_rsp_fire, rec_fire, var_fire);
}

// ============================================================================
// One job
// ============================================================================

bool Bench::run(const Job &job) {
  const Code &code = *job.code;
  std::vector<std::string> errors;
  auto fail = [&](const std::string &msg) {
    if (errors.size() < 8) errors.push_back(msg);
  };

  // bitmap image, with garbage above bit n
  int beats = (code.n + BEAT_BITS - 1) / BEAT_BITS;
  bitmap_.assign(beats, std::vector<uint32_t>(4, 0));
  for (int b = 0; b < beats * BEAT_BITS; ++b) {
    bool bit = b < code.n ? job.erased[b] : pct(50);
    if (bit) bitmap_[b / BEAT_BITS][(b % BEAT_BITS) / 32] |= 1u << (b % 32);
  }

  // failed-segment store: reported failures, cleared by every first attempt
  top_->i_crc_fail_valid = 0;
  fail_store_.resize(std::max(fail_store_.size(), static_cast<size_t>(code.n)), 0);
  for (int v : job.crc_failed) {
    top_->i_crc_fail_valid = 1;
    top_->i_crc_fail_seg = v;
    tick(job);
    fail_store_[v] = 1;
  }
  top_->i_crc_fail_valid = 0;
  std::vector<uint8_t> erased_set = job.erased;
  for (int v = 0; v < code.n; ++v) {
    if (job.crc_erase && fail_store_[v]) erased_set[v] = 1;
    if (!job.crc_erase) fail_store_[v] = 0;
  }
  Expect ex = peel_model(code, erased_set);

  clear_models();
  rd_cmds_ = 0;
  slot_fault_ = false;
  ecc_ce_ = ecc_ue_ = 0;
  bool flipped = false;
  col_entries_ = 0;
  col_log_.clear();
  peel_req_index_ = static_cast<size_t>(ex.erased);
  first_peel_cycle_ = 0;
  rec_next_ = var_next_ = -1;

  // start
  int gap = std::uniform_int_distribution<int>(0, 3)(rng_);
  for (int i = 0; i < gap; ++i) tick(job);
  top_->i_opcode = job.encode ? OPC_ENCODE : OPC_DECODE;
  top_->i_profile = job.profile;
  top_->i_n = code.n;
  top_->i_k = code.k;
  top_->i_m = code.m;
  top_->i_erasure_addr = job.erasure_addr;
  top_->i_seq = static_cast<uint16_t>(rng_());
  top_->i_crc_erase = job.crc_erase;
  top_->i_start = 1;
  tick(job);
  top_->i_start = 0;
  uint64_t start = cycle_;

  // run to done
  uint64_t limit = 20000 + 40ull * (code.n + code.m + code.edges());
  bool done = false;
  while (!done && cycle_ - start < limit) {
    if (job.reset_after >= 0 && cycle_ - start == static_cast<uint64_t>(job.reset_after)) {
      reset(3);
      if (reset_fault_) {
        std::printf("FAIL %s: a valid or ready output was high in reset\n", job.name.c_str());
        return false;
      }
      std::printf("     %s: reset %d cycles after start\n", job.name.c_str(), job.reset_after);
      return true;
    }
    tick(job);
    done = top_->o_done;
    if ((job.chk_flips || job.var_flips) && !flipped && col_log_.size() > peel_req_index_) {
      if (job.chk_flips) flip_words("u_chk.", code.m, job.chk_flips);
      if (job.var_flips) flip_words("u_var.", code.n, job.var_flips);
      flipped = true;
    }
  }
  if (!done) {
    std::printf("FAIL %s: watchdog, no done after %llu cycles\n", job.name.c_str(),
                static_cast<unsigned long long>(limit));
    return false;
  }
  uint64_t phase_cycles = cycle_ - start;

  int erased = top_->o_erased;
  int resolved = top_->o_resolved;
  int rec_len = top_->o_rec_len;
  bool stalled = top_->o_stalled;
  bool cap_e = top_->o_cap_erasures;
  bool bus_error = top_->o_bus_error;
  bool ecc_error = top_->o_ecc_error;
  if (top_->o_inactivations || top_->o_rank || top_->o_cap_inact) fail("inactivation fields not zero");

  // every outstanding read and lookup must have been drained
  for (int i = 0; i < 8; ++i) tick(job);
  if (rd_active_) fail("bitmap read not drained");
  if (slot_fault_) fail("lookup with a wrong slot or an index out of range");
  if (col_active_ || !col_queue_.empty()) fail("lookups not drained");
  if (top_->o_rd_req_valid || top_->o_col_req_valid) fail("request raised after done");

  bool want_bus = job.err_beat >= 0;
  int flips = std::max(job.chk_flips, job.var_flips);
  bool want_ecc = job.col_ecc_at >= 0 || job.ecc_beat >= 0 || flips >= 2;
  if (flips && !flipped) fail("peeling never started, no flips applied");
  if (flips == 1 && ecc_ce_ == 0) fail("corrected words not counted");
  if (flips >= 2 && ecc_ue_ == 0) fail("uncorrectable words not counted");
  if (flips == 0 && (ecc_ce_ || ecc_ue_)) fail("SEC-DED events without flips");
  if (want_bus != bus_error) fail("bus_error " + std::to_string(bus_error));
  if (want_ecc != ecc_error) fail("ecc_error " + std::to_string(ecc_error));
  if (job.encode && rd_cmds_ != 0) fail("ENCODE read the erasure bitmap");
  if (!job.encode && rd_cmds_ != 1) fail("bitmap reads: " + std::to_string(rd_cmds_));
  if (!job.encode && rd_cmds_ == 1) {
    if (rd_addr_ != job.erasure_addr) fail("bitmap address");
    if (rd_beats_ != beats) fail("bitmap beats " + std::to_string(rd_beats_));
  }

  if (!want_bus && !want_ecc) {
    if (erased != ex.erased) fail("erased " + std::to_string(erased) + " expected " + std::to_string(ex.erased));
    if (resolved != ex.resolved_count)
      fail("resolved " + std::to_string(resolved) + " expected " + std::to_string(ex.resolved_count));
    if (rec_len != ex.resolved_count) fail("rec_len " + std::to_string(rec_len));
    if (stalled != (ex.resolved_count < ex.erased)) fail("stalled flag");
    if (cap_e != (ex.erased > ERASED_MAX)) fail("cap_erasures flag");

    // lookup order: erased variables in index order, then the record order
    std::vector<int> build;
    for (int v = 0; v < code.n; ++v)
      if (erased_set[v]) build.push_back(v);
    if (col_log_.size() != build.size() + static_cast<size_t>(rec_len)) {
      fail("lookup count " + std::to_string(col_log_.size()));
    } else if (!std::equal(build.begin(), build.end(), col_log_.begin())) {
      fail("build lookups not the erased variables in index order");
    }

    // One corrected word in each RAM, and one uncorrectable variable word
    int bad_var = -1, bad_rec = -1;
    if (job.readback_flips && rec_len > 0) {
      flip_words("u_queue_ram", 1, 1);
      flip_words("u_var.", 1, 1);
      bad_var = code.n - 1;
      int array = pen_ram_find("u_var.");
      pen_ram_flip(array, bad_var, 2);
      pen_ram_flip(array, bad_var, 5);
      bad_rec = rec_len - 1;
      array = pen_ram_find("u_queue_ram");
      pen_ram_flip(array, bad_rec, 0);
      pen_ram_flip(array, bad_rec, 7);
      ecc_ce_ = ecc_ue_ = 0;
    }
    std::vector<std::pair<int, int>> recs;
    std::vector<uint32_t> vars;
    std::vector<uint8_t> rec_ecc, var_ecc;
    bool timeout = false;
    readback(job, rec_len, recs, vars, rec_ecc, var_ecc, timeout);
    if (timeout) fail("data-phase readback timed out");
    for (int i = 0; i < rec_len && !timeout; ++i)
      if (rec_ecc[i] != (i == bad_rec)) fail("uncorrectable flag on record " + std::to_string(i));
    for (int v = 0; v < code.n && !timeout; ++v)
      if (var_ecc[v] != (v == bad_var)) fail("uncorrectable flag on variable " + std::to_string(v));
    if (bad_var >= 0) {
      if (ecc_ce_ < 2 || ecc_ue_ != 2) fail("readback SEC-DED counts " + std::to_string(ecc_ce_) + " " + std::to_string(ecc_ue_));
      vars[bad_var] = (erased_set[bad_var] << 31) | (ex.resolved[bad_var] << 30) | (ex.resolved[bad_var] << 28) |
                      (erased_set[bad_var] ? ex.ordinal[bad_var] << 14 : 0);
    }

    if (!timeout) {
      std::vector<int> rec_of(code.n, -1);
      for (int v = 0; v < code.n; ++v) {
        uint32_t w = vars[v];
        bool e = w >> 31, r = (w >> 30) & 1, in = (w >> 29) & 1, z = (w >> 28) & 1;
        int ord = (w >> 14) & 0x3fff, ri = w & 0x3fff;
        if (v == bad_var) {
          // value lost to the injected error: take the record index from the record
          for (int i = 0; i < rec_len; ++i)
            if (recs[i].first == v) ri = i;
        }
        if (bad_rec >= 0 && r && ri == bad_rec) {
          // the record word was lost to the injected error
          recs[bad_rec] = {v, -1};
        }
        std::string tag = "var " + std::to_string(v) + ": ";
        if (e != static_cast<bool>(erased_set[v])) { fail(tag + "erased bit"); continue; }
        if (in) fail(tag + "inactive set");
        if (r != static_cast<bool>(ex.resolved[v])) fail(tag + "resolved " + std::to_string(r));
        if (e && ord != ex.ordinal[v]) fail(tag + "ordinal " + std::to_string(ord));
        if (r) {
          if (!z) fail(tag + "zero_vec clear");
          if (ri >= rec_len) fail(tag + "record index out of range");
          else rec_of[v] = ri;
        }
      }
      for (int i = 0; i < rec_len; ++i) {
        int v = recs[i].first, c = recs[i].second;
        std::string tag = "record " + std::to_string(i) + ": ";
        if (i == bad_rec) continue;
        if (v >= code.n || c >= code.m) { fail(tag + "index out of range"); continue; }
        const auto &row = code.rows[c];
        if (std::find(row.begin(), row.end(), v) == row.end()) fail(tag + "check does not hold the variable");
        if (rec_of[v] != i) fail(tag + "variable state points elsewhere");
        for (int u : row) {
          if (u == v || !job.erased[u]) continue;
          if (rec_of[u] < 0 || rec_of[u] >= i) fail(tag + "variable " + std::to_string(u) + " not resolved earlier");
        }
        if (col_log_.size() == build.size() + static_cast<size_t>(rec_len) &&
            col_log_[build.size() + i] != v)
          fail(tag + "peel lookup out of record order");
      }
    }
  }

  if (job.measure && ex.resolved_count > 0) {
    long peel_edges = 0;
    for (int v = 0; v < code.n; ++v)
      if (ex.resolved[v]) peel_edges += static_cast<long>(code.cols[v].size()) - 1;
    uint64_t loop = start + phase_cycles - first_peel_cycle_;
    std::printf("     %s: structure phase %llu cycles, %d build edges; peeling loop %llu cycles for %ld edges, "
                "%.2f cycles per edge\n",
                job.name.c_str(), static_cast<unsigned long long>(phase_cycles),
                [&] { int e = 0; for (int v = 0; v < code.n; ++v) if (job.erased[v]) e += code.cols[v].size(); return e; }(),
                static_cast<unsigned long long>(loop), peel_edges,
                peel_edges ? static_cast<double>(loop) / peel_edges : 0.0);
  }

  if (!errors.empty()) {
    std::printf("FAIL %s\n", job.name.c_str());
    for (const auto &e : errors) std::printf("       %s\n", e.c_str());
    return false;
  }
  std::printf("pass %s: n %d erased %d resolved %d%s%s%s%s, %llu cycles\n", job.name.c_str(), code.n, erased,
              resolved, stalled ? " stalled" : "", cap_e ? " cap" : "", bus_error ? " bus_error" : "",
              ecc_error ? " ecc_error" : "", static_cast<unsigned long long>(phase_cycles));
  return true;
}

void Bench::readback(const Job &job, int rec_len, std::vector<std::pair<int, int>> &recs,
                     std::vector<uint32_t> &vars, std::vector<uint8_t> &rec_ecc,
                     std::vector<uint8_t> &var_ecc, bool &timeout) {
  const int n = job.code->n;
  recs.assign(rec_len, {-1, -1});
  vars.assign(n, 0);
  rec_ecc.assign(rec_len, 0);
  var_ecc.assign(n, 0);
  bool stray = false;
  int rec_issue = 0, var_issue = 0, rec_got = 0, var_got = 0;
  uint64_t limit = cycle_ + 20000 + 8ull * (n + rec_len);
  while ((rec_got < rec_len || var_got < n) && cycle_ < limit) {
    if (rec_next_ < 0 && rec_issue < rec_len) rec_next_ = rec_issue++;
    if (var_next_ < 0 && var_issue < n) var_next_ = var_issue++;
    // responses are registered, so they are read before the edge
    drive(job);
    top_->i_clk = 0;
    top_->eval();
    if (top_->o_rec_rsp_valid) {
      if (rec_out_.empty()) { stray = true; break; }
      int i = rec_out_.front();
      rec_out_.pop_front();
      recs[i] = {top_->o_rec_var, top_->o_rec_chk};
      rec_ecc[i] = top_->o_rec_rsp_ecc;
      rec_got++;
    }
    if (top_->o_var_rsp_valid) {
      if (var_out_.empty()) { stray = true; break; }
      int v = var_out_.front();
      var_out_.pop_front();
      vars[v] = var_word();
      var_ecc[v] = top_->o_var_rsp_ecc;
      var_got++;
    }
    ecc_ce_ += top_->o_ecc_ce;
    ecc_ue_ += top_->o_ecc_ue;
    bool rec_fire = top_->i_rec_req_valid && top_->o_rec_req_ready;
    bool var_fire = top_->i_var_req_valid && top_->o_var_req_ready;
    top_->i_clk = 1;
    top_->eval();
    dump();
    ctx_->timeInc(1);
    cycle_++;
    update(job, false, false, false, false, rec_fire, var_fire);
  }
  timeout = stray || rec_got < rec_len || var_got < n;
  rec_next_ = var_next_ = -1;
  rec_req_on_ = var_req_on_ = false;
}

Knobs random_knobs(std::mt19937_64 &rng) {
  auto r = [&](int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); };
  Knobs k;
  k.rd_ready_pct = r(20, 100);
  k.rd_gap_pct = r(0, 60);
  k.rd_lat = r(1, 30);
  k.col_ready_pct = r(20, 100);
  k.col_gap_pct = r(0, 50);
  k.col_lat = r(2, 12);
  k.port_pct = r(30, 100);
  return k;
}

std::vector<uint8_t> random_erasures(std::mt19937_64 &rng, int n, double p) {
  std::bernoulli_distribution b(p);
  std::vector<uint8_t> e(n);
  for (auto &x : e) x = b(rng);
  return e;
}

}  // namespace

// ============================================================================
// Test list
// ============================================================================

int main(int argc, char **argv) {
  constexpr uint64_t SEED = 0x5045454cull;
  std::mt19937_64 rng(SEED);
  Bench bench(SEED ^ 0x9e3779b97f4a7c15ull);
  bench.args(argc, argv);
  bench.reset(4);

  int passed = 0, failed = 0;
  auto tally = [&](bool ok) { ok ? passed++ : failed++; };
  auto r = [&](int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); };
  std::uniform_real_distribution<double> prob(0.02, 0.6);
  std::deque<Code> codes;

  auto base_job = [&](const std::string &name, const Code &code, bool encode, double p) {
    Job job;
    job.name = name;
    job.code = &code;
    job.encode = encode;
    if (encode) {
      job.erased.assign(code.n, 0);
      for (int v = code.k; v < code.n; ++v) job.erased[v] = 1;
    } else {
      job.erased = random_erasures(rng, code.n, p);
    }
    job.erasure_addr = (static_cast<uint64_t>(r(0, 0xffffff)) << 12) | (static_cast<uint64_t>(r(0, 255)) << 4);
    job.profile = r(0, 3);
    job.knobs = random_knobs(rng);
    return job;
  };

  // random decodes and encodes, back to back
  for (int i = 0; i < 120; ++i) {
    int n = r(32, 600);
    int k = std::max(1, n - r(std::max(4, n / 5), n / 2));
    bool ira = i % 2;
    codes.push_back(ira ? make_ira(rng, n, k) : make_ldpc(rng, n, k));
    bool encode = (i % 6) >= 4;
    std::string name = std::string(ira ? "ira" : "ldpc") + (encode ? "_encode_" : "_decode_") + std::to_string(i);
    tally(bench.run(base_job(name, codes.back(), encode, prob(rng))));
  }

  // corner patterns
  {
    codes.push_back(make_ira(rng, 200, 100));
    Job none = base_job("no_erasures", codes.back(), false, 0.0);
    tally(bench.run(none));
    Job all = base_job("all_erased", codes.back(), false, 1.0);
    tally(bench.run(all));
    codes.push_back(make_ldpc(rng, 32, 16));
    tally(bench.run(base_job("smallest_code", codes.back(), false, 0.3)));
    codes.push_back(make_ira(rng, 129, 64));
    tally(bench.run(base_job("bitmap_two_beats", codes.back(), false, 0.35)));
  }

  // bitmap bus error and uncorrectable words
  for (int i = 0; i < 4; ++i) {
    codes.push_back(make_ldpc(rng, r(200, 600), 100));
    Job job = base_job("bus_error_" + std::to_string(i), codes.back(), false, 0.3);
    job.err_beat = r(0, (codes.back().n - 1) / BEAT_BITS);
    tally(bench.run(job));
  }
  for (int i = 0; i < 4; ++i) {
    codes.push_back(make_ira(rng, r(200, 600), 100));
    Job job = base_job("lookup_ecc_" + std::to_string(i), codes.back(), i % 2, 0.3);
    job.col_ecc_at = r(0, 40);
    tally(bench.run(job));
  }
  {
    codes.push_back(make_ira(rng, 400, 200));
    Job job = base_job("bitmap_ecc", codes.back(), false, 0.3);
    job.ecc_beat = 1;
    tally(bench.run(job));
  }

  // SEC-DED: corrected and uncorrectable check words in mid-peel, and
  // corrected and uncorrectable words on the data-phase ports
  for (int bits = 1; bits <= 2; ++bits) {
    codes.push_back(make_ira(rng, r(300, 600), 150));
    Job job = base_job("check_ram_flip" + std::to_string(bits), codes.back(), false, 0.3);
    job.chk_flips = bits;
    tally(bench.run(job));
    codes.push_back(make_ira(rng, r(300, 600), 150));
    Job vjob = base_job("var_ram_flip" + std::to_string(bits), codes.back(), true, 0.0);
    vjob.var_flips = bits;
    tally(bench.run(vjob));
  }
  {
    codes.push_back(make_ira(rng, 300, 150));
    Job job = base_job("readback_flips", codes.back(), false, 0.3);
    job.readback_flips = true;
    tally(bench.run(job));
  }

  // reset in mid-phase, then a checked job
  for (int i = 0; i < 4; ++i) {
    codes.push_back(make_ira(rng, r(300, 600), 150));
    Job job = base_job("reset_mid_" + std::to_string(i), codes.back(), i % 2, 0.4);
    job.reset_after = r(5, 1500);
    bool ok = bench.run(job);
    Job next = base_job("after_reset_" + std::to_string(i), codes.back(), false, 0.35);
    ok = bench.run(next) && ok;
    tally(ok);
  }

  // erasure capacity: ENCODE with more than 4,096 parity segments
  {
    codes.push_back(make_ira(rng, 9000, 4500));
    tally(bench.run(base_job("cap_encode_ira", codes.back(), true, 0.0)));
    codes.push_back(make_ldpc(rng, 9000, 4500));
    tally(bench.run(base_job("cap_decode_ldpc", codes.back(), false, 0.5)));
  }

  // peeling rate with an ideal lookup port
  {
    codes.push_back(make_ira(rng, 2048, 1024));
    Job job = base_job("rate_ira_2048_decode", codes.back(), false, 0.40);
    job.knobs = Knobs();
    job.measure = true;
    tally(bench.run(job));
    codes.push_back(make_ldpc(rng, 2048, 1024));
    Job wide = base_job("rate_ldpc_2048_wide_ripple", codes.back(), false, 0.10);
    wide.knobs = Knobs();
    wide.measure = true;
    tally(bench.run(wide));
    Job enc = base_job("rate_ira_2048_encode", codes[codes.size() - 2], true, 0.0);
    enc.knobs = Knobs();
    enc.measure = true;
    tally(bench.run(enc));
  }

  // CRC retries: failed segments are erased at the intake of later attempts
  // and accumulate over the attempts of a job
  {
    codes.push_back(make_ira(rng, 300, 150));
    const Code &code = codes.back();
    Job first = base_job("crc_attempt_0", code, false, 0.15);
    tally(bench.run(first));
    std::vector<int> received;
    for (int v = 0; v < code.n; ++v)
      if (!first.erased[v]) received.push_back(v);
    std::shuffle(received.begin(), received.end(), rng);
    Job retry = first;
    retry.name = "crc_attempt_1";
    retry.crc_erase = true;
    retry.crc_failed = {received[0], received[1]};
    tally(bench.run(retry));
    Job again = first;
    again.name = "crc_attempt_2";
    again.crc_erase = true;
    again.crc_failed = {received[2]};
    tally(bench.run(again));
    Job fresh = first;
    fresh.name = "crc_next_job_clears";
    fresh.crc_failed = {received[3]};
    tally(bench.run(fresh));
    Job stale = first;
    stale.name = "crc_retry_after_clear";
    stale.crc_erase = true;
    tally(bench.run(stale));
    Job enc = base_job("crc_encode_retry", code, true, 0.0);
    tally(bench.run(enc));
    Job enc_retry = enc;
    enc_retry.name = "crc_encode_retry_1";
    enc_retry.crc_erase = true;
    enc_retry.crc_failed = {r(0, code.k - 1)};
    tally(bench.run(enc_retry));
  }

  bench.write_coverage();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
