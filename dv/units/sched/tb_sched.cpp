// ============================================================================
// tb_sched.cpp : pen_sched testbench of the RS data phase
// ============================================================================

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_sched.h"
#include "verilated.h"

namespace {

constexpr int LANES = 4;
constexpr int SLOT_W = 6;
constexpr int GF_W = 8;
constexpr int RSP_LATENCY = 2;
constexpr uint64_t WATCHDOG = 100000;

enum { XOP_FETCH = 0, XOP_SLOT = 1, XOP_STORE = 2, XOP_END = 5 };
const char *kind_name(int kind) {
  static const char *names[] = {"FETCH", "SLOT", "STORE", "COPY", "BITMAP", "END", "TEST", "?"};
  return names[kind & 7];
}

// ============================================================================
// Jobs and expected program
// ============================================================================

struct Job {
  std::string name;
  uint32_t n = 20;
  uint32_t k = 14;
  uint32_t seg_size = 400;
  uint32_t stride = 0x1000;
  uint64_t block_base = 0x20000000;
  bool restore_parity = false;
  std::vector<uint32_t> erased;
  std::vector<std::vector<uint8_t>> m;  // m[column][target], 32 targets
  int var_stall = 0;                    // percent of cycles without var ready
  int op_stall = 0;                     // percent of cycles without op ready
};

struct Op {
  int kind = 0;
  uint64_t addr = 0;
  uint32_t beats = 0;
  uint32_t seg = 0;
  uint32_t stripe = 0;
  bool chain = false;
  uint32_t src_slot = 0;
  uint32_t valid = 0;
  uint32_t load = 0;
  uint32_t slot[LANES] = {};
  uint32_t coef[LANES] = {};
};

std::string describe(const Op &op) {
  char text[200];
  std::snprintf(text, sizeof text, "%s seg %u stripe %u beats %u addr %llx chain %d src %u valid %x load %x",
                kind_name(op.kind), op.seg, op.stripe, op.beats, static_cast<unsigned long long>(op.addr),
                op.chain, op.src_slot, op.valid, op.load);
  std::string out = text;
  for (int lane = 0; lane < LANES; ++lane) {
    if (op.valid >> lane & 1) {
      std::snprintf(text, sizeof text, " [%u]=%02x", op.slot[lane], op.coef[lane]);
      out += text;
    }
  }
  return out;
}

// Fields named by the data-phase program rules, the rest left open
bool same(const Op &want, const Op &got) {
  if (want.kind != got.kind) return false;
  if (want.kind == XOP_END) return true;
  if (want.beats != got.beats || want.stripe != got.stripe) return false;
  if (want.kind == XOP_STORE) return want.addr == got.addr && want.src_slot == got.src_slot;
  if (want.chain != got.chain || want.valid != got.valid) return false;
  if ((want.load & want.valid) != (got.load & got.valid)) return false;
  if (want.kind == XOP_FETCH && (want.addr != got.addr || want.seg != got.seg)) return false;
  for (int lane = 0; lane < LANES; ++lane) {
    if (!(want.valid >> lane & 1)) continue;
    if (want.slot[lane] != got.slot[lane] || want.coef[lane] != got.coef[lane]) return false;
  }
  return true;
}

// Program of an RS DECODE data phase without TRAILERS or CHECK: per stripe,
// one chain of FETCH groups for every received column that is not zero on
// the computed targets, a SLOT clear when none is, then a STORE of every
// computed target to its own segment
std::vector<Op> expected_program(const Job &job) {
  std::vector<Op> ops;
  std::vector<bool> is_erased(job.n, false);
  for (uint32_t v : job.erased) is_erased[v] = true;

  uint32_t targets = job.erased.size();
  std::vector<bool> computed(targets);
  for (uint32_t t = 0; t < targets; ++t) computed[t] = job.erased[t] < job.k || job.restore_parity;
  auto lanes_of = [&](uint32_t group) {
    uint32_t valid = 0;
    for (int lane = 0; lane < LANES; ++lane) {
      uint32_t t = group * LANES + lane;
      if (t < targets && computed[t]) valid |= 1u << lane;
    }
    return valid;
  };
  std::vector<uint32_t> groups;
  for (uint32_t group = 0; group * LANES < targets; ++group) {
    if (lanes_of(group)) groups.push_back(group);
  }

  uint32_t beats_total = job.seg_size / 16;
  uint32_t stripes = (beats_total + 15) / 16;
  if (!groups.empty()) {
    for (uint32_t stripe = 0; stripe < stripes; ++stripe) {
      uint32_t beats = (stripe + 1 == stripes) ? beats_total - 16 * stripe : 16;
      bool fed = false;
      auto group_op = [&](int kind, uint32_t group, size_t position, uint32_t column) {
        Op op;
        op.kind = kind;
        op.beats = beats;
        op.stripe = stripe;
        op.chain = position + 1 < groups.size();
        op.valid = lanes_of(group);
        op.load = (kind == XOP_SLOT || !fed) ? op.valid : 0;
        for (int lane = 0; lane < LANES; ++lane) {
          op.slot[lane] = group * LANES + lane;
          op.coef[lane] = (kind == XOP_FETCH) ? job.m[column][group * LANES + lane] : 0;
        }
        if (kind == XOP_FETCH) {
          op.seg = column;
          op.addr = job.block_base + uint64_t(column) * job.stride + 256 * stripe;
        }
        return op;
      };

      for (uint32_t column = 0; column < job.n; ++column) {
        if (is_erased[column]) continue;
        bool nonzero = false;
        for (uint32_t t = 0; t < targets; ++t) nonzero |= computed[t] && job.m[column][t] != 0;
        if (!nonzero) continue;
        for (size_t position = 0; position < groups.size(); ++position) {
          ops.push_back(group_op(XOP_FETCH, groups[position], position, column));
        }
        fed = true;
      }
      if (!fed) {
        for (size_t position = 0; position < groups.size(); ++position) {
          ops.push_back(group_op(XOP_SLOT, groups[position], position, 0));
        }
      }
      for (uint32_t t = 0; t < targets; ++t) {
        if (!computed[t]) continue;
        Op op;
        op.kind = XOP_STORE;
        op.beats = beats;
        op.stripe = stripe;
        op.src_slot = t;
        op.addr = job.block_base + uint64_t(job.erased[t]) * job.stride + 256 * stripe;
        ops.push_back(op);
      }
    }
  }
  Op end;
  end.kind = XOP_END;
  ops.push_back(end);
  return ops;
}

// ============================================================================
// Bench
// ============================================================================

class Bench {
 public:
  Bench(int argc, char **argv, uint32_t seed) : context_(new VerilatedContext), rng_(seed * 2654435761u) {
    context_->commandArgs(argc, argv);
    top_ = std::make_unique<Vtb_sched>(context_.get());
  }
  ~Bench() { top_->final(); }

