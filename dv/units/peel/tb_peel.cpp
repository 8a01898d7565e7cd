// ============================================================================
// tb_peel.cpp : pen_peel and pen_inact testbench against the reference model
// ============================================================================

#include <algorithm>
#include <bitset>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vtb_peel.h"
#include "pen_model.h"
#include "pen_model_int.h"
#include "pen_ram_flip.h"
#include "verilated.h"
#ifdef PEEL_TRACE
#include "verilated_vcd_c.h"
#endif

namespace {

// ============================================================================
// Codes
// ============================================================================

constexpr int OPC_DECODE = 2;
constexpr int OPC_ENCODE = 3;
constexpr int OPC_RESUME = 5;
constexpr int STATE_ELIM = 1;
constexpr int STATE_ERASURES = 2;
constexpr int NO_SOURCE = 0x3fff;
constexpr int CMD_VROW = 7;
constexpr int SEG_MAX = 16384;
constexpr int ERASED_MAX = 4096;
constexpr int INACT_MAX = 128;
constexpr int BEAT_BITS = 128;
constexpr int CMD_UNIT = 0;
constexpr int CMD_TERM = 1;
constexpr int CMD_STORE = 2;
constexpr int CMD_ROW = 3;
constexpr int CMD_TEST = 4;
constexpr int CMD_LABEL = 5;
constexpr int CMD_LSEND = 6;
constexpr int LOC_NONE = 0;
constexpr int LOC_ONE = 1;
constexpr int LOC_MANY = 2;
constexpr int LS_COMPARE = 7;
constexpr int LS_SET = 8;
constexpr int ST_RESID = 8;
constexpr int LOC_STEPS = 10;

using Vec = std::bitset<INACT_MAX>;

struct Code {
  int n = 0;
  int k = 0;
  int m = 0;
  bool rs = false;
  std::vector<std::vector<int>> cols;  // checks of each variable
  std::vector<std::vector<int>> rows;  // variables of each check
  int edges() const {
    int e = 0;
    for (const auto &c : cols) e += static_cast<int>(c.size());
    return e;
  }
  void build_rows() {
    rows.assign(m, {});
    for (int v = 0; v < n; ++v)
      for (int c : cols[v]) rows[c].push_back(v);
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

// Case file of dv/tests/cases through the reference model's reader
Code load_case(const std::string &path) {
  pen::Code pc = pen::Code::load(path);
  Code code;
  code.n = static_cast<int>(pc.n);
  code.k = static_cast<int>(pc.k);
  code.m = static_cast<int>(pc.m);
  code.rs = pc.kind == pen::KIND_RS;
  code.cols.resize(code.n);
  if (!code.rs) {
    for (int v = 0; v < code.n; ++v)
      for (uint16_t c : pc.cols[v]) code.cols[v].push_back(c);
  }
  code.build_rows();
  return code;
}

// Forced inactivations: hard variables 0 to h - 1 are erased, and check j of
// the first h holds every hard variable except j. The ripple then stays empty
// until h - 2 variables are inactive. Received variables fill the rest.
Code make_forced(std::mt19937_64 &rng, int h, int extra) {
  Code code;
  code.n = h + extra;
  code.m = h + 8;
  code.k = code.n - code.m;
  code.cols.resize(code.n);
  for (int v = 0; v < h; ++v)
    for (int c = 0; c < h; ++c)
      if (c != v) code.cols[v].push_back(c);
  for (int v = h; v < code.n; ++v) pick_checks(rng, code.m, 3, code.cols[v]);
  code.build_rows();
  return code;
}

// Hazards of the check pipeline. Checks 0 and 1 are hubs: each takes one
// decrement from every variable of a run of resolutions, one resolution every
// two cycles, so every decrement reads the hub before the previous write-back.
// Each pair variable is the only erased variable of two adjacent checks, so
// the second check is popped while the edge from the first resolution is on
// its way to it. The erased variables come first, the received ones after.
Code make_hazard(std::mt19937_64 &rng, int hub_vars, int pairs) {
  Code code;
  code.m = 2 + hub_vars + 2 * pairs;
  code.n = hub_vars + pairs + code.m + 8;
  code.k = code.n - code.m;
  code.cols.resize(code.n);
  for (int i = 0; i < hub_vars; ++i) code.cols[i] = {2 + i, i < hub_vars / 2 ? 0 : 1};
  for (int j = 0; j < pairs; ++j) {
    int first = 2 + hub_vars + 2 * j;
    code.cols[hub_vars + j] = {first, first + 1};
  }
  for (int v = hub_vars + pairs; v < code.n; ++v) pick_checks(rng, code.m, 3, code.cols[v]);
  code.build_rows();
  return code;
}

pen::Code to_model(const Code &code) {
  pen::Code pc;
  pc.kind = pen::KIND_BINARY;
  pc.n = code.n;
  pc.k = code.k;
  pc.m = code.m;
  pc.cols.resize(code.n);
  for (int v = 0; v < code.n; ++v)
    for (int c : code.cols[v]) pc.cols[v].push_back(static_cast<uint16_t>(c));
  pc.build_rows();
  return pc;
}

// ============================================================================
// Expected result from the reference model
// ============================================================================

struct Expect {
  int erased = 0;
  int erased_source = 0;
  int resolved_count = 0;
  int inactivations = 0;
  int rank = 0;
  int rec_first = 0;
  int rec_len = 0;
  int lookups = 0;  // column lookups after the build
  bool cap_e = false;
  bool cap_i = false;
  bool stalled = false;
  std::vector<int> ordinal;
  std::vector<uint8_t> resolved;
  std::vector<uint8_t> inactive;
  std::vector<int> inactive_order;
};

Expect expect_of(const Code &code, const std::vector<uint8_t> &erased) {
  Expect ex;
  ex.ordinal.assign(code.n, -1);
  ex.resolved.assign(code.n, 0);
  ex.inactive.assign(code.n, 0);
  for (int v = 0; v < code.n; ++v) {
    if (erased[v]) ex.ordinal[v] = ex.erased++;
    if (erased[v] && v < code.k) ex.erased_source++;
  }
  if (code.rs) return ex;

  pen::Code pc = to_model(code);
  pen::BinaryStructure b = pen::binary_structure(pc, erased);
  pen::PeelRun run = pen::peel(pc, erased, !b.cap_erasures);
  ex.cap_e = b.cap_erasures;
  ex.cap_i = b.cap_inact;
  ex.inactivations = static_cast<int>(b.inactivations);
  ex.rank = static_cast<int>(b.rank);
  ex.rec_len = static_cast<int>(b.peeled);
  ex.rec_first = static_cast<int>(run.before_first_inact);
  ex.lookups = static_cast<int>(run.record.size() + run.inactive.size());
  for (int v = 0; v < code.n; ++v) {
    ex.resolved[v] = b.state[v] == pen::VS_DETERMINED;
    ex.resolved_count += ex.resolved[v];
  }
  for (uint32_t v : run.inactive) {
    ex.inactive[v] = 1;
    ex.inactive_order.push_back(static_cast<int>(v));
  }
  ex.stalled = ex.cap_i || (ex.cap_e && ex.rec_len < ex.erased);
  return ex;
}

// ============================================================================
// Dense elimination model, shadowing pen_dense
// ============================================================================

struct Dense {
  int cols = 0;
  int rank = 0;
  std::vector<int> col_var = std::vector<int>(INACT_MAX, -1);
  Vec pivot;
  std::vector<Vec> rows = std::vector<Vec>(INACT_MAX);
  std::deque<std::pair<int, bool>> results;  // expected test results in order
  bool dq_pending = false;
  int dq_index = 0;
  bool order_fault = false;
  std::string fault;

  void start() {
    cols = rank = 0;
    pivot.reset();
    results.clear();
    dq_pending = false;
    order_fault = false;
    fault.clear();
  }
  Vec reduce(Vec x) const {
    for (int c = 0; c < INACT_MAX; ++c)
      if (pivot[c] && x[c]) x ^= rows[c];
    return x;
  }
  void add_row(const Vec &row) {
    Vec r = reduce(row);
    if (r.none()) return;
    int p = 0;
    while (!r[p]) p++;
    for (int c = 0; c < INACT_MAX; ++c)
      if (pivot[c] && rows[c][p]) rows[c] ^= r;
    rows[p] = r;
    pivot[p] = true;
    rank++;
  }
  Vec free_mask() const {
    Vec f;
    for (int c = 0; c < cols; ++c)
      if (!pivot[c]) f[c] = true;
    return f;
  }
  bool determined(int c) const { return pivot[c] && (rows[c] & free_mask()).none(); }
};

// pen_inact and pen_dense as a RESUME phase sees them: vectors loaded by
// ordinal, VROW and TEST in order with random latency, results in order,
// queries answered in the next cycle
struct InactModel {
  struct Op {
    int op, ordinal, tag;
    uint64_t due;
  };
  struct Result {
    int tag;
    bool determined, touched;
    uint64_t due;
  };
  std::vector<Vec> vec;
  Dense dense;
  std::vector<int> src_check;
  std::deque<Op> ops;
  std::deque<Result> results;
  uint64_t last_op_due = 0, last_res_due = 0;
  bool result_driven = false;
  bool dq_pending = false;
  int dq_index = 0;
  int ready_pct = 70;
  bool err = false;
  std::vector<std::pair<int, int>> vrows, tests;
  std::vector<int> dq_log;
  std::string fault;
};

Vec wide_to_vec(const uint32_t *w) {
  Vec v;
  for (int i = 0; i < INACT_MAX; ++i)
    if ((w[i / 32] >> (i % 32)) & 1) v[i] = true;
  return v;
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
  int row_ecc_at = -1;   // row list entry flagged uncorrectable
  int ecc_beat = -1;     // bitmap beat flagged uncorrectable
  int reset_after = -1;  // cycles after start at which reset is applied
  int reset_in_elim = -1;  // cycles after the first TERM at which reset is applied
  int abort_after = -1;    // cycles after start at which i_abort is raised
  int abort_in_elim = -1;  // cycles after the first TERM at which i_abort is raised
  int stop_in_resid = -1;  // cycles into the residual steps at which i_abort or reset comes
  bool reset_in_resid = false;  // reset rather than abort there
  int chk_flips = 0;     // bits flipped in every check word once peeling starts
  int var_flips = 0;     // the same in every variable word
  int vec_flips = 0;     // the same in every coefficient word at the first TERM
  bool readback_flips = false;  // flips in the record and variable RAMs after done
  bool measure = false;
  bool check = false;    // CHECK phase: residual checks listed behind the record
  int need_forward = 0;   // decrements that must take the forwarded word
  int need_inflight = 0;  // stale pops that must meet the decrement in flight
  int need_overtake = 0;  // edges that must pass an older edge of the other bank
  bool crc_erase = false;        // a retry: segments that failed their CRC are erased
  std::vector<int> crc_failed;   // failures reported by the data phase before the start
  std::vector<int> late_fails;   // failures reported after done, then read back with i_var_failed
  std::vector<int> stale_fails;  // failing checks of the previous data phase, the last in the cycle before the start
  Knobs knobs;

  // RESUME: the state load that precedes the phase, and its image. The
  // arrival bitmap is job.erased.
  struct Resume {
    bool on = false;
    int kind = STATE_ELIM;
    int inact = 0;                      // inactive columns of an ELIM image
    std::vector<uint8_t> invalid;
    std::vector<uint8_t> open;
    std::vector<int> ordinal;           // rank in the open set
    std::vector<int> slot;              // state_slot_t of an open variable
    std::vector<Vec> vec;               // reduced vector of an open variable
    int abort_after_test = -1;          // cycles after the first TEST at which i_abort is raised
    int abort_after_vrow = -1;          // cycles after the first VROW at which i_abort is raised
    int stray_index = -1;               // extra load write amid the open entries, at n or above
    int flip_var = -1;                  // variable whose word gets two flipped bits after the load
    bool flip_fail = false;             // the same for the failed-segment words of the arrivals
    bool inact_err = false;             // pen_inact reports an uncorrectable vector at the first VROW
  } rs;

  // location phase after a CHECK structure phase
  struct Locate {
    bool on = false;
    int seg = -1;                 // received segment whose failing checks are the target
    bool zero_column = false;     // pick a received segment that no residual check sees
    bool explicit_target = false;
    std::vector<int> fail_checks; // target given as checks
    int abort_after = -1;         // cycles after i_locate at which i_abort is raised
    int reset_after = -1;         // cycles after i_locate at which reset is applied
    int lab_flips = 0;            // bits flipped in every label word as the compare starts
    int row_ecc_at = -1;          // row entry of the phase flagged uncorrectable
    std::string bad_ram;          // RAM whose words get two flipped bits at i_locate
    int expect = -1;              // required result of a directed case
  } loc;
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
          top_->o_var_req_ready || top_->o_rec_rsp_valid || top_->o_var_rsp_valid ||
          top_->o_row_req_valid || top_->o_row_rsp_ready || top_->o_cmd_fire ||
          top_->o_drow_fire || top_->o_dtest_fire || top_->o_dq_valid || top_->o_col_valid ||
          top_->o_test_valid || top_->o_dq_rsp_valid)
        reset_fault_ = true;
      top_->i_clk = 1;
      top_->eval();
      ctx_->timeInc(1);
    }
    top_->i_rst_n = 1;
  }

  bool run(const Job &job);
  bool resume(const Job &job) { return job.rs.kind == STATE_ELIM ? run_resume(job) : run(job); }
  uint64_t cycles() const { return cycle_; }
  int loc_result() const { return loc_result_; }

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

  // column lookup port model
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

  // row lookup port model
  std::deque<std::pair<int, uint64_t>> row_queue_;
  std::vector<int> row_list_;
  bool row_active_ = false;
  bool row_present_ = false;
  int row_pos_ = 0;
  int row_entries_ = 0;
  int row_lookups_ = 0;

