// ============================================================================
// tb_dense.cpp : pen_dense testbench against the model's dense elimination
// ============================================================================

#include <algorithm>
#include <array>
#include <bitset>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <fstream>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_dense.h"
#include "pen_model.h"
#include "verilated.h"

namespace {

// ============================================================================
// Vectors
// ============================================================================

constexpr int COLS = 128;
using Vec = std::bitset<COLS>;
using pen::DenseElim;

template <typename W>
void put_vec(W &wide, const Vec &v) {
  for (int w = 0; w < COLS / 32; ++w) {
    uint32_t word = 0;
    for (int b = 0; b < 32; ++b)
      if (v.test(32 * w + b)) word |= 1u << b;
    wide[w] = word;
  }
}

template <typename W>
Vec get_vec(const W &wide) {
  Vec v;
  for (int w = 0; w < COLS / 32; ++w)
    for (int b = 0; b < 32; ++b)
      if ((wide[w] >> b) & 1u) v.set(32 * w + b);
  return v;
}

std::string hex(const Vec &v) {
  static const char *digits = "0123456789abcdef";
  std::string s;
  for (int nibble = COLS / 4 - 1; nibble >= 0; --nibble) {
    int d = 0;
    for (int b = 0; b < 4; ++b)
      if (v.test(4 * nibble + b)) d |= 1 << b;
    s += digits[d];
  }
  return s;
}

Vec random_vec(std::mt19937_64 &rng, int cols, double density) {
  std::bernoulli_distribution bit(density);
  Vec v;
  for (int c = 0; c < cols; ++c)
    if (bit(rng)) v.set(c);
  return v;
}

Vec sparse_vec(std::mt19937_64 &rng, int cols, int weight) {
  Vec v;
  if (cols == 0) return v;
  std::uniform_int_distribution<int> pick(0, cols - 1);
  for (int i = 0; i < weight; ++i) v.flip(pick(rng));
  return v;
}

Vec combination(std::mt19937_64 &rng, const std::vector<Vec> &basis) {
  Vec v;
  std::bernoulli_distribution take(0.5);
  for (const Vec &b : basis)
    if (take(rng)) v ^= b;
  return v;
}

// ============================================================================
// Source labels
// ============================================================================

using Labels = std::array<uint32_t, COLS>;

// With S the sources (the rows that raised the rank) and P the pivot columns,
// pivot row p is the sum of T[p][s] S[s], and the pivot rows restricted to P
// form the identity, so T is the inverse of S restricted to P. The source
// labels T^t lambda therefore solve, for every pivot column p, the equation
// XOR of x[s] over the sources s with bit p set = lambda[p]. Gauss-Jordan
// elimination over GF(2) with 32-bit right-hand sides gives x. Returns false
// when the system is singular.
bool solve_source_labels(const std::vector<Vec> &sources, const std::vector<int> &pivots,
                         const Labels &lambda, Labels *labels) {
  const size_t rank = sources.size();
  labels->fill(0);
  if (pivots.size() != rank) return false;
  std::vector<Vec> coef(rank);
  std::vector<uint32_t> rhs(rank);
  for (size_t e = 0; e < rank; ++e) {
    for (size_t s = 0; s < rank; ++s)
      if (sources[s].test(pivots[e])) coef[e].set(s);
    rhs[e] = lambda[pivots[e]];
  }
  for (size_t unknown = 0; unknown < rank; ++unknown) {
    size_t found = unknown;
    while (found < rank && !coef[found].test(unknown)) ++found;
    if (found == rank) return false;
    std::swap(coef[found], coef[unknown]);
    std::swap(rhs[found], rhs[unknown]);
    for (size_t e = 0; e < rank; ++e) {
      if (e != unknown && coef[e].test(unknown)) {
        coef[e] ^= coef[unknown];
        rhs[e] ^= rhs[unknown];
      }
    }
  }
  for (size_t s = 0; s < rank; ++s) (*labels)[s] = rhs[s];
  return true;
}

// ============================================================================
// Bench
// ============================================================================

struct Knobs {
  int col_pct = 100;
  int row_pct = 100;
  int test_pct = 100;
  int red_pct = 100;
  int query_pct = 100;
  int label_pct = 100;
};

// Label entries after the rows: whole streams of columns 0 to 127 in order,
// as pen_inact sends them, alternating with streams of random columns
struct LabelPlan {
  int streams = 0;
  bool in_order_only = false;
  std::vector<std::pair<int, uint32_t>> directed;  // sent first, one a cycle
  std::vector<uint32_t> expect;                     // source labels worked by hand
};

enum TestTiming { TESTS_AFTER_IDLE, TESTS_WITH_ROWS, TESTS_MIDWAY };

struct Phase {
  std::string name;
  int cols = COLS;
  std::vector<Vec> rows;
  std::vector<Vec> tests;
  std::vector<Vec> reduces;
  TestTiming timing = TESTS_AFTER_IDLE;
  TestTiming reduce_timing = TESTS_AFTER_IDLE;
  bool start = true;
  bool resume = false;    // columns registered with variable 0, checked empty
  int reset_after = -1;   // cycles after the first row offer
  int expect_rank = -1;   // the case is only meaningful at this model rank
  bool expect_deficient = false;
  bool measure = false;
  Knobs knobs;
  LabelPlan labels;
};

struct TestEvent {
  int prefix;   // rows taken before the test
  Vec vec;
  bool determined;
  bool touched;
};

struct ReduceEvent {
  int prefix;
  Vec vec;
  Vec expect;
  Vec pivots;   // pivot columns when it was taken
  bool touched;
  uint64_t due;
};

// Reduction by the bench's own Gauss-Jordan pass over the model's pivot rows,
// lowest pivot column first. Each pivot row is one at its own pivot column and
// zero at the others, so the result is zero on every pivot column.
Vec gf2_reduce(const DenseElim &model, Vec v) {
  for (uint32_t c = 0; c < model.columns(); ++c)
    if (model.pivot(c) && v.test(c)) v ^= model.pivot_row(c);
  return v;
}

Vec pivot_vec(const DenseElim &model) {
  Vec v;
  for (uint32_t c = 0; c < model.columns(); ++c)
    if (model.pivot(c)) v.set(c);
  return v;
}

Vec column_mask(int cols) {
  Vec v;
  for (int c = 0; c < cols; ++c) v.set(c);
  return v;
}

class Bench {
 public:
  explicit Bench(uint64_t seed, const std::string &dump_path) : rng_(seed), dump_(dump_path) {
    ctx_ = std::make_unique<VerilatedContext>();
    top_ = std::make_unique<Vtb_dense>(ctx_.get());
  }

