// ============================================================================
// tb_sched.cpp : pen_sched testbench of the RS, KEEP and RESUME programs
// ============================================================================

#include <algorithm>
#include <bitset>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vtb_sched.h"
#include "verilated.h"

namespace {

constexpr int LANES = 4;
constexpr int SLOTS = 64;
constexpr int SLOT_W = 6;
constexpr int GF_W = 8;
constexpr int INACT_MAX = 128;
constexpr int RSP_LATENCY = 2;
constexpr int VR_LATENCY = 2;
constexpr uint64_t WATCHDOG = 400000;
constexpr uint32_t NO_SOURCE = 0x3FFF;

enum { XOP_FETCH = 0, XOP_SLOT = 1, XOP_STORE = 2, XOP_COPY = 3, XOP_BITMAP = 4, XOP_END = 5, XOP_TEST = 6 };
enum { PH_DATA = 0, PH_COMMIT = 1 };
enum { OPC_DECODE = 2, OPC_RESUME = 5 };
enum { KIND_BINARY = 1, KIND_RS = 2 };
enum { STATE_NONE = 0, STATE_ELIM = 1 };
enum { QSLOT_NONE = 0, QSLOT_A = 1, QSLOT_B = 2 };

using Vec = std::bitset<INACT_MAX>;

const char *kind_name(int kind) {
  static const char *names[] = {"FETCH", "SLOT", "STORE", "COPY", "BITMAP", "END", "TEST", "?"};
  return names[kind & 7];
}

// ============================================================================
// Operations
// ============================================================================

struct Op {
  int kind = 0;
  uint64_t addr = 0;
  uint64_t dest = 0;
  uint32_t beats = 0;
  uint32_t seg = 0;
  uint32_t stripe = 0;
  bool crc = false;
  bool last_stripe = false;
  bool chain = false;
  uint32_t src_slot = 0;
  uint32_t valid = 0;
  uint32_t load = 0;
  uint32_t slot[LANES] = {};
  uint32_t coef[LANES] = {};
};

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "%llx", static_cast<unsigned long long>(value));
  return text;
}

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

// Fields named by the RS program rules, the rest left open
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

// ============================================================================
// Symbolic memory and symbol engine
// ============================================================================

// A value is a set of atoms summed over GF(2). Every 256-byte stripe of
// memory starts as its own atom, named by its address.
using Sym = std::set<uint32_t>;

void add_into(Sym &sum, const Sym &term) {
  for (uint32_t atom : term) {
    if (!sum.erase(atom)) sum.insert(atom);
  }
}

std::string show(const Sym &value) {
  std::string out = "{";
  int count = 0;
  for (uint32_t atom : value) {
    if (count++ == 8) {
      out += " ...";
      break;
    }
    out += " " + std::to_string(atom);
  }
  return out + " }";
}

struct Engine {
  std::map<uint64_t, Sym> cells;
  std::map<uint64_t, uint32_t> atoms;
  Sym slot[SLOTS];
  std::vector<std::string> errors;
  std::map<uint64_t, int> writes;  // stripe address to store count
  std::vector<Op> reads;           // FETCH operations, in order
  uint32_t seg_size = 0;
  bool values = true;  // off for RS programs, whose coefficients are not binary

  uint32_t atom(uint64_t addr) {
    auto found = atoms.find(addr);
    if (found == atoms.end()) found = atoms.emplace(addr, uint32_t(atoms.size())).first;
    return found->second;
  }
  Sym initial(uint64_t addr) { return Sym{atom(addr)}; }
  Sym read(uint64_t addr) {
    auto found = cells.find(addr);
    return found == cells.end() ? initial(addr) : found->second;
  }
  void write(uint64_t addr, const Sym &value) {
    cells[addr] = value;
    ++writes[addr];
  }

  void apply(const Op &op, const Sym &source) {
    for (int lane = 0; lane < LANES; ++lane) {
      if (!(op.valid >> lane & 1)) continue;
      uint32_t target = op.slot[lane];
      if (target % LANES != uint32_t(lane)) errors.push_back("slot " + std::to_string(target) + " on lane " +
                                                              std::to_string(lane) + ": " + describe(op));
      bool load = op.load >> lane & 1;
      if (op.coef[lane] == 0 && load) {
        slot[target].clear();
      } else if (op.coef[lane] == 1) {
        if (load) slot[target].clear();
        add_into(slot[target], source);
      } else {
        errors.push_back("binary coefficient " + std::to_string(op.coef[lane]) + ": " + describe(op));
      }
    }
  }

  void execute(const Op &op) {
    if (!values) return;
    switch (op.kind) {
      case XOP_FETCH:
        reads.push_back(op);
        apply(op, read(op.addr));
        break;
      case XOP_SLOT: {
        Sym source = slot[op.src_slot];  // the target may be the source
        apply(op, source);
        break;
      }
      case XOP_STORE:
        write(op.addr, slot[op.src_slot]);
        break;
      case XOP_COPY: {
        uint32_t stripes = (seg_size + 255) / 256;
        for (uint32_t stripe = 0; stripe < stripes; ++stripe) {
          write(op.dest + 256 * stripe, read(op.addr + 256 * stripe));
        }
        break;
      }
      case XOP_END:
        break;
      default:
        errors.push_back("unexpected operation " + describe(op));
    }
  }
};

// ============================================================================
// Port contents of one phase
// ============================================================================

struct VarState {
  bool erased = false;
  bool resolved = false;
  bool inactive = false;
  bool zero_vec = false;
  uint32_t ordinal = 0;
  uint32_t rec_index = 0;
};

struct DenseInfo {
  bool pivot = false;
  bool determined = false;
  uint32_t var = 0;
  Vec transform;
  uint32_t src_check = 0;
};

struct Setup {
  std::string name;
  int opcode = OPC_DECODE;
  int kind = KIND_BINARY;
  bool trailers = false;
  bool restore_parity = false;
  bool keep = false;
  uint32_t n = 0;
  uint32_t k = 0;
  uint32_t seg_size = 400;
  uint32_t stride = 0x400;
  uint64_t block_base = 0x10000000;
  uint64_t scratch_base = 0x40000000;

  // structure phase summary
  uint32_t erased = 0;
  uint32_t rec_len = 0;
  uint32_t rec_first = 0;
  uint32_t inactivations = 0;
  uint32_t rank = 0;

  // loaded image and RESUME result
  int state_kind = STATE_NONE;
  uint32_t state_erased = 0;
  uint32_t arrivals = 0;
  uint32_t new_pivots = 0;
  uint32_t touched = 0;
  Vec pivots;

  std::vector<std::pair<uint32_t, uint32_t>> record;  // (variable, check) of each word
  std::vector<VarState> vars;
  std::vector<std::vector<uint32_t>> rows;
  std::vector<DenseInfo> dense;
  std::vector<Vec> vectors;  // by ordinal
  int vr_ecc_ordinal = -1;

  std::vector<std::vector<uint8_t>> m;  // RS recovery matrix [column][target]
  int var_stall = 0;                    // percent of cycles without ready
  int op_stall = 0;

  // stops: ABORT raised once this many operations are accepted, or at the
  // first accepted group after them that leaves its chain open
  int abort_after = -1;
  bool abort_in_chain = false;
  int m_ecc_column = -1;  // matrix words of this column uncorrectable
  int var_ecc_index = -1;
  int rec_ecc_word = -1;
};

struct Outcome {
  bool done = false;
  bool ecc_error = false;
  uint64_t cycles = 0;
  std::vector<Op> ops;
  std::vector<uint32_t> var_reads;
  int stop_ops = -1;  // operations accepted when the stop was raised
  bool stop_in_chain = false;
};

uint32_t stripes_of(uint32_t seg_size) { return (seg_size + 255) / 256; }

// ============================================================================
// RS program
// ============================================================================

struct RsJob {
  std::string name;
  uint32_t n = 20;
  uint32_t k = 14;
  uint32_t seg_size = 400;
  uint32_t stride = 0x1000;
  uint64_t block_base = 0x20000000;
  bool restore_parity = false;
  std::vector<uint32_t> erased;
  std::vector<std::vector<uint8_t>> m;  // m[column][target], 32 targets
  int var_stall = 0;
  int op_stall = 0;
};

