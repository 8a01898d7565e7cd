// ============================================================================
// tb_inact.cpp : pen_inact testbench for commands and the vector port
// ============================================================================

#include <algorithm>
#include <array>
#include <bitset>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_inact.h"
#include "pen_ram_flip.h"
#include "verilated.h"

namespace {

// ============================================================================
// Commands of the unit specification, section 9
// ============================================================================

constexpr int COLS = 128;
constexpr int ORDINALS = 4096;
using Vec = std::bitset<COLS>;
using Labels = std::array<uint32_t, COLS>;

enum Op { UNIT = 0, TERM = 1, STORE = 2, ROW = 3, TEST = 4, LABEL = 5, LSEND = 6, VROW = 7 };

struct Cmd {
  Op op = UNIT;
  int ordinal = 0;
  int column = 0;
  uint32_t tag = 0;
  uint32_t label = 0;
};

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

// Coefficient vectors, accumulator and label array, applied in command order.
// A word with two flipped bits is uncorrectable: its value is not used and
// the error flag is set. One flipped bit is corrected.
class Model {
 public:
  struct Row {
    Vec row;
    uint32_t check;
    uint64_t seq;
  };
  struct Test {
    Vec vec;
    uint32_t tag;
  };
  struct Entry {
    int column;
    uint32_t value;
    uint64_t seq;
  };

  void start() {
    acc_.reset();
    labels_.fill(0);
    written_.assign(ORDINALS, false);
    corrupt_.assign(ORDINALS, 0);
    err = false;
  }

  bool written(int ordinal) const { return written_[ordinal]; }
  void corrupt(int ordinal, int bits) { corrupt_[ordinal] = bits; }
  const Labels &labels() const { return labels_; }

  void apply(const Cmd &cmd) {
    ++seq_;
    switch (cmd.op) {
      case UNIT:
        vec_[cmd.ordinal].reset();
        vec_[cmd.ordinal].set(cmd.column);
        written_[cmd.ordinal] = true;
        corrupt_[cmd.ordinal] = 0;
        break;
      case TERM:
        if (read(cmd.ordinal)) acc_ ^= vec_[cmd.ordinal];
        break;
      case STORE:
        vec_[cmd.ordinal] = acc_;
        acc_.reset();
        written_[cmd.ordinal] = true;
        corrupt_[cmd.ordinal] = 0;
        break;
      case ROW:
        rows.push_back({acc_, cmd.tag, seq_});
        acc_.reset();
        break;
      case TEST:
        if (read(cmd.ordinal)) tests.push_back({vec_[cmd.ordinal], cmd.tag});
        break;
      case LABEL:
        if (read(cmd.ordinal)) {
          for (int c = 0; c < COLS; ++c)
            if (vec_[cmd.ordinal].test(c)) labels_[c] ^= cmd.label;
        }
        break;
      case LSEND:
        for (int c = 0; c < COLS; ++c) entries.push_back({c, labels_[c], seq_});
        break;
      case VROW:
        if (read(cmd.ordinal)) rows.push_back({vec_[cmd.ordinal], cmd.tag, seq_});
        break;
    }
  }

  // Vector port of a state load and of the data phase. A port read reports an
  // uncorrectable word with its response and leaves the error flag alone.
  void port_write(int ordinal, const Vec &v) {
    vec_[ordinal] = v;
    written_[ordinal] = true;
    corrupt_[ordinal] = 0;
  }
  bool port_read(int ordinal, Vec *v) {
    *v = vec_[ordinal];
    if (corrupt_[ordinal] >= 2) {
      ++ue;
      return true;
    }
    if (corrupt_[ordinal] == 1) ++ce;
    return false;
  }

  bool quiet() const { return rows.empty() && tests.empty() && entries.empty(); }

  std::deque<Row> rows;
  std::deque<Test> tests;
  std::deque<Entry> entries;
  bool err = false;
  uint64_t ce = 0;
  uint64_t ue = 0;

 private:
  bool read(int ordinal) {
    if (corrupt_[ordinal] >= 2) {
      err = true;
      ++ue;
      return false;
    }
    if (corrupt_[ordinal] == 1) ++ce;
    return true;
  }

  std::array<Vec, ORDINALS> vec_{};
  std::vector<bool> written_ = std::vector<bool>(ORDINALS, false);
  std::vector<int> corrupt_ = std::vector<int>(ORDINALS, 0);
  Vec acc_;
  Labels labels_{};
  uint64_t seq_ = 0;
};

// ============================================================================
// Bench
// ============================================================================

// Readiness of pen_dense and command gaps, in percent
struct Knobs {
  int cmd_pct = 100;
  int row_pct = 100;
  int test_pct = 100;
  int busy_pct = 0;  // chance that pen_dense stays busy one more cycle
  int vw_pct = 100;  // offer rate of queued vector writes and reads
  int vr_pct = 100;
};

struct PortRead {
  int ordinal;
  uint64_t due;
  Vec vec;
  bool ecc;
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed) {
    ctx_ = std::make_unique<VerilatedContext>();
    top_ = std::make_unique<Vtb_inact>(ctx_.get());
  }