  // dense model and command monitor
  Dense dense_;
  std::vector<uint8_t> written_;  // ordinals written in this phase
  std::vector<std::pair<int, int>> col_regs_;
  bool stale_read_ = false;
  bool unit_fault_ = false;
  int cmd_counts_[5] = {0, 0, 0, 0, 0};
  uint64_t first_term_cycle_ = 0;
  bool in_elim_ = false;

  // RESUME: harness model of pen_inact and pen_dense, and the state load
  bool model_ = false;
  InactModel im_;
  bool vs_fire_ = false;
  std::string stray_fault_;
  uint64_t first_test_cycle_ = 0;
  uint64_t first_vrow_cycle_ = 0;
  struct HeldCmd {
    bool valid = false;
    int op = 0, ordinal = 0, tag = 0;
  } held_cmd_;
  bool load_state(const Job &job);
  bool run_resume(const Job &job);

  // data-phase reader
  std::deque<int> rec_out_, var_out_;
  int rec_next_ = -1, var_next_ = -1;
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
    row_queue_.clear();
    row_active_ = row_present_ = false;
    rec_out_.clear();
    var_out_.clear();
    rec_req_on_ = var_req_on_ = false;
    dense_.start();
    held_cmd_ = HeldCmd();
  }

  void idle_inputs() {
    top_->i_start = 0;
    top_->i_abort = 0;
    top_->i_crc_fail_valid = 0;
    top_->i_locate = 0;
    top_->i_chk_fail_valid = 0;
    top_->i_rd_req_ready = 0;
    top_->i_rd_rsp_valid = 0;
    top_->i_col_req_ready = 0;
    top_->i_col_rsp_valid = 0;
    top_->i_row_req_ready = 0;
    top_->i_row_rsp_valid = 0;
    top_->i_rec_req_valid = 0;
    top_->i_var_req_valid = 0;
    top_->i_var_failed = 0;
    top_->i_vs_wr_valid = 0;
    top_->i_m_test_valid = 0;
    top_->i_m_dq_rsp_valid = 0;
  }

  void drive(const Job &job);
  // request fields sampled before the clock edge
  uint64_t req_rd_addr_ = 0;
  int req_rd_beats_ = 0;
  int req_col_index_ = 0;
  int req_col_slot_ = 0;
  int req_row_index_ = 0;
  int req_row_slot_ = 0;
  bool slot_fault_ = false;
  uint64_t ecc_ce_ = 0;
  uint64_t ecc_ue_ = 0;
  uint64_t inact_ce_ = 0;
  uint64_t inact_ue_ = 0;
  int loc_row_ecc_at_ = -1;
  int loc_result_ = -1;     // result of the last location phase
  int loc_seg_ = -1;

  // hazards of the check pipeline seen in the current job
  uint64_t hz_forward_ = 0;
  uint64_t hz_inflight_ = 0;
  uint64_t hz_overtake_ = 0;

  struct Fires {
    bool rd_req, rd_rsp, col_req, col_rsp, row_req, row_rsp, rec, var, dq, col_reg, cmd;
  };
  void sample(const Job &job, Fires &f);
  void update(const Job &job, const Fires &f);
  void tick(const Job &job);
  using Fail = std::function<void(const std::string &)>;
  void check_residual(const Job &job, const std::vector<uint8_t> &erased, const Expect &ex, int rec_len,
                      int residual, const std::vector<std::pair<int, int>> &recs, const Fail &fail);
  void locate(const Job &job, const std::vector<uint8_t> &erased, const Fail &fail);
  uint32_t peek_word(int array, int word, int bits) const {
    uint32_t w = 0;
    for (int b = 0; b < bits; ++b) w |= static_cast<uint32_t>(pen_ram_peek(array, word, b)) << b;
    return w;
  }

  // residual checks of the last CHECK phase and their matrix
  std::vector<int> res_list_;
  pen::ResidualInfo res_info_;
  uint64_t loc_cycles_ = 0;
  uint64_t loc_step_cycles_[LOC_STEPS] = {};

  void readback(const Job &job, int rec_len, std::vector<std::pair<int, int>> &recs,
                std::vector<uint32_t> &vars, std::vector<uint8_t> &rec_ecc,
                std::vector<uint8_t> &var_ecc, bool &timeout);
  // Check c is word c / 2 of bank c % 2
  void flip_checks(int checks, int bits) {
    for (int bank = 0; bank < 2; ++bank) {
      std::string name = "u_chk.g_bank[" + std::to_string(bank) + "].";
      int array = pen_ram_find(name.c_str());
      if (array < 0) {
        std::printf("FAIL no RAM named %s\n", name.c_str());
        std::exit(1);
      }
      for (int c = bank; c < checks; c += 2)
        for (int b = 0; b < bits; ++b) pen_ram_flip(array, c / 2, 3 * b + 1);
    }
  }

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

  top_->i_row_req_ready = row_queue_.size() < 6 && pct(kn.col_ready_pct);
  if (!row_active_ && !row_queue_.empty() && cycle_ >= row_queue_.front().second) {
    int c = row_queue_.front().first;
    row_queue_.pop_front();
    row_list_ = job.code->rows[c];
    std::shuffle(row_list_.begin(), row_list_.end(), rng_);
    row_active_ = true;
    row_pos_ = 0;
  }
  if (row_active_ && !row_present_ && !pct(kn.col_gap_pct)) row_present_ = true;
  top_->i_row_rsp_valid = row_present_;
  if (row_present_) {
    bool empty = row_list_.empty();
    top_->i_row_index = empty ? 0x1555 : row_list_[row_pos_];
    top_->i_row_empty = empty;
    top_->i_row_last = empty || row_pos_ == static_cast<int>(row_list_.size()) - 1;
    top_->i_row_ecc = (row_entries_ == job.row_ecc_at) || (row_entries_ == loc_row_ecc_at_);
  }

  if (model_) {
    // one operation a cycle, in order
    if (!im_.ops.empty() && im_.ops.front().due <= cycle_) {
      InactModel::Op op = im_.ops.front();
      im_.ops.pop_front();
      Vec a = op.ordinal < static_cast<int>(im_.vec.size()) ? im_.vec[op.ordinal] : Vec();
      if (op.op == CMD_VROW) {
        if (im_.dense.reduce(a).any()) im_.src_check.push_back(op.tag);
        im_.dense.add_row(a);
      } else {
        uint64_t due = std::max(im_.last_res_due + 1, cycle_ + 1 + std::uniform_int_distribution<int>(0, 2)(rng_));
        im_.last_res_due = due;
        im_.results.push_back({op.tag, im_.dense.reduce(a).none(), (a & im_.dense.pivot).any(), due});
      }
    }
    im_.result_driven = !im_.results.empty() && im_.results.front().due <= cycle_;
    top_->i_m_test_valid = im_.result_driven;
    if (im_.result_driven) {
      top_->i_m_test_tag = im_.results.front().tag;
      top_->i_m_test_determined = im_.results.front().determined;
      top_->i_m_test_touched = im_.results.front().touched;
    }
    top_->i_m_rank = im_.dense.rank;
    top_->i_m_inact_idle = im_.ops.empty() && im_.results.empty() && !top_->o_cmd_valid;
    top_->i_m_dq_rsp_valid = im_.dq_pending;
    top_->i_m_dq_src_check =
        im_.dq_index < static_cast<int>(im_.src_check.size()) ? im_.src_check[im_.dq_index] : 0;
    top_->i_m_cmd_ready = pct(im_.ready_pct);
    top_->i_m_inact_err = im_.err;
  }

  if (!rec_req_on_ && rec_out_.size() < 4 && rec_next_ >= 0 && pct(kn.port_pct)) rec_req_on_ = true;
  if (!var_req_on_ && var_out_.size() < 4 && var_next_ >= 0 && pct(kn.port_pct)) var_req_on_ = true;
  top_->i_rec_req_valid = rec_req_on_;
  top_->i_rec_req = rec_next_ < 0 ? 0 : rec_next_;
  top_->i_var_req_valid = var_req_on_;
  top_->i_var_req = var_next_ < 0 ? 0 : var_next_;
}

void Bench::sample(const Job &job, Fires &f) {
  f.rd_req = top_->o_rd_req_valid && top_->i_rd_req_ready;
  f.rd_rsp = top_->i_rd_rsp_valid && top_->o_rd_rsp_ready;
  f.col_req = top_->o_col_req_valid && top_->i_col_req_ready;
  f.col_rsp = top_->i_col_rsp_valid && top_->o_col_rsp_ready;
  f.row_req = top_->o_row_req_valid && top_->i_row_req_ready;
  f.row_rsp = top_->i_row_rsp_valid && top_->o_row_rsp_ready;
  f.rec = top_->i_rec_req_valid && top_->o_rec_req_ready;
  f.var = top_->i_var_req_valid && top_->o_var_req_ready;
  f.dq = top_->o_dq_valid;
  f.col_reg = top_->o_col_valid;
  f.cmd = top_->o_cmd_fire;
  req_rd_addr_ = top_->o_rd_addr;
  req_rd_beats_ = top_->o_rd_beats;
  req_col_index_ = top_->o_col_index;
  req_col_slot_ = top_->o_col_slot;
  req_row_index_ = top_->o_row_index;
  req_row_slot_ = top_->o_row_slot;
  vs_fire_ = top_->i_vs_wr_valid && top_->o_vs_wr_ready;
  if (model_) {
    // A command offered and not taken stays offered, unchanged
    HeldCmd now{static_cast<bool>(top_->o_cmd_valid), top_->o_cmd_op, top_->o_cmd_ordinal, top_->o_cmd_tag};
    if (held_cmd_.valid && (!now.valid || now.op != held_cmd_.op || now.ordinal != held_cmd_.ordinal ||
                            now.tag != held_cmd_.tag))
      im_.fault = "command to pen_inact withdrawn or changed before it was taken";
    held_cmd_ = now;
    held_cmd_.valid = now.valid && !f.cmd;
    if (f.cmd) {
      int op = top_->o_cmd_op, ord = top_->o_cmd_ordinal, tag = top_->o_cmd_tag;
      if (op != CMD_VROW && op != CMD_TEST) im_.fault = "command " + std::to_string(op) + " in a RESUME phase";
      if (ord >= static_cast<int>(im_.vec.size())) im_.fault = "command on an ordinal the load did not write";
      uint64_t due = std::max(im_.last_op_due, cycle_ + 1 + std::uniform_int_distribution<int>(0, 3)(rng_));
      im_.last_op_due = due;
      im_.ops.push_back({op, ord, tag, due});
      (op == CMD_VROW ? im_.vrows : im_.tests).push_back({ord, tag});
      if (op == CMD_TEST && im_.tests.size() == 1) first_test_cycle_ = cycle_;
      if (op == CMD_VROW && im_.vrows.size() == 1) first_vrow_cycle_ = cycle_;
    }
    if (f.dq) {
      im_.dq_log.push_back(top_->o_dq_index);
      dense_.dq_index = top_->o_dq_index;
    }
    if (f.col_reg) col_regs_.push_back({static_cast<int>(top_->o_col), static_cast<int>(top_->o_col_var)});
    ecc_ce_ += top_->o_ecc_ce;
    ecc_ue_ += top_->o_ecc_ue;
    return;
  }
  // pen_dense against the shadow model: rows, tests and queries
  if (top_->o_test_valid) {
    if (dense_.results.empty()) {
      dense_.fault = "test result without a test";
    } else {
      auto want = dense_.results.front();
      dense_.results.pop_front();
      if (static_cast<int>(top_->o_test_tag) != want.first || static_cast<bool>(top_->o_test_determined) != want.second)
        dense_.fault = "test result of variable " + std::to_string(want.first);
    }
  }
  if (top_->o_drow_fire) dense_.add_row(wide_to_vec(top_->o_drow.data()));
  if (top_->o_dtest_fire) {
    Vec a = wide_to_vec(top_->o_dtest_vec.data());
    dense_.results.push_back({static_cast<int>(top_->o_dtest_tag), dense_.reduce(a).none()});
  }
  if (top_->o_dq_rsp_valid) {
    int c = dense_.dq_index;
    if (!dense_.dq_pending) {
      dense_.fault = "query response without a query";
    } else if (static_cast<bool>(top_->o_dq_pivot) != static_cast<bool>(dense_.pivot[c]) ||
               static_cast<bool>(top_->o_dq_determined) != dense_.determined(c) ||
               static_cast<int>(top_->o_dq_var) != dense_.col_var[c]) {
      dense_.fault = "query response of column " + std::to_string(c);
    }
  }
  if (f.dq) dense_.dq_index = top_->o_dq_index;
  if (f.col_reg) {
    int col = top_->o_col, v = top_->o_col_var;
    if (col != dense_.cols) dense_.order_fault = true;
    dense_.col_var[col] = v;
    dense_.cols = col + 1;
    col_regs_.push_back({col, v});
  }
  if (f.cmd) {
    int op = top_->o_cmd_op, ord = top_->o_cmd_ordinal;
    if (op == CMD_UNIT && static_cast<int>(top_->o_cmd_column) != cmd_counts_[CMD_UNIT]) unit_fault_ = true;
    if (op <= CMD_TEST) cmd_counts_[op]++;
    if (op == CMD_UNIT || op == CMD_STORE) written_[ord] = 1;
    if ((op == CMD_TERM || op == CMD_TEST || op == CMD_LABEL) && !written_[ord]) stale_read_ = true;
    if (op == CMD_TERM && !in_elim_) {
      in_elim_ = true;
      first_term_cycle_ = cycle_;
    }
  }
  ecc_ce_ += top_->o_ecc_ce;
  ecc_ue_ += top_->o_ecc_ue;
  hz_forward_ += top_->o_hz_forward;
  hz_inflight_ += top_->o_hz_inflight;
  hz_overtake_ += top_->o_hz_overtake;
  inact_ce_ += top_->o_inact_ce;
  inact_ue_ += top_->o_inact_ue;
}