// Program of an RS DECODE data phase without TRAILERS or CHECK: per stripe,
// one chain of FETCH groups for every received column that is not zero on
// the computed targets, a SLOT clear when none is, then a STORE of every
// computed target to its own segment
std::vector<Op> expected_rs_program(const RsJob &job) {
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

  // One phase with port models, each operation executed on the engine
  Outcome run_phase(const Setup &setup, int phase, Engine &engine);

  void fail(const std::string &why) {
    if (failures_++ < 12) std::printf("    %s\n", why.c_str());
  }
  int failures() const { return failures_; }
  void clear_failures() { failures_ = 0; }

 private:
  void idle_inputs() {
    top_->i_start = 0;
    top_->i_abort = 0;
    top_->i_rec_req_ready = 0;
    top_->i_rec_rsp_valid = 0;
    top_->i_rec_var = 0;
    top_->i_rec_chk = 0;
    top_->i_rec_ecc = 0;
    top_->i_var_req_ready = 0;
    top_->i_var_rsp_valid = 0;
    top_->i_var_erased = 0;
    top_->i_var_resolved = 0;
    top_->i_var_inactive = 0;
    top_->i_var_zero_vec = 0;
    top_->i_var_ordinal = 0;
    top_->i_var_rec_index = 0;
    top_->i_var_ecc = 0;
    top_->i_dq_rsp_valid = 0;
    top_->i_row_req_ready = 0;
    top_->i_row_rsp_valid = 0;
    top_->i_row_index = 0;
    top_->i_row_last = 0;
    top_->i_row_empty = 0;
    top_->i_vr_ready = 0;
    top_->i_vr_rsp_valid = 0;
    top_->i_vr_rsp_ecc = 0;
    top_->i_m_rsp_valid = 0;
    top_->i_m_ecc = 0;
    top_->i_op_ready = 0;
    top_->i_xdone = 0;
  }

  void set_vec(VlWide<4> &port, const Vec &value) {
    for (int word = 0; word < 4; ++word) {
      uint32_t bits = 0;
      for (int bit = 0; bit < 32; ++bit) bits |= uint32_t(value[word * 32 + bit]) << bit;
      port[word] = bits;
    }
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

  Op sample_op() const {
    Op op;
    op.kind = top_->o_op_kind;
    op.addr = top_->o_op_addr;
    op.dest = top_->o_op_dest;
    op.beats = top_->o_op_beats;
    op.seg = top_->o_op_seg;
    op.stripe = top_->o_op_stripe;
    op.crc = top_->o_op_crc;
    op.last_stripe = top_->o_op_last_stripe;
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

Outcome Bench::run_phase(const Setup &setup, int phase, Engine &engine) {
  Outcome out;
  engine.seg_size = setup.seg_size;
  idle_inputs();
  top_->i_opcode = setup.opcode;
  top_->i_kind = setup.kind;
  top_->i_trailers = setup.trailers;
  top_->i_restore_parity = setup.restore_parity;
  top_->i_keep = setup.keep;
  top_->i_n = setup.n;
  top_->i_k = setup.k;
  top_->i_seg_size = setup.seg_size;
  top_->i_stride = setup.stride;
  top_->i_block_base = setup.block_base;
  top_->i_scratch_base = setup.scratch_base;
  top_->i_phase = phase;
  top_->i_erased = setup.erased;
  top_->i_rec_len = setup.rec_len;
  top_->i_rec_first = setup.rec_first;
  top_->i_inactivations = setup.inactivations;
  top_->i_rank = setup.rank;
  top_->i_state_kind = setup.state_kind;
  top_->i_state_erased = setup.state_erased;
  top_->i_arrivals = setup.arrivals;
  top_->i_new_pivots = setup.new_pivots;
  top_->i_touched = setup.touched;
  set_vec(top_->i_pivots, setup.pivots);
  top_->i_start = 1;
  tick();
  top_->i_start = 0;

  // responses in flight, as (cycle due, request)
  std::deque<std::pair<uint64_t, uint32_t>> rec_rsp;
  std::deque<std::pair<uint64_t, uint32_t>> var_rsp;
  std::deque<std::pair<uint64_t, uint32_t>> vr_rsp;
  std::deque<std::pair<uint64_t, uint32_t>> m_rsp;
  std::deque<uint32_t> row_lists;
  size_t row_position = 0;
  bool dq_due = false;
  uint32_t dq_index = 0;
  bool var_held = false;
  uint32_t var_held_index = 0;
  bool rec_held = false;
  uint32_t rec_held_index = 0;
  bool vr_held = false;
  uint32_t vr_held_ordinal = 0;
  bool op_held = false;
  Op op_held_value;
  int xdone_in = -1;
  bool aborted = false;
  auto stop_seen = [&](bool in_chain) {
    if (out.stop_ops >= 0) return;
    out.stop_ops = int(out.ops.size());
    out.stop_in_chain = in_chain;
  };
  uint64_t start = cycle_;
  std::uniform_int_distribution<int> percent(0, 99);

  while (!out.done && cycle_ - start < WATCHDOG) {
    top_->i_rec_req_ready = percent(rng_) >= setup.var_stall;
    top_->i_var_req_ready = percent(rng_) >= setup.var_stall;
    top_->i_row_req_ready = percent(rng_) >= setup.var_stall;
    top_->i_vr_ready = percent(rng_) >= setup.var_stall;
    top_->i_op_ready = percent(rng_) >= setup.op_stall;

    bool chain_open = !out.ops.empty() && out.ops.back().chain;
    top_->i_abort = aborted;
    top_->i_rec_rsp_valid = !rec_rsp.empty() && rec_rsp.front().first <= cycle_;
    top_->i_rec_ecc = 0;
    if (top_->i_rec_rsp_valid) {
      uint32_t word = rec_rsp.front().second;
      top_->i_rec_var = word < setup.record.size() ? setup.record[word].first : 0;
      top_->i_rec_chk = word < setup.record.size() ? setup.record[word].second : 0;
      top_->i_rec_ecc = int(word) == setup.rec_ecc_word;
      if (top_->i_rec_ecc) stop_seen(chain_open);
    }
    top_->i_var_rsp_valid = !var_rsp.empty() && var_rsp.front().first <= cycle_;
    top_->i_var_ecc = 0;
    if (top_->i_var_rsp_valid) {
      uint32_t index = var_rsp.front().second;
      top_->i_var_ecc = int(index) == setup.var_ecc_index;
      if (top_->i_var_ecc) stop_seen(chain_open);
      VarState state = index < setup.vars.size() ? setup.vars[index] : VarState{};
      top_->i_var_erased = state.erased;
      top_->i_var_resolved = state.resolved;
      top_->i_var_inactive = state.inactive;
      top_->i_var_zero_vec = state.zero_vec;
      top_->i_var_ordinal = state.ordinal;
      top_->i_var_rec_index = state.rec_index;
    }
    top_->i_dq_rsp_valid = dq_due;
    if (dq_due) {
      DenseInfo info = dq_index < setup.dense.size() ? setup.dense[dq_index] : DenseInfo{};
      top_->i_dq_pivot = info.pivot;
      top_->i_dq_determined = info.determined;
      top_->i_dq_var = info.var;
      top_->i_dq_src_check = info.src_check;
      set_vec(top_->i_dq_transform, info.transform);
    }
    top_->i_row_rsp_valid = !row_lists.empty() && percent(rng_) >= setup.var_stall / 2;
    if (top_->i_row_rsp_valid) {
      const std::vector<uint32_t> &list = setup.rows[row_lists.front()];
      top_->i_row_empty = list.empty();
      top_->i_row_last = list.empty() || row_position + 1 == list.size();
      top_->i_row_index = list.empty() ? 0 : list[row_position];
    }
    top_->i_vr_rsp_valid = !vr_rsp.empty() && vr_rsp.front().first <= cycle_;
    top_->i_vr_rsp_ecc = 0;
    if (top_->i_vr_rsp_valid) {
      uint32_t ordinal = vr_rsp.front().second;
      set_vec(top_->i_vr_rsp, ordinal < setup.vectors.size() ? setup.vectors[ordinal] : Vec());
      top_->i_vr_rsp_ecc = int(ordinal) == setup.vr_ecc_ordinal;
    }
    top_->i_m_rsp_valid = !m_rsp.empty() && m_rsp.front().first <= cycle_;
    top_->i_m_ecc = 0;
    if (top_->i_m_rsp_valid) {
      uint32_t column = m_rsp.front().second >> 8;
      uint32_t group = m_rsp.front().second & 0xff;
      uint32_t coef = 0;
      for (int lane = 0; lane < LANES; ++lane) coef |= uint32_t(setup.m[column][group * LANES + lane]) << (lane * GF_W);
      top_->i_m_coef = coef;
      top_->i_m_ecc = int(column) == setup.m_ecc_column;
      if (top_->i_m_ecc) stop_seen(chain_open);
    }
    top_->i_xdone = xdone_in == 0;
    if (xdone_in >= 0) --xdone_in;
    top_->eval();

    // request ports: held until ready, then answered in order
    if (rec_held && !(top_->o_rec_req_valid && top_->o_rec_req == rec_held_index)) {
      fail("record request " + std::to_string(rec_held_index) + " changed or dropped before ready");
    }
    rec_held = top_->o_rec_req_valid && !top_->i_rec_req_ready;
    rec_held_index = top_->o_rec_req;
    if (top_->o_rec_req_valid && top_->i_rec_req_ready) {
      if (top_->o_rec_req >= setup.record.size()) fail("record read past the list: " + std::to_string(top_->o_rec_req));
      rec_rsp.emplace_back(cycle_ + 1 + percent(rng_) % 3, top_->o_rec_req);
    }
    if (var_held && !(top_->o_var_req_valid && top_->o_var_req == var_held_index)) {
      fail("variable request " + std::to_string(var_held_index) + " changed or dropped before ready");
    }
    var_held = top_->o_var_req_valid && !top_->i_var_req_ready;
    var_held_index = top_->o_var_req;
    if (top_->o_var_req_valid && top_->i_var_req_ready) {
      out.var_reads.push_back(top_->o_var_req);
      var_rsp.emplace_back(cycle_ + RSP_LATENCY, top_->o_var_req);
    }
    if (vr_held && !(top_->o_vr_valid && top_->o_vr_ordinal == vr_held_ordinal)) {
      fail("vector request " + std::to_string(vr_held_ordinal) + " changed or dropped before ready");
    }
    vr_held = top_->o_vr_valid && !top_->i_vr_ready;
    vr_held_ordinal = top_->o_vr_ordinal;
    if (top_->o_vr_valid && top_->i_vr_ready) {
      if (top_->o_vr_ordinal >= setup.vectors.size()) fail("vector read of ordinal " + std::to_string(top_->o_vr_ordinal));
      vr_rsp.emplace_back(cycle_ + VR_LATENCY, top_->o_vr_ordinal);
    }
    dq_due = top_->o_dq_valid;
    dq_index = top_->o_dq_index;
    if (top_->o_row_req_valid && top_->i_row_req_ready) {
      if (top_->o_row_req_index >= setup.rows.size()) {
        fail("row list of check " + std::to_string(top_->o_row_req_index));
      } else {
        row_lists.push_back(top_->o_row_req_index);
      }
    }
    bool row_take = top_->i_row_rsp_valid && top_->o_row_rsp_ready;
    if (top_->o_m_req_valid) {
      if (top_->o_m_column >= setup.n) fail("matrix read of column " + std::to_string(top_->o_m_column));
      m_rsp.emplace_back(cycle_ + RSP_LATENCY, (uint32_t(top_->o_m_column) << 8) | top_->o_m_group);
    }

    // operation port
    Op now = sample_op();
    if (op_held && !(top_->o_op_valid && now.kind == op_held_value.kind && now.addr == op_held_value.addr &&
                     now.src_slot == op_held_value.src_slot && now.valid == op_held_value.valid)) {
      fail("operation changed or dropped before ready: " + describe(op_held_value));
    }
    op_held = top_->o_op_valid && !top_->i_op_ready;
    op_held_value = now;
    if (top_->o_op_valid && top_->i_op_ready) {
      if (!out.ops.empty() && out.ops.back().kind == XOP_END) fail("operation after END: " + describe(now));
      out.ops.push_back(now);
      engine.execute(now);
      if (now.kind == XOP_END) xdone_in = 3;
      // the ABORT is held until done, as the job queue holds it
      if (!aborted && setup.abort_after >= 0 && int(out.ops.size()) > setup.abort_after &&
          (!setup.abort_in_chain || now.chain) && now.kind != XOP_END) {
        aborted = true;
        stop_seen(now.chain);
      }
    }

    out.done = top_->o_done;
    out.ecc_error = top_->o_ecc_error;
    tick();
    if (!rec_rsp.empty() && top_->i_rec_rsp_valid) rec_rsp.pop_front();
    if (!var_rsp.empty() && top_->i_var_rsp_valid) var_rsp.pop_front();
    if (!vr_rsp.empty() && top_->i_vr_rsp_valid) vr_rsp.pop_front();
    if (!m_rsp.empty() && top_->i_m_rsp_valid) m_rsp.pop_front();
    if (row_take) {
      const std::vector<uint32_t> &list = setup.rows[row_lists.front()];
      if (list.empty() || ++row_position == list.size()) {
        row_lists.pop_front();
        row_position = 0;
      }
    }
  }

  out.cycles = cycle_ - start;
  if (!out.done) fail("watchdog: no done after " + std::to_string(WATCHDOG) + " cycles");
  if (out.ops.empty() || out.ops.back().kind != XOP_END) fail("phase did not end with END");
  if (!rec_rsp.empty() || !var_rsp.empty() || !vr_rsp.empty() || !row_lists.empty()) {
    fail("phase ended with reads outstanding");
  }
  for (const std::string &error : engine.errors) fail(error);
  engine.errors.clear();
  return out;
}

// ============================================================================
// RS DECODE
// ============================================================================

Setup rs_setup(const RsJob &job) {
  Setup setup;
  setup.name = job.name;
  setup.kind = KIND_RS;
  setup.n = job.n;
  setup.k = job.k;
  setup.seg_size = job.seg_size;
  setup.stride = job.stride;
  setup.block_base = job.block_base;
  setup.restore_parity = job.restore_parity;
  setup.m = job.m;
  setup.var_stall = job.var_stall;
  setup.op_stall = job.op_stall;
  setup.vars.assign(job.n, VarState{});
  for (size_t t = 0; t < job.erased.size(); ++t) {
    setup.vars[job.erased[t]].erased = true;
    setup.vars[job.erased[t]].ordinal = t;
  }
  return setup;
}

bool run_rs(Bench &bench, const RsJob &job) {
  bench.clear_failures();
  Setup setup = rs_setup(job);
  std::vector<Op> want = expected_rs_program(job);
  Engine engine;
  engine.values = false;
  Outcome out = bench.run_phase(setup, PH_DATA, engine);
  for (size_t position = 0; position < out.ops.size(); ++position) {
    if (position >= want.size()) {
      bench.fail("extra operation " + describe(out.ops[position]));
      break;
    }
    if (!same(want[position], out.ops[position])) {
      bench.fail("operation " + std::to_string(position) + ": got " + describe(out.ops[position]));
      bench.fail("  expected " + describe(want[position]));
    }
  }
  if (out.ops.size() != want.size()) {
    bench.fail(std::to_string(out.ops.size()) + " operations, expected " + std::to_string(want.size()));
  }
  for (uint32_t i = 0; i < out.var_reads.size(); ++i) {
    if (out.var_reads[i] != i) {
      bench.fail("variable read " + std::to_string(out.var_reads[i]) + ", expected " + std::to_string(i));
      break;
    }
  }
  if (out.var_reads.size() != job.n) bench.fail("variable walk read " + std::to_string(out.var_reads.size()));
  if (out.done && out.ecc_error) bench.fail("ECC error reported");
  std::printf("%-34s %s n=%u e=%zu ops=%zu cycles=%llu\n", job.name.c_str(), bench.failures() ? "FAIL" : "pass", job.n,
              job.erased.size(), out.ops.size(), static_cast<unsigned long long>(out.cycles));
  return bench.failures() == 0;
}

// ============================================================================
// Binary DECODE with and without KEEP
// ============================================================================

// A small code, an erasure pattern, and a structure phase computed here:
// peeling with inactivation of the lowest unresolved variable, and
// Gauss-Jordan elimination of the leftover rows. The expected values follow
// from the definitions: pass-1 values, syndromes of the pivot sources,
// column values c*_j, and q_v = p_v + sum of the column values of the
// pivot columns in the vector of v.
struct DecodeCase {
  std::string name;
  uint32_t n = 96;
  uint32_t k = 48;
  uint32_t erased = 30;
  uint32_t row_min = 4;
  uint32_t row_max = 8;
  uint32_t seg_size = 400;
  bool keep = false;
  bool trailers = false;
  bool restore_parity = false;
  int stall = 0;
};

struct DecodeModel {
  Setup setup;
  std::vector<bool> erased;
  std::vector<bool> inactive;
  std::vector<int> entry_of;      // record entry of a peeled variable, or -1
  std::vector<uint32_t> columns;  // inactive variable of each column
  std::vector<Vec> vec;
  std::vector<uint32_t> sources;  // check of each pivot source
  std::vector<Vec> transform;     // by column
  std::vector<bool> pivot;        // by column
  std::vector<bool> determined;
};

DecodeModel build_decode(const DecodeCase &c, std::mt19937 &rng) {
  auto r = [&](uint32_t low, uint32_t high) { return std::uniform_int_distribution<uint32_t>(low, high)(rng); };
  DecodeModel model;
  Setup &s = model.setup;
  s.name = c.name;
  s.n = c.n;
  s.k = c.k;
  s.seg_size = c.seg_size;
  s.keep = c.keep;
  s.trailers = c.trailers;
  s.restore_parity = c.restore_parity;
  s.var_stall = c.stall;
  s.op_stall = c.stall / 2;

  uint32_t checks = c.n - c.k;
  s.rows.resize(checks);
  for (uint32_t check = 0; check < checks; ++check) {
    std::set<uint32_t> members;
    uint32_t weight = r(c.row_min, c.row_max);
    while (members.size() < weight) members.insert(r(0, c.n - 1));
    s.rows[check].assign(members.begin(), members.end());
    std::shuffle(s.rows[check].begin(), s.rows[check].end(), rng);
  }

  model.erased.assign(c.n, false);
  std::vector<uint32_t> order(c.n);
  for (uint32_t v = 0; v < c.n; ++v) order[v] = v;
  std::shuffle(order.begin(), order.end(), rng);
  for (uint32_t i = 0; i < c.erased; ++i) model.erased[order[i]] = true;
  std::vector<uint32_t> ordinal(c.n, 0);
  uint32_t count = 0;
  for (uint32_t v = 0; v < c.n; ++v) {
    if (model.erased[v]) ordinal[v] = count++;
  }

  // peeling with inactivation
  model.inactive.assign(c.n, false);
  model.entry_of.assign(c.n, -1);
  std::vector<bool> used(checks, false);
  std::vector<bool> zero_vec(c.n, false);
  bool inactivated = false;
  s.rec_first = 0;
  for (;;) {
    bool found = false;
    for (uint32_t check = 0; check < checks && !found; ++check) {
      if (used[check]) continue;
      int open = 0;
      uint32_t last = 0;
      for (uint32_t u : s.rows[check]) {
        if (model.erased[u] && model.entry_of[u] < 0 && !model.inactive[u]) {
          ++open;
          last = u;
        }
      }
      if (open == 1) {
        used[check] = true;
        model.entry_of[last] = s.record.size();
        zero_vec[last] = !inactivated;
        s.record.emplace_back(last, check);
        found = true;
      }
    }
    if (found) continue;
    int candidate = -1;
    for (uint32_t v = 0; v < c.n && candidate < 0; ++v) {
      if (model.erased[v] && model.entry_of[v] < 0 && !model.inactive[v]) candidate = v;
    }
    if (candidate < 0) break;
    if (!inactivated) s.rec_first = s.record.size();
    inactivated = true;
    model.inactive[candidate] = true;
    model.columns.push_back(candidate);
  }
  if (!inactivated) s.rec_first = s.record.size();
  s.rec_len = s.record.size();
  s.erased = c.erased;
  s.inactivations = model.columns.size();

  // coefficient vectors in resolution order
  model.vec.assign(c.n, Vec());
  for (size_t j = 0; j < model.columns.size(); ++j) model.vec[model.columns[j]].set(j);
  for (auto &entry : s.record) {
    Vec sum;
    for (uint32_t u : s.rows[entry.second]) {
      if (u != entry.first && model.erased[u]) sum ^= model.vec[u];
    }
    model.vec[entry.first] = sum;
  }

  // Gauss-Jordan elimination of the leftover rows, in check order
  struct Basis {
    Vec row;
    Vec comb;
    uint32_t column;
  };
  std::vector<Basis> basis;
  for (uint32_t check = 0; check < checks; ++check) {
    if (used[check]) continue;
    bool touched = false;
    Vec row;
    for (uint32_t u : s.rows[check]) {
      if (model.erased[u]) {
        touched = true;
        row ^= model.vec[u];
      }
    }
    if (!touched) continue;
    Vec comb;
    for (const Basis &b : basis) {
      if (row[b.column]) {
        row ^= b.row;
        comb ^= b.comb;
      }
    }
    if (row.none()) continue;
    uint32_t source = model.sources.size();
    model.sources.push_back(check);
    comb.set(source);
    uint32_t column = 0;
    while (!row[column]) ++column;
    for (Basis &b : basis) {
      if (b.row[column]) {
        b.row ^= row;
        b.comb ^= comb;
      }
    }
    basis.push_back({row, comb, column});
  }
  s.rank = model.sources.size();

  uint32_t cols = model.columns.size();
  model.pivot.assign(cols, false);
  model.transform.assign(cols, Vec());
  std::vector<Vec> reduced(cols);
  Vec free_mask;
  for (uint32_t j = 0; j < cols; ++j) free_mask.set(j);
  for (const Basis &b : basis) {
    model.pivot[b.column] = true;
    model.transform[b.column] = b.comb;
    reduced[b.column] = b.row;
    free_mask.reset(b.column);
  }

  // determinacy
  model.determined.assign(c.n, false);
  for (uint32_t v = 0; v < c.n; ++v) {
    if (!model.erased[v]) continue;
    Vec depends;
    for (uint32_t j = 0; j < cols; ++j) {
      if (model.vec[v][j]) depends ^= model.pivot[j] ? (reduced[j] & free_mask) : Vec().set(j);
    }
    model.determined[v] = depends.none();
  }

  s.vars.assign(c.n, VarState{});
  for (uint32_t v = 0; v < c.n; ++v) {
    VarState &state = s.vars[v];
    state.erased = model.erased[v];
    state.ordinal = ordinal[v];
    if (!model.erased[v]) continue;
    state.resolved = model.determined[v];
    state.inactive = model.inactive[v];
    if (model.inactive[v]) {
      uint32_t j = std::find(model.columns.begin(), model.columns.end(), v) - model.columns.begin();
      state.zero_vec = !model.pivot[j];
    } else {
      state.zero_vec = zero_vec[v];
      state.rec_index = model.entry_of[v];
    }
  }

  uint32_t queries = std::max<uint32_t>(cols, s.rank);
  s.dense.assign(std::max<uint32_t>(queries, 1), DenseInfo{});
  for (uint32_t q = 0; q < queries; ++q) {
    DenseInfo &info = s.dense[q];
    if (q < cols) {
      info.pivot = model.pivot[q];
      info.var = model.columns[q];
      info.transform = model.transform[q];
      info.determined = model.determined[model.columns[q]];
    }
    if (q < s.rank) info.src_check = model.sources[q];
  }
  return model;
}

bool run_decode(Bench &bench, const DecodeCase &c, std::mt19937 &rng) {
  bench.clear_failures();
  DecodeModel model = build_decode(c, rng);
  const Setup &s = model.setup;
  Engine engine;
  Outcome out = bench.run_phase(s, PH_DATA, engine);

  uint32_t offset = c.keep ? 1 : 0;
  uint32_t synd_base = c.keep ? 2 * c.erased : c.erased;
  auto work = [&](uint32_t slot) { return s.scratch_base + uint64_t(slot + offset) * s.stride; };
  auto segment = [&](uint32_t v) { return s.block_base + uint64_t(v) * s.stride; };
  auto written = [&](uint32_t v) { return model.determined[v] && (v < s.k || s.restore_parity); };
  uint32_t cols = model.columns.size();

  // every write lands in a work slot below the syndromes' end, or in a
  // written segment, and slot 0 is left to the generation word
  uint64_t work_end = work(synd_base + s.rank);
  for (const auto &write : engine.writes) {
    uint64_t addr = write.first;
    if (addr >= s.scratch_base) {
      if (addr < work(0) || addr >= work_end) bench.fail("scratch write outside the work slots at " + hex(addr));
    } else {
      uint32_t v = (addr - s.block_base) / s.stride;
      if (v >= s.n || !model.erased[v] || !written(v) || s.trailers) bench.fail("write to segment " + std::to_string(v));
    }
  }
  for (const Op &op : engine.reads) {
    if (op.addr < s.scratch_base) {
      uint32_t v = (op.addr - s.block_base) / s.stride;
      if (v >= s.n || (model.erased[v] && !(written(v) && !s.trailers))) {
        bench.fail("read of erased segment " + std::to_string(v));
      }
      if (op.crc != s.trailers) bench.fail("received segment read with crc " + std::to_string(op.crc));
    } else if (op.addr < work(0)) {
      bench.fail("read of scratch slot 0 at " + hex(op.addr));
    }
  }

  uint32_t checked = 0;
  for (uint32_t stripe = 0; stripe < stripes_of(s.seg_size); ++stripe) {
    uint64_t at = 256 * stripe;
    std::vector<Sym> value(s.n);
    std::vector<bool> known(s.n, false);
    for (uint32_t v = 0; v < s.n; ++v) {
      if (!model.erased[v]) {
        value[v] = engine.initial(segment(v) + at);
        known[v] = true;
      }
    }
    // pass-1 values in record order, inactive variables as zero
    for (const auto &entry : s.record) {
      Sym sum;
      for (uint32_t u : s.rows[entry.second]) {
        if (u != entry.first && !model.inactive[u]) add_into(sum, value[u]);
      }
      value[entry.first] = sum;
    }
    std::vector<Sym> syndrome(s.rank);
    for (uint32_t source = 0; source < s.rank; ++source) {
      for (uint32_t u : s.rows[model.sources[source]]) {
        if (!model.inactive[u]) add_into(syndrome[source], value[u]);
      }
      if (s.inactivations != 0 && engine.read(work(synd_base + source) + at) != syndrome[source]) {
        bench.fail("stripe " + std::to_string(stripe) + " syndrome " + std::to_string(source) + " not in work slot " +
                   std::to_string(synd_base + source));
      }
      ++checked;
    }
    std::vector<Sym> column(cols);
    for (uint32_t j = 0; j < cols; ++j) {
      if (!model.pivot[j]) continue;
      for (uint32_t source = 0; source < s.rank; ++source) {
        if (model.transform[j][source]) add_into(column[j], syndrome[source]);
      }
    }
    for (uint32_t v = 0; v < s.n; ++v) {
      if (!model.erased[v]) continue;
      Sym q;
      if (model.inactive[v]) {
        uint32_t j = std::find(model.columns.begin(), model.columns.end(), v) - model.columns.begin();
        if (!model.pivot[j]) continue;
        q = column[j];
      } else {
        q = value[v];
        for (uint32_t j = 0; j < cols; ++j) {
          if (model.vec[v][j]) add_into(q, column[j]);
        }
      }
      uint64_t home = (written(v) && !s.trailers) ? segment(v) : work(s.vars[v].ordinal);
      Sym got = engine.read(home + at);
      if (got != q) {
        bench.fail("stripe " + std::to_string(stripe) + " variable " + std::to_string(v) + " at " + hex(home) + ": " +
                   show(got) + ", expected " + show(q));
      }
      ++checked;
    }
  }
  if (out.ecc_error) bench.fail("ECC error reported");
  std::printf("%-34s %s e=%u inact=%u rank=%u rec=%u/%u values=%u ops=%zu cycles=%llu\n", c.name.c_str(),
              bench.failures() ? "FAIL" : "pass", c.erased, s.inactivations, s.rank, s.rec_first, s.rec_len, checked,
              out.ops.size(), static_cast<unsigned long long>(out.cycles));
  return bench.failures() == 0;
}

// ============================================================================
// Stops in the data phase
// ============================================================================

// Two registers carry a stop to a program, and its address pipeline holds at
// most four operations, so at most six operations that were under way when
// the stop was raised may still start after it
constexpr int STOP_LAG = 6;

enum StopKind { STOP_ABORT, STOP_ECC };

// The stream of a stopped phase ends with one END that never falls inside an
// open chain, and after the stop nothing starts beyond the operations already
// under way, while an open chain may still be closed by its own groups
bool check_stopped(Bench &bench, const std::string &name, const Outcome &out, StopKind kind) {
  if (out.stop_ops < 0) bench.fail("the stop was never raised");
  bool open = false;
  int started = 0;
  int closing = 0;
  for (size_t position = 0; position < out.ops.size(); ++position) {
    const Op &op = out.ops[position];
    if (open && op.kind == XOP_END) {
      bench.fail("END inside an open chain, after operation " + std::to_string(position - 1) + ": " +
                 describe(out.ops[position - 1]));
    } else if (open && op.kind != XOP_FETCH && op.kind != XOP_SLOT) {
      bench.fail("open chain continued by " + describe(op));
    }
    if (out.stop_ops >= 0 && position >= size_t(out.stop_ops)) {
      if (open && op.kind != XOP_END) {
        ++closing;
      } else if (!open && op.kind != XOP_END) {
        ++started;
      }
    }
    open = op.chain;
  }
  if (started > STOP_LAG) {
    bench.fail(std::to_string(started) + " operations started after the stop, more than " + std::to_string(STOP_LAG));
  }
  if (out.done && out.ecc_error != (kind == STOP_ECC)) {
    bench.fail(std::string("ECC error ") + (out.ecc_error ? "reported after an ABORT" : "not reported"));
  }
  std::printf("%-34s %s stop at op %d%s, %d started and %d chain groups after it, ops=%zu cycles=%llu\n", name.c_str(),
              bench.failures() ? "FAIL" : "pass", out.stop_ops, out.stop_in_chain ? " in a chain" : "", started,
              closing, out.ops.size(), static_cast<unsigned long long>(out.cycles));
  return bench.failures() == 0;
}

// Counts in in_chain the stops raised inside a chain of the accepted stream
bool run_rs_stop(Bench &bench, const RsJob &job, const Setup &setup, StopKind kind, int *in_chain) {
  bench.clear_failures();
  Engine engine;
  engine.values = false;
  Outcome out = bench.run_phase(setup, PH_DATA, engine);
  if (in_chain && out.stop_in_chain) ++*in_chain;
  return check_stopped(bench, job.name, out, kind);
}

enum DecodeStop { BY_ABORT, BY_RECORD_ECC, BY_STATE_ECC };

// The record word or state word of entry at, or an ABORT after at operations
bool run_decode_stop(Bench &bench, const DecodeCase &c, std::mt19937 &rng, DecodeStop by, int at) {
  bench.clear_failures();
  DecodeModel model = build_decode(c, rng);
  Setup &s = model.setup;
  if (by == BY_ABORT) s.abort_after = at;
  if (by == BY_RECORD_ECC) s.rec_ecc_word = at;
  if (by == BY_STATE_ECC) s.var_ecc_index = s.record[at].first;
  Engine engine;
  Outcome out = bench.run_phase(s, PH_DATA, engine);
  return check_stopped(bench, c.name, out, by == BY_ABORT ? STOP_ABORT : STOP_ECC);
}

// ============================================================================
// RESUME from an ELIM image
// ============================================================================

struct ResumeCase {
  std::string name;
  uint32_t n = 300;
  uint32_t k = 200;
  uint32_t image_erased = 150;  // E of the image
  uint32_t open = 60;
  uint32_t free_columns = 20;
  uint32_t pivots = 4;
  uint32_t no_source = 2;  // arrivals without a source
  uint32_t touched = 20;
  uint32_t seg_size = 400;
  bool trailers = false;
  bool restore_parity = false;
  int qslot = -1;  // every slot choice, or one of them
  bool vector_ecc = false;
  int stall = 0;
};

struct ResumeModel {
  Setup setup;
  std::vector<uint32_t> open_vars;
  std::map<uint32_t, uint32_t> slot_ordinal;
  std::map<uint32_t, int> qslot;
  std::map<uint32_t, Vec> vec;
  std::vector<std::pair<uint32_t, uint32_t>> arrivals;  // (variable, source)
  std::vector<std::pair<uint32_t, bool>> touched;       // (variable, newly determined)
  std::vector<uint32_t> pivot_columns;
  std::vector<Vec> transform;  // by rank of the pivot column
  int ecc_var = -1;
};

ResumeModel build_resume(const ResumeCase &c, std::mt19937 &rng) {
  auto r = [&](uint32_t low, uint32_t high) { return std::uniform_int_distribution<uint32_t>(low, high)(rng); };
  ResumeModel model;
  Setup &s = model.setup;
  s.name = c.name;
  s.opcode = OPC_RESUME;
  s.n = c.n;
  s.k = c.k;
  s.seg_size = c.seg_size;
  s.trailers = c.trailers;
  s.restore_parity = c.restore_parity;
  s.state_kind = STATE_ELIM;
  s.state_erased = c.image_erased;
  s.var_stall = c.stall;
  s.op_stall = c.stall / 2;

  std::vector<uint32_t> order(c.n);
  for (uint32_t v = 0; v < c.n; ++v) order[v] = v;
  std::shuffle(order.begin(), order.end(), rng);
  model.open_vars.assign(order.begin(), order.begin() + c.open);
  std::sort(model.open_vars.begin(), model.open_vars.end());
  std::vector<uint32_t> slots(c.image_erased);
  for (uint32_t i = 0; i < c.image_erased; ++i) slots[i] = i;
  std::shuffle(slots.begin(), slots.end(), rng);

  std::vector<uint32_t> columns(INACT_MAX);
  for (uint32_t j = 0; j < INACT_MAX; ++j) columns[j] = j;
  std::shuffle(columns.begin(), columns.end(), rng);
  std::vector<uint32_t> free_cols(columns.begin(), columns.begin() + c.free_columns);
  model.pivot_columns.assign(free_cols.begin(), free_cols.begin() + c.pivots);
  std::sort(model.pivot_columns.begin(), model.pivot_columns.end());
  for (uint32_t column : model.pivot_columns) s.pivots.set(column);

  s.vars.assign(c.n, VarState{});
  s.vectors.assign(c.open, Vec());
  for (uint32_t rank = 0; rank < c.open; ++rank) {
    uint32_t v = model.open_vars[rank];
    model.slot_ordinal[v] = slots[rank];
    model.qslot[v] = c.qslot >= 0 ? c.qslot : int(r(0, 2));
    Vec vector;
    for (uint32_t column : free_cols) {
      if (r(0, 9) < 3) vector.set(column);
    }
    model.vec[v] = vector;
    VarState &state = s.vars[v];
    state.erased = true;
    state.ordinal = rank;
    state.rec_index = (uint32_t(model.qslot[v]) << 12) | slots[rank];
  }

  // arrivals in index order, p of them with sources 0 to p - 1 in list order
  std::vector<uint32_t> pick = model.open_vars;
  std::shuffle(pick.begin(), pick.end(), rng);
  uint32_t arrival_count = c.pivots + c.no_source;
  std::vector<uint32_t> arrival_vars(pick.begin(), pick.begin() + arrival_count);
  std::vector<uint32_t> touch_vars(pick.begin() + arrival_count, pick.begin() + arrival_count + c.touched);
  std::sort(arrival_vars.begin(), arrival_vars.end());
  std::sort(touch_vars.begin(), touch_vars.end());
  std::vector<char> has_source(arrival_count, 0);
  for (uint32_t i = 0; i < c.pivots; ++i) has_source[i] = 1;
  std::shuffle(has_source.begin() + 1, has_source.end(), rng);  // the first arrival always adds a pivot
  uint32_t source = 0;
  for (uint32_t i = 0; i < arrival_count; ++i) {
    uint32_t u = arrival_vars[i];
    uint32_t src = has_source[i] ? source++ : NO_SOURCE;
    model.arrivals.emplace_back(u, src);
    s.record.emplace_back(u, src);
    s.vars[u].erased = false;
  }
  for (uint32_t v : touch_vars) {
    bool newly = r(0, 9) < 4;
    // a touched vector has a bit on a new pivot column
    model.vec[v].set(model.pivot_columns[r(0, c.pivots - 1)]);
    model.touched.emplace_back(v, newly);
    s.record.emplace_back(v, newly ? 1 : 0);
    s.vars[v].resolved = newly;
  }
  for (uint32_t rank = 0; rank < c.open; ++rank) s.vectors[rank] = model.vec[model.open_vars[rank]];

  for (uint32_t j = 0; j < c.pivots; ++j) {
    Vec t;
    while (t.none()) {
      for (uint32_t i = 0; i < c.pivots; ++i) {
        if (r(0, 1)) t.set(i);
      }
    }
    model.transform.push_back(t);
  }
  s.dense.assign(INACT_MAX, DenseInfo{});
  for (uint32_t j = 0; j < c.pivots; ++j) {
    DenseInfo &info = s.dense[model.pivot_columns[j]];
    info.pivot = true;
    info.transform = model.transform[j];
  }

  s.arrivals = arrival_count;
  s.new_pivots = c.pivots;
  s.touched = c.touched;
  if (c.vector_ecc) {
    // a variable whose vector is read, one that is not newly determined
    size_t middle = touch_vars.size() / 2;
    uint32_t v = model.touched[middle].first;
    model.touched[middle].second = false;
    s.record[arrival_count + middle].second = 0;
    s.vars[v].resolved = false;
    model.ecc_var = v;
    s.vr_ecc_ordinal = s.vars[v].ordinal;
  }
  return model;
}

bool run_resume(Bench &bench, const ResumeCase &c, std::mt19937 &rng) {
  bench.clear_failures();
  ResumeModel model = build_resume(c, rng);
  const Setup &s = model.setup;
  const uint32_t E = c.image_erased;
  const uint32_t p = c.pivots;
  Engine engine;
  Outcome data = bench.run_phase(s, PH_DATA, engine);
  Outcome commit;
  bool run_commit = c.trailers && !c.vector_ecc;
  if (run_commit) commit = bench.run_phase(s, PH_COMMIT, engine);

  auto work = [&](uint32_t slot) { return s.scratch_base + uint64_t(slot + 1) * s.stride; };
  auto segment = [&](uint32_t v) { return s.block_base + uint64_t(v) * s.stride; };
  auto named = [&](uint32_t v) { return work(model.qslot[v] == QSLOT_B ? E + model.slot_ordinal[v] : model.slot_ordinal[v]); };
  auto other = [&](uint32_t v) { return work(model.qslot[v] == QSLOT_A ? E + model.slot_ordinal[v] : model.slot_ordinal[v]); };
  auto writes_at = [&](uint64_t base) {
    int count = 0;
    for (uint32_t stripe = 0; stripe < stripes_of(s.seg_size); ++stripe) {
      auto found = engine.writes.find(base + 256 * stripe);
      if (found != engine.writes.end()) count += found->second;
    }
    return count;
  };

  // Writes only to the other slots and segments of touched variables and
  // to temporaries, and reads of the block only from arrivals
  std::set<uint64_t> allowed;
  for (const auto &entry : model.touched) {
    uint32_t v = entry.first;
    bool written = entry.second && (v < s.k || s.restore_parity);
    if (entry.second && !written) continue;
    allowed.insert(other(v));
    if (written) allowed.insert(segment(v));
  }
  for (uint32_t i = 0; i < 2 * p; ++i) allowed.insert(work(2 * E + i));
  for (const auto &write : engine.writes) {
    uint64_t base = write.first - (write.first >= s.scratch_base ? (write.first - s.scratch_base) % s.stride
                                                                   : (write.first - s.block_base) % s.stride);
    if (!allowed.count(base)) bench.fail("write outside the program's targets at " + hex(write.first));
  }
  for (uint32_t v : model.open_vars) {
    if (model.qslot[v] != QSLOT_NONE && writes_at(named(v))) bench.fail("write to the named slot of " + std::to_string(v));
  }
  std::map<std::pair<uint32_t, uint32_t>, int> arrival_reads;
  std::set<uint32_t> arrival_set;
  for (const auto &entry : model.arrivals) arrival_set.insert(entry.first);
  uint32_t slot_terms = 0;
  uint32_t fetched_terms = 0;
  for (const Op &op : data.ops) {
    bool clear = false;
    for (int lane = 0; lane < LANES; ++lane) clear |= (op.valid >> lane & 1) && op.coef[lane] == 0;
    if (op.kind == XOP_SLOT && !clear) ++slot_terms;
  }
  for (const Op &op : engine.reads) {
    if (op.addr < s.scratch_base) {
      uint32_t v = (op.addr - s.block_base) / s.stride;
      if (!arrival_set.count(v)) bench.fail("read of segment " + std::to_string(v) + ", not an arrival");
      if (op.crc != s.trailers) bench.fail("arrival read with crc " + std::to_string(op.crc));
      ++arrival_reads[{v, op.stripe}];
    } else if (op.addr < work(0)) {
      bench.fail("read of scratch slot 0 at " + hex(op.addr));
    } else if (op.addr >= work(2 * E)) {
      ++fetched_terms;
    }
  }

  uint32_t checked = 0;
  for (uint32_t stripe = 0; stripe < stripes_of(s.seg_size); ++stripe) {
    uint64_t at = 256 * stripe;
    auto partial = [&](uint32_t v) {
      return model.qslot[v] == QSLOT_NONE ? Sym() : engine.initial(named(v) + at);
    };
    std::vector<Sym> syndrome(p);
    for (const auto &entry : model.arrivals) {
      uint32_t u = entry.first;
      int reads = arrival_reads[{u, stripe}];
      int want = (entry.second != NO_SOURCE || s.trailers) ? 1 : 0;
      if (!c.vector_ecc && reads != want) {
        bench.fail("arrival " + std::to_string(u) + " read " + std::to_string(reads) + " times in stripe " +
                   std::to_string(stripe));
      }
      if (entry.second == NO_SOURCE) continue;
      syndrome[entry.second] = engine.initial(segment(u) + at);
      add_into(syndrome[entry.second], partial(u));
    }
    std::map<uint32_t, Sym> column;
    for (uint32_t j = 0; j < p; ++j) {
      Sym sum;
      for (uint32_t i = 0; i < p; ++i) {
        if (model.transform[j][i]) add_into(sum, syndrome[i]);
      }
      column[model.pivot_columns[j]] = sum;
      if (!c.vector_ecc) {
        if (engine.read(work(2 * E + j) + at) != syndrome[j]) bench.fail("syndrome " + std::to_string(j) + " not in its temporary");
        if (engine.read(work(2 * E + p + j) + at) != sum) bench.fail("column value " + std::to_string(j) + " not in its temporary");
      }
    }
    for (const auto &entry : model.touched) {
      uint32_t v = entry.first;
      bool newly = entry.second;
      bool written = newly && (v < s.k || s.restore_parity);
      if (newly && !written) {
        if (writes_at(other(v)) || writes_at(segment(v))) bench.fail("skipped variable " + std::to_string(v) + " written");
        continue;
      }
      Sym q = partial(v);
      for (uint32_t column_index : model.pivot_columns) {
        if (model.vec[v][column_index]) add_into(q, column[column_index]);
      }
      std::vector<uint64_t> homes;
      if (written && !s.trailers) {
        homes.push_back(segment(v));
      } else {
        homes.push_back(other(v));
        if (written && run_commit) homes.push_back(segment(v));
      }
      for (uint64_t home : homes) {
        auto found = engine.cells.find(home + at);
        if (c.vector_ecc && found == engine.cells.end()) continue;  // not computed after the error
        if (c.vector_ecc && int(v) == model.ecc_var) {
          bench.fail("variable " + std::to_string(v) + " with an ECC error on its vector was written");
          continue;
        }
        Sym got = engine.read(home + at);
        if (got != q) {
          bench.fail("stripe " + std::to_string(stripe) + " variable " + std::to_string(v) + " at " + hex(home) + ": " +
                     show(got) + ", expected " + show(q));
        }
        ++checked;
      }
    }
  }

  if (c.vector_ecc != data.ecc_error) bench.fail(std::string("ECC error ") + (data.ecc_error ? "reported" : "missed"));
  if (run_commit) {
    uint32_t copies = 0;
    for (const Op &op : commit.ops) copies += op.kind == XOP_COPY;
    uint32_t want = 0;
    for (const auto &entry : model.touched) want += entry.second && (entry.first < s.k || s.restore_parity);
    if (copies != want) bench.fail(std::to_string(copies) + " commit copies, expected " + std::to_string(want));
  }
  // Terms of item y in item x come from symbol slot y mod 64 when x - y is
  // below 64, and from the work slot of y otherwise
  uint32_t items = 2 * p;
  uint32_t near = 0;
  uint32_t far = 0;
  for (uint32_t j = 0; j < p; ++j) {
    for (uint32_t i = 0; i < p; ++i) {
      if (model.transform[j][i]) (p + j - i < SLOTS ? near : far) += 1;
    }
  }
  for (const auto &entry : model.touched) {
    uint32_t v = entry.first;
    if (entry.second && v >= s.k && !s.restore_parity) continue;
    for (uint32_t j = 0; j < p; ++j) {
      if (model.vec[v][model.pivot_columns[j]]) (items - (p + j) < SLOTS ? near : far) += 1;
    }
    ++items;
  }
  uint32_t stripes = stripes_of(s.seg_size);
  if (!c.vector_ecc && (slot_terms != near * stripes || fetched_terms != far * stripes)) {
    bench.fail("terms from slots " + std::to_string(slot_terms) + " and work slots " + std::to_string(fetched_terms) +
               ", expected " + std::to_string(near * stripes) + " and " + std::to_string(far * stripes));
  }
  std::printf("%-34s %s E=%u p=%u arrivals=%u touched=%u items=%u values=%u slot=%u fetched=%u ops=%zu cycles=%llu\n",
              c.name.c_str(), bench.failures() ? "FAIL" : "pass", E, p, s.arrivals, s.touched, items, checked, slot_terms,
              fetched_terms, data.ops.size(), static_cast<unsigned long long>(data.cycles));
  return bench.failures() == 0;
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

  auto make_rs = [&](const std::string &name, uint32_t n, uint32_t k, uint32_t e, uint32_t seg_size) {
    RsJob job;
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

  // --------------------------------------------------------------------------
  // RS DECODE
  // --------------------------------------------------------------------------

  for (int stall : {0, 40, 75}) {
    RsJob job = make_rs("rs_20_14_e3_stall" + std::to_string(stall), 20, 14, 3, 400);
    job.var_stall = stall;
    job.op_stall = stall / 2;
    tally(run_rs(bench, job));
  }
  {
    RsJob job = make_rs("rs_24_16_e6_parity", 24, 16, 6, 512);
    job.restore_parity = true;
    job.var_stall = 50;
    job.op_stall = 30;
    tally(run_rs(bench, job));
  }
  {
    RsJob job = make_rs("rs_32_24_e5_zero_columns", 32, 24, 5, 48);
    for (uint32_t column = 0; column < job.n; column += 3) {
      for (uint32_t t = 0; t < 32; ++t) job.m[column][t] = 0;
    }
    job.var_stall = 50;
    tally(run_rs(bench, job));
  }
  {
    RsJob job = make_rs("rs_16_12_e2_unfed", 16, 12, 2, 272);
    for (auto &column : job.m) column.assign(32, 0);
    job.var_stall = 60;
    tally(run_rs(bench, job));
  }
  for (int i = 0; i < 6; ++i) {
    uint32_t n = r(8, 64);
    uint32_t k = n - r(2, std::min<uint32_t>(n - 2, 12));
    RsJob job = make_rs("rs_random_" + std::to_string(i), n, k, r(1, n - k), 16 * r(1, 40));
    job.restore_parity = r(0, 1);
    job.var_stall = r(0, 80);
    job.op_stall = r(0, 60);
    tally(run_rs(bench, job));
  }

  // --------------------------------------------------------------------------
  // Binary DECODE, without and with KEEP
  // --------------------------------------------------------------------------

  for (bool keep : {false, true}) {
    std::string tag = keep ? "keep" : "plain";
    DecodeCase c;
    c.keep = keep;
    c.name = "decode_" + tag + "_e40";
    c.erased = 40;
    tally(run_decode(bench, c, rng));
    c.name = "decode_" + tag + "_e44_stall";
    c.erased = 44;
    c.stall = 40;
    tally(run_decode(bench, c, rng));
    c.name = "decode_" + tag + "_e46_parity";
    c.erased = 46;
    c.restore_parity = true;
    c.stall = 20;
    tally(run_decode(bench, c, rng));
    c.name = "decode_" + tag + "_e45_trailers";
    c.erased = 45;
    c.restore_parity = false;
    c.trailers = true;
    tally(run_decode(bench, c, rng));
  }
  {
    DecodeCase c;
    c.name = "decode_keep_n240_e134";
    c.keep = true;
    c.n = 240;
    c.k = 100;
    c.erased = 134;
    c.seg_size = 528;
    c.stall = 30;
    tally(run_decode(bench, c, rng));
  }

  // --------------------------------------------------------------------------
  // RESUME from an ELIM image
  // --------------------------------------------------------------------------

  {
    ResumeCase c;
    c.name = "resume_small";
    tally(run_resume(bench, c, rng));
  }
  {
    ResumeCase c;
    c.name = "resume_trailers";
    c.trailers = true;
    c.stall = 30;
    tally(run_resume(bench, c, rng));
  }
  for (int qslot : {QSLOT_NONE, QSLOT_A, QSLOT_B}) {
    ResumeCase c;
    c.name = "resume_qslot" + std::to_string(qslot);
    c.qslot = qslot;
    c.trailers = qslot == QSLOT_B;
    tally(run_resume(bench, c, rng));
  }
  {
    ResumeCase c;
    c.name = "resume_parity_no_sources";
    c.restore_parity = true;
    c.no_source = 6;
    c.pivots = 1;
    c.stall = 50;
    tally(run_resume(bench, c, rng));
  }
  for (bool trailers : {false, true}) {
    ResumeCase c;
    c.name = std::string("resume_items_over_64") + (trailers ? "_trailers" : "");
    c.n = 600;
    c.k = 400;
    c.image_erased = 300;
    c.open = 200;
    c.free_columns = 40;
    c.pivots = 12;
    c.no_source = 5;
    c.touched = 120;
    c.seg_size = 272;
    c.trailers = trailers;
    c.stall = 25;
    tally(run_resume(bench, c, rng));
  }
  {
    ResumeCase c;
    c.name = "resume_many_pivots";
    c.n = 500;
    c.k = 300;
    c.image_erased = 260;
    c.open = 240;
    c.free_columns = 110;
    c.pivots = 70;
    c.no_source = 3;
    c.touched = 90;
    c.seg_size = 32;
    tally(run_resume(bench, c, rng));
  }
  {
    ResumeCase c;
    c.name = "resume_vector_ecc";
    c.vector_ecc = true;
    c.stall = 20;
    tally(run_resume(bench, c, rng));
  }
  for (int i = 0; i < 4; ++i) {
    ResumeCase c;
    c.name = "resume_random_" + std::to_string(i);
    c.image_erased = r(60, 200);
    c.open = r(30, std::min<uint32_t>(c.image_erased, 120));
    c.free_columns = r(4, 60);
    c.pivots = r(1, std::min<uint32_t>(c.free_columns, 12));
    c.no_source = r(0, 4);
    c.touched = r(1, c.open - c.pivots - c.no_source);
    c.seg_size = 16 * r(1, 40);
    c.trailers = r(0, 1);
    c.restore_parity = r(0, 1);
    c.stall = r(0, 60);
    tally(run_resume(bench, c, rng));
  }

  // --------------------------------------------------------------------------
  // Stops in the data phase
  // --------------------------------------------------------------------------

  // RS chains of eight groups, with an ABORT raised after each of the first
  // operations in turn, every third one at a group that leaves its chain open
  {
    RsJob job = make_rs("rs_abort", 48, 16, 32, 400);
    job.restore_parity = true;
    int in_chain = 0;
    for (int after = 0; after < 40; ++after) {
      for (int stall : {0, 50}) {
        RsJob run = job;
        run.name = "rs_abort_op" + std::to_string(after) + "_stall" + std::to_string(stall);
        run.op_stall = stall;
        run.var_stall = stall / 2;
        Setup setup = rs_setup(run);
        setup.abort_after = after;
        setup.abort_in_chain = (after % 3) == 1;
        tally(run_rs_stop(bench, run, setup, STOP_ABORT, &in_chain));
      }
    }
    for (int after : {100, 160, 200}) {
      RsJob run = job;
      run.name = "rs_abort_chain_op" + std::to_string(after);
      run.op_stall = 75;
      Setup setup = rs_setup(run);
      setup.abort_after = after;
      setup.abort_in_chain = true;
      tally(run_rs_stop(bench, run, setup, STOP_ABORT, &in_chain));
    }
    std::printf("%-34s %s %d aborts raised inside a chain\n", "rs_abort_in_chain", in_chain ? "pass" : "FAIL",
                in_chain);
    tally(in_chain > 0);
  }

  // An uncorrectable matrix word stops the RS program between two chains,
  // because every word of a column has returned before its chain starts
  {
    RsJob job = make_rs("rs_matrix_ecc", 40, 8, 20, 256);
    job.restore_parity = true;
    for (uint32_t column = 0, received = 0; column < job.n && received < 3; ++column) {
      if (std::binary_search(job.erased.begin(), job.erased.end(), column)) continue;
      RsJob run = job;
      run.name = "rs_matrix_ecc_column" + std::to_string(column);
      run.op_stall = 40;
      Setup setup = rs_setup(run);
      setup.m_ecc_column = column;
      tally(run_rs_stop(bench, run, setup, STOP_ECC, nullptr));
      ++received;
    }
  }

  // Binary DECODE stopped by an ABORT, and by an uncorrectable record or
  // variable state word
  {
    DecodeCase c;
    c.erased = 40;
    c.stall = 30;
    for (int after : {0, 5, 23, 60}) {
      c.name = "decode_abort_op" + std::to_string(after);
      tally(run_decode_stop(bench, c, rng, BY_ABORT, after));
    }
    c.name = "decode_record_ecc";
    tally(run_decode_stop(bench, c, rng, BY_RECORD_ECC, 7));
    c.name = "decode_state_ecc";
    tally(run_decode_stop(bench, c, rng, BY_STATE_ECC, 5));
  }

  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