  void args(int argc, char **argv) { ctx_->commandArgs(argc, argv); }

  void write_coverage() {
#if VM_COVERAGE
    ctx_->coveragep()->write("coverage.dat");
#endif
  }

  // Case bookkeeping
  void begin(const std::string &name, const Knobs &knobs) {
    name_ = name;
    knobs_ = knobs;
    errors_.clear();
    entries_seen_ = 0;
    reads_seen_ = 0;
    writes_taken_ = 0;
    writes_held_ = 0;
    reads_beside_cmds_ = 0;
    ce_seen_ = 0;
    ue_seen_ = 0;
    model_.ce = 0;
    model_.ue = 0;
  }
  bool end();

  void reset(int cycles);
  void start();
  void issue(const Cmd &cmd);
  bool drain(int limit = 4000);
  void idle_cycles(int cycles) {
    for (int i = 0; i < cycles; ++i) cycle(nullptr);
  }

  // Flips data bits of a stored vector, seen by its next read
  void flip(int ordinal, int bits) {
    int array = pen_ram_find("u_vec_ram");
    if (array < 0) {
      fail("no RAM named u_vec_ram");
      return;
    }
    for (int b = 0; b < bits; ++b) pen_ram_flip(array, ordinal, 3 * b + 1);
    model_.corrupt(ordinal, bits);
  }

  // Reset in the middle of a label stream
  void reset_in_stream(int after);

  // Vector port traffic, offered from queues beside the commands
  void queue_write(int ordinal, const Vec &v) { vw_queue_.push_back({ordinal, v}); }
  void queue_read(int ordinal) { vr_queue_.push_back(ordinal); }
  bool port_quiet() const { return vw_queue_.empty() && vr_queue_.empty() && vr_due_.empty() && !vw_on_ && !vr_on_; }
  int reads_seen() const { return reads_seen_; }
  int writes_taken() const { return writes_taken_; }
  int writes_held() const { return writes_held_; }
  int reads_beside_cmds() const { return reads_beside_cmds_; }
  void set_knobs(const Knobs &knobs) { knobs_ = knobs; }

  const Model &model() const { return model_; }
  bool err() const { return top_->o_err; }
  int entries_seen() const { return entries_seen_; }
  std::mt19937_64 &rng() { return rng_; }
  void fail(const std::string &what) {
    if (errors_.size() < 12) errors_.push_back("cycle " + std::to_string(cycle_) + ": " + what);
  }

  // Label values as they left the unit, by column, for the worked cases
  const std::vector<std::pair<int, uint32_t>> &stream_log() const { return stream_log_; }
  void clear_stream_log() { stream_log_.clear(); }

 private:
  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vtb_inact> top_;
  Model model_;
  Knobs knobs_;
  std::string name_;
  std::vector<std::string> errors_;
  uint64_t cycle_ = 0;
  uint64_t ce_seen_ = 0;
  uint64_t ue_seen_ = 0;
  int entries_seen_ = 0;
  std::vector<std::pair<int, uint32_t>> stream_log_;

  std::deque<std::pair<int, Vec>> vw_queue_;
  std::deque<int> vr_queue_;
  std::deque<PortRead> vr_due_;
  bool vw_on_ = false;
  bool vr_on_ = false;
  int reads_seen_ = 0;
  int writes_taken_ = 0;
  int writes_held_ = 0;        // cycles a write was offered and held back
  int reads_beside_cmds_ = 0;  // reads taken in a cycle with a non-RAM command
  void drive_port();

  // pen_dense as seen by the unit: a taken row holds it busy for two
  // cycles, a test for three, a label entry for one
  int row_busy_ = 0;
  int other_busy_ = 0;
  int pend_outputs_ = 0;  // cycles in which a taken command may still read the RAM

  bool pct(int p) { return std::uniform_int_distribution<int>(0, 99)(rng_) < p; }
  void edge() {
    top_->i_clk = 1;
    top_->eval();
    ctx_->timeInc(1);
    top_->i_clk = 0;
    top_->eval();
    ctx_->timeInc(1);
    cycle_++;
  }
  void drive_cmd(const Cmd *cmd);
  bool cycle(const Cmd *cmd);
};