  void args(int argc, char **argv) { ctx_->commandArgs(argc, argv); }
  bool dump_ok() const { return dump_.good(); }

  void reset(int cycles);
  bool run(const Phase &phase);
  void write_coverage() {
#if VM_COVERAGE
    ctx_->coveragep()->write("coverage.dat");
#endif
  }

 private:
  std::mt19937_64 rng_;
  std::ofstream dump_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vtb_dense> top_;
  uint64_t cycle_ = 0;
  std::vector<std::string> errors_;

  // phase state
  DenseElim model_;
  std::vector<Vec> taken_rows_;
  std::vector<Vec> sources_;
  std::deque<TestEvent> pending_tests_;
  std::vector<TestEvent> test_log_;
  std::deque<ReduceEvent> pending_reduces_;
  std::vector<ReduceEvent> reduce_log_;
  int cols_done_ = 0;   // columns registered by the last edge
  int rank_seen_ = 0;
  bool reset_fault_ = false;
  Labels lambda_{};
  Labels expect_labels_{};
  int label_entries_ = 0;
  bool labels_defined_ = false;  // source labels are cleared only by a start

  bool pct(int p) { return std::uniform_int_distribution<int>(0, 99)(rng_) < p; }
  void fail(const std::string &what) {
    if (errors_.size() < 12) errors_.push_back(what);
  }

  void idle_inputs() {
    top_->i_start = 0;
    top_->i_col_valid = 0;
    top_->i_row_valid = 0;
    top_->i_test_valid = 0;
    top_->i_red_valid = 0;
    top_->i_dq_valid = 0;
    top_->i_lab_valid = 0;
  }

  void edge() {
    top_->i_clk = 1;
    top_->eval();
    ctx_->timeInc(1);
    top_->i_clk = 0;
    top_->eval();
    ctx_->timeInc(1);
    cycle_++;
  }