void Bench::update(const Job &job, const Fires &f) {
  if (f.rd_req) {
    rd_active_ = true;
    rd_addr_ = req_rd_addr_;
    rd_beats_ = req_rd_beats_;
    rd_sent_ = 0;
    rd_wait_ = job.knobs.rd_lat;
    rd_cmds_++;
  }
  if (f.rd_rsp) {
    rd_present_ = false;
    if (++rd_sent_ == rd_beats_) rd_active_ = false;
  }
  if (f.col_req) {
    if (col_log_.size() == peel_req_index_) first_peel_cycle_ = cycle_;
    if (req_col_slot_ != job.profile || req_col_index_ >= job.code->n) slot_fault_ = true;
    col_queue_.push_back({std::min(req_col_index_, job.code->n - 1), cycle_ + job.knobs.col_lat});
    col_log_.push_back(req_col_index_);
  }
  if (f.col_rsp) {
    col_present_ = false;
    col_entries_++;
    if (col_list_.empty() || ++col_pos_ == static_cast<int>(col_list_.size())) col_active_ = false;
  }
  if (f.row_req) {
    if (req_row_slot_ != job.profile || req_row_index_ >= job.code->m) slot_fault_ = true;
    row_queue_.push_back({std::min(req_row_index_, job.code->m - 1), cycle_ + job.knobs.col_lat});
    row_lookups_++;
  }
  if (f.row_rsp) {
    row_present_ = false;
    row_entries_++;
    if (row_list_.empty() || ++row_pos_ == static_cast<int>(row_list_.size())) row_active_ = false;
  }
  if (f.rec) {
    rec_out_.push_back(rec_next_);
    rec_req_on_ = false;
    rec_next_ = -1;
  }
  if (f.var) {
    var_out_.push_back(var_next_);
    var_req_on_ = false;
    var_next_ = -1;
  }

  dense_.dq_pending = f.dq;
  if (model_) {
    if (im_.result_driven) im_.results.pop_front();
    im_.result_driven = false;
    im_.dq_pending = f.dq;
    if (f.dq) im_.dq_index = dense_.dq_index;
  }
}