void Bench::reset(int cycles) {
  top_->i_rst_n = 0;
  top_->i_start = 0;
  for (int i = 0; i < cycles; ++i) {
    drive_cmd(nullptr);
    top_->i_row_ready = 1;
    top_->i_test_ready = 1;
    top_->i_dense_idle = 1;
    top_->i_vw_valid = vw_on_;
    top_->i_vr_valid = vr_on_;
    top_->eval();
    if (top_->o_cmd_ready || top_->o_row_valid || top_->o_test_valid || top_->o_lab_valid)
      fail("ready or valid high in reset");
    if (top_->o_vw_ready || top_->o_vr_ready) fail("vector port ready in reset");
    if (i > 0 && top_->o_vr_rsp_valid) fail("vector read response in reset");
    edge();
  }
  top_->i_rst_n = 1;
  row_busy_ = 0;
  other_busy_ = 0;
  pend_outputs_ = 0;
  // offered port requests are withdrawn, and reads in flight are lost
  vw_on_ = false;
  vr_on_ = false;
  top_->i_vw_valid = 0;
  top_->i_vr_valid = 0;
  vw_queue_.clear();
  vr_queue_.clear();
  vr_due_.clear();
  const uint64_t ce = model_.ce, ue = model_.ue;
  model_ = Model();
  model_.start();
  model_.ce = ce;
  model_.ue = ue;
}

void Bench::start() {
  drive_cmd(nullptr);
  top_->i_vw_valid = 0;
  top_->i_vr_valid = 0;
  top_->i_start = 1;
  top_->i_row_ready = 0;
  top_->i_test_ready = 0;
  top_->i_dense_idle = 1;
  top_->eval();
  if (!top_->o_idle) fail("start while not idle");
  edge();
  top_->i_start = 0;
  uint64_t ce = model_.ce, ue = model_.ue;
  model_.start();
  model_.ce = ce;
  model_.ue = ue;
  top_->eval();
  if (top_->o_err) fail("error flag not cleared by start");
}

void Bench::drive_cmd(const Cmd *cmd) {
  top_->i_cmd_valid = cmd != nullptr;
  if (cmd) {
    top_->i_cmd_op = cmd->op;
    top_->i_cmd_ordinal = cmd->ordinal;
    top_->i_cmd_column = cmd->column;
    top_->i_cmd_tag = cmd->tag;
    top_->i_cmd_label = cmd->label;
  }
}

// A queued request is offered at the knob's rate and then held until taken
void Bench::drive_port() {
  if (!vw_on_ && !vw_queue_.empty() && pct(knobs_.vw_pct)) vw_on_ = true;
  if (!vr_on_ && !vr_queue_.empty() && pct(knobs_.vr_pct)) vr_on_ = true;
  top_->i_vw_valid = vw_on_;
  if (vw_on_) {
    top_->i_vw_ordinal = vw_queue_.front().first;
    put_vec(top_->i_vw_vec, vw_queue_.front().second);
  }
  top_->i_vr_valid = vr_on_;
  if (vr_on_) top_->i_vr_ordinal = vr_queue_.front();
}