  void check_outputs_before_edge();
  void check_vectors(const std::string &where);
  void check_query(int index, bool pivot, bool determined, uint32_t var, const Vec &transform,
                   uint32_t src_check, uint32_t src_label);
  bool query_all(const Phase &phase);
  void send_labels(const Phase &phase);
  void expect_source_labels(const Phase &phase);
  void dump_phase(const Phase &phase);
};

void Bench::reset(int cycles) {
  top_->i_rst_n = 0;
  for (int i = 0; i < cycles; ++i) {
    idle_inputs();
    top_->eval();
    // ready outputs follow the reset at once, registered valids one cycle later
    if (top_->o_row_ready || top_->o_test_ready || top_->o_red_ready) reset_fault_ = true;
    if (i > 0 && (top_->o_test_valid || top_->o_red_valid || top_->o_dq_rsp_valid)) reset_fault_ = true;
    edge();
  }
  top_->i_rst_n = 1;
  model_.start();
  taken_rows_.clear();
  sources_.clear();
  pending_tests_.clear();
  pending_reduces_.clear();
  cols_done_ = 0;
  rank_seen_ = 0;
  lambda_.fill(0);
  expect_labels_.fill(0);
}

// Test results come in order, one a cycle, and only for taken tests
void Bench::check_outputs_before_edge() {
  if (top_->o_test_valid) {
    if (pending_tests_.empty()) {
      fail("test result without a test");
    } else {
      TestEvent ev = pending_tests_.front();
      pending_tests_.pop_front();
      if (top_->o_test_determined != ev.determined)
        fail("test " + std::to_string(test_log_.size()) + " determined " +
             std::to_string(top_->o_test_determined) + ", model " + std::to_string(ev.determined));
      if (top_->o_test_touched != ev.touched)
        fail("test " + std::to_string(test_log_.size()) + " touched " + std::to_string(top_->o_test_touched) +
             ", expected " + std::to_string(ev.touched));
      test_log_.push_back(ev);
    }
  }

  // Reduction results two cycles after the vector was taken, in order
  if (top_->o_red_valid) {
    if (pending_reduces_.empty()) {
      fail("reduction result without a reduction");
    } else {
      ReduceEvent ev = pending_reduces_.front();
      pending_reduces_.pop_front();
      const std::string tag = "reduction " + std::to_string(reduce_log_.size()) + ": ";
      const Vec got = get_vec(top_->o_red_vec);
      if (ev.due != cycle_) fail(tag + "result " + std::to_string(int64_t(cycle_) - int64_t(ev.due)) + " cycles late");
      if (got != ev.expect) fail(tag + "vector " + hex(got) + ", expected " + hex(ev.expect));
      if ((got & ev.pivots).any()) fail(tag + "bit set on a pivot column");
      if (!model_.determined(got ^ ev.vec)) fail(tag + "result differs from its vector outside the row space");
      if (top_->o_red_touched != ev.touched)
        fail(tag + "touched " + std::to_string(top_->o_red_touched) + ", expected " + std::to_string(ev.touched));
      ev.vec ^= got;
      reduce_log_.push_back(ev);
    }
  } else if (!pending_reduces_.empty() && pending_reduces_.front().due <= cycle_) {
    fail("reduction result missing");
    pending_reduces_.pop_front();
  }
  int rank = top_->o_rank;
  if (rank < rank_seen_) fail("rank fell from " + std::to_string(rank_seen_) + " to " + std::to_string(rank));
  if (rank > COLS) fail("rank above 128");
  rank_seen_ = rank;
}

// Pivot and free columns, compared once every taken row has been inserted
void Bench::check_vectors(const std::string &where) {
  const Vec pivots = get_vec(top_->o_pivots);
  const Vec free = get_vec(top_->o_free);
  const Vec want_pivots = pivot_vec(model_);
  const Vec want_free = column_mask(cols_done_) & ~want_pivots;
  if (pivots != want_pivots) fail(where + ": pivots " + hex(pivots) + ", expected " + hex(want_pivots));
  if (free != want_free) fail(where + ": free columns " + hex(free) + ", expected " + hex(want_free));
}

void Bench::check_query(int index, bool pivot, bool determined, uint32_t var, const Vec &transform,
                        uint32_t src_check, uint32_t src_label) {
  std::string tag = "query " + std::to_string(index) + ": ";
  bool in_cols = index < static_cast<int>(model_.columns());
  bool want_pivot = in_cols && model_.pivot(index);
  if (pivot != want_pivot) fail(tag + "pivot " + std::to_string(pivot));
  if (determined != (want_pivot && model_.column_determined(index)))
    fail(tag + "determined " + std::to_string(determined));
  uint32_t want_var = in_cols ? model_.variable(index) : 0;
  if (var != want_var) fail(tag + "variable " + std::to_string(var) + ", expected " + std::to_string(want_var));

  // The sources named by the transform must add up to the pivot row
  if (want_pivot) {
    Vec sum;
    for (int s = 0; s < COLS; ++s) {
      if (!transform.test(s)) continue;
      if (s >= static_cast<int>(sources_.size())) {
        fail(tag + "transform names source " + std::to_string(s) + " beyond the rank");
        break;
      }
      sum ^= sources_[s];
    }
    if (sum != model_.pivot_row(index)) fail(tag + "transform does not sum to the pivot row");
  } else if (transform.any()) {
    fail(tag + "transform of a column without pivot");
  }

  uint32_t want_check = index < static_cast<int>(model_.rank()) ? model_.source_check(index) : 0;
  if (src_check != want_check)
    fail(tag + "source check " + std::to_string(src_check) + ", expected " + std::to_string(want_check));

  uint32_t want_label = index < static_cast<int>(sources_.size()) ? expect_labels_[index] : 0;
  if (labels_defined_ && src_label != want_label) {
    char text[96];
    std::snprintf(text, sizeof text, "source label 0x%08x, expected 0x%08x", src_label, want_label);
    fail(tag + text);
  }
}

// Label entries at the offered rate, none beside a row or a query. The unit
// must not report idle while an entry is being applied.
void Bench::send_labels(const Phase &phase) {
  const LabelPlan &plan = phase.labels;
  std::uniform_int_distribution<int> col_pick(0, COLS - 1);
  std::uniform_int_distribution<uint32_t> value_pick;
  bool in_flight = false;
  auto cycle = [&](bool issue, int col, uint32_t value) {
    idle_inputs();
    if (issue) {
      top_->i_lab_valid = 1;
      top_->i_lab_col = col;
      top_->i_lab = value;
      lambda_[col] ^= value;
      label_entries_++;
    }
    top_->eval();
    if (in_flight && top_->o_idle) fail("idle with a label entry in flight");
    check_outputs_before_edge();
    edge();
    in_flight = issue;
  };

  for (const auto &entry : plan.directed) cycle(true, entry.first, entry.second);
  for (int stream = 0; stream < plan.streams; ++stream) {
    if (stream % 2 == 0 || plan.in_order_only) {
      for (int col = 0; col < COLS; ++col) cycle(true, col, value_pick(rng_));
    } else {
      int count = std::uniform_int_distribution<int>(1, 300)(rng_);
      while (count > 0) {
        bool issue = pct(phase.knobs.label_pct);
        cycle(issue, col_pick(rng_), value_pick(rng_));
        count -= issue;
      }
    }
  }
  cycle(false, 0, 0);
  idle_inputs();
  top_->eval();
  if (!top_->o_idle) fail("not idle after the label entries");
}

void Bench::expect_source_labels(const Phase &phase) {
  std::vector<int> pivots;
  for (uint32_t c = 0; c < model_.columns(); ++c)
    if (model_.pivot(c)) pivots.push_back(static_cast<int>(c));
  if (!solve_source_labels(sources_, pivots, lambda_, &expect_labels_))
    fail("sources restricted to the pivot columns are singular");
  const std::vector<uint32_t> &hand = phase.labels.expect;
  for (size_t s = 0; s < hand.size(); ++s) {
    if (s >= sources_.size() || expect_labels_[s] != hand[s])
      fail("source label " + std::to_string(s) + " of the GF(2) solution differs from the worked case");
  }
}

// Every index once in random order, then random indices, with random gaps.
// A response is due exactly one cycle after its request.
bool Bench::query_all(const Phase &phase) {
  std::vector<int> order(COLS);
  for (int i = 0; i < COLS; ++i) order[i] = i;
  std::shuffle(order.begin(), order.end(), rng_);
  for (int i = 0; i < 32; ++i) order.push_back(std::uniform_int_distribution<int>(0, COLS - 1)(rng_));
  size_t next = 0;
  int due = -1;
  uint64_t limit = cycle_ + 40 * order.size() + 100;
  while ((next < order.size() || due >= 0) && cycle_ < limit) {
    idle_inputs();
    bool issue = next < order.size() && pct(phase.knobs.query_pct);
    if (issue) {
      top_->i_dq_valid = 1;
      top_->i_dq_index = order[next];
    }
    top_->eval();
    if (top_->o_dq_rsp_valid != (due >= 0)) {
      fail("query response valid " + std::to_string(top_->o_dq_rsp_valid) + " with " +
           std::string(due >= 0 ? "a request" : "no request") + " one cycle before");
    }
    if (top_->o_dq_rsp_valid && due >= 0)
      check_query(due, top_->o_dq_pivot, top_->o_dq_determined, top_->o_dq_var,
                  get_vec(top_->o_dq_transform), top_->o_dq_src_check, top_->o_dq_src_label);
    check_outputs_before_edge();
    edge();
    due = issue ? order[next++] : -1;
  }
  return next == order.size() && due < 0;
}

void Bench::dump_phase(const Phase &phase) {
  dump_ << "case " << phase.name << " " << phase.cols << "\n";
  for (const Vec &r : taken_rows_) dump_ << "r " << hex(r) << "\n";
  for (const TestEvent &t : test_log_) dump_ << "t " << t.prefix << " " << hex(t.vec) << " " << t.determined << "\n";
  // A reduction is dumped as the difference of its vector and its result,
  // which must lie in the span of the rows taken before it
  for (const ReduceEvent &e : reduce_log_) dump_ << "t " << e.prefix << " " << hex(e.vec) << " 1\n";
  dump_ << "rank " << model_.rank() << "\ndetermined";
  for (uint32_t c = 0; c < model_.columns(); ++c)
    if (model_.column_determined(c)) dump_ << " " << c;
  dump_ << "\nend\n";
}

bool Bench::run(const Phase &phase) {
  errors_.clear();
  test_log_.clear();
  reduce_log_.clear();
  reset_fault_ = false;
  label_entries_ = 0;
  labels_defined_ = phase.start;
  const Knobs &kn = phase.knobs;
  const uint64_t begin = cycle_;
  const uint64_t limit =
      begin + 200 + 12ull * (phase.cols + phase.rows.size() + phase.tests.size() + phase.reduces.size());

  // start
  if (phase.start) {
    idle_inputs();
    top_->i_start = 1;
    top_->eval();
    if (!top_->o_idle) fail("not idle at start");
    check_outputs_before_edge();
    edge();
    model_.start();
    taken_rows_.clear();
    sources_.clear();
    cols_done_ = 0;
    rank_seen_ = 0;
    lambda_.fill(0);
    expect_labels_.fill(0);
  }

  // column registration
  std::uniform_int_distribution<uint32_t> var_pick(0, (1u << 14) - 1);
  int col = 0;
  while (col < phase.cols && cycle_ < limit) {
    idle_inputs();
    if (pct(kn.col_pct)) {
      uint32_t var = phase.resume ? 0 : var_pick(rng_);
      top_->i_col_valid = 1;
      top_->i_col = col;
      top_->i_col_var = var;
      model_.add_column(var);
      col++;
    }
    top_->eval();
    check_outputs_before_edge();
    edge();
    cols_done_ = col;
  }

  // A RESUME phase starts with every registered column free and no pivot
  if (phase.resume) {
    idle_inputs();
    top_->eval();
    if (top_->o_rank != 0) fail("rank " + std::to_string(top_->o_rank) + " after a RESUME start");
    if (get_vec(top_->o_pivots).any()) fail("pivots left after a RESUME start");
    if (get_vec(top_->o_free) != column_mask(phase.cols)) fail("registered columns not all free after a RESUME start");
  }

  // rows and tests
  size_t row_next = 0, test_next = 0, red_next = 0;
  bool row_on = false, test_on = false, red_on = false;
  uint32_t row_check = 0, test_tag = 0;
  size_t tests_from = phase.timing == TESTS_WITH_ROWS ? 0 : phase.timing == TESTS_MIDWAY ? phase.rows.size() / 2 : phase.rows.size();
  size_t reduces_from = phase.reduce_timing == TESTS_WITH_ROWS ? 0
                        : phase.reduce_timing == TESTS_MIDWAY ? phase.rows.size() / 2
                                                              : phase.rows.size();
  uint64_t first_row = 0, last_row = 0, first_test = 0, last_test = 0, first_red = 0, last_red = 0;
  uint64_t offer_start = cycle_;
  std::uniform_int_distribution<uint32_t> check_pick(0, (1u << 14) - 1);
  bool idle_seen = false;
  while (cycle_ < limit) {
    if (phase.reset_after >= 0 && cycle_ - offer_start == static_cast<uint64_t>(phase.reset_after)) {
      std::printf("     %s: reset %d cycles into the rows, %zu rows and %zu tests taken\n", phase.name.c_str(),
                  phase.reset_after, taken_rows_.size(), test_log_.size() + pending_tests_.size());
      reset(3);
      if (reset_fault_) fail("ready or valid high in reset");
      break;
    }
    idle_inputs();
    if (!row_on && row_next < phase.rows.size() && pct(kn.row_pct)) {
      row_on = true;
      row_check = check_pick(rng_);
    }
    bool tests_open = row_next >= tests_from && (phase.timing != TESTS_AFTER_IDLE || idle_seen);
    if (!test_on && test_next < phase.tests.size() && tests_open && pct(kn.test_pct)) {
      test_on = true;
      test_tag = check_pick(rng_);
    }
    top_->i_row_valid = row_on;
    if (row_on) {
      put_vec(top_->i_row, phase.rows[row_next]);
      top_->i_row_check = row_check;
    }
    bool reduces_open = row_next >= reduces_from && (phase.reduce_timing != TESTS_AFTER_IDLE || idle_seen);
    if (!red_on && red_next < phase.reduces.size() && reduces_open && pct(kn.red_pct)) red_on = true;
    top_->i_test_valid = test_on;
    if (test_on) {
      put_vec(top_->i_test_vec, phase.tests[test_next]);
      top_->i_test_tag = test_tag;
    }
    top_->i_red_valid = red_on;
    if (red_on) put_vec(top_->i_red_vec, phase.reduces[red_next]);
    top_->eval();
    bool row_fire = row_on && top_->o_row_ready;
    bool test_fire = test_on && top_->o_test_ready;
    bool red_fire = red_on && top_->o_red_ready;
    bool was_idle = top_->o_idle;
    if (test_fire && red_fire) fail("test and reduction taken in one cycle");
    if (red_on && test_on && !test_fire && red_fire) fail("reduction taken ahead of an offered test");
    check_outputs_before_edge();
    if (was_idle && pending_tests_.empty() && pending_reduces_.empty()) check_vectors("idle");
    const uint64_t fire_cycle = cycle_;
    edge();

    // A reduction sees the same rows as a test taken in its cycle
    if (red_fire) {
      const Vec &v = phase.reduces[red_next++];
      const Vec pivots = pivot_vec(model_);
      pending_reduces_.push_back(
          {static_cast<int>(taken_rows_.size()), v, gf2_reduce(model_, v), pivots, (v & pivots).any(), fire_cycle + 2});
      if (!first_red) first_red = cycle_;
      last_red = cycle_;
      red_on = false;
    }

    // A test sees every row taken in an earlier cycle
    if (test_fire) {
      const Vec &v = phase.tests[test_next++];
      pending_tests_.push_back(
          {static_cast<int>(taken_rows_.size()), v, model_.determined(v), (v & pivot_vec(model_)).any()});
      if (!first_test) first_test = cycle_;
      last_test = cycle_;
      test_on = false;
    }
    if (row_fire) {
      const Vec &v = phase.rows[row_next++];
      taken_rows_.push_back(v);
      if (model_.add_row(v, row_check)) sources_.push_back(v);
      if (!first_row) first_row = cycle_;
      last_row = cycle_;
      row_on = false;
    }
    top_->eval();
    if ((row_fire || test_fire || red_fire) && top_->o_idle) fail("idle with a row, test or reduction taken");
    idle_seen = idle_seen || (row_next == phase.rows.size() && was_idle && !row_fire);
    if (row_next == phase.rows.size() && test_next == phase.tests.size() && red_next == phase.reduces.size() &&
        pending_tests_.empty() && pending_reduces_.empty() && top_->o_idle)
      break;
  }
  bool watchdog = cycle_ >= limit;
  if (watchdog) {
    fail("watchdog: rows " + std::to_string(row_next) + " of " + std::to_string(phase.rows.size()) +
         ", tests " + std::to_string(test_next) + " of " + std::to_string(phase.tests.size()) +
         ", reductions " + std::to_string(red_next) + " of " + std::to_string(phase.reduces.size()) +
         ", idle " + std::to_string(top_->o_idle));
  }

  bool was_reset = phase.reset_after >= 0 && errors_.empty() && !watchdog;
  if (!was_reset && !watchdog) {
    if (top_->o_rank != model_.rank())
      fail("rank " + std::to_string(top_->o_rank) + ", model " + std::to_string(model_.rank()));
    if (phase.expect_rank >= 0 && static_cast<int>(model_.rank()) != phase.expect_rank)
      fail("case not reached: model rank " + std::to_string(model_.rank()) + " instead of " +
           std::to_string(phase.expect_rank));
    if (phase.expect_deficient && model_.rank() >= static_cast<uint32_t>(phase.cols))
      fail("case not reached: the rows have full rank");
    idle_inputs();
    top_->eval();
    check_vectors("end of rows");
    send_labels(phase);
    expect_source_labels(phase);
    if (!query_all(phase)) fail("query watchdog");
    dump_phase(phase);
  }

  if (phase.measure && !was_reset) {
    double per_row = phase.rows.size() > 1 ? double(last_row - first_row) / double(phase.rows.size() - 1) : 0.0;
    double per_test =
        phase.tests.size() > 1 ? double(last_test - first_test) / double(phase.tests.size() - 1) : 0.0;
    std::printf("     %s: %.2f cycles a row over %zu rows, %.2f cycles a test over %zu tests\n",
                phase.name.c_str(), per_row, phase.rows.size(), per_test, phase.tests.size());
    if (per_row > 2.0) fail("rows slower than one every two cycles");
    if (per_test > 1.0) fail("tests slower than one a cycle");
    if (phase.reduces.size() > 1) {
      double per_red = double(last_red - first_red) / double(phase.reduces.size() - 1);
      std::printf("     %s: %.2f cycles a reduction over %zu reductions\n", phase.name.c_str(), per_red,
                  phase.reduces.size());
      if (per_red > 1.0) fail("reductions slower than one a cycle");
    }
  }

  if (!errors_.empty()) {
    std::printf("FAIL %s\n", phase.name.c_str());
    for (const auto &e : errors_) std::printf("       %s\n", e.c_str());
    return false;
  }
  std::printf("pass %s: %d columns, %zu rows, rank %u, %zu tests, %zu reductions, %d label entries, %llu cycles\n",
              phase.name.c_str(), phase.cols, taken_rows_.size(), model_.rank(), test_log_.size(), reduce_log_.size(),
              label_entries_, static_cast<unsigned long long>(cycle_ - begin));
  return true;
}

Knobs random_knobs(std::mt19937_64 &rng) {
  auto r = [&](int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); };
  Knobs k;
  k.col_pct = r(30, 100);
  k.row_pct = r(20, 100);
  k.test_pct = r(20, 100);
  k.red_pct = r(20, 100);
  k.query_pct = r(30, 100);
  k.label_pct = r(20, 100);
  return k;
}

}  // namespace