void Bench::tick(const Job &job) {
  drive(job);
  top_->i_clk = 0;
  top_->eval();
  Fires f;
  sample(job, f);
  top_->i_clk = 1;
  top_->eval();
  dump();
  ctx_->timeInc(1);
  cycle_++;
  update(job, f);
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
  if (job.rs.on) top_->i_n = code.n;
  fail_store_.resize(std::max(fail_store_.size(), static_cast<size_t>(code.n)), 0);
  for (int v : job.crc_failed) {
    top_->i_crc_fail_valid = 1;
    top_->i_crc_fail_seg = v;
    tick(job);
    fail_store_[v] = 1;
  }
  top_->i_crc_fail_valid = 0;
  if (job.rs.on && !load_state(job)) {
    std::printf("FAIL %s: state load not taken\n", job.name.c_str());
    return false;
  }
  // A RESUME from an ERASURES image keeps the invalid segments that did not
  // arrive, and those that failed their CRC
  std::vector<uint8_t> erased_set = job.erased;
  int used_want = 0;
  for (int v = 0; v < code.n; ++v) {
    if (job.rs.on) {
      bool failed = job.crc_erase && fail_store_[v];
      erased_set[v] = job.rs.invalid[v] && !job.erased[v];
      used_want += job.rs.invalid[v] && job.erased[v] && !failed;
    }
    if (job.crc_erase && fail_store_[v]) erased_set[v] = 1;
    if (!job.crc_erase) fail_store_[v] = 0;
  }
  Expect ex = expect_of(code, erased_set);

  clear_models();
  rd_cmds_ = 0;
  slot_fault_ = false;
  ecc_ce_ = ecc_ue_ = inact_ce_ = inact_ue_ = 0;
  hz_forward_ = hz_inflight_ = hz_overtake_ = 0;
  bool flipped = false, vec_flipped = false;
  col_entries_ = row_entries_ = row_lookups_ = 0;
  col_log_.clear();
  col_regs_.clear();
  written_.assign(ERASED_MAX, 0);
  stale_read_ = unit_fault_ = false;
  std::fill(std::begin(cmd_counts_), std::end(cmd_counts_), 0);
  in_elim_ = false;
  peel_req_index_ = static_cast<size_t>(ex.erased);
  first_peel_cycle_ = 0;
  rec_next_ = var_next_ = -1;

  // failing checks of the previous data phase, whose labels must not reach
  // the target of this phase
  for (int c : job.stale_fails) {
    top_->i_chk_fail_valid = 1;
    top_->i_chk_fail_check = c;
    tick(job);
  }
  top_->i_chk_fail_valid = 0;

  // start
  int gap = job.stale_fails.empty() ? std::uniform_int_distribution<int>(0, 3)(rng_) : 0;
  for (int i = 0; i < gap; ++i) tick(job);
  top_->i_opcode = job.rs.on ? OPC_RESUME : job.encode ? OPC_ENCODE : OPC_DECODE;
  // A DECODE sees the fields of whatever image was loaded last
  top_->i_state_kind = job.rs.on ? job.rs.kind : (pct(50) ? STATE_ELIM : STATE_ERASURES);
  top_->i_state_inact = job.rs.on ? 0 : static_cast<int>(rng_() % 129);
  top_->i_profile = job.profile;
  top_->i_n = code.n;
  top_->i_k = code.k;
  top_->i_m = code.m;
  top_->i_kind_rs = code.rs;
  top_->i_erasure_addr = job.erasure_addr;
  top_->i_seq = static_cast<uint16_t>(rng_());
  top_->i_crc_erase = job.crc_erase;
  top_->i_check = job.check;
  top_->i_start = 1;
  tick(job);
  top_->i_start = 0;
  uint64_t start = cycle_;
  uint64_t resid_cycle = 0;
  bool in_resid = false;

  // run to done
  uint64_t limit = 40000 + 60ull * (code.n + code.m + code.edges()) + 400ull * ex.inactivations * ex.inactivations;
  bool done = false;
  while (!done && cycle_ - start < limit) {
    bool reset_now = job.reset_after >= 0 && cycle_ - start == static_cast<uint64_t>(job.reset_after);
    reset_now |= job.reset_in_elim >= 0 && in_elim_ &&
                 cycle_ - first_term_cycle_ == static_cast<uint64_t>(job.reset_in_elim);
    if (!in_resid && top_->o_peel_state == ST_RESID) {
      in_resid = true;
      resid_cycle = cycle_;
    }
    bool resid_stop = job.stop_in_resid >= 0 && in_resid &&
                      cycle_ - resid_cycle >= static_cast<uint64_t>(job.stop_in_resid);
    reset_now |= resid_stop && job.reset_in_resid;
    if (reset_now) {
      reset(3);
      if (reset_fault_) {
        std::printf("FAIL %s: a valid or ready output was high in reset\n", job.name.c_str());
        return false;
      }
      std::printf("     %s: reset %llu cycles after start%s%s\n", job.name.c_str(),
                  static_cast<unsigned long long>(cycle_ - start), in_elim_ ? ", in the elimination steps" : "",
                  in_resid ? ", in the residual steps" : "");
      if (job.reset_in_elim >= 0 && !in_elim_) {
        std::printf("FAIL %s: reset before the elimination steps\n", job.name.c_str());
        return false;
      }
      return true;
    }
    top_->i_abort = (job.abort_after >= 0 && cycle_ - start >= static_cast<uint64_t>(job.abort_after)) ||
                    (job.abort_in_elim >= 0 && in_elim_ &&
                     cycle_ - first_term_cycle_ >= static_cast<uint64_t>(job.abort_in_elim)) ||
                    (resid_stop && !job.reset_in_resid);
    tick(job);
    done = top_->o_done;
    if ((job.chk_flips || job.var_flips) && !flipped && col_log_.size() > peel_req_index_) {
      if (job.chk_flips) flip_checks(code.m, job.chk_flips);
      if (job.var_flips) flip_words("u_var.", code.n, job.var_flips);
      flipped = true;
    }
    if (job.vec_flips && !vec_flipped && in_elim_) {
      flip_words("u_vec_ram", std::min(ex.erased, ERASED_MAX), job.vec_flips);
      vec_flipped = true;
    }
  }
  top_->i_abort = 0;
  if (job.stop_in_resid >= 0 && !in_resid) {
    std::printf("FAIL %s: the residual steps were not reached\n", job.name.c_str());
    return false;
  }
  if (job.reset_in_elim >= 0) {
    std::printf("FAIL %s: the elimination steps were not reached for the reset\n", job.name.c_str());
    return false;
  }
  if (!done) {
    std::printf("FAIL %s: watchdog, no done after %llu cycles\n", job.name.c_str(),
                static_cast<unsigned long long>(limit));
    return false;
  }
  uint64_t phase_cycles = cycle_ - start;

  int erased = top_->o_erased;
  int erased_source = top_->o_erased_source;
  int resolved = top_->o_resolved;
  int rec_len = top_->o_rec_len;
  int rec_first = top_->o_rec_first;
  int inact = top_->o_inactivations;
  int rank = top_->o_sum_rank;
  bool stalled = top_->o_stalled;
  bool cap_e = top_->o_cap_erasures;
  bool cap_i = top_->o_cap_inact;
  bool bus_error = top_->o_bus_error;
  bool ecc_error = top_->o_ecc_error;
  int residual = top_->o_residual;

  // every outstanding read, lookup, command and test must have been drained
  for (int i = 0; i < 8; ++i) tick(job);
  if (rd_active_) fail("bitmap read not drained");
  if (slot_fault_) fail("lookup with a wrong slot or an index out of range");
  if (col_active_ || !col_queue_.empty()) fail("column lookups not drained");
  if (row_active_ || !row_queue_.empty()) fail("row lookups not drained");
  if (!dense_.results.empty() || !top_->o_dense_idle) fail("dense rows or tests not drained");
  if (!dense_.fault.empty()) fail("pen_dense: " + dense_.fault);
  if (top_->o_rd_req_valid || top_->o_col_req_valid || top_->o_row_req_valid || top_->o_dq_valid)
    fail("request raised after done");
  if (cmd_counts_[CMD_TERM] + cmd_counts_[CMD_UNIT] > 0 && top_->o_cmd_fire) fail("command after done");
  if (stale_read_) fail("TERM or TEST of an ordinal not written in this phase");
  if (unit_fault_ || dense_.order_fault) fail("column registration out of order");

  bool aborted = job.abort_after >= 0 || job.abort_in_elim >= 0 || job.stop_in_resid >= 0;
  if (job.abort_in_elim >= 0 && !in_elim_) fail("the elimination steps were not reached for the abort");
  bool want_bus = job.err_beat >= 0;
  int flips = std::max(job.chk_flips, job.var_flips);
  bool want_ecc = job.col_ecc_at >= 0 || job.row_ecc_at >= 0 || job.ecc_beat >= 0 || flips >= 2 ||
                  job.vec_flips >= 2;
  if (flips && !flipped) fail("peeling never started, no flips applied");
  if (job.vec_flips && !vec_flipped) fail("elimination never started, no coefficient flips applied");
  if (flips == 1 && ecc_ce_ == 0) fail("corrected words not counted");
  if (flips >= 2 && ecc_ue_ == 0) fail("uncorrectable words not counted");
  if (job.vec_flips == 1 && inact_ce_ == 0) fail("corrected coefficient words not counted");
  if (job.vec_flips >= 2 && inact_ue_ == 0) fail("uncorrectable coefficient words not counted");
  if (flips == 0 && (ecc_ce_ || ecc_ue_)) fail("SEC-DED events without flips");
  if (job.vec_flips == 0 && (inact_ce_ || inact_ue_)) fail("coefficient SEC-DED events without flips");
  if (hz_forward_ < static_cast<uint64_t>(job.need_forward)) fail("too few forwarded decrements");
  if (hz_inflight_ < static_cast<uint64_t>(job.need_inflight)) fail("too few stale pops with the decrement in flight");
  if (hz_overtake_ < static_cast<uint64_t>(job.need_overtake)) fail("too few edges past the other bank");
  if (job.need_forward || job.need_inflight || job.need_overtake)
    std::printf("     %s: %llu forwarded decrements, %llu stale pops with the decrement in flight, %llu edges past "
                "the other bank\n",
                job.name.c_str(), static_cast<unsigned long long>(hz_forward_),
                static_cast<unsigned long long>(hz_inflight_), static_cast<unsigned long long>(hz_overtake_));
  if (aborted) {
    if (bus_error || ecc_error) fail("error flag after an abort");
  } else {
    if (want_bus != bus_error) fail("bus_error " + std::to_string(bus_error));
    if (want_ecc != ecc_error) fail("ecc_error " + std::to_string(ecc_error));
  }
  if (!aborted || rd_cmds_ > 0) {
    if (job.encode && rd_cmds_ != 0) fail("ENCODE read the erasure bitmap");
    if (!job.encode && rd_cmds_ != 1) fail("bitmap reads: " + std::to_string(rd_cmds_));
  }
  if (!job.encode && rd_cmds_ == 1) {
    if (rd_addr_ != job.erasure_addr) fail("bitmap address");
    if (rd_beats_ != beats) fail("bitmap beats " + std::to_string(rd_beats_));
  }

  if (!want_bus && !want_ecc && !aborted) {
    auto num = [&](const char *what, int got, int want) {
      if (got != want) fail(std::string(what) + " " + std::to_string(got) + " expected " + std::to_string(want));
    };
    num("erased", erased, ex.erased);
    num("erased_source", erased_source, ex.erased_source);
    num("resolved", resolved, ex.resolved_count);
    num("rec_len", rec_len, ex.rec_len);
    num("rec_first", rec_first, ex.rec_first);
    num("inactivations", inact, ex.inactivations);
    num("rank", rank, ex.rank);
    if (ex.inactivations > 0 && !ex.cap_i) num("rank of pen_dense", top_->o_rank, dense_.rank);
    num("cap_erasures", cap_e, ex.cap_e);
    num("cap_inact", cap_i, ex.cap_i);
    num("stalled", stalled, ex.stalled);
    num("arrivals used", top_->o_rs_used, job.rs.on ? used_want : 0);
    if (code.rs) num("lookups", static_cast<int>(col_log_.size()) + row_lookups_, 0);

    // lookup order: erased variables in index order, then peeling and inactivation
    std::vector<int> build;
    for (int v = 0; v < code.n && !code.rs; ++v)
      if (erased_set[v]) build.push_back(v);
    // A CHECK phase that keeps the iterative result after the 129th
    // inactivation adds back the column of every variable that it does not
    // resolve
    size_t rebuild = (job.check && ex.cap_i) ? static_cast<size_t>(ex.erased - ex.rec_first) : 0;
    if (col_log_.size() != build.size() + static_cast<size_t>(ex.lookups) + rebuild) {
      fail("column lookup count " + std::to_string(col_log_.size()));
    } else if (!std::equal(build.begin(), build.end(), col_log_.begin())) {
      fail("build lookups not the erased variables in index order");
    }

    // inactive columns in the model's order
    if (static_cast<int>(col_regs_.size()) != ex.inactivations) {
      fail("column registrations " + std::to_string(col_regs_.size()));
    } else {
      for (int j = 0; j < ex.inactivations; ++j)
        if (col_regs_[j].second != ex.inactive_order[j]) fail("column " + std::to_string(j) + " variable");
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
    readback(job, rec_len + (job.check ? residual : 0), recs, vars, rec_ecc, var_ecc, timeout);
    if (timeout) fail("data-phase readback timed out");
    for (int i = 0; i < rec_len && !timeout; ++i)
      if (rec_ecc[i] != (i == bad_rec)) fail("uncorrectable flag on record " + std::to_string(i));
    for (int v = 0; v < code.n && !timeout; ++v)
      if (var_ecc[v] != (v == bad_var)) fail("uncorrectable flag on variable " + std::to_string(v));
    if (bad_var >= 0 && (ecc_ce_ < 2 || ecc_ue_ != 2))
      fail("readback SEC-DED counts " + std::to_string(ecc_ce_) + " " + std::to_string(ecc_ue_));

    if (!job.check) num("residual", residual, 0);
    if (!timeout && job.check && !code.rs) check_residual(job, erased_set, ex, rec_len, residual, recs, fail);
    if (!timeout) {
      std::vector<int> column_of(code.n, -1);
      for (const auto &cv : col_regs_) column_of[cv.second] = cv.first;
      std::vector<int> rec_of(code.n, -1);
      for (int v = 0; v < code.n; ++v) {
        if (v == bad_var) continue;
        uint32_t w = vars[v];
        bool e = w >> 31, r = (w >> 30) & 1, in = (w >> 29) & 1, z = (w >> 28) & 1;
        int ord = (w >> 14) & 0x3fff, ri = w & 0x3fff;
        std::string tag = "var " + std::to_string(v) + ": ";
        if (e != static_cast<bool>(erased_set[v])) { fail(tag + "erased bit"); continue; }
        if (in != static_cast<bool>(ex.inactive[v])) fail(tag + "inactive " + std::to_string(in));
        if (r != static_cast<bool>(ex.resolved[v])) fail(tag + "resolved " + std::to_string(r));
        if (e && ord != ex.ordinal[v]) fail(tag + "ordinal " + std::to_string(ord));
        if (!e || code.rs) continue;
        if (in) {
          int j = column_of[v];
          if (j >= 0 && !ex.cap_i && z != !dense_.pivot[j]) fail(tag + "zero_vec of an inactive variable");
        } else if (ri < rec_len && (bad_rec == ri || recs[ri].first == v)) {
          rec_of[v] = ri;
          if (r && z != (ri < rec_first)) fail(tag + "zero_vec " + std::to_string(z));
        } else if (r) {
          fail(tag + "record index " + std::to_string(ri));
        }
      }
      for (int i = 0; i < rec_len; ++i) {
        int v = recs[i].first, c = recs[i].second;
        std::string tag = "record " + std::to_string(i) + ": ";
        if (i == bad_rec) continue;
        if (v >= code.n || c >= code.m) { fail(tag + "index out of range"); continue; }
        const auto &row = code.rows[c];
        if (std::find(row.begin(), row.end(), v) == row.end()) fail(tag + "check does not hold the variable");
        if (v != bad_var && rec_of[v] != i) fail(tag + "variable state points elsewhere");
        for (int u : row) {
          if (u == v || !erased_set[u] || ex.inactive[u] || u == bad_var) continue;
          if (rec_of[u] < 0 || rec_of[u] >= i) fail(tag + "variable " + std::to_string(u) + " not resolved earlier");
        }
      }
    }

    // Failures reported after the phase read back as erased with
    // i_var_failed, with the failures of earlier attempts, and every other
    // field of the word as before
    if (!timeout && !job.late_fails.empty()) {
      for (int v : job.late_fails) {
        top_->i_crc_fail_valid = 1;
        top_->i_crc_fail_seg = v;
        tick(job);
        fail_store_[v] = 1;
      }
      top_->i_crc_fail_valid = 0;
      std::vector<std::pair<int, int>> no_recs;
      std::vector<uint32_t> merged;
      std::vector<uint8_t> no_rec_ecc, merged_ecc;
      top_->i_var_failed = 1;
      readback(job, 0, no_recs, merged, no_rec_ecc, merged_ecc, timeout);
      top_->i_var_failed = 0;
      if (timeout) fail("readback with the failed segments timed out");
      for (int v = 0; v < code.n && !timeout; ++v) {
        uint32_t want = vars[v] | (fail_store_[v] ? 1u << 31 : 0u);
        if (merged[v] != want || merged_ecc[v]) fail("var " + std::to_string(v) + ": word with the failed segments");
      }
    }

    // The location phase runs last, because a reset in it clears the
    // shadow of pen_dense
    if (!timeout && job.check && !code.rs && job.loc.on && errors.empty()) locate(job, erased_set, fail);
  }

  if (job.measure) {
    long build_edges = 0, peel_edges = 0;
    for (int v = 0; v < code.n; ++v) {
      if (erased_set[v]) build_edges += static_cast<long>(code.cols[v].size());
      if (ex.resolved[v] && !ex.inactive[v]) peel_edges += static_cast<long>(code.cols[v].size()) - 1;
    }
    uint64_t loop = start + phase_cycles - first_peel_cycle_;
    std::printf("     %s: structure phase %llu cycles, %ld build edges, %d inactivations, rank %d, "
                "%d row lookups; %s %llu cycles for %ld edges, %.2f cycles per edge\n",
                job.name.c_str(), static_cast<unsigned long long>(phase_cycles), build_edges, ex.inactivations,
                ex.rank, row_lookups_, ex.inactivations ? "peeling and elimination" : "peeling loop",
                static_cast<unsigned long long>(loop), peel_edges,
                peel_edges ? static_cast<double>(loop) / peel_edges : 0.0);
  }

  if (!errors.empty()) {
    std::printf("FAIL %s: n %d erased %d resolved %d inact %d rank %d residual %d%s%s\n", job.name.c_str(), code.n,
                erased, resolved, inact, rank, residual, cap_e ? " cap_erasures" : "", cap_i ? " cap_inact" : "");
    for (const auto &e : errors) std::printf("       %s\n", e.c_str());
    return false;
  }
  std::printf("pass %s: n %d erased %d resolved %d inact %d rank %d%s%s%s%s%s%s, %llu cycles\n", job.name.c_str(),
              code.n, erased, resolved, inact, rank, stalled ? " stalled" : "", cap_e ? " cap_erasures" : "",
              cap_i ? " cap_inact" : "", bus_error ? " bus_error" : "", ecc_error ? " ecc_error" : "",
              aborted ? " aborted" : "", static_cast<unsigned long long>(phase_cycles));
  return true;
}

// ============================================================================
// RESUME
// ============================================================================

// The state load as pen_state makes it: every segment from the invalid
// bitmap, then the open variables of an ELIM image again with their
// ordinals and slots
bool Bench::load_state(const Job &job) {
  const Code &code = *job.code;
  const Job::Resume &rs = job.rs;
  std::vector<std::pair<int, uint32_t>> writes;
  for (int v = 0; v < code.n; ++v) writes.push_back({v, rs.invalid[v] ? 0xd0000000u : 0u});
  size_t stray_at = writes.size();
  if (rs.kind == STATE_ELIM) {
    for (int v = 0; v < code.n; ++v) {
      if (!rs.open[v]) continue;
      uint32_t w = 0x80000000u | (static_cast<uint32_t>(rs.ordinal[v]) << 14) | static_cast<uint32_t>(rs.slot[v]);
      writes.push_back({v, w});
    }
  }
  // A write at n or above, as a corrupted body entry gives, amid the open
  // entries. It must reach neither the variable RAM nor the failed-segment
  // store, also where the RAMs hold fewer words than an index can name.
  if (rs.stray_index >= 0) {
    stray_at += (writes.size() - stray_at) / 2;
    writes.insert(writes.begin() + static_cast<long>(stray_at), {rs.stray_index, 0x80000000u | 0x3fffu});
  }
  struct Word {
    int array, word;
    std::vector<int> bits;
  };
  std::vector<Word> watched;
  auto snapshot = [&](Word &w) {
    w.bits.clear();
    for (int b = 0; b < pen_ram_width(w.array); ++b) w.bits.push_back(pen_ram_peek(w.array, w.word, b));
  };
  top_->i_crc_erase = job.crc_erase;
  size_t next = 0;
  uint64_t limit = cycle_ + 100 + 8ull * writes.size();
  while (next < writes.size() && cycle_ < limit) {
    if (next == stray_at && rs.stray_index >= 0 && watched.empty()) {
      for (const char *ram : {"u_var.", "u_fail_ram"}) {
        int array = pen_ram_find(ram);
        watched.push_back({array, rs.stray_index % pen_ram_depth(array), {}});
        snapshot(watched.back());
      }
    }
    top_->i_vs_wr_valid = pct(85);
    top_->i_vs_wr_index = writes[next].first;
    top_->i_vs_wr = writes[next].second;
    tick(job);
    if (vs_fire_) next++;
  }
  top_->i_vs_wr_valid = 0;
  if (next < writes.size()) return false;
  for (int i = 0; i < 2; ++i) tick(job);
  for (Word &w : watched) {
    std::vector<int> before = w.bits;
    snapshot(w);
    if (w.bits != before)
      stray_fault_ = "load write at index " + std::to_string(rs.stray_index) + " reached word " +
                     std::to_string(w.word) + " of " + pen_ram_name(w.array);
  }
  if (!job.crc_erase) std::fill(fail_store_.begin(), fail_store_.begin() + code.n, 0);
  return true;
}

struct ResumeExpect {
  int used = 0, erased = 0, erased_source = 0, resolved = 0, pivots = 0, determined = 0;
  std::vector<uint8_t> used_set, x, det;
  std::vector<int> arrivals, source, tested;
  std::vector<std::pair<int, int>> touched;  // variable, determined
  std::string fault;
};

// The expected phase from the rank rule of the reference model. The
// touched bits follow the echelon rule of pen_dense on the image vectors,
// which must agree with the rank rule.
ResumeExpect resume_expect(const Code &code, const Job &job, const std::vector<uint8_t> &fail_store) {
  const Job::Resume &rs = job.rs;
  pen::Code pc = to_model(code);
  ResumeExpect ex;
  ex.used_set.assign(code.n, 0);
  ex.x.assign(code.n, 0);
  ex.det.assign(code.n, 0);
  for (int v = 0; v < code.n; ++v) {
    ex.used_set[v] = job.erased[v] && rs.invalid[v] && !(job.crc_erase && fail_store[v]);
    ex.used += ex.used_set[v];
    ex.x[v] = rs.invalid[v] && !ex.used_set[v];
  }
  pen::BinaryStructure bx = pen::binary_structure(pc, ex.x);
  for (int v = 0; v < code.n; ++v) {
    if (!ex.x[v]) continue;
    ex.det[v] = bx.ml_state[v] == pen::VS_DETERMINED;
    ex.erased++;
    ex.erased_source += v < code.k;
    ex.resolved += ex.det[v];
  }

  // An arrival adds a pivot unless the segments outside the invalid set and
  // the used open arrivals of lower index determine it
  std::vector<uint8_t> erased = rs.invalid;
  for (int v = 0; v < code.n; ++v) {
    if (!ex.used_set[v] || !rs.open[v]) continue;
    pen::BinaryStructure b = pen::binary_structure(pc, erased);
    bool adds = b.ml_state[v] != pen::VS_DETERMINED;
    ex.arrivals.push_back(v);
    ex.source.push_back(adds ? ex.pivots++ : -1);
    erased[v] = 0;
  }
  for (int v = 0; v < code.n; ++v) {
    if (!rs.open[v] || ex.used_set[v]) continue;
    ex.tested.push_back(v);
    ex.determined += ex.det[v];
  }

  Dense d;
  d.cols = rs.inact;
  for (size_t i = 0; i < ex.arrivals.size(); ++i) {
    Vec r = rs.vec[ex.arrivals[i]];
    if (d.reduce(r).any() != (ex.source[i] >= 0))
      ex.fault = "image vectors disagree with the rank rule at arrival " + std::to_string(ex.arrivals[i]);
    d.add_row(r);
  }
  for (int v : ex.tested) {
    Vec a = rs.vec[v];
    bool touched = (a & d.pivot).any();
    bool det = d.reduce(a).none();
    if (det != static_cast<bool>(ex.det[v]))
      ex.fault = "image vectors disagree with the rank rule at variable " + std::to_string(v);
    if (det && !touched) ex.fault = "variable " + std::to_string(v) + " determined and not touched";
    if (touched) ex.touched.push_back({v, det});
  }
  return ex;
}

bool Bench::run_resume(const Job &job) {
  const Code &code = *job.code;
  const Job::Resume &rs = job.rs;
  std::vector<std::string> errors;
  auto fail = [&](const std::string &msg) {
    if (errors.size() < 8) errors.push_back(msg);
  };
  auto quit = [&](const std::string &msg) {
    model_ = false;
    top_->i_model = 0;
    std::printf("FAIL %s: %s\n", job.name.c_str(), msg.c_str());
    return false;
  };

  // arrival bitmap, with garbage above bit n
  int beats = (code.n + BEAT_BITS - 1) / BEAT_BITS;
  bitmap_.assign(beats, std::vector<uint32_t>(4, 0));
  for (int b = 0; b < beats * BEAT_BITS; ++b) {
    bool bit = b < code.n ? job.erased[b] : pct(50);
    if (bit) bitmap_[b / BEAT_BITS][(b % BEAT_BITS) / 32] |= 1u << (b % 32);
  }

  // failures of an earlier attempt, or stale bits of an earlier job
  top_->i_n = code.n;
  top_->i_k = code.k;
  top_->i_m = code.m;
  fail_store_.resize(std::max(fail_store_.size(), static_cast<size_t>(code.n)), 0);
  for (int v : job.crc_failed) {
    top_->i_crc_fail_valid = 1;
    top_->i_crc_fail_seg = v;
    tick(job);
    fail_store_[v] = 1;
  }
  top_->i_crc_fail_valid = 0;

  clear_models();
  rd_cmds_ = 0;
  slot_fault_ = false;
  ecc_ce_ = ecc_ue_ = inact_ce_ = inact_ue_ = 0;
  col_entries_ = row_entries_ = row_lookups_ = 0;
  col_log_.clear();
  col_regs_.clear();
  im_ = InactModel();
  im_.ready_pct = std::max(30, job.knobs.port_pct);
  int open_count = 0;
  for (int v = 0; v < code.n; ++v) open_count += rs.open[v];
  im_.vec.assign(open_count, Vec());
  for (int v = 0; v < code.n; ++v)
    if (rs.open[v]) im_.vec[rs.ordinal[v]] = rs.vec[v];
  model_ = true;
  top_->i_model = 1;

  stray_fault_.clear();
  if (!load_state(job)) return quit("state load not taken");
  ResumeExpect ex = resume_expect(code, job, fail_store_);
  if (!ex.fault.empty()) return quit("test setup: " + ex.fault);

  // uncorrectable words after the load
  if (rs.flip_var >= 0) {
    int array = pen_ram_find("u_var.");
    pen_ram_flip(array, rs.flip_var, 2);
    pen_ram_flip(array, rs.flip_var, 5);
  }
  if (rs.flip_fail) {
    int array = pen_ram_find("u_fail_ram");
    for (int v = 0; v < code.n; ++v) {
      if (!job.erased[v]) continue;
      pen_ram_flip(array, v, 0);
      pen_ram_flip(array, v, 2);
    }
  }

  // start
  int gap = std::uniform_int_distribution<int>(0, 3)(rng_);
  for (int i = 0; i < gap; ++i) tick(job);
  top_->i_opcode = OPC_RESUME;
  top_->i_profile = job.profile;
  top_->i_n = code.n;
  top_->i_k = code.k;
  top_->i_m = code.m;
  top_->i_kind_rs = 0;
  top_->i_erasure_addr = job.erasure_addr;
  top_->i_seq = static_cast<uint16_t>(rng_());
  top_->i_crc_erase = job.crc_erase;
  top_->i_check = 0;
  top_->i_state_kind = STATE_ELIM;
  top_->i_state_inact = rs.inact;
  top_->i_start = 1;
  tick(job);
  top_->i_start = 0;
  uint64_t start = cycle_;

  uint64_t limit = 20000 + 40ull * code.n;
  bool done = false, aborted = false;
  while (!done && cycle_ - start < limit) {
    bool abort_now = (rs.abort_after_test >= 0 && !im_.tests.empty() &&
                      cycle_ - first_test_cycle_ >= static_cast<uint64_t>(rs.abort_after_test)) ||
                     (rs.abort_after_vrow >= 0 && !im_.vrows.empty() &&
                      cycle_ - first_vrow_cycle_ >= static_cast<uint64_t>(rs.abort_after_vrow)) ||
                     (job.abort_after >= 0 && cycle_ - start >= static_cast<uint64_t>(job.abort_after));
    top_->i_abort = abort_now;
    aborted |= abort_now;
    if (rs.inact_err && !im_.vrows.empty()) im_.err = true;
    tick(job);
    done = top_->o_done;
  }
  top_->i_abort = 0;
  if (!done)
    return quit("watchdog, no done after " + std::to_string(limit) + " cycles, state " +
                std::to_string(top_->o_peel_state));
  uint64_t phase_cycles = cycle_ - start;

  int erased = top_->o_erased, erased_source = top_->o_erased_source, resolved = top_->o_resolved;
  int rec_len = top_->o_rec_len, rec_first = top_->o_rec_first, inact = top_->o_inactivations;
  int rank = top_->o_sum_rank, residual = top_->o_residual;
  bool stalled = top_->o_stalled, cap_e = top_->o_cap_erasures, cap_i = top_->o_cap_inact;
  bool bus_error = top_->o_bus_error, ecc_error = top_->o_ecc_error;
  int used = top_->o_rs_used, arrivals = top_->o_rs_arrivals, pivots = top_->o_rs_new_pivots;
  int touched = top_->o_rs_touched, determined = top_->o_rs_determined;

  bool tests_left = !im_.results.empty();
  for (const auto &op : im_.ops) tests_left |= op.op == CMD_TEST;
  if (tests_left) fail("done with test results outstanding");
  if (!im_.ops.empty()) fail("done with commands left in pen_inact");
  for (int i = 0; i < 8; ++i) tick(job);
  im_.err = false;
  if (!im_.fault.empty()) fail(im_.fault);
  if (rd_active_) fail("bitmap read not drained");
  if (rd_cmds_ != 1) fail("bitmap reads: " + std::to_string(rd_cmds_));
  if (rd_cmds_ == 1 && (rd_addr_ != job.erasure_addr || rd_beats_ != beats)) fail("bitmap request");
  if (!col_log_.empty() || row_lookups_) fail("lookups in a RESUME phase");
  if (top_->o_cmd_fire || top_->o_dq_valid || top_->o_col_valid) fail("request after done");
  model_ = false;
  top_->i_model = 0;

  bool want_ecc = rs.flip_var >= 0 || rs.flip_fail || rs.inact_err;
  if (rs.abort_after_test >= 0 && !aborted) fail("the sweep was not reached for the abort");
  if (rs.abort_after_vrow >= 0 && !aborted) fail("no arrival row was sent for the abort");
  if (!stray_fault_.empty()) fail(stray_fault_);
  if (bus_error) fail("bus_error");
  if (aborted && ecc_error) fail("error flag after an abort");
  if (!aborted && want_ecc != ecc_error) fail("ecc_error " + std::to_string(ecc_error));
  if (want_ecc && ecc_ue_ == 0 && !rs.inact_err) fail("uncorrectable words not counted");

  if (!aborted && !want_ecc) {
    auto num = [&](const char *what, int got, int want) {
      if (got != want) fail(std::string(what) + " " + std::to_string(got) + " expected " + std::to_string(want));
    };
    num("erased", erased, ex.erased);
    num("erased_source", erased_source, ex.erased_source);
    num("resolved", resolved, ex.resolved);
    num("rank", rank, ex.pivots);
    num("rec_len", rec_len, 0);
    num("rec_first", rec_first, 0);
    num("inactivations", inact, 0);
    num("residual", residual, 0);
    num("cap and stalled flags", cap_e + cap_i + stalled, 0);
    num("used", used, ex.used);
    num("arrivals", arrivals, static_cast<int>(ex.arrivals.size()));
    num("new pivots", pivots, ex.pivots);
    num("touched", touched, static_cast<int>(ex.touched.size()));
    num("determined", determined, ex.determined);

    // commands, columns and queries
    num("columns", static_cast<int>(col_regs_.size()), rs.inact);
    for (size_t j = 0; j < col_regs_.size(); ++j)
      if (col_regs_[j].first != static_cast<int>(j) || col_regs_[j].second != 0) fail("column registration order");
    std::vector<std::pair<int, int>> vrows, tests;
    for (int u : ex.arrivals) vrows.push_back({rs.ordinal[u], u});
    for (int v : ex.tested) tests.push_back({rs.ordinal[v], v});
    if (im_.vrows != vrows) fail("VROW commands differ from the used open arrivals");
    if (im_.tests != tests) fail("TEST commands differ from the open variables left");
    std::vector<int> dq;
    for (int i = 0; i < ex.pivots; ++i) dq.push_back(i);
    if (im_.dq_log != dq) fail("source queries");

    // lists and variable state
    int words = static_cast<int>(ex.arrivals.size() + ex.touched.size());
    std::vector<std::pair<int, int>> recs;
    std::vector<uint32_t> vars;
    std::vector<uint8_t> rec_ecc, var_ecc;
    bool timeout = false;
    readback(job, words, recs, vars, rec_ecc, var_ecc, timeout);
    if (timeout) fail("readback timed out");
    for (int i = 0; i < words && !timeout; ++i) {
      std::pair<int, int> want;
      int a = static_cast<int>(ex.arrivals.size());
      if (i < a) {
        want = {ex.arrivals[i], ex.source[i] >= 0 ? ex.source[i] : NO_SOURCE};
      } else {
        want = ex.touched[i - a];
      }
      if (recs[i] != want || rec_ecc[i])
        fail("record word " + std::to_string(i) + " (" + std::to_string(recs[i].first) + ", " +
             std::to_string(recs[i].second) + ") expected (" + std::to_string(want.first) + ", " +
             std::to_string(want.second) + ")");
    }
    for (int v = 0; v < code.n && !timeout; ++v) {
      uint32_t w = 0;
      if (rs.open[v]) {
        w = 0x80000000u | (static_cast<uint32_t>(rs.ordinal[v]) << 14) | static_cast<uint32_t>(rs.slot[v]);
      } else if (rs.invalid[v]) {
        w = 0xd0000000u;
      }
      if (ex.used_set[v]) w &= ~0x80000000u;
      if (rs.open[v] && !ex.used_set[v] && ex.det[v]) w |= 0x40000000u;
      if (vars[v] != w || var_ecc[v]) fail("variable " + std::to_string(v) + " word " + std::to_string(vars[v]));
    }
  }

  if (!errors.empty()) {
    std::printf("FAIL %s: n %d invalid-set arrivals used %d, open arrivals %d, pivots %d, determined %d\n",
                job.name.c_str(), code.n, used, arrivals, pivots, determined);
    for (const auto &e : errors) std::printf("       %s\n", e.c_str());
    return false;
  }
  std::printf("pass %s: n %d X %d, used %d, open arrivals %d, pivots %d, tested %d, touched %d, determined %d%s%s, "
              "%llu cycles\n",
              job.name.c_str(), code.n, erased, used, arrivals, pivots, static_cast<int>(ex.tested.size()), touched,
              determined, aborted ? " aborted" : "", ecc_error ? " ecc_error" : "",
              static_cast<unsigned long long>(phase_cycles));
  return true;
}

// ============================================================================
// Residual checks of a CHECK phase
// ============================================================================

// The residual set depends on which check resolved which variable, so the
// list is judged against the reference model by its properties: its size,
// and H' in the basis of the engine's pivots, which the model builds by
// Gaussian elimination and which fails unless those pivots are independent
// and span the erased columns. Under a capacity flag the pivots are the kept
// record checks and the list is every other check that the kept result
// resolves.
void Bench::check_residual(const Job &job, const std::vector<uint8_t> &erased, const Expect &ex, int rec_len,
                           int residual, const std::vector<std::pair<int, int>> &recs, const Fail &fail) {
  const Code &code = *job.code;
  pen::Code pc = to_model(code);
  bool cap = ex.cap_e || ex.cap_i;
  auto num = [&](const char *what, long got, long want) {
    if (got != want) fail(std::string(what) + " " + std::to_string(got) + " expected " + std::to_string(want));
  };
  res_list_.clear();
  std::vector<uint8_t> listed(code.m, 0);
  for (int i = rec_len; i < rec_len + residual; ++i) {
    int v = recs[i].first, c = recs[i].second;
    if (v != 0 || c >= code.m || (!res_list_.empty() && c <= res_list_.back())) {
      fail("residual list entry " + std::to_string(i - rec_len) + " (" + std::to_string(v) + ", " +
           std::to_string(c) + ")");
      return;
    }
    res_list_.push_back(c);
    listed[c] = 1;
  }

  pen::ResidualInfo own = pen::residual_info(pc, erased, cap);
  num("residual", residual, own.count);

  std::vector<uint32_t> pivots;
  if (cap) {
    for (int i = 0; i < rec_len; ++i) pivots.push_back(static_cast<uint32_t>(recs[i].second));
  } else {
    for (int c = 0; c < code.m; ++c)
      if (!listed[c]) pivots.push_back(static_cast<uint32_t>(c));
  }
  try {
    res_info_ = pen::residual_info_pivots(pc, erased, cap, pivots);
  } catch (const std::exception &e) {
    fail(std::string("pivots of the engine: ") + e.what());
    res_info_ = pen::ResidualInfo();
    return;
  }
  std::vector<int> rows;
  for (const auto &row : res_info_.rows) rows.push_back(static_cast<int>(row.check));
  if (rows != res_list_) fail("residual list differs from the checks left by the engine's pivots");
  if (res_info_.detectable != own.detectable || res_info_.locatable != own.locatable)
    fail("detectable or locatable segments depend on the pivots");
}

// ============================================================================
// Location phase
// ============================================================================

// The target is the failing set of one received segment. The expected label
// sums come from the explicit rows of H', and the result from the received
// segments whose label sum equals the target. A segment is expected alone
// exactly when no other received column of H' equals its own.
void Bench::locate(const Job &job, const std::vector<uint8_t> &erased, const Fail &fail) {
  const Code &code = *job.code;
  const Job::Locate &lc = job.loc;
  const auto &col = res_info_.columns;

  // target
  int seg = lc.seg;
  std::vector<int> fails;
  if (lc.explicit_target) {
    fails = lc.fail_checks;
  } else {
    if (seg < 0) {
      std::vector<int> pick;
      for (int j = 0; j < code.n; ++j)
        if (!erased[j] && col[j].empty() == lc.zero_column) pick.push_back(j);
      if (pick.empty()) {
        for (int j = 0; j < code.n; ++j)
          if (!erased[j]) pick.push_back(j);
        std::printf("     %s: no received segment with a %s column of H', target of segment taken from all\n",
                    job.name.c_str(), lc.zero_column ? "zero" : "non-zero");
      }
      if (pick.empty()) {
        std::printf("     %s: every segment erased, no location\n", job.name.c_str());
        return;
      }
      seg = pick[std::uniform_int_distribution<size_t>(0, pick.size() - 1)(rng_)];
    }
    for (int r : col[seg]) fails.push_back(res_list_[r]);
  }
  uint32_t target = 0;
  for (int c : fails) target ^= pen::check_label(static_cast<uint32_t>(c));
  std::vector<int> matches, same;
  for (int j = 0; j < code.n; ++j) {
    if (erased[j]) continue;
    if (target != 0 && res_info_.mu[j] == target) matches.push_back(j);
    if (seg >= 0 && !col[seg].empty() && col[j] == col[seg]) same.push_back(j);
  }
  int want = matches.empty() ? LOC_NONE : matches.size() == 1 ? LOC_ONE : LOC_MANY;
  if (!lc.explicit_target && matches != same)
    std::printf("     %s: label sums of different columns collide, the label result is expected\n",
                job.name.c_str());
  if (lc.expect >= 0 && lc.expect != want) {
    fail("directed case expects result " + std::to_string(lc.expect) + ", H' gives " + std::to_string(want));
    return;
  }

  // failing checks of the data phase, then the location phase
  for (int c : fails) {
    top_->i_chk_fail_valid = 1;
    top_->i_chk_fail_check = c;
    tick(job);
    top_->i_chk_fail_valid = 0;
    int gap = std::uniform_int_distribution<int>(0, 2)(rng_);
    for (int i = 0; i < gap; ++i) tick(job);
  }
  for (int i = 0; i < 4; ++i) tick(job);
  uint64_t ce_before = ecc_ce_, ue_before = ecc_ue_;
  int row_base = row_entries_;
  const int held[] = {top_->o_erased, top_->o_resolved, top_->o_rec_len, top_->o_rec_first, top_->o_inactivations,
                      top_->o_sum_rank, top_->o_residual, top_->o_stalled, top_->o_cap_inact, top_->o_ecc_error};
  loc_row_ecc_at_ = lc.row_ecc_at >= 0 ? row_base + lc.row_ecc_at : -1;
  std::fill(std::begin(loc_step_cycles_), std::end(loc_step_cycles_), 0);
  if (!lc.bad_ram.empty()) {
    bool rec = lc.bad_ram == "u_queue_ram";
    flip_words(lc.bad_ram.c_str(), rec ? top_->o_rec_len + top_->o_residual : code.n, 2);
  }
  bool marked = false;
  top_->i_locate = 1;
  tick(job);
  top_->i_locate = 0;
  uint64_t start = cycle_;
  uint64_t limit = 20000 + 40ull * (code.n + code.m + code.edges());
  bool done = false, flipped = false;
  while (!done && cycle_ - start < limit) {
    if (lc.reset_after >= 0 && cycle_ - start == static_cast<uint64_t>(lc.reset_after)) {
      reset(3);
      loc_row_ecc_at_ = -1;
      if (reset_fault_) fail("a valid or ready output was high in reset");
      std::printf("     %s: reset %llu cycles after i_locate\n", job.name.c_str(),
                  static_cast<unsigned long long>(cycle_ - start));
      loc_result_ = -1;
      return;
    }
    if (lc.lab_flips && !flipped && top_->o_loc_step == LS_COMPARE) {
      flip_words("u_lram", code.n, lc.lab_flips);
      flipped = true;
    }
    top_->i_abort = lc.abort_after >= 0 && cycle_ - start >= static_cast<uint64_t>(lc.abort_after);
    marked |= top_->o_loc_step == LS_SET;
    loc_step_cycles_[top_->o_loc_step % LOC_STEPS]++;
    tick(job);
    done = top_->o_done;
  }
  top_->i_abort = 0;
  loc_row_ecc_at_ = -1;
  loc_cycles_ = cycle_ - start;
  if (!done) {
    fail("location watchdog, no done after " + std::to_string(limit) + " cycles");
    return;
  }
  int got = top_->o_loc_match, got_seg = top_->o_loc_seg;
  bool got_ecc = top_->o_loc_ecc;
  loc_result_ = got;
  loc_seg_ = got_seg;

  // drained and quiet
  for (int i = 0; i < 8; ++i) tick(job);
  if (row_active_ || !row_queue_.empty()) fail("location row lookups not drained");
  if (top_->o_row_req_valid || top_->o_dq_valid || top_->o_cmd_fire) fail("request raised after the location phase");
  if (!top_->o_rec_req_ready || !top_->o_var_req_ready) fail("data-phase ports not ready after the location phase");
  if (!dense_.fault.empty()) fail("pen_dense in location: " + dense_.fault);
  if (stale_read_) fail("LABEL of an ordinal not written in this phase");
  if (top_->o_loc_match != got || top_->o_loc_seg != got_seg) fail("location result not held after done");
  const int after[] = {top_->o_erased, top_->o_resolved, top_->o_rec_len, top_->o_rec_first, top_->o_inactivations,
                       top_->o_sum_rank, top_->o_residual, top_->o_stalled, top_->o_cap_inact, top_->o_ecc_error};
  if (!std::equal(std::begin(held), std::end(held), std::begin(after)))
    fail("structure-phase result changed by the location phase");

  // An abort that meets the mark of the segment still reports it
  bool aborted = lc.abort_after >= 0 && !marked;
  bool want_ecc = lc.lab_flips >= 2 || lc.row_ecc_at >= 0 || !lc.bad_ram.empty();
  if (lc.lab_flips && !flipped) fail("the compare never started, no label flips applied");
  if (lc.lab_flips == 1 && ecc_ce_ == ce_before) fail("corrected label words not counted");
  if (lc.lab_flips >= 2 && ecc_ue_ == ue_before) fail("uncorrectable label words not counted");
  if (aborted || want_ecc) {
    if (got != LOC_NONE) fail("result " + std::to_string(got) + " after an abort or error");
    if (got_ecc != (want_ecc && !aborted)) fail("ecc_error " + std::to_string(got_ecc));
  } else {
    if (got_ecc) fail("ecc_error without a fault");
    if (got != want) fail("result " + std::to_string(got) + " expected " + std::to_string(want));
    if (want == LOC_ONE && got_seg != matches[0])
      fail("segment " + std::to_string(got_seg) + " expected " + std::to_string(matches[0]));

    // every received word of the label RAM holds its label sum
    if (!lc.lab_flips) {
      int array = pen_ram_find("u_lram");
      int bad = 0;
      for (int j = 0; j < code.n && array >= 0; ++j)
        if (!erased[j] && peek_word(array, j, 32) != res_info_.mu[j]) bad++;
      if (array < 0) fail("no label RAM found");
      if (bad) fail(std::to_string(bad) + " label sums differ from H'");
    }
  }
  if (got == LOC_ONE) fail_store_[got_seg] = 1;
  int fail_ram = pen_ram_find("u_fail_ram");
  for (int j = 0; j < code.n && fail_ram >= 0; ++j)
    if (pen_ram_peek(fail_ram, j, 0) != fail_store_[j]) {
      fail("failed-segment bit of segment " + std::to_string(j));
      break;
    }

  std::printf("     %s: location %s%s, %zu failing checks, %zu residual, %llu cycles (clear and residual rows "
              "%llu, labels %llu, sources %llu, record walk %llu, compare %llu)\n",
              job.name.c_str(), got == LOC_ONE ? "one" : got == LOC_MANY ? "many" : "none",
              got == LOC_ONE ? (" segment " + std::to_string(got_seg)).c_str() : "", fails.size(),
              res_list_.size(), static_cast<unsigned long long>(loc_cycles_),
              static_cast<unsigned long long>(loc_step_cycles_[1]),
              static_cast<unsigned long long>(loc_step_cycles_[2] + loc_step_cycles_[3] + loc_step_cycles_[4]),
              static_cast<unsigned long long>(loc_step_cycles_[5]),
              static_cast<unsigned long long>(loc_step_cycles_[6]),
              static_cast<unsigned long long>(loc_step_cycles_[7] + loc_step_cycles_[8]));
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
    Fires f{};
    f.rec = rec_fire;
    f.var = var_fire;
    update(job, f);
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

bool pct_rand(std::mt19937_64 &rng, int p) { return std::uniform_int_distribution<int>(0, 99)(rng) < p; }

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

  const char *cases_arg = Verilated::commandArgsPlusMatch("cases=");
  std::string cases = (cases_arg && *cases_arg) ? std::string(cases_arg).substr(7) : "";
  if (cases.empty()) {
    std::printf("FAIL no +cases= folder given\n");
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

  auto load = [&](const std::string &file) -> const Code * {
    try {
      codes.push_back(load_case(cases + "/" + file));
    } catch (const std::exception &e) {
      std::printf("FAIL case file: %s\n", e.what());
      failed++;
      return nullptr;
    }
    return &codes.back();
  };

  // ELIM image of a random erasure pattern within capacity: the open set is
  // the undetermined erased set, and the vector of an open variable is its
  // bits in the null vectors of the erased columns, one free column each,
  // placed on random inactive columns. Some determined parity segments stay
  // invalid, as after a DECODE without RESTORE_PARITY.
  auto elim_image = [&](Job &job, double p) {
    const Code &code = *job.code;
    pen::Code pc = to_model(code);
    for (int tries = 0; tries < 400; ++tries) {
      std::vector<uint8_t> e = random_erasures(rng, code.n, p);
      pen::BinaryStructure b = pen::binary_structure(pc, e);
      if (b.cap_erasures || b.cap_inact) continue;
      std::vector<std::vector<uint32_t>> basis = pen::gf2_null_space(pc, e);
      if (basis.empty() || basis.size() > 120) continue;
      Job::Resume &rs = job.rs;
      rs = Job::Resume();
      rs.on = true;
      rs.kind = STATE_ELIM;
      rs.inact = std::min(INACT_MAX, static_cast<int>(basis.size()) + r(0, 3));
      rs.open.assign(code.n, 0);
      rs.invalid.assign(code.n, 0);
      rs.ordinal.assign(code.n, -1);
      rs.slot.assign(code.n, 0);
      rs.vec.assign(code.n, Vec());
      std::vector<int> cols(rs.inact);
      for (int j = 0; j < rs.inact; ++j) cols[j] = j;
      std::shuffle(cols.begin(), cols.end(), rng);
      for (size_t f = 0; f < basis.size(); ++f) {
        for (uint32_t v : basis[f]) {
          rs.vec[v][cols[f]] = true;
          rs.open[v] = 1;
        }
      }
      int ord = 0;
      for (int v = 0; v < code.n; ++v) {
        if (rs.open[v] != (e[v] && b.ml_state[v] != pen::VS_DETERMINED)) {
          std::printf("FAIL test setup: null space and rank rule disagree on variable %d\n", v);
          return false;
        }
        if (rs.open[v]) {
          rs.ordinal[v] = ord++;
          rs.slot[v] = (r(0, 2) << 12) | r(0, 4095);
        }
        rs.invalid[v] = rs.open[v] || (e[v] && v >= code.k && pct_rand(rng, 60));
      }
      return true;
    }
    std::printf("FAIL test setup: no ELIM image found\n");
    return false;
  };

  // Arrivals drawn from the open set, the invalid segments that are not
  // open, and the segments outside the invalid set
  auto arrive = [&](Job &job, int from_open, int from_invalid, int from_outside) {
    const Code &code = *job.code;
    std::vector<int> open, invalid, outside;
    for (int v = 0; v < code.n; ++v) {
      if (job.rs.kind == STATE_ELIM && job.rs.open[v]) {
        open.push_back(v);
      } else if (job.rs.invalid[v]) {
        invalid.push_back(v);
      } else {
        outside.push_back(v);
      }
    }
    job.erased.assign(code.n, 0);
    auto take = [&](std::vector<int> &from, int count) {
      std::shuffle(from.begin(), from.end(), rng);
      for (int i = 0; i < count && i < static_cast<int>(from.size()); ++i) job.erased[from[i]] = 1;
    };
    take(open, from_open);
    take(invalid, from_invalid);
    take(outside, from_outside);
    std::vector<int> list;
    for (int v = 0; v < code.n; ++v)
      if (job.erased[v]) list.push_back(v);
    return list;
  };

  auto resume_job = [&](const std::string &name, const Code &code) {
    Job job = base_job(name, code, false, 0.0);
    return job;
  };

  // Stops of an ELIM RESUME with pen_inact often not ready, so that a
  // command is on offer when the stop comes, then load writes at n or above
  auto resume_stops = [&](const Code &code, const std::string &prefix) {
    Job job = resume_job(prefix + "resume_elim_stops", code);
    if (!elim_image(job, 0.52)) {
      tally(false);
      return;
    }
    int open = 0;
    for (int v = 0; v < code.n; ++v) open += job.rs.open[v];
    arrive(job, std::max(1, open * 6 / 10), 1, 1);
    job.knobs.port_pct = 30;
    for (int after : {0, 1, 2, 4, 7, 12}) {
      Job a = job;
      a.name = prefix + "resume_elim_abort_vrow_" + std::to_string(after);
      a.rs.abort_after_vrow = after;
      tally(bench.resume(a));
    }
    for (int after : {0, 20, 60, 150, 300, 500, 800}) {
      Job a = job;
      a.name = prefix + "resume_elim_abort_at_" + std::to_string(after);
      a.abort_after = after;
      tally(bench.resume(a));
    }
    job.name = prefix + "resume_elim_after_aborts";
    tally(bench.resume(job));

    // Bit 13 of the index set above a variable that is not open, which
    // lands past n in a full-size RAM and on the variable itself in one of
    // 1,024 words
    for (int invalid = 0; invalid < 2; ++invalid) {
      Job a = job;
      a.name = prefix + "resume_elim_load_index_" + (invalid ? "invalid" : "outside");
      int v = -1;
      for (int u = r(0, code.n / 2); u < code.n - 2 && v < 0; ++u)
        if (!a.rs.open[u] && static_cast<bool>(a.rs.invalid[u]) == static_cast<bool>(invalid)) v = u;
      if (v < 0) {
        std::printf("FAIL %s: test setup, no variable found\n", a.name.c_str());
        tally(false);
        continue;
      }
      a.rs.stray_index = v | 0x2000;
      tally(bench.resume(a));
    }
  };

  // A reduced-size build runs the RESUME cases alone, with codes that fit
  if (pen_ram_depth(pen_ram_find("u_var.")) < SEG_MAX) {
    std::deque<Code> small;
    for (int i = 0; i < 3; ++i) {
      int n = r(160, 520);
      small.push_back(i % 2 ? make_ira(rng, n, n / 2) : make_ldpc(rng, n, n / 2));
    }
    for (int i = 0; i < 3; ++i) {
      Job job = resume_job("reduced_resume_elim_" + std::to_string(i), small[i]);
      if (!elim_image(job, 0.5)) {
        tally(false);
        continue;
      }
      arrive(job, r(1, 10), r(0, 2), r(0, 3));
      tally(bench.resume(job));
    }
    resume_stops(small[2], "reduced_");
    tally(bench.run(base_job("reduced_decode_after_resume", small[1], false, 0.45)));
    bench.write_coverage();
    std::printf("%d passed, %d failed\n", passed, failed);
    return failed ? 1 : 0;
  }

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

  // the project's codes, up to beyond capacity
  {
    const char *files[] = {"ira_32_16.code",    "ira_128_64.code",  "ira_256_128.code", "ldpc_irr_96.code",
                           "ldpc_irr_384.code", "ldpc_reg_64.code", "ldpc_reg_256.code"};
    const double ps[] = {0.2, 0.35, 0.45, 0.5, 0.55, 0.7};
    for (const char *f : files) {
      const Code *code = load(f);
      if (!code) continue;
      for (double p : ps) {
        std::string name = std::string(f).substr(0, std::string(f).find('.')) + "_p" + std::to_string(int(p * 100));
        tally(bench.run(base_job(name, *code, false, p)));
      }
    }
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

  // rank-deficient patterns: every parity and some sources erased, so the
  // erased columns exceed the checks
  for (int i = 0; i < 4; ++i) {
    codes.push_back(i % 2 ? make_ira(rng, r(100, 300), 60) : make_ldpc(rng, r(100, 300), 60));
    const Code &code = codes.back();
    Job job = base_job("rank_deficient_" + std::to_string(i), code, false, 0.0);
    for (int v = 0; v < code.n; ++v) job.erased[v] = v >= code.k || pct_rand(rng, 20);
    Expect ex = expect_of(code, job.erased);
    if (ex.inactivations == 0 || ex.rank >= ex.inactivations) {
      std::printf("FAIL %s: pattern is not rank deficient (inact %d rank %d)\n", job.name.c_str(),
                  ex.inactivations, ex.rank);
      failed++;
      continue;
    }
    tally(bench.run(job));
  }

  // forced inactivations: exactly 128, and one more than the capacity
  for (int hard : {130, 131, 40}) {
    codes.push_back(make_forced(rng, hard, 60));
    const Code &code = codes.back();
    Job job = base_job("forced_inact_" + std::to_string(hard - 2), code, false, 0.0);
    for (int v = 0; v < code.n; ++v) job.erased[v] = v < hard;
    Expect ex = expect_of(code, job.erased);
    int want = std::min(hard - 2, INACT_MAX);
    if (ex.inactivations != want || ex.cap_i != (hard - 2 > INACT_MAX)) {
      std::printf("FAIL %s: construction gives %d inactivations\n", job.name.c_str(), ex.inactivations);
      failed++;
      continue;
    }
    tally(bench.run(job));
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
    codes.push_back(make_forced(rng, 50, 40));
    Job row = base_job("row_lookup_ecc", codes.back(), false, 0.0);
    for (int v = 0; v < codes.back().n; ++v) row.erased[v] = v < 50;
    row.row_ecc_at = r(0, 60);
    tally(bench.run(row));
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

  // coefficient RAM: one flipped bit a word is corrected, two fail the phase
  for (int bits = 1; bits <= 2; ++bits) {
    codes.push_back(make_ldpc(rng, 400, 200));
    Job job = base_job("coef_ram_flip" + std::to_string(bits), codes.back(), false, 0.48);
    job.vec_flips = bits;
    tally(bench.run(job));
    Job next = base_job("after_coef_flip" + std::to_string(bits), codes.back(), false, 0.46);
    tally(bench.run(next));
  }

  // back-to-back phases: a long elimination leaves vectors that the next
  // phase must never read
  {
    codes.push_back(make_ldpc(rng, 600, 300));
    const Code &code = codes.back();
    tally(bench.run(base_job("stale_vectors_0", code, false, 0.52)));
    tally(bench.run(base_job("stale_vectors_1", code, false, 0.30)));
    tally(bench.run(base_job("stale_vectors_2", code, false, 0.47)));
  }

  // reset in mid-phase and in the elimination steps, then a checked job
  for (int i = 0; i < 6; ++i) {
    if (i < 3) {
      codes.push_back(make_ira(rng, r(300, 600), 150));
    } else {
      int n = r(300, 500);
      codes.push_back(make_ldpc(rng, n, n / 2));
    }
    Job job = base_job("reset_mid_" + std::to_string(i), codes.back(), i % 2, 0.4);
    if (i < 3) {
      job.reset_after = r(5, 1500);
    } else {
      // a pattern that needs inactivation, so the elimination steps run
      job.encode = false;
      do {
        job.erased = random_erasures(rng, codes.back().n, 0.47);
      } while (expect_of(codes.back(), job.erased).inactivations < 4);
      job.reset_in_elim = r(0, 60);
    }
    bool ok = bench.run(job);
    Job next = base_job("after_reset_" + std::to_string(i), codes.back(), false, 0.45);
    ok = bench.run(next) && ok;
    tally(ok);
  }

  // abort at random points, then a checked job
  for (int i = 0; i < 4; ++i) {
    codes.push_back(make_ldpc(rng, r(300, 500), 200));
    Job job = base_job("abort_" + std::to_string(i), codes.back(), false, 0.47);
    job.abort_after = r(2, 3000);
    bool ok = bench.run(job);
    Job next = base_job("after_abort_" + std::to_string(i), codes.back(), false, 0.45);
    ok = bench.run(next) && ok;
    tally(ok);
  }

  // abort in the elimination steps, then a checked job
  for (int i = 0; i < 3; ++i) {
    int n = r(300, 500);
    codes.push_back(make_ldpc(rng, n, n / 2));
    Job job = base_job("abort_elim_" + std::to_string(i), codes.back(), false, 0.0);
    do {
      job.erased = random_erasures(rng, codes.back().n, 0.47);
    } while (expect_of(codes.back(), job.erased).inactivations < 4);
    job.abort_in_elim = r(0, 200);
    bool ok = bench.run(job);
    Job next = base_job("after_abort_elim_" + std::to_string(i), codes.back(), false, 0.46);
    ok = bench.run(next) && ok;
    tally(ok);
  }

  // RS profiles: intake only
  for (const char *f : {"rs_15_11_sys.code", "rs_255_223_sys.code"}) {
    const Code *code = load(f);
    if (!code) continue;
    tally(bench.run(base_job(std::string("rs_intake_") + f, *code, false, 0.1)));
    tally(bench.run(base_job(std::string("rs_encode_") + f, *code, true, 0.0)));
  }

  // erasure capacity: more than 4,096 erased segments
  {
    codes.push_back(make_ira(rng, 9000, 4500));
    tally(bench.run(base_job("cap_encode_ira", codes.back(), true, 0.0)));
    codes.push_back(make_ldpc(rng, 9000, 4500));
    tally(bench.run(base_job("cap_decode_ldpc", codes.back(), false, 0.5)));
  }

  // peeling rate with ideal ports
  {
    codes.push_back(make_ira(rng, 2048, 1024));
    Job job = base_job("rate_ira_2048_decode", codes.back(), false, 0.40);
    job.knobs = Knobs();
    job.measure = true;
    job.need_overtake = 1;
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

  // structure-phase cycles of the team code with ideal ports
  {
    const Code *code = load("ira_2048_1024.code");
    if (code) {
      for (double p : {0.40, 0.44}) {
        Job job = base_job("team_code_p" + std::to_string(int(p * 100)), *code, false, p);
        job.knobs = Knobs();
        job.measure = true;
        tally(bench.run(job));
      }
      // a pattern at 0.44 that needs inactivation, for the elimination steps
      Job inact = base_job("team_code_p44_inact", *code, false, 0.0);
      do {
        inact.erased = random_erasures(rng, code->n, 0.44);
      } while (expect_of(*code, inact.erased).inactivations == 0);
      inact.knobs = Knobs();
      inact.measure = true;
      tally(bench.run(inact));
      Job enc = base_job("team_code_encode", *code, true, 0.0);
      enc.knobs = Knobs();
      enc.measure = true;
      tally(bench.run(enc));
    }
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
    again.late_fails = {received[4], received[5]};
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

  // hazards of the check pipeline, with ideal ports and then with backpressure
  {
    const int hub_vars = 32, pairs = 24;
    codes.push_back(make_hazard(rng, hub_vars, pairs));
    const Code &code = codes.back();
    for (int pass = 0; pass < 2; ++pass) {
      Job job = base_job("hazard_" + std::to_string(pass), code, false, 0.0);
      job.erased.assign(code.n, 0);
      for (int v = 0; v < hub_vars + pairs; ++v) job.erased[v] = 1;
      if (pass == 0) {
        job.knobs = Knobs();
        job.need_forward = hub_vars / 2;
        job.need_inflight = pairs / 2;
      }
      tally(bench.run(job));
    }
  }

  // ==========================================================================
  // CHECK phases: residual checks and location
  // ==========================================================================

  {
    const uint32_t examples[2] = {0x08C635ADu, 0xF2A50E6Au};
    for (uint32_t c = 0; c < 2; ++c)
      if (pen::check_label(c) != examples[c]) {
        std::printf("FAIL label of check %u in the testbench\n", c);
        failed++;
      }
  }

  auto check_job = [&](const std::string &name, const Code &code, double p) {
    Job job = base_job(name, code, false, p);
    job.check = true;
    return job;
  };
  auto small_code = [&](int i) {
    int n = r(32, 320);
    int k = std::max(1, n - r(std::max(4, n / 5), n / 2));
    codes.push_back(i % 2 ? make_ira(rng, n, k) : make_ldpc(rng, n, k));
    return &codes.back();
  };

  // residual count and list against the rank of the erased columns
  for (int i = 0; i < 40; ++i) {
    const Code *code = small_code(i);
    tally(bench.run(check_job("check_residual_" + std::to_string(i), *code, prob(rng))));
  }
  {
    codes.push_back(make_ira(rng, 200, 100));
    tally(bench.run(check_job("check_no_erasures", codes.back(), 0.0)));
    tally(bench.run(check_job("check_all_erased", codes.back(), 1.0)));
  }
  for (int i = 0; i < 3; ++i) {
    codes.push_back(i % 2 ? make_ira(rng, r(100, 300), 60) : make_ldpc(rng, r(100, 300), 60));
    const Code &code = codes.back();
    Job job = check_job("check_rank_deficient_" + std::to_string(i), code, 0.0);
    for (int v = 0; v < code.n; ++v) job.erased[v] = v >= code.k || pct_rand(rng, 20);
    tally(bench.run(job));
  }
  for (int hard : {131, 40}) {
    codes.push_back(make_forced(rng, hard, 60));
    Job job = check_job("check_forced_inact_" + std::to_string(hard - 2), codes.back(), 0.0);
    for (int v = 0; v < codes.back().n; ++v) job.erased[v] = v < hard;
    tally(bench.run(job));
  }
  {
    codes.push_back(make_ldpc(rng, 9000, 4500));
    tally(bench.run(check_job("check_cap_erasures", codes.back(), 0.5)));
  }

  // abort, reset and uncorrectable check words in CHECK phases, each followed
  // by a checked phase
  for (int i = 0; i < 6; ++i) {
    int n = r(200, 400);
    codes.push_back(i == 5 ? make_forced(rng, 131, 60) : make_ldpc(rng, n, n / 2));
    Job job = check_job("check_abort_" + std::to_string(i), codes.back(), 0.45);
    if (i < 2) {
      job.abort_after = r(500, 4000);
    } else {
      // i_abort or reset in the residual steps, the kept-result walk of the
      // 129th inactivation included
      if (i == 5)
        for (int v = 0; v < codes.back().n; ++v) job.erased[v] = v < 131;
      job.stop_in_resid = r(0, i == 5 ? 300 : 150);
      job.reset_in_resid = (i == 4);
    }
    bool ok = bench.run(job);
    ok = bench.run(check_job("after_check_abort_" + std::to_string(i), codes.back(), 0.45)) && ok;
    tally(ok);
  }
  {
    codes.push_back(make_ira(rng, 300, 150));
    Job job = check_job("check_chk_ram_flip2", codes.back(), 0.3);
    job.chk_flips = 2;
    tally(bench.run(job));
  }

  // Location with the target of one received segment: patterns that peel,
  // and patterns that need inactivation and still leave residual checks
  auto residual_of = [&](const Code &code, const std::vector<uint8_t> &erased) {
    return static_cast<int>(pen::residual_info(to_model(code), erased, false).count);
  };
  for (int i = 0; i < 48; ++i) {
    const Code *code = small_code(i);
    Job job = check_job("locate_" + std::to_string(i), *code, 0.0);
    bool inact = i >= 24;
    Expect ex;
    int tries = 0;
    bool fits = false;
    do {
      double p = inact ? 0.30 + 0.01 * r(0, 15) : 0.05 + 0.01 * r(0, 25);
      job.erased = random_erasures(rng, code->n, p);
      ex = expect_of(*code, job.erased);
      fits = !ex.cap_e && !ex.cap_i && (ex.inactivations > 0) == inact && residual_of(*code, job.erased) > 0;
    } while (++tries < 200 && !fits);
    if (!fits) std::printf("     %s: no fitting pattern in 200 draws\n", job.name.c_str());
    job.loc.on = true;
    job.loc.zero_column = (i % 8) == 7;
    tally(bench.run(job));
  }

  // Rank-deficient blocks that keep residual checks: pairs of variables on
  // the same checks, both erased, leave a free inactive column
  for (int i = 0; i < 8; ++i) {
    int n = r(80, 300);
    codes.push_back(make_ldpc(rng, n, n / 2));
    Code &code = codes.back();
    for (int t = 0; t < 4; ++t) code.cols[2 * t + 1] = code.cols[2 * t];
    code.build_rows();
    Job job = check_job("locate_rank_deficient_" + std::to_string(i), code, 0.0);
    Expect ex;
    int tries = 0;
    bool fits = false;
    do {
      job.erased = random_erasures(rng, code.n, 0.25 + 0.01 * r(0, 15));
      for (int t = 0; t < 8; ++t) job.erased[t] = 1;
      ex = expect_of(code, job.erased);
      fits = !ex.cap_e && !ex.cap_i && ex.rank < ex.inactivations && residual_of(code, job.erased) > 0;
    } while (++tries < 200 && !fits);
    if (!fits) std::printf("     %s: no fitting pattern in 200 draws\n", job.name.c_str());
    job.loc.on = true;
    tally(bench.run(job));
  }
  {
    codes.push_back(make_forced(rng, 131, 60));
    Job job = check_job("locate_cap_inact", codes.back(), 0.0);
    for (int v = 0; v < codes.back().n; ++v) job.erased[v] = v < 131 || (v >= 131 && pct_rand(rng, 5));
    job.loc.on = true;
    tally(bench.run(job));
  }

  // design review cases: a rank-deficient block that keeps a detectable
  // check, and an inactive variable whose labels must not cancel
  {
    Code ee1;
    ee1.n = 7;
    ee1.m = 3;
    ee1.k = 4;
    ee1.rows = {{0, 3, 4}, {0, 1, 2, 5}, {1, 2, 6}};
    ee1.cols.assign(ee1.n, {});
    for (int c = 0; c < ee1.m; ++c)
      for (int v : ee1.rows[c]) ee1.cols[v].push_back(c);
    codes.push_back(ee1);
    Job job = check_job("review_ee1_error_on_3", codes.back(), 0.0);
    job.erased = {1, 1, 1, 0, 0, 0, 0};
    job.loc.on = true;
    job.loc.seg = 3;
    job.loc.expect = LOC_MANY;
    tally(bench.run(job));

    Code ee2;
    ee2.n = 8;
    ee2.m = 5;
    ee2.k = 3;
    ee2.rows = {{0, 1, 3}, {1, 2, 4}, {0, 2, 5}, {0, 1, 2, 6}, {0, 1, 2, 7}};
    ee2.cols.assign(ee2.n, {});
    for (int c = 0; c < ee2.m; ++c)
      for (int v : ee2.rows[c]) ee2.cols[v].push_back(c);
    codes.push_back(ee2);
    for (int seg : {6, 3}) {
      Job e2 = check_job("review_ee2_error_on_" + std::to_string(seg), codes.back(), 0.0);
      e2.erased = {1, 1, 1, 0, 0, 0, 0, 0};
      e2.loc.on = true;
      e2.loc.seg = seg;
      e2.loc.expect = LOC_MANY;
      tally(bench.run(e2));
    }
  }

  // a located segment is erased by the next attempt
  {
    codes.push_back(make_ldpc(rng, 300, 150));
    const Code &code = codes.back();
    Job job = check_job("locate_then_retry", code, 0.3);
    job.loc.on = true;
    bool ok = bench.run(job);
    if (ok && bench.loc_result() == LOC_ONE) {
      Job retry = job;
      retry.name = "locate_retry_attempt_1";
      retry.crc_erase = true;
      retry.loc = Job::Locate();
      ok = bench.run(retry) && ok;
    } else if (ok) {
      std::printf("FAIL locate_then_retry: no segment located, nothing to retry\n");
      ok = false;
    }
    tally(ok);
  }

  // failing checks of an earlier data phase reported up to the cycle
  // before the start
  {
    codes.push_back(make_ldpc(rng, 300, 150));
    Job job = check_job("locate_after_stale_fails", codes.back(), 0.3);
    job.loc.on = true;
    job.stale_fails = {3, 17, 40, 41, 99, 120};
    tally(bench.run(job));
  }

  // faults in the location phase, each followed by a checked job
  for (int bits = 1; bits <= 2; ++bits) {
    codes.push_back(make_ira(rng, 300, 150));
    Job job = check_job("label_ram_flip" + std::to_string(bits), codes.back(), 0.3);
    job.loc.on = true;
    job.loc.lab_flips = bits;
    bool ok = bench.run(job);
    Job next = check_job("after_label_flip" + std::to_string(bits), codes.back(), 0.3);
    next.loc.on = true;
    ok = bench.run(next) && ok;
    tally(ok);
  }
  {
    codes.push_back(make_ldpc(rng, 300, 150));
    Job job = check_job("locate_row_ecc", codes.back(), 0.3);
    job.loc.on = true;
    job.loc.row_ecc_at = r(0, 40);
    tally(bench.run(job));
    for (const char *ram : {"u_queue_ram", "u_var."}) {
      Job bad = check_job(std::string("locate_ecc_") + (ram[2] == 'q' ? "record" : "variable"), codes.back(), 0.3);
      bad.loc.on = true;
      bad.loc.bad_ram = ram;
      bool ok = bench.run(bad);
      Job next = check_job(std::string("after_locate_ecc_") + (ram[2] == 'q' ? "record" : "variable"),
                           codes.back(), 0.3);
      next.loc.on = true;
      ok = bench.run(next) && ok;
      tally(ok);
    }
  }
  for (int i = 0; i < 4; ++i) {
    codes.push_back(make_ldpc(rng, 400, 200));
    Job job = check_job("locate_abort_" + std::to_string(i), codes.back(), 0.0);
    do {
      job.erased = random_erasures(rng, codes.back().n, 0.47);
    } while (expect_of(codes.back(), job.erased).inactivations < 2);
    job.loc.on = true;
    job.loc.abort_after = r(1, 2500);
    bool ok = bench.run(job);
    Job next = check_job("after_locate_abort_" + std::to_string(i), codes.back(), 0.45);
    next.loc.on = true;
    ok = bench.run(next) && ok;
    tally(ok);
  }
  for (int i = 0; i < 2; ++i) {
    codes.push_back(make_ira(rng, 400, 200));
    Job job = check_job("locate_reset_" + std::to_string(i), codes.back(), 0.4);
    job.loc.on = true;
    job.loc.reset_after = r(1, 2000);
    bool ok = bench.run(job);
    Job next = check_job("after_locate_reset_" + std::to_string(i), codes.back(), 0.4);
    next.loc.on = true;
    ok = bench.run(next) && ok;
    tally(ok);
  }

  // location cost on the team code with ideal ports
  {
    const Code *code = load("ira_2048_1024.code");
    if (code) {
      for (int i = 0; i < 2; ++i) {
        Job job = check_job("team_code_locate_p40_" + std::to_string(i), *code, 0.40);
        job.knobs = Knobs();
        job.measure = true;
        job.loc.on = true;
        tally(bench.run(job));
      }
    }
  }

  // ==========================================================================
  // RESUME phases
  // ==========================================================================

  std::deque<Code> resume_codes;
  for (int i = 0; i < 6; ++i) {
    int n = r(160, 520);
    int k = n / 2;
    resume_codes.push_back(i % 2 ? make_ira(rng, n, k) : make_ldpc(rng, n, k));
  }

  // ELIM images: open arrivals with invalid and outside ones
  for (int i = 0; i < 24; ++i) {
    const Code &code = resume_codes[i % resume_codes.size()];
    Job job = resume_job("resume_elim_" + std::to_string(i), code);
    if (!elim_image(job, 0.5 + 0.02 * (i % 4))) {
      tally(false);
      continue;
    }
    arrive(job, r(1, 10), r(0, 2), r(0, 3));
    tally(bench.resume(job));
  }

  // arrivals that add nothing: none open, and an empty bitmap
  {
    Job job = resume_job("resume_elim_adds_nothing", resume_codes[0]);
    if (elim_image(job, 0.52)) {
      arrive(job, 0, 3, 4);
      tally(bench.resume(job));
    } else {
      tally(false);
    }
    job.name = "resume_elim_no_arrivals";
    job.erased.assign(resume_codes[0].n, 0);
    tally(bench.resume(job));
    job.name = "resume_elim_all_open";
    arrive(job, resume_codes[0].n, 0, 0);
    tally(bench.resume(job));
  }

  // CRC failures: stale bits of an earlier job are cleared by the load of a
  // first attempt, and failures of the first attempt keep open arrivals
  // erased in the second
  {
    Job job = resume_job("resume_elim_stale_failures", resume_codes[1]);
    if (elim_image(job, 0.52)) {
      std::vector<int> list = arrive(job, 6, 1, 2);
      job.crc_failed = list;
      tally(bench.resume(job));
      job.name = "resume_elim_retry_failed_arrival";
      job.crc_failed = {list.front(), list.back()};
      job.crc_erase = true;
      tally(bench.resume(job));
      job.name = "resume_elim_retry_all_failed";
      job.crc_failed = list;
      tally(bench.resume(job));
    } else {
      tally(false);
    }
  }

  // abort in the sweep, uncorrectable words, then a clean phase
  {
    Job job = resume_job("resume_elim_abort_sweep", resume_codes[2]);
    if (elim_image(job, 0.52)) {
      arrive(job, 4, 1, 1);
      for (int after : {0, 3, 17}) {
        Job a = job;
        a.name = "resume_elim_abort_sweep_" + std::to_string(after);
        a.rs.abort_after_test = after;
        tally(bench.resume(a));
      }
      Job e = job;
      e.name = "resume_elim_ecc_variable";
      e.rs.flip_var = resume_codes[2].n - 1;
      tally(bench.resume(e));
      e = job;
      e.name = "resume_elim_ecc_failed_segment";
      e.crc_erase = true;
      e.rs.flip_fail = true;
      tally(bench.resume(e));
      e = job;
      e.name = "resume_elim_ecc_vector";
      e.rs.inact_err = true;
      tally(bench.resume(e));
      job.name = "resume_elim_after_faults";
      tally(bench.resume(job));
    } else {
      tally(false);
    }
  }

  // ERASURES images: a full DECODE of the invalid set less the arrivals
  for (int i = 0; i < 10; ++i) {
    const Code &code = resume_codes[i % resume_codes.size()];
    Job job = resume_job("resume_erasures_" + std::to_string(i), code);
    job.rs.on = true;
    job.rs.kind = STATE_ERASURES;
    job.rs.invalid = random_erasures(rng, code.n, prob(rng));
    std::vector<int> list = arrive(job, 0, r(0, 12), r(0, 4));
    if (i >= 6 && !list.empty()) {
      job.crc_failed = {list.front()};
      job.crc_erase = i >= 8;
    }
    tally(bench.run(job));
  }

  // phase cycles of an ELIM RESUME on the team code with ideal ports
  {
    const Code *code = load("ira_2048_1024.code");
    if (code) {
      Job job = resume_job("team_code_resume_elim", *code);
      job.knobs = Knobs();
      if (elim_image(job, 0.47)) {
        arrive(job, 8, 0, 0);
        tally(bench.resume(job));
      } else {
        tally(false);
      }
    }
  }

  resume_stops(resume_codes[4], "");

  // a DECODE straight after RESUME phases
  tally(bench.run(base_job("decode_after_resume", resume_codes[3], false, 0.45)));

  bench.write_coverage();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