  void reset() {
    top_->i_rst_n = 0;
    idle_inputs();
    for (int cycle = 0; cycle < 4; ++cycle) tick();
    top_->i_rst_n = 1;
  }

  bool run(const Job &job);

 private:
  void idle_inputs() {
    top_->i_start = 0;
    top_->i_var_req_ready = 0;
    top_->i_var_rsp_valid = 0;
    top_->i_m_rsp_valid = 0;
    top_->i_op_ready = 0;
    top_->i_xdone = 0;
  }

  void tick() {
    top_->i_clk = 0;
    top_->eval();
    context_->timeInc(1);
    top_->i_clk = 1;
    top_->eval();
    context_->timeInc(1);
    ++cycle_;
  }

  void fail(const std::string &why) {
    if (failures_++ < 8) std::printf("    %s\n", why.c_str());
  }

  Op sample_op() const {
    Op op;
    op.kind = top_->o_op_kind;
    op.addr = top_->o_op_addr;
    op.beats = top_->o_op_beats;
    op.seg = top_->o_op_seg;
    op.stripe = top_->o_op_stripe;
    op.chain = top_->o_op_chain;
    op.src_slot = top_->o_op_src_slot;
    op.valid = top_->o_op_valid_lanes;
    op.load = top_->o_op_load;
    for (int lane = 0; lane < LANES; ++lane) {
      op.slot[lane] = (top_->o_op_slot >> (lane * SLOT_W)) & ((1u << SLOT_W) - 1);
      op.coef[lane] = (top_->o_op_coef >> (lane * GF_W)) & 0xff;
    }
    return op;
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_sched> top_;
  std::mt19937 rng_;
  uint64_t cycle_ = 0;
  int failures_ = 0;
};

bool Bench::run(const Job &job) {
  failures_ = 0;
  std::vector<Op> want = expected_program(job);
  std::vector<int> ordinal(job.n, -1);
  for (size_t t = 0; t < job.erased.size(); ++t) ordinal[job.erased[t]] = t;

  top_->i_n = job.n;
  top_->i_k = job.k;
  top_->i_seg_size = job.seg_size;
  top_->i_stride = job.stride;
  top_->i_block_base = job.block_base;
  top_->i_restore_parity = job.restore_parity;
  idle_inputs();
  top_->i_start = 1;
  tick();
  top_->i_start = 0;

  // responses in flight, as (cycle due, payload)
  std::deque<std::pair<uint64_t, uint32_t>> var_rsp;
  std::deque<std::pair<uint64_t, uint32_t>> m_rsp;
  std::vector<Op> got;
  uint32_t var_next = 0;
  bool var_held = false;
  uint32_t var_held_index = 0;
  bool op_held = false;
  Op op_held_value;
  int xdone_in = -1;
  bool done = false;
  uint64_t start = cycle_;
  std::uniform_int_distribution<int> percent(0, 99);

  while (!done && cycle_ - start < WATCHDOG) {
    top_->i_var_req_ready = percent(rng_) >= job.var_stall;
    top_->i_op_ready = percent(rng_) >= job.op_stall;
    top_->i_var_rsp_valid = !var_rsp.empty() && var_rsp.front().first <= cycle_;
    if (top_->i_var_rsp_valid) {
      uint32_t index = var_rsp.front().second;
      top_->i_var_erased = ordinal[index] >= 0;
      top_->i_var_ordinal = ordinal[index] >= 0 ? ordinal[index] : 0;
    }
    top_->i_m_rsp_valid = !m_rsp.empty() && m_rsp.front().first <= cycle_;
    if (top_->i_m_rsp_valid) {
      uint32_t column = m_rsp.front().second >> 8;
      uint32_t group = m_rsp.front().second & 0xff;
      uint32_t coef = 0;
      for (int lane = 0; lane < LANES; ++lane) coef |= uint32_t(job.m[column][group * LANES + lane]) << (lane * GF_W);
      top_->i_m_coef = coef;
    }
    top_->i_xdone = xdone_in == 0;
    if (xdone_in >= 0) --xdone_in;
    top_->eval();

    // stream rule on the variable state port, then the walk order
    if (var_held && !(top_->o_var_req_valid && top_->o_var_req == var_held_index)) {
      fail("variable request " + std::to_string(var_held_index) + " changed or dropped before ready");
    }
    var_held = top_->o_var_req_valid && !top_->i_var_req_ready;
    var_held_index = top_->o_var_req;
    if (top_->o_var_req_valid && top_->i_var_req_ready) {
      if (top_->o_var_req != var_next) {
        fail("variable read " + std::to_string(top_->o_var_req) + ", expected " + std::to_string(var_next));
      }
      var_next = top_->o_var_req + 1;
      var_rsp.emplace_back(cycle_ + RSP_LATENCY, top_->o_var_req);
    }

    if (top_->o_m_req_valid) {
      if (top_->o_m_column >= job.n) fail("matrix read of column " + std::to_string(top_->o_m_column));
      m_rsp.emplace_back(cycle_ + RSP_LATENCY, (uint32_t(top_->o_m_column) << 8) | top_->o_m_group);
    }

    // stream rule on the operation port, then the program
    Op now = sample_op();
    if (op_held && !(top_->o_op_valid && same(op_held_value, now) && op_held_value.seg == now.seg)) {
      fail("operation changed or dropped before ready: " + describe(op_held_value));
    }
    op_held = top_->o_op_valid && !top_->i_op_ready;
    op_held_value = now;
    if (top_->o_op_valid && top_->i_op_ready) {
      size_t position = got.size();
      if (position >= want.size()) {
        fail("extra operation " + describe(now));
      } else if (!same(want[position], now)) {
        fail("operation " + std::to_string(position) + ": got " + describe(now));
        fail("  expected " + describe(want[position]));
      }
      got.push_back(now);
      if (now.kind == XOP_END) xdone_in = 3;
    }

    if (top_->o_rec_req_valid || top_->o_dq_valid || top_->o_row_req_valid) {
      fail("request on a port of binary jobs");
    }
    done = top_->o_done;
    tick();
    if (!var_rsp.empty() && top_->i_var_rsp_valid) var_rsp.pop_front();
    if (!m_rsp.empty() && top_->i_m_rsp_valid) m_rsp.pop_front();
  }

  if (!done) fail("watchdog: no done after " + std::to_string(WATCHDOG) + " cycles");
  if (var_next != job.n) fail("variable walk ended at " + std::to_string(var_next) + " of " + std::to_string(job.n));
  if (got.size() != want.size()) {
    fail(std::to_string(got.size()) + " operations, expected " + std::to_string(want.size()));
  }
  if (done && top_->o_ecc_error) fail("ECC error reported");
  std::printf("%-28s %s n=%u e=%zu ops=%zu cycles=%llu\n", job.name.c_str(), failures_ ? "FAIL" : "pass", job.n,
              job.erased.size(), got.size(), static_cast<unsigned long long>(cycle_ - start));
  return failures_ == 0;
}

}  // namespace

// ============================================================================
// Cases
// ============================================================================

int main(int argc, char **argv) {
  uint32_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed = std::stoul(arg.substr(6));
  }
  std::mt19937 rng(seed);
  auto r = [&](uint32_t low, uint32_t high) { return std::uniform_int_distribution<uint32_t>(low, high)(rng); };