// ============================================================================
// Test list
// ============================================================================

int main(int argc, char **argv) {
  constexpr uint64_t SEED = 0x44454e53ull;
  const std::string dump_path = argc > 1 && argv[1][0] != '+' ? argv[1] : "dense_systems.txt";
  std::mt19937_64 rng(SEED);
  Bench bench(SEED ^ 0x9e3779b97f4a7c15ull, dump_path);
  bench.args(argc, argv);
  if (!bench.dump_ok()) {
    std::printf("FAIL cannot write %s\n0 passed, 1 failed\n", dump_path.c_str());
    return 1;
  }
  bench.reset(4);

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

  // Tests: half from the row space, half random
  auto add_tests = [&](Phase &p, int count) {
    for (int i = 0; i < count; ++i) {
      if (i % 2 == 0 && !p.rows.empty()) {
        Vec v;
        for (int k = r(1, 4); k > 0; --k) v ^= p.rows[r(0, static_cast<int>(p.rows.size()) - 1)];
        p.tests.push_back(v);
      } else {
        p.tests.push_back(random_vec(rng, p.cols, i % 4 == 1 ? 0.5 : 0.03));
      }
    }
  };

  auto dense_phase = [&](const std::string &name, int cols, int rows, double density) {
    Phase p;
    p.name = name;
    p.cols = cols;
    for (int i = 0; i < rows; ++i) p.rows.push_back(random_vec(rng, cols, density));
    add_tests(p, 48);
    p.knobs = random_knobs(rng);
    p.labels.streams = r(1, 3);
    return p;
  };

  auto deficient_phase = [&](const std::string &name, int cols, int dim, int rows) {
    Phase p;
    p.name = name;
    p.cols = cols;
    std::vector<Vec> basis;
    for (int i = 0; i < dim; ++i) basis.push_back(r(0, 1) ? sparse_vec(rng, cols, r(1, 4)) : random_vec(rng, cols, 0.5));
    for (int i = 0; i < rows; ++i) p.rows.push_back(combination(rng, basis));
    add_tests(p, 64);
    p.expect_deficient = true;
    p.knobs = random_knobs(rng);
    p.labels.streams = r(1, 3);
    return p;
  };

  // Source labels worked by hand. Rows {0,1}, {1,2} and {0,2}: the third is
  // dropped, column 0 gets T = {0,1} and column 1 gets T = {1}, so source 0
  // carries lambda[0] and source 1 carries lambda[0] ^ lambda[1]. Column 2 is
  // free and column 5 is not registered, so their entries add nothing.
  {
    Phase p;
    p.name = "labels_worked_case";
    p.cols = 3;
    Vec a, b, c;
    a.set(0).set(1);
    b.set(1).set(2);
    c.set(0).set(2);
    p.rows = {a, b, c};
    p.labels.directed = {{0, 0x0000A5A5u}, {1, 0x3C000000u}, {2, 0x00FF0000u}, {5, 0x12345678u}, {0, 0x00000001u}};
    p.labels.expect = {0x0000A5A4u, 0x3C00A5A4u};
    p.expect_rank = 2;
    tally(bench.run(p));
  }

  // full rank and more than 128 rows
  {
    Phase p = dense_phase("full_rank_dense", COLS, 150, 0.5);
    p.expect_rank = COLS;
    tally(bench.run(p));
    Phase q = dense_phase("full_rank_400_rows", COLS, 400, 0.5);
    q.expect_rank = COLS;
    q.timing = TESTS_MIDWAY;
    tally(bench.run(q));
    // Lowest bits rise from row to row, so each new pivot column is already
    // set in about half of the earlier pivot rows.
    Phase s;
    s.name = "full_rank_staircase";
    for (int c = 0; c < COLS; ++c) {
      Vec v;
      v.set(c);
      for (int d = c + 1; d < COLS; ++d)
        if (r(0, 1)) v.set(d);
      s.rows.push_back(v);
    }
    add_tests(s, 32);
    s.expect_rank = COLS;
    tally(bench.run(s));
  }

  // rank deficient, duplicates and zero rows
  for (int i = 0; i < 6; ++i) {
    int cols = i < 3 ? COLS : r(8, COLS - 1);
    Phase p = deficient_phase("deficient_" + std::to_string(i), cols, r(1, cols - 1), r(20, 260));
    p.timing = static_cast<TestTiming>(i % 3);
    tally(bench.run(p));
  }
  {
    Phase p = dense_phase("duplicates_and_zeros", COLS, 60, 0.1);
    std::vector<Vec> rows;
    for (const Vec &v : p.rows) {
      rows.push_back(v);
      if (r(0, 2) == 0) rows.push_back(Vec());
      if (r(0, 2) == 0) rows.push_back(rows[r(0, static_cast<int>(rows.size()) - 1)]);
    }
    p.rows = rows;
    p.rows.insert(p.rows.begin(), Vec());
    tally(bench.run(p));
    Phase z;
    z.name = "all_zero_rows";
    z.rows.assign(20, Vec());
    add_tests(z, 16);
    z.expect_rank = 0;
    tally(bench.run(z));
  }

  // sparse rows like leftover checks
  for (int i = 0; i < 4; ++i) {
    Phase p;
    p.name = "sparse_" + std::to_string(i);
    p.cols = r(32, COLS);
    int rows = r(p.cols / 2, p.cols + 40);
    for (int k = 0; k < rows; ++k) p.rows.push_back(sparse_vec(rng, p.cols, r(1, 6)));
    add_tests(p, 64);
    p.timing = static_cast<TestTiming>(i % 3);
    p.knobs = random_knobs(rng);
    tally(bench.run(p));
  }

  // fewer registered columns than 128
  for (int cols : {0, 1, 2, 7, 64, 100, 127}) {
    Phase p = dense_phase("columns_" + std::to_string(cols), cols, cols + r(0, 20), 0.3);
    if (cols == 0) p.rows.assign(3, Vec());
    tally(bench.run(p));
    Phase d = deficient_phase("columns_" + std::to_string(cols) + "_deficient", cols, std::max(0, cols - 3), cols + 10);
    d.expect_deficient = cols > 0;
    tally(bench.run(d));
  }

  // back-to-back phases: large then small, nothing of the earlier phase seen
  for (int i = 0; i < 8; ++i) {
    Phase p = (i % 2 == 0) ? dense_phase("back_to_back_" + std::to_string(i), COLS, 140, 0.5)
                           : deficient_phase("back_to_back_" + std::to_string(i), r(1, 40), 1, r(1, 10));
    p.timing = static_cast<TestTiming>(r(0, 2));
    p.expect_deficient = false;
    // the small phases send no labels, so their source labels must read zero
    if (i % 2 == 1) p.labels.streams = 0;
    tally(bench.run(p));
  }

  // rows and tests offered together at full rate
  for (int i = 0; i < 4; ++i) {
    Phase p = dense_phase("contention_" + std::to_string(i), COLS, r(40, 160), 0.2);
    add_tests(p, 64);
    p.timing = TESTS_WITH_ROWS;
    p.knobs = Knobs();
    tally(bench.run(p));
  }

  // reset in the middle, then a phase with no start pulse, then one with
  for (int i = 0; i < 4; ++i) {
    Phase p = dense_phase("reset_mid_" + std::to_string(i), COLS, 140, 0.4);
    p.timing = TESTS_WITH_ROWS;
    p.reset_after = r(3, 200);
    bool ok = bench.run(p);
    Phase after = deficient_phase("after_reset_" + std::to_string(i), r(1, COLS), 1, 8);
    after.start = false;
    after.expect_deficient = false;
    ok = bench.run(after) && ok;
    Phase next = dense_phase("after_reset_start_" + std::to_string(i), r(1, COLS), 60, 0.3);
    ok = bench.run(next) && ok;
    tally(ok);
  }

  // label entries one a cycle, whole streams and random columns, at full
  // rank and rank deficient
  {
    Phase p = dense_phase("labels_full_rate", COLS, 140, 0.5);
    p.expect_rank = COLS;
    p.knobs = Knobs();
    p.labels.streams = 4;
    tally(bench.run(p));
    Phase q = deficient_phase("labels_full_rate_deficient", COLS, 90, 120);
    q.knobs = Knobs();
    q.labels.streams = 3;
    q.labels.in_order_only = true;
    tally(bench.run(q));
  }

  // rates at full offer
  {
    Phase p = dense_phase("rate_rows", COLS, 200, 0.5);
    p.tests.clear();
    for (int i = 0; i < 200; ++i) p.tests.push_back(random_vec(rng, COLS, 0.5));
    p.knobs = Knobs();
    p.measure = true;
    tally(bench.run(p));
  }

  // Vectors to reduce: sparse like open vectors, dense, and from the row space
  auto add_reduces = [&](Phase &p, int count) {
    for (int i = 0; i < count; ++i) {
      if (i % 3 == 0 && !p.rows.empty()) {
        Vec v;
        for (int k = r(1, 3); k > 0; --k) v ^= p.rows[r(0, static_cast<int>(p.rows.size()) - 1)];
        p.reduces.push_back(v);
      } else {
        p.reduces.push_back(i % 3 == 1 ? sparse_vec(rng, p.cols, r(1, 10)) : random_vec(rng, p.cols, 0.5));
      }
    }
  };

  // Rows with bits on columns that are still free, as the arrival rows of a
  // RESUME have, each raising the rank, with a few zero rows between them
  auto free_column_rows = [&](int cols, int count) {
    DenseElim scratch;
    scratch.start();
    for (int c = 0; c < cols; ++c) scratch.add_column(0);
    std::vector<Vec> rows;
    for (int i = 0; i < count; ++i) {
      std::vector<int> open;
      for (int c = 0; c < cols; ++c)
        if (!scratch.pivot(c)) open.push_back(c);
      Vec v;
      if (!open.empty() && r(0, 7) != 0) {
        for (int k = r(1, 5); k > 0; --k) v.flip(open[r(0, static_cast<int>(open.size()) - 1)]);
      }
      scratch.add_row(v, 0);
      rows.push_back(v);
    }
    return rows;
  };

  // RESUME start: empty, every column registered with variable 0, then the
  // arrival rows, the sweep tests of the old vectors and the image reductions
  {
    Phase e;
    e.name = "resume_empty";
    e.cols = 39;
    e.resume = true;
    add_tests(e, 24);
    add_reduces(e, 24);
    e.expect_rank = 0;
    tally(bench.run(e));
    for (int i = 0; i < 6; ++i) {
      Phase p;
      p.name = "resume_arrivals_" + std::to_string(i);
      p.cols = i == 0 ? 39 : i == 1 ? COLS : r(2, COLS);
      p.resume = true;
      p.rows = free_column_rows(p.cols, i == 0 ? 8 : r(1, p.cols + 4));
      for (int k = 0; k < 48; ++k) p.tests.push_back(sparse_vec(rng, p.cols, r(1, 12)));
      add_reduces(p, 48);
      p.knobs = i < 2 ? Knobs() : random_knobs(rng);
      p.labels.streams = i % 2;
      tally(bench.run(p));
    }
  }

  // Reductions after the rows as an image write makes them, then beside rows
  // and tests, then all three offered at full rate
  for (int i = 0; i < 4; ++i) {
    Phase p = i % 2 == 0 ? dense_phase("reduce_after_rows_" + std::to_string(i), i == 0 ? COLS : r(1, COLS), 100, 0.3)
                         : deficient_phase("reduce_after_rows_" + std::to_string(i), COLS, r(1, 100), 120);
    add_reduces(p, 96);
    p.knobs.red_pct = r(20, 90);
    if (i < 2) p.knobs = Knobs();
    p.measure = i < 2;
    tally(bench.run(p));
  }
  for (int i = 0; i < 4; ++i) {
    Phase p = deficient_phase("reduce_with_rows_" + std::to_string(i), COLS, r(20, 127), r(40, 200));
    add_reduces(p, 96);
    p.timing = static_cast<TestTiming>(i % 3);
    p.reduce_timing = i % 2 == 0 ? TESTS_WITH_ROWS : TESTS_MIDWAY;
    p.expect_deficient = false;
    tally(bench.run(p));
  }
  for (int i = 0; i < 2; ++i) {
    Phase p = dense_phase("reduce_contention_" + std::to_string(i), COLS, r(60, 160), 0.2);
    add_tests(p, 64);
    add_reduces(p, 128);
    p.timing = TESTS_WITH_ROWS;
    p.reduce_timing = TESTS_WITH_ROWS;
    p.knobs = Knobs();
    tally(bench.run(p));
  }

  // reset with reductions in flight
  for (int i = 0; i < 3; ++i) {
    Phase p = dense_phase("reduce_reset_mid_" + std::to_string(i), COLS, 60, 0.4);
    add_reduces(p, 100);
    p.reduce_timing = TESTS_WITH_ROWS;
    p.knobs = Knobs();
    p.reset_after = r(2, 90);
    bool ok = bench.run(p);
    Phase next = dense_phase("reduce_after_reset_" + std::to_string(i), r(1, COLS), 40, 0.3);
    add_reduces(next, 32);
    ok = bench.run(next) && ok;
    tally(ok);
  }

  bench.write_coverage();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