// One clock cycle. Returns true when the offered command was taken.
bool Bench::cycle(const Cmd *cmd) {
  drive_cmd(cmd);
  drive_port();
  top_->i_start = 0;
  top_->i_row_ready = pct(knobs_.row_pct);
  top_->i_test_ready = pct(knobs_.test_pct);
  const bool dense_idle = row_busy_ == 0 && other_busy_ == 0;
  top_->i_dense_idle = dense_idle;
  top_->eval();

  const bool cmd_fire = cmd && top_->o_cmd_ready;
  const bool row_fire = top_->o_row_valid && top_->i_row_ready;
  const bool test_fire = top_->o_test_valid && top_->i_test_ready;
  const bool vw_fire = vw_on_ && top_->o_vw_ready;
  const bool vr_fire = vr_on_ && top_->o_vr_ready;

  // Writes only into a unit that holds no command, reads only in a cycle
  // whose command does not use the RAM, and never both
  const bool cmd_uses_ram = cmd_fire && cmd->op != ROW && cmd->op != LSEND;
  if (vw_fire && (cmd || !model_.quiet() || pend_outputs_ > 0)) fail("vector write taken while a command is held");
  if (vw_on_ && !vw_fire) writes_held_++;
  if (vr_fire && cmd_uses_ram) fail("vector read taken beside a command access");
  if (vr_fire && vw_fire) fail("vector read and write taken together");
  if (vr_on_ && !vr_fire && !cmd_uses_ram && !vw_fire) fail("vector read refused in a free cycle");
  if (vr_fire && cmd_fire) reads_beside_cmds_++;

  // Read responses in request order, two cycles after the request
  if (top_->o_vr_rsp_valid) {
    if (vr_due_.empty()) {
      fail("vector read response without a read");
    } else {
      const PortRead want = vr_due_.front();
      vr_due_.pop_front();
      reads_seen_++;
      if (want.due != cycle_) fail("vector read response of ordinal " + std::to_string(want.ordinal) + " out of time");
      if (static_cast<bool>(top_->o_vr_rsp_ecc) != want.ecc)
        fail("vector read of ordinal " + std::to_string(want.ordinal) + " uncorrectable flag " +
             std::to_string(top_->o_vr_rsp_ecc));
      else if (!want.ecc && get_vec(top_->o_vr_rsp) != want.vec)
        fail("vector read of ordinal " + std::to_string(want.ordinal) + " differs from the model");
    }
  } else if (!vr_due_.empty() && vr_due_.front().due <= cycle_) {
    fail("vector read response missing");
    vr_due_.pop_front();
  }

  // Outputs are compared in command order
  if (row_fire) {
    if (model_.rows.empty()) {
      fail("row without a ROW command");
    } else {
      const Model::Row want = model_.rows.front();
      model_.rows.pop_front();
      if (get_vec(top_->o_row) != want.row || top_->o_row_check != want.check) fail("row differs from the model");
    }
  }
  if (test_fire) {
    if (model_.tests.empty()) {
      fail("test vector without a TEST command");
    } else {
      const Model::Test want = model_.tests.front();
      model_.tests.pop_front();
      if (get_vec(top_->o_test_vec) != want.vec || top_->o_test_tag != want.tag)
        fail("test vector differs from the model");
    }
  }
  if (top_->o_lab_valid) {
    entries_seen_++;
    stream_log_.push_back({static_cast<int>(top_->o_lab_col), static_cast<uint32_t>(top_->o_lab)});
    if (model_.entries.empty()) {
      fail("label entry without an LSEND command");
    } else {
      const Model::Entry want = model_.entries.front();
      model_.entries.pop_front();
      if (static_cast<int>(top_->o_lab_col) != want.column) {
        fail("label entry of column " + std::to_string(top_->o_lab_col) + ", expected " +
             std::to_string(want.column));
      } else if (top_->o_lab != want.value) {
        char text[120];
        std::snprintf(text, sizeof text, "label of column %d is 0x%08x, expected 0x%08x", want.column,
                      static_cast<uint32_t>(top_->o_lab), want.value);
        fail(text);
      }
      if (row_busy_ > 0) fail("label entry while pen_dense reduces a row");
      if (!model_.rows.empty() && model_.rows.front().seq < want.seq)
        fail("label entry before a row of an earlier command was taken");
    }
  }
  ce_seen_ += top_->o_ecc_ce;
  ue_seen_ += top_->o_ecc_ue;

  // Idle only with nothing held here or in pen_dense
  if (top_->o_idle) {
    if (cmd) fail("idle with a command offered");
    if (!model_.quiet()) fail("idle with rows, tests or label entries still due");
    if (!dense_idle) fail("idle while pen_dense is busy");
    if (static_cast<bool>(top_->o_err) != model_.err)
      fail("error flag " + std::to_string(top_->o_err) + " at idle, model " + std::to_string(model_.err));
  }

  if (cmd_fire) model_.apply(*cmd);
  if (vw_fire) {
    model_.port_write(vw_queue_.front().first, vw_queue_.front().second);
    vw_queue_.pop_front();
    vw_on_ = false;
    writes_taken_++;
  }
  if (vr_fire) {
    PortRead read{vr_queue_.front(), cycle_ + 2, Vec(), false};
    read.ecc = model_.port_read(read.ordinal, &read.vec);
    vr_due_.push_back(read);
    vr_queue_.pop_front();
    vr_on_ = false;
  }
  // Reads of a command return within three cycles of it
  pend_outputs_ = cmd_fire ? 2 : std::max(0, pend_outputs_ - 1);
  const bool lab_entry = top_->o_lab_valid;
  edge();

  // busy time of pen_dense
  if (row_busy_ > 0) row_busy_--;
  if (other_busy_ > 0) other_busy_--;
  if (row_busy_ > 0 && pct(knobs_.busy_pct)) row_busy_++;
  if (row_fire) row_busy_ = 2;
  if (test_fire) other_busy_ = std::max(other_busy_, 3);
  if (lab_entry) other_busy_ = std::max(other_busy_, 1);
  return cmd_fire;
}

// Once offered, a command stays valid until it is taken
void Bench::issue(const Cmd &cmd) {
  while (!pct(knobs_.cmd_pct)) cycle(nullptr);
  for (int wait = 0; wait < 2000; ++wait) {
    if (cycle(&cmd)) return;
  }
  fail("watchdog: command " + std::to_string(cmd.op) + " not taken");
}

// Runs until the unit is idle and every expected output has left
bool Bench::drain(int limit) {
  for (int i = 0; i < limit; ++i) {
    top_->eval();
    if (top_->o_idle && model_.quiet() && row_busy_ == 0 && other_busy_ == 0 && port_quiet()) return true;
    cycle(nullptr);
  }
  fail("watchdog: not idle after " + std::to_string(limit) + " cycles");
  return false;
}