  auto make_job = [&](const std::string &name, uint32_t n, uint32_t k, uint32_t e, uint32_t seg_size) {
    Job job;
    job.name = name;
    job.n = n;
    job.k = k;
    job.seg_size = seg_size;
    std::vector<uint32_t> order(n);
    for (uint32_t i = 0; i < n; ++i) order[i] = i;
    std::shuffle(order.begin(), order.end(), rng);
    job.erased.assign(order.begin(), order.begin() + e);
    std::sort(job.erased.begin(), job.erased.end());
    job.m.assign(n, std::vector<uint8_t>(32, 0));
    for (auto &column : job.m) {
      for (auto &coef : column) coef = r(0, 3) ? r(1, 255) : 0;
    }
    return job;
  };

  Bench bench(argc, argv, seed);
  bench.reset();
  // Stop at the first failing test, for runs that only need a verdict
  const bool first_failure = std::find(argv + 1, argv + argc, std::string("+first_failure")) != argv + argc;
  int passed = 0;
  int failed = 0;
  auto tally = [&](bool ok) {
    ok ? ++passed : ++failed;
    if (!ok && first_failure) {
      std::printf("stopped at the first failure\n");
      std::exit(1);
    }
  };

  // no backpressure, then stalls on the variable state port and on operations
  for (int stall : {0, 40, 75}) {
    Job job = make_job("rs_20_14_e3_stall" + std::to_string(stall), 20, 14, 3, 400);
    job.var_stall = stall;
    job.op_stall = stall / 2;
    tally(bench.run(job));
  }

  // all targets across two groups, some of them parity
  {
    Job job = make_job("rs_24_16_e6_parity", 24, 16, 6, 512);
    job.restore_parity = true;
    job.var_stall = 50;
    job.op_stall = 30;
    tally(bench.run(job));
  }

  // zero columns on the computed lanes, and a stripe that no column feeds
  {
    Job job = make_job("rs_32_24_e5_zero_columns", 32, 24, 5, 48);
    for (uint32_t column = 0; column < job.n; column += 3) {
      for (uint32_t t = 0; t < 32; ++t) job.m[column][t] = 0;
    }
    job.var_stall = 50;
    tally(bench.run(job));
  }
  {
    Job job = make_job("rs_16_12_e2_unfed", 16, 12, 2, 272);
    for (auto &column : job.m) column.assign(32, 0);
    job.var_stall = 60;
    tally(bench.run(job));
  }

  // random shapes back to back
  for (int i = 0; i < 6; ++i) {
    uint32_t n = r(8, 64);
    uint32_t k = n - r(2, std::min<uint32_t>(n - 2, 12));
    Job job = make_job("rs_random_" + std::to_string(i), n, k, r(1, n - k), 16 * r(1, 40));
    job.restore_parity = r(0, 1);
    job.var_stall = r(0, 80);
    job.op_stall = r(0, 60);
    tally(bench.run(job));
  }

  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