void Bench::reset_in_stream(int after) {
  Cmd send;
  send.op = LSEND;
  issue(send);
  for (int i = 0; i < after; ++i) cycle(nullptr);
  reset(3);
  top_->eval();
  if (top_->o_lab_valid) fail("label entry after reset");
  // an entry after the reset finds no LSEND in the model and fails
  for (int i = 0; i < 4; ++i) cycle(nullptr);
}

bool Bench::end() {
  if (ce_seen_ != model_.ce || ue_seen_ != model_.ue)
    fail("SEC-DED events " + std::to_string(ce_seen_) + " corrected and " + std::to_string(ue_seen_) +
         " uncorrectable, expected " + std::to_string(model_.ce) + " and " + std::to_string(model_.ue));
  if (!errors_.empty()) {
    std::printf("FAIL %s\n", name_.c_str());
    for (const auto &e : errors_) std::printf("       %s\n", e.c_str());
    return false;
  }
  std::printf("pass %s: %d label entries\n", name_.c_str(), entries_seen_);
  return true;
}

// ============================================================================
// Programs
// ============================================================================

Cmd make_cmd(Op op, int ordinal, int column = 0, uint32_t tag = 0, uint32_t label = 0) {
  Cmd c;
  c.op = op;
  c.ordinal = ordinal;
  c.column = column;
  c.tag = tag;
  c.label = label;
  return c;
}

// A structure phase in the manner of pen_peel: unit vectors of the inactive
// columns, TERM and STORE groups, leftover ROWs and TESTs, then LABELs and
// LSENDs, with the kinds interleaved at random. With vrows, a part of the
// ROWs become VROWs of written vectors.
std::vector<Cmd> random_program(std::mt19937_64 &rng, int columns, int length, int lsends, bool vrows = false) {
  auto r = [&](int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); };
  std::uniform_int_distribution<uint32_t> word;
  std::vector<int> written;
  std::vector<Cmd> program;
  int next_column = 0;
  int terms = 0;
  auto fresh = [&]() {
    for (;;) {
      int ordinal = r(0, ORDINALS - 1);
      if (std::find(written.begin(), written.end(), ordinal) == written.end()) return ordinal;
    }
  };
  auto any_written = [&]() { return written[r(0, static_cast<int>(written.size()) - 1)]; };

  while (static_cast<int>(program.size()) < length) {
    int pick = r(0, 99);
    if ((pick < 15 || written.empty()) && next_column < columns) {
      int ordinal = fresh();
      program.push_back(make_cmd(UNIT, ordinal, next_column++));
      written.push_back(ordinal);
    } else if (written.empty()) {
      break;
    } else if (pick < 45) {
      program.push_back(make_cmd(TERM, any_written()));
      terms++;
    } else if (pick < 55) {
      int ordinal = r(0, 3) == 0 ? any_written() : fresh();
      program.push_back(make_cmd(STORE, ordinal));
      if (std::find(written.begin(), written.end(), ordinal) == written.end()) written.push_back(ordinal);
      terms = 0;
    } else if (pick < 62) {
      if (vrows && r(0, 1)) {
        program.push_back(make_cmd(VROW, any_written(), 0, word(rng) & 0x3FFF));
      } else {
        program.push_back(make_cmd(ROW, 0, 0, word(rng) & 0x3FFF));
        terms = 0;
      }
    } else if (pick < 72) {
      program.push_back(make_cmd(TEST, any_written(), 0, word(rng) & 0x3FFF));
    } else if (pick < 97) {
      program.push_back(make_cmd(LABEL, any_written(), 0, 0, word(rng)));
    } else if (lsends > 0) {
      program.push_back(make_cmd(LSEND, 0));
      lsends--;
    }
  }
  program.push_back(make_cmd(LSEND, 0));
  return program;
}

Knobs random_knobs(std::mt19937_64 &rng) {
  auto r = [&](int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); };
  Knobs k;
  k.cmd_pct = r(40, 100);
  k.row_pct = r(10, 100);
  k.test_pct = r(10, 100);
  k.busy_pct = r(0, 60);
  return k;
}

Vec random_vec(std::mt19937_64 &rng) {
  Vec v;
  std::uniform_int_distribution<uint32_t> word;
  for (int w = 0; w < COLS / 32; ++w) {
    uint32_t bits = word(rng);
    for (int b = 0; b < 32; ++b)
      if ((bits >> b) & 1u) v.set(32 * w + b);
  }
  return v;
}

// Distinct ordinals spread over the whole RAM
std::vector<int> pick_ordinals(std::mt19937_64 &rng, int count) {
  std::vector<int> all(ORDINALS);
  for (int i = 0; i < ORDINALS; ++i) all[i] = i;
  std::shuffle(all.begin(), all.end(), rng);
  all.resize(count);
  return all;
}

// Label of column c in the last 128 entries of the stream
uint32_t streamed(const Bench &bench, int column) {
  const auto &log = bench.stream_log();
  if (log.size() < COLS) return 0xDEADBEEFu;
  return log[log.size() - COLS + column].second;
}

}  // namespace

// ============================================================================
// Test list
// ============================================================================

int main(int argc, char **argv) {
  constexpr uint64_t SEED = 0x494e4143ull;
  std::mt19937_64 rng(SEED);
  Bench bench(SEED ^ 0x5bd1e995ull);
  bench.args(argc, argv);
  bench.reset(4);

  int passed = 0, failed = 0;
  auto tally = [&](bool ok) { ok ? passed++ : failed++; };
  auto run = [&](const std::vector<Cmd> &program) {
    for (const Cmd &cmd : program) bench.issue(cmd);
    bench.drain();
  };

  // Worked case. Columns 0 and 3 are unit vectors at ordinals 10 and 11, and
  // ordinal 12 stores their sum. LABEL 0xA on ordinal 12 and 0x5 on ordinal
  // 11 leave 0xA in entry 0, 0xF in entry 3 and zero elsewhere.
  {
    bench.begin("label_worked_case", Knobs());
    bench.start();
    bench.clear_stream_log();
    run({make_cmd(UNIT, 10, 0), make_cmd(UNIT, 11, 3), make_cmd(TERM, 10), make_cmd(TERM, 11), make_cmd(STORE, 12),
         make_cmd(LABEL, 12, 0, 0, 0xA), make_cmd(LABEL, 11, 0, 0, 0x5), make_cmd(LSEND, 0)});
    for (int c = 0; c < COLS; ++c) {
      uint32_t want = c == 0 ? 0xAu : c == 3 ? 0xFu : 0u;
      if (streamed(bench, c) != want) bench.fail("worked case: entry " + std::to_string(c) + " differs");
    }
    tally(bench.end());
  }

  // LABELs straight before and after an LSEND, then a second LSEND that
  // carries both; a start clears the array
  {
    bench.begin("label_order", Knobs());
    bench.start();
    bench.clear_stream_log();
    run({make_cmd(UNIT, 0, 5), make_cmd(UNIT, 1, 127), make_cmd(LABEL, 0, 0, 0, 0x11110000u),
         make_cmd(LSEND, 0), make_cmd(LABEL, 1, 0, 0, 0x00002222u), make_cmd(LABEL, 0, 0, 0, 0x00000001u),
         make_cmd(LSEND, 0)});
    if (bench.stream_log().size() != 2 * COLS) bench.fail("two streams expected");
    if (streamed(bench, 5) != 0x11110001u || streamed(bench, 127) != 0x00002222u)
      bench.fail("second stream does not carry the later labels");
    bench.start();
    bench.clear_stream_log();
    run({make_cmd(LSEND, 0)});
    for (int c = 0; c < COLS; ++c)
      if (streamed(bench, c) != 0) bench.fail("label array not cleared by start");
    tally(bench.end());
  }

  // An LSEND waits for an earlier row that pen_dense holds back
  {
    Knobs k;
    k.row_pct = 3;
    k.busy_pct = 50;
    bench.begin("lsend_after_rows", k);
    bench.start();
    run({make_cmd(UNIT, 100, 0), make_cmd(UNIT, 101, 1), make_cmd(TERM, 100), make_cmd(TERM, 101),
         make_cmd(ROW, 0, 0, 77), make_cmd(LABEL, 100, 0, 0, 0xCAFEF00Du), make_cmd(LSEND, 0),
         make_cmd(ROW, 0, 0, 78), make_cmd(TERM, 101), make_cmd(ROW, 0, 0, 79), make_cmd(LSEND, 0)});
    tally(bench.end());
  }

  // Uncorrectable vectors leave the array unchanged and raise the error flag
  // until the next start. A corrected vector is used as stored.
  {
    bench.begin("label_uncorrectable", Knobs());
    bench.start();
    run({make_cmd(UNIT, 200, 0), make_cmd(UNIT, 201, 1), make_cmd(UNIT, 202, 2), make_cmd(TERM, 200),
         make_cmd(TERM, 201), make_cmd(STORE, 203)});
    bench.flip(203, 2);
    bench.flip(202, 1);
    bench.clear_stream_log();
    run({make_cmd(LABEL, 201, 0, 0, 0x0F0F0F0Fu), make_cmd(LABEL, 203, 0, 0, 0xFFFFFFFFu),
         make_cmd(LABEL, 202, 0, 0, 0x12345678u), make_cmd(LSEND, 0)});
    if (streamed(bench, 0) != 0 || streamed(bench, 1) != 0x0F0F0F0Fu || streamed(bench, 2) != 0x12345678u)
      bench.fail("uncorrectable vector changed the array, or a corrected one was not applied");
    if (!bench.err()) bench.fail("error flag not raised");
    bench.idle_cycles(20);
    if (!bench.err()) bench.fail("error flag dropped before a start");
    bench.start();
    run({make_cmd(UNIT, 203, 4), make_cmd(LABEL, 203, 0, 0, 0x1u), make_cmd(LSEND, 0)});
    if (streamed(bench, 4) != 0x1u) bench.fail("rewritten vector not used after the error");
    tally(bench.end());
  }

  // Random programs with every kind of command, random readiness of pen_dense
  for (int i = 0; i < 24; ++i) {
    int columns = i < 4 ? COLS : std::uniform_int_distribution<int>(1, COLS)(rng);
    Knobs k = i % 6 == 0 ? Knobs() : random_knobs(rng);
    bench.begin("random_" + std::to_string(i), k);
    bench.start();
    run(random_program(rng, columns, std::uniform_int_distribution<int>(100, 600)(rng), i % 3));
    tally(bench.end());
  }

  // Vector writes of a state load, then reads of every vector in random
  // order at full rate and with gaps, among them the lowest and highest
  // ordinals
  {
    bench.begin("vector_write_read", Knobs());
    bench.start();
    std::vector<int> ordinals = pick_ordinals(rng, 300);
    ordinals[0] = 0;
    ordinals[1] = ORDINALS - 1;
    for (int o : ordinals) bench.queue_write(o, random_vec(rng));
    bench.drain();
    std::shuffle(ordinals.begin(), ordinals.end(), rng);
    for (int o : ordinals) bench.queue_read(o);
    bench.drain();
    Knobs gaps;
    gaps.vw_pct = 30;
    gaps.vr_pct = 40;
    bench.set_knobs(gaps);
    for (int i = 0; i < 100; ++i) bench.queue_write(ordinals[i], random_vec(rng));
    for (int i = 0; i < 300; ++i) bench.queue_read(ordinals[i]);
    bench.drain();
    if (bench.reads_seen() != 600) bench.fail("expected 600 read responses, saw " + std::to_string(bench.reads_seen()));
    tally(bench.end());
  }

  // A single flipped bit is corrected, a double flip is flagged with the
  // response and leaves the error flag clear. A rewrite clears both.
  {
    bench.begin("vector_read_flips", Knobs());
    bench.start();
    std::vector<int> ordinals = pick_ordinals(rng, 12);
    for (int o : ordinals) bench.queue_write(o, random_vec(rng));
    bench.drain();
    for (int i = 0; i < 12; ++i)
      if (i % 3) bench.flip(ordinals[i], i % 3);
    for (int o : ordinals) bench.queue_read(o);
    bench.drain();
    if (bench.err()) bench.fail("error flag raised by a port read");
    for (int o : ordinals) bench.queue_write(o, random_vec(rng));
    for (int o : ordinals) bench.queue_read(o);
    bench.drain();
    tally(bench.end());
  }

  // A write offered while commands run waits until the unit holds none
  {
    Knobs k;
    k.row_pct = 20;
    k.busy_pct = 40;
    bench.begin("vector_write_waits", k);
    bench.start();
    std::vector<int> ordinals = pick_ordinals(rng, 40);
    std::vector<Cmd> program;
    for (int i = 0; i < 8; ++i) program.push_back(make_cmd(UNIT, ordinals[i], i));
    for (int i = 0; i < 8; ++i) program.push_back(make_cmd(TERM, ordinals[i]));
    program.push_back(make_cmd(ROW, 0, 0, 5));
    program.push_back(make_cmd(TEST, ordinals[3], 0, 6));
    for (int i = 8; i < 40; ++i) bench.queue_write(ordinals[i], random_vec(rng));
    run(program);
    for (int o : ordinals) bench.queue_read(o);
    bench.drain();
    if (bench.writes_held() == 0) bench.fail("case not reached: no write was held back by a command");
    std::printf("     vector_write_waits: %d cycles of writes held\n", bench.writes_held());
    tally(bench.end());
  }

  // VROW rows against the written vectors, a corrected one among them, and an
  // uncorrectable one that is dropped and raises the error flag
  {
    Knobs k;
    k.row_pct = 30;
    k.busy_pct = 30;
    bench.begin("vrow_rows", k);
    bench.start();
    std::vector<int> ordinals = pick_ordinals(rng, 24);
    for (int o : ordinals) bench.queue_write(o, random_vec(rng));
    bench.drain();
    bench.flip(ordinals[5], 1);
    std::vector<Cmd> program;
    for (int i = 0; i < 24; ++i) program.push_back(make_cmd(VROW, ordinals[i], 0, 0x100 + i));
    run(program);
    if (bench.err()) bench.fail("error flag raised by a corrected vector");
    bench.flip(ordinals[7], 2);
    run({make_cmd(VROW, ordinals[6], 0, 1), make_cmd(VROW, ordinals[7], 0, 2), make_cmd(VROW, ordinals[8], 0, 3)});
    if (!bench.err()) bench.fail("error flag not raised by an uncorrectable VROW");
    tally(bench.end());
  }

  // VROWs beside ROWs built from TERMs, TESTs and LSENDs, at full rate and
  // with a slow pen_dense
  for (int i = 0; i < 2; ++i) {
    Knobs k;
    if (i) {
      k.row_pct = 15;
      k.busy_pct = 50;
    }
    bench.begin("vrow_mixed_" + std::to_string(i), k);
    bench.start();
    std::vector<int> ordinals = pick_ordinals(rng, 16);
    for (int o : ordinals) bench.queue_write(o, random_vec(rng));
    bench.drain();
    std::vector<Cmd> program;
    for (int n = 0; n < 60; ++n) {
      int o = ordinals[n % 16];
      switch (n % 6) {
        case 0: program.push_back(make_cmd(TERM, o)); break;
        case 1: program.push_back(make_cmd(VROW, o, 0, n)); break;
        case 2: program.push_back(make_cmd(ROW, 0, 0, n)); break;
        case 3: program.push_back(make_cmd(VROW, o, 0, n)); break;
        case 4: program.push_back(make_cmd(TEST, o, 0, n)); break;
        default: program.push_back(n % 12 == 5 ? make_cmd(LSEND, 0) : make_cmd(LABEL, o, 0, 0, 1u << (n % 32))); break;
      }
    }
    run(program);
    tally(bench.end());
  }

  // Reads interleaved with random programs that carry VROWs: every read is
  // taken in a cycle without a command access, and returns the vector as the
  // commands before it left it
  for (int i = 0; i < 8; ++i) {
    Knobs k = i % 4 == 0 ? Knobs() : random_knobs(rng);
    k.vr_pct = i % 2 ? 100 : std::uniform_int_distribution<int>(20, 90)(rng);
    bench.begin("reads_with_commands_" + std::to_string(i), k);
    bench.start();
    std::vector<int> ordinals = pick_ordinals(rng, 64);
    for (int o : ordinals) bench.queue_write(o, random_vec(rng));
    bench.drain();
    std::vector<Cmd> program = random_program(rng, std::uniform_int_distribution<int>(8, COLS)(rng), 300, 1, true);
    std::vector<Cmd> with_reads;
    for (const Cmd &c : program) {
      with_reads.push_back(c);
      // a VROW may name a loaded vector in place of one written by the program
      if (with_reads.back().op == VROW && std::uniform_int_distribution<int>(0, 1)(rng))
        with_reads.back().ordinal = ordinals[std::uniform_int_distribution<int>(0, 63)(rng)];
    }
    for (int n = 0; n < 500; ++n) bench.queue_read(ordinals[n % 64]);
    for (const Cmd &c : with_reads) bench.issue(c);
    bench.drain(6000);
    if (k.vr_pct == 100 && bench.reads_beside_cmds() == 0)
      bench.fail("case not reached: no read beside a ROW or LSEND");
    std::printf("     reads_with_commands_%d: %d reads, %d beside a ROW or LSEND\n", i, bench.reads_seen(),
                bench.reads_beside_cmds());
    tally(bench.end());
  }

  // Reset with reads in flight and a write offered, then a write and a read
  // in the first cycle after the reset
  for (int after : {0, 1, 2, 7}) {
    bench.begin("vector_reset_" + std::to_string(after), Knobs());
    bench.start();
    std::vector<int> ordinals = pick_ordinals(rng, 20);
    for (int o : ordinals) bench.queue_write(o, random_vec(rng));
    bench.drain();
    for (int o : ordinals) bench.queue_read(o);
    bench.queue_write(ordinals[0], random_vec(rng));
    bench.idle_cycles(after);
    bench.reset(2);
    bench.queue_write(ordinals[1], random_vec(rng));
    bench.queue_read(ordinals[1]);
    bench.drain();
    if (bench.reads_seen() < after - 2 || bench.reads_seen() > after + 1)
      bench.fail("reads answered before the reset: " + std::to_string(bench.reads_seen()));
    tally(bench.end());
  }

  // Reset in the middle of a label stream, then a new phase from its start
  for (int after : {0, 1, 60, 127}) {
    bench.begin("reset_in_stream_" + std::to_string(after), Knobs());
    bench.start();
    run(random_program(rng, 40, 120, 0));
    bench.reset_in_stream(after);
    bench.start();
    run(random_program(rng, 20, 80, 1));
    tally(bench.end());
  }

  bench.write_coverage();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
