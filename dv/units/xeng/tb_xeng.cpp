// ============================================================================
// tb_xeng.cpp : unit testbench of the symbol engine
// ============================================================================

#include <verilated.h>

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_xeng.h"
#include "Vtb_xeng___024root.h"

#include "pen_ram_flip.h"

// ============================================================================
// Constants
// ============================================================================

namespace {

constexpr int BEAT = 16;
constexpr int STRIPE_BEATS = 16;
constexpr int SLOTS = 64;
constexpr int LANES = 4;
constexpr int RS_R_MAX = 32;
constexpr uint64_t MEM_BYTES = 1u << 20;
constexpr int READ_LATENCY = 150;
constexpr int LATENCY_JITTER = 40;
constexpr uint64_t WATCHDOG = 400000;

enum Kind { FETCH = 0, SLOT = 1, STORE = 2, COPY = 3, BITMAP = 4, END = 5, TEST = 6 };

using Beat = std::array<uint8_t, BEAT>;
using Syn = std::array<uint8_t, RS_R_MAX>;

// ============================================================================
// Reference arithmetic
// ============================================================================

uint8_t gf_mul(uint8_t a, uint8_t b) {
  uint8_t p = 0;
  for (int i = 0; i < 8; i++) {
    if (b & 1) p ^= a;
    bool carry = a & 0x80;
    a = static_cast<uint8_t>(a << 1);
    if (carry) a ^= 0x1D;
    b >>= 1;
  }
  return p;
}

uint32_t crc32_bytes(uint32_t crc, const uint8_t* data, size_t len) {
  for (size_t i = 0; i < len; i++) {
    for (int bit = 7; bit >= 0; bit--) {
      bool feedback = ((crc >> 31) & 1) ^ ((data[i] >> bit) & 1);
      crc <<= 1;
      if (feedback) crc ^= 0x00A00805u;
    }
  }
  return crc;
}

// ============================================================================
// Operations
// ============================================================================

struct Group {
  int valid = 0;
  int load = 0;
  int slot[LANES] = {0, 0, 0, 0};
  int coef[LANES] = {0, 0, 0, 0};
};

struct Op {
  int kind = END;
  uint64_t addr = 0;
  uint64_t dest = 0;
  int beats = 0;
  int seg = 0;
  int stripe = 0;
  bool crc = false;
  bool last_stripe = false;
  bool chain = false;
  int src_slot = 0;
  Group grp;
  Beat imm{};
};

// Program-order model of the operations over its own memory image
struct RefModel {
  std::vector<uint8_t> mem;
  Beat slot[SLOTS][STRIPE_BEATS]{};
  bool trailers = false;
  struct CrcState {
    int next = 0;
    uint32_t crc = 0xFFFFFFFFu;
  };
  std::vector<CrcState> crc_state;
  int crc_failures = 0;
  std::vector<int> failed_segs;      // in program order
  bool check_error = false;          // a TEST of the phase found a non-zero word
  int first_fail_stripe = -1;
  std::vector<int> reported_checks;  // failing TESTs of the first failing stripe
  // syndrome of an RS job: S after each report, and S with its byte position
  // across phases
  bool rs = false;
  Syn syn{};
  int syn_pos = 0;
  std::vector<Syn> report_syn;
  struct Tested {
    int seg;
    int stripe;
    std::vector<uint8_t> bytes;
  };
  std::vector<Tested> tested;  // every TEST of the phase with the words it read
  std::map<int, int> trailer_reads;  // by segment, over the attempt
  uint64_t read_beats = 0;
  std::map<uint64_t, int> beat_reads;  // reads of each beat address

  explicit RefModel(const std::vector<uint8_t>& image) : mem(image), crc_state(64) {}

  // a new data phase starts every segment again from stripe 0
  void new_attempt() {
    crc_state.assign(crc_state.size(), CrcState{});
    crc_failures = 0;
    failed_segs.clear();
    trailer_reads.clear();
    read_beats = 0;
    new_phase();
  }

  // the residual check results belong to one phase
  void new_phase() {
    check_error = false;
    first_fail_stripe = -1;
    reported_checks.clear();
    report_syn.clear();
    tested.clear();
  }

  // S by its definition: every residual check of the first failing stripe at
  // the first byte at which any of them is not zero
  Syn syn_of_stripe() const {
    Syn expected{};
    int first = -1;
    for (const Tested& t : tested) {
      if (t.stripe != first_fail_stripe) continue;
      for (size_t i = 0; i < t.bytes.size(); i++) {
        if (t.bytes[i] != 0) {
          if (first < 0 || int(i) < first) first = int(i);
          break;
        }
      }
    }
    for (const Tested& t : tested) {
      if (t.stripe == first_fail_stripe && t.seg < RS_R_MAX && first >= 0 && size_t(first) < t.bytes.size())
        expected[t.seg] = t.bytes[first];
    }
    return expected;
  }

  void apply(const Beat& src, const Group& g, int b) {
    for (int l = 0; l < LANES; l++) {
      if (!(g.valid >> l & 1)) continue;
      Beat& word = slot[g.slot[l]][b];
      for (int i = 0; i < BEAT; i++) {
        uint8_t scaled = gf_mul(src[i], static_cast<uint8_t>(g.coef[l]));
        word[i] = (g.load >> l & 1) ? scaled : static_cast<uint8_t>(word[i] ^ scaled);
      }
    }
  }

  Beat read(uint64_t addr) const {
    Beat beat;
    std::memcpy(beat.data(), &mem[addr], BEAT);
    return beat;
  }

  // a chain is the FETCH or SLOT followed by its chained groups
  void run_chain(const std::vector<Op>& chain) {
    const Op& head = chain[0];
    for (int b = 0; b < head.beats; b++) {
      Beat src = head.kind == FETCH ? read(head.addr + uint64_t(b) * BEAT) : slot[head.src_slot][b];
      for (const Op& op : chain) apply(src, op.grp, b);
    }
    if (head.kind == FETCH) {
      read_beats += uint64_t(head.beats);
      for (int b = 0; b < head.beats; b++) beat_reads[head.addr + uint64_t(b) * BEAT]++;
    }
    if (head.kind == FETCH && head.crc) {
      CrcState& st = crc_state[head.seg];
      if (st.next == head.stripe) {
        uint32_t crc = head.stripe == 0 ? 0xFFFFFFFFu : st.crc;
        crc = crc32_bytes(crc, &mem[head.addr], size_t(head.beats) * BEAT);
        st.crc = crc;
        st.next = head.stripe + 1;
        if (head.last_stripe) {
          trailer_reads[head.seg]++;
          read_beats++;
          beat_reads[head.addr + uint64_t(head.beats) * BEAT]++;
          const uint8_t* t = &mem[head.addr + uint64_t(head.beats) * BEAT];
          uint32_t stored = uint32_t(t[0]) << 24 | uint32_t(t[1]) << 16 | uint32_t(t[2]) << 8 | t[3];
          if (stored != crc) {
            crc_failures++;
            failed_segs.push_back(head.seg);
          }
        }
      }
    }
  }

  void run(const Op& op) {
    if (op.kind == STORE) {
      for (int b = 0; b < op.beats; b++) {
        std::memcpy(&mem[op.addr + uint64_t(b) * BEAT], slot[op.src_slot][b].data(), BEAT);
      }
    } else if (op.kind == COPY) {
      uint32_t crc = crc32_bytes(0xFFFFFFFFu, &mem[op.addr], size_t(op.beats) * BEAT);
      std::memmove(&mem[op.dest], &mem[op.addr], size_t(op.beats) * BEAT);
      if (trailers) {
        uint8_t* t = &mem[op.dest + uint64_t(op.beats) * BEAT];
        std::memset(t, 0, BEAT);
        t[0] = crc >> 24;
        t[1] = crc >> 16;
        t[2] = crc >> 8;
        t[3] = crc;
      }
    } else if (op.kind == BITMAP) {
      std::memcpy(&mem[op.addr], op.imm.data(), BEAT);
    } else if (op.kind == TEST) {
      Tested t{op.seg, op.stripe, {}};
      for (int b = 0; b < op.beats; b++) {
        for (uint8_t byte : slot[op.src_slot][b]) t.bytes.push_back(byte);
      }
      int pos = -1;
      for (size_t i = 0; i < t.bytes.size() && pos < 0; i++) {
        if (t.bytes[i] != 0) pos = int(i);
      }
      if (pos >= 0) {
        check_error = true;
        bool first_report = first_fail_stripe < 0;
        if (first_report) first_fail_stripe = op.stripe;
        if (op.stripe == first_fail_stripe) {
          reported_checks.push_back(op.seg);
          if (rs) report_rs(first_report, op.seg, pos, t.bytes[size_t(pos)]);
          report_syn.push_back(syn);
        }
      }
      tested.push_back(t);
    }
  }

  // the update rule of S for one reported TEST
  void report_rs(bool first_report, int seg, int pos, uint8_t value) {
    if (first_report || pos < syn_pos) {
      syn.fill(0);
      syn_pos = pos;
    }
    if (pos == syn_pos && seg < RS_R_MAX) syn[size_t(seg)] = value;
  }

  void run_program(const std::vector<Op>& program) {
    size_t i = 0;
    while (i < program.size()) {
      const Op& op = program[i];
      if (op.kind == FETCH || op.kind == SLOT) {
        std::vector<Op> chain{op};
        while (chain.back().chain) chain.push_back(program[++i]);
        run_chain(chain);
      } else {
        run(op);
      }
      i++;
    }
  }
};

// ============================================================================
// Harness: operation driver and models of the memory ports
// ============================================================================

struct Range {
  uint64_t start;
  uint64_t end;
  bool overlaps(const Range& o) const { return start < o.end && o.start < end; }
};

struct Harness {
  std::unique_ptr<VerilatedContext> ctx;
  std::unique_ptr<Vtb_xeng> top;
  std::mt19937_64 rng;
  std::vector<uint8_t> mem;
  uint64_t cycle = 0;

  // knobs
  int ready_pct = 85;
  int op_gap_pct = 10;
  int write_latency = READ_LATENCY;
  bool wr_req_block = false;
  bool abort = false;
  bool rsp_hold = false;
  uint64_t wr_slverr_addr = ~0ull;
  std::function<bool(uint64_t)> slverr = [](uint64_t) { return false; };

  // operation driver
  std::deque<Op> ops;
  bool op_driving = false;

  // read port
  struct ReadCmd {
    uint64_t addr;
    int beats;
    int sent;
    uint64_t due;
  };
  std::deque<ReadCmd> reads;
  uint64_t rsp_beats = 0;
  uint64_t first_rsp_cycle = 0;
  uint64_t last_rsp_cycle = 0;

  // write port
  struct WriteCmd {
    uint64_t addr;
    int beats;
    int got;
    std::vector<Beat> data;
    std::vector<uint16_t> strb;
    uint64_t due;
  };
  std::deque<WriteCmd> write_cmds;
  std::deque<WriteCmd> write_rsp;
  std::vector<Range> writes_outstanding;

  // results
  int violations = 0;
  std::vector<std::string> notes;
  bool done = false;
  int res_crc_failures = 0;
  bool res_crc_error = false;
  bool res_bus_error = false;
  bool res_ecc_error = false;
  std::vector<int> crc_fail_segs;
  std::vector<uint64_t> crc_fail_cycles;
  uint64_t done_cycle = 0;
  uint64_t writes_presented = 0;
  uint64_t reads_issued = 0;
  std::map<uint64_t, int> beat_reads;  // read commands covering each beat
  uint64_t first_req_cycle = 0;
  uint64_t last_req_cycle = 0;
  uint64_t req_beats = 0;
  bool log_rsp = false;
  std::vector<std::pair<uint64_t, uint64_t>> rsp_log;  // cycle and address of each beat
  uint64_t ecc_ce = 0;
  uint64_t ecc_ue = 0;

  // residual check reports of the phase, and the flag across phases
  std::vector<int> chk_fail_checks;
  std::vector<uint64_t> chk_fail_cycles;
  std::vector<Syn> chk_fail_syn;  // o_syn in the cycle of each report
  Syn syn_last{};
  uint64_t syn_changes = 0;
  bool res_check_error = false;
  bool check_failed_at_done = false;
  bool in_phase = false;
  bool check_failed_high = false;
  bool done_last = false;  // o_done in the cycle before
  uint64_t first_op_cycle = 0;
  uint64_t op_fires = 0;

  // One model serves every test, because the flip registry holds the RAMs of
  // exactly one model
  Harness(int argc, char** argv) : ctx(new VerilatedContext) {
    ctx->commandArgs(argc, argv);
    top.reset(new Vtb_xeng(ctx.get()));
    mem.resize(MEM_BYTES);
  }

  // every test starts from reset with fresh memory and default knobs
  void begin(uint64_t seed) {
    rng.seed(seed);
    for (auto& b : mem) b = static_cast<uint8_t>(rng());
    ready_pct = 85;
    op_gap_pct = 10;
    write_latency = READ_LATENCY;
    abort = false;
    rsp_hold = false;
    wr_req_block = false;
    wr_slverr_addr = ~0ull;
    slverr = [](uint64_t) { return false; };
    rsp_beats = 0;
    first_rsp_cycle = 0;
    last_rsp_cycle = 0;
    violations = 0;
    beat_reads.clear();
    req_beats = 0;
    log_rsp = false;
    rsp_log.clear();
    crc_fail_segs.clear();
    crc_fail_cycles.clear();
    notes.clear();
    writes_presented = 0;
    ecc_ce = 0;
    ecc_ue = 0;
    chk_fail_checks.clear();
    chk_fail_cycles.clear();
    chk_fail_syn.clear();
    syn_changes = 0;
    op_fires = 0;
    top->i_trailers = 0;
    top->i_rs = 0;
    reset();
  }

  int rand_pct() { return int(rng() % 100); }

  void clear_reports() {
    chk_fail_checks.clear();
    chk_fail_syn.clear();
  }

  Syn syn_now() const {
    Syn now;
    for (int q = 0; q < RS_R_MAX; q++) now[size_t(q)] = static_cast<uint8_t>(top->o_syn[q / 4] >> (8 * (q % 4)));
    return now;
  }

  void violation(const std::string& what) {
    if (violations < 8) notes.push_back(what);
    violations++;
  }

  static void set_wide(VlWide<4>& w, const Beat& b) {
    for (int i = 0; i < 4; i++) {
      w[i] = uint32_t(b[4 * i]) | uint32_t(b[4 * i + 1]) << 8 | uint32_t(b[4 * i + 2]) << 16 |
             uint32_t(b[4 * i + 3]) << 24;
    }
  }

  static Beat get_wide(const VlWide<4>& w) {
    Beat b;
    for (int i = 0; i < 16; i++) b[i] = static_cast<uint8_t>(w[i / 4] >> (8 * (i % 4)));
    return b;
  }

  void drive_op(const Op& op) {
    top->i_op_kind = op.kind;
    top->i_op_addr = op.addr;
    top->i_op_dest = op.dest;
    top->i_op_beats = op.beats;
    top->i_op_seg = op.seg;
    top->i_op_stripe = op.stripe;
    top->i_op_crc = op.crc;
    top->i_op_last_stripe = op.last_stripe;
    top->i_op_chain = op.chain;
    top->i_op_src_slot = op.src_slot;
    top->i_op_grp_valid = op.grp.valid;
    top->i_op_grp_load = op.grp.load;
    uint32_t slots = 0, coefs = 0;
    for (int l = 0; l < LANES; l++) {
      slots |= uint32_t(op.grp.slot[l]) << (6 * l);
      coefs |= uint32_t(op.grp.coef[l]) << (8 * l);
    }
    top->i_op_grp_slot = slots;
    top->i_op_grp_coef = coefs;
    set_wide(top->i_op_imm, op.imm);
  }

  void reset(int cycles = 8) {
    top->i_rst_n = 0;
    top->i_op_valid = 0;
    top->i_rd_rsp_valid = 0;
    top->i_wr_rsp_valid = 0;
    for (int i = 0; i < cycles; i++) clock();
    top->i_rst_n = 1;
    forget_traffic();
  }

  // port models and the operation driver start empty after a reset
  void forget_traffic() {
    reads.clear();
    write_cmds.clear();
    write_rsp.clear();
    writes_outstanding.clear();
    ops.clear();
    op_driving = false;
    syn_last = syn_now();
    in_phase = false;
    check_failed_high = false;
    done_last = false;
  }

  void clock() {
    top->i_clk = 0;
    top->eval();
    top->i_clk = 1;
    ctx->timeInc(1);
    top->eval();
    cycle++;
  }

  // One cycle: drive inputs, sample handshakes, clock, update the models
  void step() {
    // operation stream, held stable until taken
    if (!op_driving && !ops.empty() && rand_pct() >= op_gap_pct) {
      drive_op(ops.front());
      op_driving = true;
    }
    top->i_op_valid = op_driving;
    top->i_abort = abort;

    // read responses in issue order
    bool rsp_valid = false;
    ReadCmd* rc = reads.empty() ? nullptr : &reads.front();
    if (rc && !rsp_hold && rc->due <= cycle && rand_pct() < ready_pct + 10) {
      uint64_t a = rc->addr + uint64_t(rc->sent) * BEAT;
      Beat b;
      std::memcpy(b.data(), &mem[a], BEAT);
      set_wide(top->i_rd_rsp_data, b);
      top->i_rd_rsp_bus_error = slverr(a);
      top->i_rd_rsp_last = rc->sent + 1 == rc->beats;
      rsp_valid = true;
    }
    top->i_rd_rsp_valid = rsp_valid;
    top->i_rd_req_ready = rand_pct() < ready_pct;
    top->i_wr_req_ready = !wr_req_block && rand_pct() < ready_pct;
    top->i_wr_beat_ready = rand_pct() < ready_pct;

    // write responses in command order
    bool wr_rsp = !write_rsp.empty() && write_rsp.front().due <= cycle;
    top->i_wr_rsp_valid = wr_rsp;
    top->i_wr_rsp_bus_error = wr_rsp && write_rsp.front().addr == wr_slverr_addr;

    top->i_clk = 0;
    top->eval();
    ctx->timeInc(1);

    bool op_fire = top->i_op_valid && top->o_op_ready;
    bool rd_req_fire = top->o_rd_req_valid && top->i_rd_req_ready;
    if (rd_req_fire) reads_issued++;
    bool rsp_fire = rsp_valid && top->o_rd_rsp_ready;
    bool wr_req_fire = top->o_wr_req_valid && top->i_wr_req_ready;
    bool wr_beat_fire = top->o_wr_beat_valid && top->i_wr_beat_ready;
    uint64_t rd_addr = top->o_rd_req_addr;
    int rd_beats = top->o_rd_req_beats;
    uint64_t wr_addr = top->o_wr_req_addr;
    int wr_beats = top->o_wr_req_beats;
    Beat wdata = get_wide(top->o_wr_beat_data);
    uint16_t wstrb = top->o_wr_beat_strb;
    bool wlast = top->o_wr_beat_last;

    top->i_clk = 1;
    ctx->timeInc(1);
    top->eval();
    cycle++;

    ecc_ce += top->o_ecc_ce;
    ecc_ue += top->o_ecc_ue;
    if (top->o_crc_fail_valid) {
      crc_fail_segs.push_back(static_cast<int>(top->o_crc_fail_seg));
      crc_fail_cycles.push_back(cycle);
    }
    // o_check_failed rises with the first report of a phase, is still high
    // with o_done and is low from the cycle after o_done
    if (op_fire && !in_phase) {
      in_phase = true;
      first_op_cycle = cycle;
    }
    if (top->o_check_failed && done_last) violation("o_check_failed high in the cycle after o_done");
    if (top->o_check_failed && !check_failed_high) {
      check_failed_high = true;
      if (!top->o_chk_fail_valid) violation("o_check_failed rose without a report");
    } else if (!top->o_check_failed && check_failed_high) {
      check_failed_high = false;
      if (!done_last) violation("o_check_failed fell before o_done");
    }
    done_last = top->o_done;
    Syn syn = syn_now();
    if (syn != syn_last) {
      syn_changes++;
      if (!top->o_chk_fail_valid) violation("o_syn changed outside a report");
      if (!top->i_rs) violation("o_syn changed in a binary job");
    }
    syn_last = syn;
    if (top->o_chk_fail_valid) {
      if (!top->o_check_failed) violation("a failing check reported without o_check_failed");
      chk_fail_checks.push_back(static_cast<int>(top->o_chk_fail_check));
      chk_fail_cycles.push_back(cycle);
      chk_fail_syn.push_back(syn);
    }
    if (top->o_done) {
      done = true;
      done_cycle = cycle;
      res_crc_failures = top->o_res_crc_failures;
      res_crc_error = top->o_res_crc_error;
      res_bus_error = top->o_res_bus_error;
      res_ecc_error = top->o_res_ecc_error;
      res_check_error = top->o_res_check_error;
      check_failed_at_done = top->o_check_failed;
      if (!chk_fail_cycles.empty() && chk_fail_cycles.back() >= cycle)
        violation("a failing check reported with o_done");
      in_phase = false;
    }

    if (op_fire) {
      ops.pop_front();
      op_driving = false;
      op_fires++;
    }
    if (rd_req_fire) {
      Range r{rd_addr, rd_addr + uint64_t(rd_beats) * BEAT};
      for (const Range& w : writes_outstanding) {
        if (r.overlaps(w)) violation("read overlaps an outstanding write");
      }
      if (rd_beats < 1 || rd_beats > 16) violation("read command length");
      for (int b = 0; b < rd_beats; b++) beat_reads[rd_addr + uint64_t(b) * BEAT]++;
      if (req_beats == 0) first_req_cycle = cycle;
      last_req_cycle = cycle;
      req_beats += uint64_t(rd_beats);
      uint64_t due = cycle + READ_LATENCY + rng() % LATENCY_JITTER;
      reads.push_back({rd_addr, rd_beats, 0, due});
    }
    if (rsp_fire) {
      if (rsp_beats == 0) first_rsp_cycle = cycle;
      last_rsp_cycle = cycle;
      rsp_beats++;
      if (log_rsp) rsp_log.push_back({cycle, reads.front().addr + uint64_t(reads.front().sent) * BEAT});
      if (++reads.front().sent == reads.front().beats) reads.pop_front();
    }
    if (wr_req_fire) {
      Range r{wr_addr, wr_addr + uint64_t(wr_beats) * BEAT};
      for (const Range& w : writes_outstanding) {
        if (r.overlaps(w)) violation("two overlapping writes outstanding");
      }
      writes_outstanding.push_back(r);
      write_cmds.push_back({wr_addr, wr_beats, 0, {}, {}, 0});
      writes_presented++;
    }
    if (wr_beat_fire) {
      if (write_cmds.empty()) {
        violation("write beat without a command");
      } else {
        WriteCmd& wc = write_cmds.front();
        wc.data.push_back(wdata);
        wc.strb.push_back(wstrb);
        wc.got++;
        if (wlast != (wc.got == wc.beats)) violation("write last flag");
        if (wc.got == wc.beats) {
          wc.due = cycle + write_latency + rng() % LATENCY_JITTER;
          if (!write_rsp.empty() && wc.due < write_rsp.back().due) wc.due = write_rsp.back().due;
          write_rsp.push_back(wc);
          write_cmds.pop_front();
        }
      }
    }
    if (wr_rsp) {
      // memory takes the data when it responds
      WriteCmd& wc = write_rsp.front();
      for (int b = 0; b < wc.beats; b++) {
        for (int i = 0; i < BEAT; i++) {
          if (wc.strb[b] >> i & 1) mem[wc.addr + uint64_t(b) * BEAT + i] = wc.data[b][i];
        }
      }
      for (size_t i = 0; i < writes_outstanding.size(); i++) {
        if (writes_outstanding[i].start == wc.addr) {
          writes_outstanding.erase(writes_outstanding.begin() + long(i));
          break;
        }
      }
      write_rsp.pop_front();
    }
  }

  // runs a phase: the program must end with END
  bool run_phase(const std::vector<Op>& program) {
    for (const Op& op : program) ops.push_back(op);
    return wait_done();
  }

  bool wait_done() {
    done = false;
    uint64_t start = cycle;
    while (!done) {
      step();
      if (cycle - start > WATCHDOG) {
        violation("cycle watchdog expired");
        return false;
      }
    }
    return true;
  }
};

// ============================================================================
// Program builders
// ============================================================================

Op make_fetch(uint64_t addr, int beats, const Group& g, bool chain = false) {
  Op op;
  op.kind = FETCH;
  op.addr = addr;
  op.beats = beats;
  op.grp = g;
  op.chain = chain;
  return op;
}

Op make_slot(int src, int beats, const Group& g, bool chain = false) {
  Op op;
  op.kind = SLOT;
  op.src_slot = src;
  op.beats = beats;
  op.grp = g;
  op.chain = chain;
  return op;
}

// a further group of a chain repeats the source fields of its head
Op make_group(const Op& head, const Group& g, bool chain) {
  Op op = head;
  op.grp = g;
  op.chain = chain;
  return op;
}

Op make_store(int slot, uint64_t addr, int beats) {
  Op op;
  op.kind = STORE;
  op.src_slot = slot;
  op.addr = addr;
  op.beats = beats;
  return op;
}

Op make_end() { return Op{}; }

Group one_lane(int slot, bool load, int coef = 1) {
  Group g;
  g.valid = 1;
  g.load = load ? 1 : 0;
  g.slot[0] = slot;
  g.coef[0] = coef;
  return g;
}

// ============================================================================
// Test cases
// ============================================================================

constexpr uint64_t SRC_BASE = 0x00000;   // 256 source stripes
constexpr uint64_t OUT_BASE = 0x40000;   // stored results
constexpr uint64_t SEG_BASE = 0x80000;   // segments with trailers
constexpr uint64_t COPY_BASE = 0xC0000;  // copy targets

struct Result {
  std::string name;
  bool pass;
  std::string detail;
};

bool compare_memory(Harness& h, const RefModel& ref, std::string& detail) {
  for (uint64_t a = 0; a < MEM_BYTES; a++) {
    if (h.mem[a] != ref.mem[a]) {
      char buf[96];
      std::snprintf(buf, sizeof buf, "memory differs at 0x%llx", static_cast<unsigned long long>(a));
      detail = buf;
      return false;
    }
  }
  return true;
}

bool finish(Harness& h, std::string& detail) {
  if (h.violations) {
    detail = h.notes.empty() ? "port violation" : h.notes[0];
    return false;
  }
  return true;
}

// segments with trailers: write valid trailers, optionally corrupt one
void write_segments(std::vector<uint8_t>& mem, int segs, int payload_beats, int corrupt) {
  for (int s = 0; s < segs; s++) {
    uint64_t base = SEG_BASE + uint64_t(s) * (uint64_t(payload_beats) + 1) * BEAT;
    uint32_t crc = crc32_bytes(0xFFFFFFFFu, &mem[base], size_t(payload_beats) * BEAT);
    if (s == corrupt) crc ^= 0x10;
    uint8_t* t = &mem[base + uint64_t(payload_beats) * BEAT];
    std::memset(t, 0, BEAT);
    t[0] = crc >> 24;
    t[1] = crc >> 16;
    t[2] = crc >> 8;
    t[3] = crc;
  }
}

// random FETCH, SLOT and STORE programs with 1 to 4 lanes and chains
Result test_random(Harness& h, uint64_t seed) {
  h.begin(seed);
  RefModel ref(h.mem);
  std::vector<Op> prog;
  std::vector<bool> written(SLOTS, false);
  std::mt19937_64& r = h.rng;
  for (int unit = 0; unit < 120; unit++) {
    int beats = 1 + int(r() % STRIPE_BEATS);
    if (r() % 2) beats = STRIPE_BEATS;
    int kind = (r() % 3 == 0) ? SLOT : FETCH;
    int src = int(r() % SLOTS);
    if (kind == SLOT && !written[src]) kind = FETCH;
    int groups = 1 + int(r() % 3);
    std::vector<Op> chain;
    for (int g = 0; g < groups; g++) {
      Group grp;
      int lanes = 1 + int(r() % LANES);
      int used_banks = 0;
      for (int l = 0; l < lanes; l++) {
        int slot;
        do {
          slot = int(r() % SLOTS);
        } while (used_banks >> (slot % 4) & 1);
        used_banks |= 1 << (slot % 4);
        grp.valid |= 1 << l;
        grp.slot[l] = slot;
        grp.coef[l] = int(r() % 256);
        if (!written[slot] || r() % 4 == 0) grp.load |= 1 << l;
      }
      for (int l = 0; l < lanes; l++) written[grp.slot[l]] = true;
      // a quarter of the fetches read back stored results through the fence
      uint64_t from = r() % 4 == 0 ? OUT_BASE + (r() % 32) * 256 : SRC_BASE + (r() % 256) * 256;
      Op op = g == 0 ? (kind == FETCH ? make_fetch(from, beats, grp) : make_slot(src, beats, grp))
                     : make_group(chain[0], grp, false);
      chain.push_back(op);
    }
    for (size_t i = 0; i + 1 < chain.size(); i++) chain[i].chain = true;
    // a short unit leaves words 16 and up as they were, so it only accumulates
    if (beats != STRIPE_BEATS) {
      for (auto& op : chain) op.grp.load = 0;
    }
    for (auto& op : chain) prog.push_back(op);
    if (r() % 3 == 0) {
      int slot = chain[0].grp.slot[0];
      prog.push_back(make_store(slot, OUT_BASE + (r() % 32) * 256, STRIPE_BEATS));
    }
  }
  for (int s = 0; s < SLOTS; s++) {
    if (written[s]) prog.push_back(make_store(s, OUT_BASE + 0x8000 + uint64_t(s) * 256, 16));
  }
  prog.push_back(make_end());

  // every slot is loaded in full before the program so partial units are defined
  std::vector<Op> init;
  for (int s = 0; s < SLOTS; s++) {
    init.push_back(make_fetch(SRC_BASE + uint64_t(s) * 256, STRIPE_BEATS, one_lane(s, true)));
  }
  init.push_back(make_end());
  ref.run_program(init);
  ref.run_program(prog);

  std::string detail;
  bool ok = h.run_phase(init) && h.run_phase(prog);
  ok = ok && finish(h, detail) && compare_memory(h, ref, detail);
  if (ok && (h.res_bus_error || h.res_ecc_error || h.res_crc_error)) {
    ok = false;
    detail = "unexpected error in the result";
  }
  return {"random programs seed " + std::to_string(seed), ok, detail};
}

// RS-like: one FETCH with 8 chained groups of 4 targets, then 32 STOREs
Result test_rs(Harness& h, double& lane_util) {
  h.begin(11);
  h.ready_pct = 100;
  h.op_gap_pct = 0;
  RefModel ref(h.mem);
  std::vector<Op> prog;
  const int sources = 24;
  for (int s = 0; s < sources; s++) {
    for (int g = 0; g < 8; g++) {
      Group grp;
      grp.valid = 0xF;
      grp.load = s == 0 ? 0xF : 0;
      for (int l = 0; l < LANES; l++) {
        grp.slot[l] = 4 * g + l;
        grp.coef[l] = int(h.rng() % 256);
      }
      Op op = g == 0 ? make_fetch(SRC_BASE + uint64_t(s) * 256, STRIPE_BEATS, grp)
                     : make_group(prog.back(), grp, false);
      op.chain = g != 7;
      prog.push_back(op);
    }
  }
  for (int t = 0; t < 32; t++) prog.push_back(make_store(t, OUT_BASE + uint64_t(t) * 256, 16));
  prog.push_back(make_end());
  ref.run_program(prog);
  std::string detail;
  bool ok = h.run_phase(prog) && finish(h, detail) && compare_memory(h, ref, detail);
  // every source beat takes 8 lane cycles, so the read stream shows the MAC rate
  uint64_t span = h.last_rsp_cycle - h.first_rsp_cycle + 8;
  lane_util = double(uint64_t(sources) * STRIPE_BEATS * 8) / double(span);
  return {"RS-like chains (8 groups of 4 targets)", ok, detail};
}

// binary record walk: single-lane XOR groups, slot reuse and stores
Result test_record_walk(Harness& h) {
  h.begin(12);
  RefModel ref(h.mem);
  std::vector<Op> prog;
  for (int stripe = 0; stripe < 2; stripe++) {
    for (int entry = 0; entry < 40; entry++) {
      int slot = entry % SLOTS;
      int degree = 2 + entry % 5;
      for (int d = 0; d < degree; d++) {
        bool load = d == 0;
        if (entry >= 4 && d == 1) {
          int prev = (entry - 1 - int(h.rng() % 3)) % SLOTS;
          prog.push_back(make_slot(prev, STRIPE_BEATS, one_lane(slot, load)));
        } else {
          uint64_t seg = h.rng() % 200;
          prog.push_back(make_fetch(SRC_BASE + seg * 256, STRIPE_BEATS, one_lane(slot, load)));
        }
      }
      prog.push_back(make_store(slot, OUT_BASE + uint64_t(entry) * 512 + uint64_t(stripe) * 256, 16));
    }
  }
  prog.push_back(make_end());
  ref.run_program(prog);
  std::string detail;
  bool ok = h.run_phase(prog) && finish(h, detail) && compare_memory(h, ref, detail);
  return {"binary record walk", ok, detail};
}

// FETCH throughput: single-group fetches of full stripes, with or without
// the CRC check of received segments
Result test_fetch_rate(Harness& h, bool crc, double& rate) {
  h.begin(13);
  h.ready_pct = 100;
  h.op_gap_pct = 0;
  // segments of two stripes: stripe 0 read three times, then the last stripe
  if (crc) write_segments(h.mem, 64, 32, -1);
  RefModel ref(h.mem);
  ref.trailers = crc;
  h.top->i_trailers = crc;
  std::vector<Op> prog;
  for (int i = 0; i < 256; i++) {
    int stripe = i < 192 ? 0 : 1;
    uint64_t addr = crc ? SEG_BASE + uint64_t(i % 64) * 33 * BEAT + uint64_t(stripe) * 256
                        : SRC_BASE + uint64_t(i) * 256;
    Op op = make_fetch(addr, 16, one_lane(i % SLOTS, i < SLOTS));
    op.crc = crc;
    op.seg = i % 64;
    op.stripe = stripe;
    op.last_stripe = crc && stripe == 1;
    prog.push_back(op);
  }
  for (int s = 0; s < SLOTS; s++) prog.push_back(make_store(s, OUT_BASE + uint64_t(s) * 256, 16));
  prog.push_back(make_end());
  ref.run_program(prog);
  std::string detail;
  bool ok = h.run_phase(prog) && finish(h, detail) && compare_memory(h, ref, detail);
  rate = double(h.rsp_beats) / double(h.last_rsp_cycle - h.first_rsp_cycle + 1);
  if (ok && ref.crc_failures != 0) {
    ok = false;
    detail = "the model found a CRC failure in clean segments";
  }
  if (ok && (h.res_crc_error || h.res_crc_failures != 0)) {
    ok = false;
    detail = "CRC failure reported on clean segments";
  }
  return {crc ? "FETCH rate stream with CRC check" : "FETCH rate stream", ok, detail};
}

Result test_crc_check(Harness& h) {
  h.begin(14);
  const int segs = 6;
  const int payload = 40;  // three stripes of 16, 16 and 8 beats
  write_segments(h.mem, segs, payload, 3);
  RefModel ref(h.mem);
  std::vector<Op> prog;
  for (int stripe = 0; stripe < 3; stripe++) {
    int beats = stripe == 2 ? 8 : 16;
    for (int rep = 0; rep < 2; rep++) {
      for (int s = 0; s < segs; s++) {
        uint64_t base = SEG_BASE + uint64_t(s) * (payload + 1) * BEAT + uint64_t(stripe) * 256;
        Op op = make_fetch(base, beats, one_lane((s * 4 + rep) % SLOTS, true));
        op.crc = true;
        op.seg = s;
        op.stripe = stripe;
        op.last_stripe = stripe == 2;
        prog.push_back(op);
      }
    }
  }
  prog.push_back(make_end());
  ref.trailers = true;
  ref.run_program(prog);
  h.top->i_trailers = 1;
  std::string detail;
  bool ok = h.run_phase(prog) && finish(h, detail);
  if (ok && (h.res_crc_failures != ref.crc_failures || !h.res_crc_error)) {
    ok = false;
    detail = "crc_failures " + std::to_string(h.res_crc_failures) + ", expected " +
             std::to_string(ref.crc_failures);
  }
  // the failed segment is reported once, by index
  if (ok && (h.crc_fail_segs.size() != 1 || h.crc_fail_segs[0] != 3)) {
    ok = false;
    detail = "failed segments reported: " + std::to_string(h.crc_fail_segs.size()) +
             (h.crc_fail_segs.empty() ? "" : ", first " + std::to_string(h.crc_fail_segs[0]));
  }
  // a second attempt on the same segments counts again from a clean state
  if (ok) {
    h.crc_fail_segs.clear();
    bool ok2 = h.run_phase(prog) && finish(h, detail);
    if (!ok2 || h.res_crc_failures != 1 || h.crc_fail_segs != std::vector<int>{3}) {
      ok = false;
      detail = "second attempt: crc_failures " + std::to_string(h.res_crc_failures) +
               ", failed segments reported " + std::to_string(h.crc_fail_segs.size());
    }
  }
  return {"CRC check with one corrupted trailer", ok, detail};
}

// stripes of one segment back to back, and the same stripe read twice in a
// row, so the CRC state passes between jobs without the RAM
Result test_crc_same_segment(Harness& h) {
  h.begin(23);
  const int payload = 48;
  write_segments(h.mem, 4, payload, 2);
  RefModel ref(h.mem);
  ref.trailers = true;
  h.top->i_trailers = 1;
  std::vector<Op> prog;
  for (int s = 0; s < 4; s++) {
    for (int stripe = 0; stripe < 3; stripe++) {
      for (int rep = 0; rep < 1 + (s & 1); rep++) {
        Op op = make_fetch(SEG_BASE + uint64_t(s) * (payload + 1) * BEAT + uint64_t(stripe) * 256,
                           16, one_lane(s, true));
        op.crc = true;
        op.seg = s;
        op.stripe = stripe;
        op.last_stripe = stripe == 2;
        prog.push_back(op);
      }
    }
  }
  prog.push_back(make_end());
  ref.run_program(prog);
  std::string detail;
  bool ok = h.run_phase(prog) && finish(h, detail);
  if (ok && (h.res_crc_failures != ref.crc_failures || ref.crc_failures != 1)) {
    ok = false;
    detail = "crc_failures " + std::to_string(h.res_crc_failures) + ", expected " +
             std::to_string(ref.crc_failures);
  }
  return {"CRC of consecutive reads of one segment", ok, detail};
}

Result test_copy(Harness& h) {
  h.begin(15);
  RefModel ref(h.mem);
  ref.trailers = true;
  std::vector<Op> prog;
  const int lengths[] = {1, 16, 63, 64, 65, 130};
  uint64_t dest = COPY_BASE;
  for (int len : lengths) {
    Op op;
    op.kind = COPY;
    op.addr = SRC_BASE + h.rng() % 64 * 256;
    op.dest = dest;
    op.beats = len;
    prog.push_back(op);
    dest += uint64_t(len + 1) * BEAT + 256;
  }
  Op bitmap;
  bitmap.kind = BITMAP;
  bitmap.addr = dest;
  for (auto& b : bitmap.imm) b = static_cast<uint8_t>(h.rng());
  prog.push_back(bitmap);
  prog.push_back(make_end());
  ref.run_program(prog);
  h.top->i_trailers = 1;
  std::string detail;
  bool ok = h.run_phase(prog) && finish(h, detail) && compare_memory(h, ref, detail);
  return {"COPY with trailer generation and BITMAP", ok, detail};
}

// SLVERR on the last beat read for a slot that is then stored
Result test_slverr_store(Harness& h) {
  h.begin(16);
  uint64_t bad = SRC_BASE + 5 * 256 + 15 * BEAT;
  h.slverr = [bad](uint64_t a) { return a == bad; };
  std::vector<uint8_t> before = h.mem;
  std::vector<Op> prog;
  prog.push_back(make_fetch(SRC_BASE + 4 * 256, 16, one_lane(2, true)));
  prog.push_back(make_fetch(SRC_BASE + 5 * 256, 16, one_lane(2, false)));
  prog.push_back(make_store(2, OUT_BASE, 16));
  prog.push_back(make_fetch(SRC_BASE + 6 * 256, 16, one_lane(3, true)));
  prog.push_back(make_store(3, OUT_BASE + 256, 16));
  prog.push_back(make_end());
  std::string detail;
  bool ok = h.run_phase(prog) && finish(h, detail);
  if (ok && std::memcmp(&h.mem[OUT_BASE], &before[OUT_BASE], 512) != 0) {
    ok = false;
    detail = "a store after the error reached memory";
  }
  if (ok && (!h.res_bus_error || h.writes_presented != 0)) {
    ok = false;
    detail = "bus_error not reported or a write was presented";
  }
  // the next phase runs normally
  if (ok) {
    h.slverr = [](uint64_t) { return false; };
    RefModel ref(h.mem);
    std::vector<Op> next{make_fetch(SRC_BASE, 16, one_lane(7, true)), make_store(7, OUT_BASE, 16),
                         make_end()};
    ref.run_program(next);
    ok = h.run_phase(next) && finish(h, detail) && compare_memory(h, ref, detail) &&
         !h.res_bus_error;
    if (!ok && detail.empty()) detail = "phase after the error failed";
  }
  return {"SLVERR on the last read feeding a STORE", ok, detail};
}

// Abort with 16 reads in flight: no further request, the reads drain, done
// without an error flag, and the next phase again reaches 16 reads
Result test_abort(Harness& h) {
  h.begin(23);
  h.write_latency = 400;
  std::vector<Op> prog;
  for (int i = 0; i < 64; i++) prog.push_back(make_fetch(SRC_BASE + uint64_t(i) * 256, 16, one_lane(i % 8, i < 8)));
  for (int slot = 0; slot < 8; slot++) prog.push_back(make_store(slot, OUT_BASE + uint64_t(slot) * 256, 16));
  prog.push_back(make_end());
  for (const Op& op : prog) h.ops.push_back(op);

  // responses are held so that every read ID fills up
  std::string detail;
  bool ok = true;
  uint64_t start = h.cycle;
  h.done = false;
  h.rsp_hold = true;
  while (h.reads.size() < 16 && h.cycle - start < WATCHDOG && !h.done) h.step();
  if (h.reads.size() < 16) {
    ok = false;
    detail = "test setup: 16 reads never in flight";
  }
  h.abort = true;
  h.step();
  uint64_t reads_at_abort = h.reads_issued;
  uint64_t writes_at_abort = h.writes_presented;
  h.rsp_hold = false;
  ok = ok && h.wait_done();

  // the job queue keeps the abort raised until the scheduler answers
  for (int i = 0; i < 6; i++) h.step();
  h.abort = false;
  if (ok && h.reads_issued > reads_at_abort + 1) {
    ok = false;
    detail = std::to_string(h.reads_issued - reads_at_abort) + " reads issued after the abort";
  }
  if (ok && h.writes_presented > writes_at_abort + 1) {
    ok = false;
    detail = "a write was presented after the abort";
  }
  if (ok && (h.res_bus_error || h.res_ecc_error || h.res_crc_error)) {
    ok = false;
    detail = "an error flag was reported for an abort";
  }
  if (ok && (!h.reads.empty() || !h.write_rsp.empty())) {
    ok = false;
    detail = "done before every read returned and every write was answered";
  }
  if (ok) ok = finish(h, detail);

  // a phase after the abort runs normally with all 16 reads in flight
  if (ok) {
    RefModel ref(h.mem);
    std::vector<Op> next;
    for (int i = 0; i < 24; i++) next.push_back(make_fetch(SRC_BASE + uint64_t(i) * 256, 16, one_lane(i % 4, i < 4)));
    for (int l = 0; l < 4; l++) next.push_back(make_store(l, OUT_BASE + 0x10000 + uint64_t(l) * 256, 16));
    next.push_back(make_end());
    ref.run_program(next);
    for (const Op& op : next) h.ops.push_back(op);
    size_t most = 0;
    h.done = false;
    start = h.cycle;
    while (!h.done && h.cycle - start < WATCHDOG) {
      h.step();
      most = std::max(most, h.reads.size());
    }
    ok = h.done && finish(h, detail) && compare_memory(h, ref, detail) && !h.res_bus_error;
    if (ok && most < 16) {
      ok = false;
      detail = "only " + std::to_string(most) + " reads in flight after the abort";
    }
    if (!ok && detail.empty()) detail = "phase after the abort failed";
  }
  return {"abort with 16 reads in flight, then a full phase", ok, detail};
}

// SLVERR in the middle of a FETCH under CRC check: the phase still drains
Result test_slverr_crc(Harness& h) {
  h.begin(22);
  write_segments(h.mem, 4, 16, -1);
  uint64_t bad = SEG_BASE + 17 * BEAT + 6 * BEAT;
  h.slverr = [bad](uint64_t a) { return a == bad; };
  std::vector<uint8_t> before = h.mem;
  std::vector<Op> prog;
  for (int s = 0; s < 4; s++) {
    Op op = make_fetch(SEG_BASE + uint64_t(s) * 17 * BEAT, 16, one_lane(s, true));
    op.crc = true;
    op.seg = s;
    op.last_stripe = true;
    prog.push_back(op);
    prog.push_back(make_store(s, OUT_BASE + uint64_t(s) * 256, 16));
  }
  prog.push_back(make_end());
  h.top->i_trailers = 1;
  std::string detail;
  bool ok = h.run_phase(prog) && finish(h, detail);
  if (ok && !h.res_bus_error) {
    ok = false;
    detail = "bus_error not reported";
  }
  if (ok && std::memcmp(&h.mem[OUT_BASE + 256], &before[OUT_BASE + 256], 3 * 256) != 0) {
    ok = false;
    detail = "a store at or after the error reached memory";
  }
  return {"SLVERR inside a FETCH under CRC check", ok, detail};
}

int find_ram(const char* text);

// SLVERR on a write response: reported, and nothing later is presented
Result test_wr_slverr(Harness& h) {
  h.begin(24);
  h.wr_slverr_addr = OUT_BASE;
  std::vector<Op> prog;
  prog.push_back(make_fetch(SRC_BASE, 16, one_lane(0, true)));
  prog.push_back(make_store(0, OUT_BASE, 16));
  for (int i = 1; i < 40; i++) {
    prog.push_back(make_fetch(SRC_BASE + uint64_t(i) * 256, 16, one_lane(i % SLOTS, true)));
  }
  prog.push_back(make_store(1, OUT_BASE + 0x4000, 16));
  prog.push_back(make_end());
  std::vector<uint8_t> before = h.mem;
  std::string detail;
  bool ok = h.run_phase(prog) && finish(h, detail);
  if (ok && (!h.res_bus_error || h.writes_presented != 1)) {
    ok = false;
    detail = "bus_error not reported, or a write after the error was presented";
  }
  if (ok && std::memcmp(&h.mem[OUT_BASE + 0x4000], &before[OUT_BASE + 0x4000], 256) != 0) {
    ok = false;
    detail = "a store after the error reached memory";
  }
  return {"SLVERR on a write response", ok, detail};
}

// a single bit flip in the CRC state between two stripes is corrected
Result test_flip_crc_state(Harness& h) {
  h.begin(25);
  write_segments(h.mem, 2, 32, -1);
  h.top->i_trailers = 1;
  auto fetch = [](int seg, int stripe) {
    Op op = make_fetch(SEG_BASE + uint64_t(seg) * 33 * BEAT + uint64_t(stripe) * 256, 16,
                       one_lane(seg, true));
    op.crc = true;
    op.seg = seg;
    op.stripe = stripe;
    op.last_stripe = stripe == 1;
    return op;
  };
  h.ops.push_back(fetch(0, 0));
  h.ops.push_back(fetch(1, 0));
  for (int i = 0; i < 600; i++) h.step();
  int state = find_ram("u_crc.u_value_ram");
  pen_ram_flip(state, 0, 9);
  for (const Op& op : {fetch(0, 1), fetch(1, 1), make_end()}) h.ops.push_back(op);
  std::string detail;
  bool ok = h.wait_done() && finish(h, detail);
  if (ok && (h.res_crc_failures != 0 || h.res_ecc_error || h.ecc_ce == 0)) {
    ok = false;
    detail = "a corrected CRC state word changed the result or was not counted";
  }
  return {"single bit flip in the CRC state", ok, detail};
}

// a STORE with a slow write response, a FETCH of the same range, a second STORE
Result test_fence(Harness& h) {
  h.begin(17);
  h.write_latency = 600;
  RefModel ref(h.mem);
  std::vector<Op> prog;
  prog.push_back(make_fetch(SRC_BASE, 16, one_lane(0, true)));
  prog.push_back(make_store(0, OUT_BASE, 16));
  prog.push_back(make_fetch(OUT_BASE, 16, one_lane(1, true)));
  prog.push_back(make_fetch(SRC_BASE + 256, 16, one_lane(1, false)));
  prog.push_back(make_store(1, OUT_BASE, 16));
  prog.push_back(make_fetch(OUT_BASE, 16, one_lane(2, true)));
  prog.push_back(make_store(2, OUT_BASE + 256, 16));
  prog.push_back(make_end());
  ref.run_program(prog);
  std::string detail;
  bool ok = h.run_phase(prog) && finish(h, detail) && compare_memory(h, ref, detail);
  return {"fence: delayed STORE, FETCH of its range, second STORE", ok, detail};
}

// one corrupted trailer checked in 300 phases, across the epoch wrap
Result test_epoch_wrap(Harness& h) {
  h.begin(18);
  write_segments(h.mem, 2, 4, 1);
  std::vector<Op> prog;
  for (int s = 0; s < 2; s++) {
    Op op = make_fetch(SEG_BASE + uint64_t(s) * 5 * BEAT, 4, one_lane(s, true));
    op.crc = true;
    op.seg = s;
    op.last_stripe = true;
    prog.push_back(op);
  }
  prog.push_back(make_end());
  h.top->i_trailers = 1;
  std::string detail;
  bool ok = true;
  for (int phase = 0; phase < 300 && ok; phase++) {
    ok = h.run_phase(prog) && finish(h, detail);
    if (ok && h.res_crc_failures != 1) {
      ok = false;
      detail = "phase " + std::to_string(phase) + ": crc_failures " +
               std::to_string(h.res_crc_failures);
    }
  }
  return {"CRC state across 300 phases and the epoch wrap", ok, detail};
}

// reset in mid-phase, then a clean phase
Result test_reset_mid(Harness& h) {
  h.begin(19);
  std::vector<Op> prog;
  for (int i = 0; i < 40; i++) {
    prog.push_back(make_fetch(SRC_BASE + uint64_t(i) * 256, 16, one_lane(i % SLOTS, true)));
    prog.push_back(make_store(i % SLOTS, OUT_BASE + uint64_t(i) * 256, 16));
  }
  prog.push_back(make_end());
  for (const Op& op : prog) h.ops.push_back(op);
  for (int i = 0; i < 700; i++) h.step();
  h.reset(3);
  RefModel ref(h.mem);
  std::vector<Op> next;
  for (int i = 0; i < 8; i++) {
    next.push_back(make_fetch(SRC_BASE + uint64_t(i) * 256, 16, one_lane(i, true)));
    next.push_back(make_slot(i, 16, one_lane(i + 8, true)));
    next.push_back(make_store(i + 8, OUT_BASE + 0x8000 + uint64_t(i) * 256, 16));
  }
  next.push_back(make_end());
  ref.run_program(next);
  std::string detail;
  bool ok = h.run_phase(next) && finish(h, detail) && compare_memory(h, ref, detail);
  return {"reset in mid-phase, then a clean phase", ok, detail};
}

int find_ram(const char* text) {
  int array = pen_ram_find(text);
  if (array < 0) {
    std::fprintf(stderr, "no RAM matches %s\n", text);
    std::exit(2);
  }
  return array;
}

// Two flipped bits in a gathered COPY beat: the burst completes with zero
// strobes from that beat on
Result test_flip_copy(Harness& h) {
  h.begin(20);
  std::vector<uint8_t> before = h.mem;
  Op copy;
  copy.kind = COPY;
  copy.addr = SRC_BASE;
  copy.dest = COPY_BASE;
  copy.beats = 64;
  h.top->i_trailers = 1;
  h.wr_req_block = true;
  for (const Op& op : {copy, make_end()}) h.ops.push_back(op);
  while (!h.top->o_wr_req_valid && h.cycle < WATCHDOG) h.step();
  int gather = find_ram("u_gather.u_ram");
  pen_ram_flip(gather, 5, 3);
  pen_ram_flip(gather, 5, 77);
  h.wr_req_block = false;
  std::string detail;
  bool ok = h.wait_done() && finish(h, detail);
  const uint8_t* dest = &h.mem[COPY_BASE];
  if (ok && std::memcmp(dest, &before[SRC_BASE], 5 * BEAT) != 0) {
    ok = false;
    detail = "beats before the flipped one were not written";
  }
  // The trailer burst may already be presented when the flip is found, and
  // then completes, so only the damaged burst is checked.
  if (ok && std::memcmp(dest + 5 * BEAT, &before[COPY_BASE + 5 * BEAT], 59 * BEAT) != 0) {
    ok = false;
    detail = "a beat from the flipped one on reached memory";
  }
  if (ok && (!h.res_ecc_error || h.ecc_ue == 0)) {
    ok = false;
    detail = "ecc_error or the uncorrectable count not reported";
  }
  return {"double bit flip in a gathered COPY beat", ok, detail};
}

// One flipped bit in a symbol buffer word is corrected on the STORE, two
// poison the slot and the STORE is not written
Result test_flip_slot(Harness& h, int bits) {
  h.begin(21);
  std::vector<Op> load{make_fetch(SRC_BASE + 256, 16, one_lane(5, true)), make_end()};
  std::string detail;
  bool ok = h.run_phase(load) && finish(h, detail);
  int bank = find_ram("g_lane[1].u_lane");
  pen_ram_flip(bank, 16 + 7, 40);
  if (bits == 2) pen_ram_flip(bank, 16 + 7, 41);
  std::vector<uint8_t> before = h.mem;
  RefModel ref(h.mem);
  ref.run_program(load);
  std::vector<Op> store{make_slot(5, 16, one_lane(10, true)), make_store(10, OUT_BASE, 16),
                        make_end()};
  ref.run_program(store);
  ok = ok && h.run_phase(store) && finish(h, detail);
  if (bits == 1) {
    ok = ok && compare_memory(h, ref, detail);
    if (ok && (h.ecc_ce == 0 || h.res_ecc_error)) {
      ok = false;
      detail = "correction not counted, or an error reported";
    }
  } else {
    if (ok && std::memcmp(&h.mem[OUT_BASE], &before[OUT_BASE], 256) != 0) {
      ok = false;
      detail = "a poisoned slot was stored";
    }
    if (ok && (!h.res_ecc_error || h.writes_presented != 0)) {
      ok = false;
      detail = "ecc_error not reported or a write was presented";
    }
  }
  return {std::string(bits == 1 ? "single" : "double") + " bit flip in the symbol buffer",
          ok, detail};
}

// Fills the words of a slot with random bits, as a RAM holds after power-up
void scramble_slot(Harness& h, int slot) {
  std::string lane = "g_lane[" + std::to_string(slot % LANES) + "].u_lane";
  int bank = find_ram(lane.c_str());
  for (int b = 0; b < STRIPE_BEATS; b++) {
    for (int bit = 0; bit < pen_ram_width(bank); bit++) {
      if (h.rng() & 1) pen_ram_flip(bank, STRIPE_BEATS * (slot / LANES) + b, bit);
    }
  }
}

// Clears right after reset from slots that were never written, and from a
// stripe that answers SLVERR: nothing is read, nothing is reported and the
// cleared slots store as zero. Reading the same sources with coefficient 1
// then reports the errors that the clears avoided.
Result test_clear_unwritten(Harness& h) {
  h.begin(26);
  for (int slot : {9, 14, 19}) scramble_slot(h, slot);
  const uint64_t bad = SRC_BASE + 40 * 256;
  h.slverr = [bad](uint64_t a) { return a >= bad && a < bad + 256; };

  std::vector<Op> prog;
  prog.push_back(make_slot(9, 16, one_lane(9, true, 0)));
  prog.push_back(make_slot(14, 16, one_lane(1, true, 0)));
  Group pair;
  pair.valid = 3;
  pair.load = 3;
  pair.slot[0] = 2;
  pair.slot[1] = 7;
  Op slot_head = make_slot(19, 16, pair, true);
  prog.push_back(slot_head);
  prog.push_back(make_group(slot_head, one_lane(12, true, 0), false));
  Op fetch_head = make_fetch(bad, 16, one_lane(4, true, 0), true);
  prog.push_back(fetch_head);
  prog.push_back(make_group(fetch_head, one_lane(17, true, 0), false));
  const int cleared[] = {9, 1, 2, 7, 12, 4, 17};
  for (int i = 0; i < 7; i++) prog.push_back(make_store(cleared[i], OUT_BASE + uint64_t(i) * 256, 16));
  prog.push_back(make_end());

  uint64_t reads_before = h.reads_issued;
  std::string detail;
  bool ok = h.run_phase(prog) && finish(h, detail);
  if (ok && (h.res_bus_error || h.res_ecc_error || h.res_crc_error)) {
    ok = false;
    detail = "a clear reported an error";
  }
  if (ok && (h.ecc_ce != 0 || h.ecc_ue != 0)) {
    ok = false;
    detail = std::to_string(h.ecc_ce) + " corrected and " + std::to_string(h.ecc_ue) +
             " uncorrectable words seen by clears";
  }
  if (ok && h.reads_issued != reads_before) {
    ok = false;
    detail = "a FETCH of clears issued a read";
  }
  if (ok && h.writes_presented != 7) {
    ok = false;
    detail = std::to_string(h.writes_presented) + " of 7 cleared slots stored";
  }
  for (int i = 0; ok && i < 7 * 256; i++) {
    if (h.mem[OUT_BASE + uint64_t(i)] != 0) {
      ok = false;
      detail = "cleared slot " + std::to_string(cleared[i / 256]) + " stored a non-zero byte";
    }
  }

  // the same sources applied with coefficient 1
  if (ok) {
    std::vector<Op> control{make_slot(14, 16, one_lane(5, true)), make_store(5, OUT_BASE, 16),
                            make_end()};
    h.writes_presented = 0;
    ok = h.run_phase(control) && finish(h, detail);
    if (ok && (!h.res_ecc_error || h.ecc_ue == 0 || h.writes_presented != 0)) {
      ok = false;
      detail = "test setup: the scrambled slot read without an uncorrectable word";
    }
  }
  if (ok) {
    std::vector<Op> control{make_fetch(bad, 16, one_lane(6, true)), make_end()};
    ok = h.run_phase(control) && finish(h, detail);
    if (ok && !h.res_bus_error) {
      ok = false;
      detail = "test setup: the SLVERR stripe read without an error";
    }
  }
  return {"clears of unwritten slots after reset", ok, detail};
}

// ============================================================================
// Stripe claims, trailer reads and the epoch
// ============================================================================

constexpr int TB_SEGS = 64;              // SEGS of tb_xeng
constexpr int EPOCH_PERIOD = 127;        // 2^$clog2(TB_SEGS + 1) - 1 attempts
constexpr int PAYLOAD = 40;              // three stripes of 16, 16 and 8 beats
constexpr int STRIPES = 3;

uint64_t seg_base(int seg) { return SEG_BASE + uint64_t(seg) * (PAYLOAD + 1) * BEAT; }

Op crc_fetch(int seg, int stripe, const Group& g, bool chain = false) {
  Op op = make_fetch(seg_base(seg) + uint64_t(stripe) * 256, stripe == STRIPES - 1 ? 8 : 16, g, chain);
  op.crc = true;
  op.seg = seg;
  op.stripe = stripe;
  op.last_stripe = stripe == STRIPES - 1;
  return op;
}

// Every stripe of every segment read `reps` times in a shuffled order, the
// stripes of a segment in increasing order, with chained groups on some reads
// and plain fetches in between. Slot s collects segment s.
std::vector<Op> claim_program(Harness& h, int segs, int reps) {
  std::vector<Op> prog;
  for (int stripe = 0; stripe < STRIPES; stripe++) {
    std::vector<int> order;
    for (int rep = 0; rep < reps; rep++)
      for (int s = 0; s < segs; s++) order.push_back(s);
    std::shuffle(order.begin(), order.end(), h.rng);
    std::vector<bool> loaded(size_t(segs), false);
    for (int s : order) {
      bool load = !loaded[size_t(s)];
      loaded[size_t(s)] = true;
      if (h.rng() % 3 == 0) {
        Op head = crc_fetch(s, stripe, one_lane(s, load), true);
        prog.push_back(head);
        prog.push_back(make_group(head, one_lane(32 + s % 4, true, 3), false));
      } else {
        prog.push_back(crc_fetch(s, stripe, one_lane(s, load)));
      }
      if (h.rng() % 4 == 0) prog.push_back(make_fetch(SRC_BASE + (h.rng() % 64) * 256, 16, one_lane(40, true)));
    }
    for (int s = 0; s < segs; s++) {
      int beats = stripe == STRIPES - 1 ? 8 : 16;
      prog.push_back(make_store(s, OUT_BASE + uint64_t(s) * 1024 + uint64_t(stripe) * 256, beats));
    }
  }
  prog.push_back(make_end());
  return prog;
}

// Checks one attempt's reads against the model: the trailer beat of a
// segment once, every payload beat once a FETCH, nothing else
bool check_reads(Harness& h, const RefModel& ref, int segs, int reps, std::string& detail) {
  for (int s = 0; s < segs; s++) {
    uint64_t trailer = seg_base(s) + uint64_t(PAYLOAD) * BEAT;
    int expected = ref.trailer_reads.count(s) ? ref.trailer_reads.at(s) : 0;
    if (expected != 1) {
      detail = "model: segment " + std::to_string(s) + " trailer read " + std::to_string(expected) + " times";
      return false;
    }
    int seen = h.beat_reads.count(trailer) ? h.beat_reads.at(trailer) : 0;
    if (seen != expected) {
      detail = "segment " + std::to_string(s) + " trailer beat read " + std::to_string(seen) + " times";
      return false;
    }
    for (int b = 0; b < PAYLOAD; b++) {
      uint64_t a = seg_base(s) + uint64_t(b) * BEAT;
      int got = h.beat_reads.count(a) ? h.beat_reads.at(a) : 0;
      if (got != reps) {
        detail = "segment " + std::to_string(s) + " beat " + std::to_string(b) + " read " + std::to_string(got) +
                 " times, expected " + std::to_string(reps);
        return false;
      }
    }
  }
  if (h.req_beats != ref.read_beats) {
    detail = std::to_string(h.req_beats) + " beats read, model " + std::to_string(ref.read_beats);
    return false;
  }
  return true;
}

// The trailer beat is read once per segment and attempt, over two attempts,
// with one corrupted trailer found in both
Result test_trailer_once(Harness& h, int reps) {
  h.begin(30 + uint64_t(reps));
  const int segs = 12;
  const int corrupt = 5;
  write_segments(h.mem, segs, PAYLOAD, corrupt);
  h.top->i_trailers = 1;
  RefModel ref(h.mem);
  ref.trailers = true;
  std::string detail;
  bool ok = true;
  for (int attempt = 0; attempt < 2 && ok; attempt++) {
    std::vector<Op> prog = claim_program(h, segs, reps);
    ref.new_attempt();
    ref.run_program(prog);
    h.beat_reads.clear();
    h.req_beats = 0;
    h.crc_fail_segs.clear();
    ok = h.run_phase(prog) && finish(h, detail) && compare_memory(h, ref, detail) &&
         check_reads(h, ref, segs, reps, detail);
    if (ok && (ref.crc_failures != 1 || h.res_crc_failures != 1 || h.crc_fail_segs != std::vector<int>{corrupt})) {
      ok = false;
      detail = "crc_failures " + std::to_string(h.res_crc_failures) + ", model " +
               std::to_string(ref.crc_failures) + ", segments reported " + std::to_string(h.crc_fail_segs.size());
    }
    if (!ok) detail = "attempt " + std::to_string(attempt + 1) + ": " + detail;
  }
  return {"trailer beat read once per segment and attempt, " + std::to_string(reps) + " reads a stripe", ok,
          detail};
}

// Stripe 0 of every segment, then its last stripe three times, in one
// attempt: read beats a cycle over the stretch of last stripes
Result test_last_stripe_rate(Harness& h, double& rate) {
  h.begin(33);
  h.ready_pct = 100;
  h.op_gap_pct = 0;
  const int segs = 48;
  write_segments(h.mem, segs, 32, -1);
  h.top->i_trailers = 1;
  RefModel ref(h.mem);
  ref.trailers = true;
  auto fetch = [](int s, int stripe) {
    Op op = make_fetch(SEG_BASE + uint64_t(s) * 33 * BEAT + uint64_t(stripe) * 256, 16, one_lane(s % SLOTS, true));
    op.crc = true;
    op.seg = s;
    op.stripe = stripe;
    op.last_stripe = stripe == 1;
    return op;
  };
  std::vector<Op> prog;
  for (int s = 0; s < segs; s++) prog.push_back(fetch(s, 0));
  for (int rep = 0; rep < 3; rep++)
    for (int s = 0; s < segs; s++) prog.push_back(fetch(s, 1));
  prog.push_back(make_end());
  ref.run_program(prog);
  h.log_rsp = true;
  std::string detail;
  bool ok = h.run_phase(prog) && finish(h, detail);
  h.log_rsp = false;

  size_t from = 0;
  while (from < h.rsp_log.size() && (h.rsp_log[from].second - SEG_BASE) % (33 * BEAT) < 256) from++;
  if (ok && from == h.rsp_log.size()) {
    ok = false;
    detail = "no last stripe was read";
  }
  if (ok) {
    uint64_t span = h.rsp_log.back().first - h.rsp_log[from].first + 1;
    rate = double(h.rsp_log.size() - from) / double(span);
  }
  for (int s = 0; ok && s < segs; s++) {
    uint64_t trailer = SEG_BASE + uint64_t(s) * 33 * BEAT + 32 * BEAT;
    int seen = h.beat_reads.count(trailer) ? h.beat_reads.at(trailer) : 0;
    if (seen != 1 || ref.trailer_reads[s] != 1) {
      ok = false;
      detail = "segment " + std::to_string(s) + " trailer beat read " + std::to_string(seen) + " times";
    }
  }
  if (ok && h.req_beats != ref.read_beats) {
    ok = false;
    detail = std::to_string(h.req_beats) + " beats read, model " + std::to_string(ref.read_beats);
  }
  if (ok && (h.res_crc_failures != 0 || h.res_crc_error)) {
    ok = false;
    detail = "CRC failure reported on clean segments";
  }
  return {"last stripes read three times each", ok, detail};
}

// Cycles from the first operation offered to the last read request of a
// phase that fits in the read credits, so that memory latency plays no part
uint64_t timed_phase(Harness& h, const std::vector<Op>& prog, bool& ok) {
  h.req_beats = 0;
  uint64_t start = h.cycle;
  ok = h.run_phase(prog);
  return h.last_req_cycle - start;
}

// The epoch wraps every 127 attempts at 64 segments. Phases run back to back
// across two wraps, each with the same claims and one corrupted trailer, and
// every phase must issue its reads on the same cycles: no clear pass is
// waited for. The same holds for the first phase after reset once the
// structure phase's n cycles have passed.
Result test_epoch_no_wait(Harness& h) {
  h.begin(34);
  h.ready_pct = 100;
  h.op_gap_pct = 0;
  const int segs = 5;
  write_segments(h.mem, segs, PAYLOAD, 2);
  h.top->i_trailers = 1;
  std::vector<Op> prog;
  for (int stripe = 0; stripe < STRIPES; stripe++)
    for (int s = 0; s < segs; s++) prog.push_back(crc_fetch(s, stripe, one_lane(s, true)));
  prog.push_back(make_end());

  // the first attempt after reset, after a structure phase's worth of cycles
  for (int i = 0; i < TB_SEGS; i++) h.step();
  std::string detail;
  bool ok = true;
  uint64_t reference = timed_phase(h, prog, ok);
  uint64_t low = reference, high = reference;
  int phases = 1;
  for (; phases < 2 * EPOCH_PERIOD + 20 && ok; phases++) {
    uint64_t cycles = timed_phase(h, prog, ok);
    low = std::min(low, cycles);
    high = std::max(high, cycles);
    if (ok && (h.res_crc_failures != 1 || h.res_ecc_error)) {
      ok = false;
      detail = "phase " + std::to_string(phases) + ": crc_failures " + std::to_string(h.res_crc_failures);
    }
  }
  ok = ok && finish(h, detail);
  if (ok && (low != reference || high != reference)) {
    ok = false;
    detail = "first-offer to last-request cycles ranged " + std::to_string(low) + " to " + std::to_string(high) +
             ", first phase " + std::to_string(reference);
  }
  h.notes.clear();
  return {"claims across two epoch wraps, " + std::to_string(phases) + " phases of " + std::to_string(reference) +
              " cycles to the last read",
          ok, detail};
}

// Reset with claims in flight, then at once a phase on the same segments:
// the first sweep after reset is waited for, and the results hold
Result test_reset_claims(Harness& h) {
  h.begin(35);
  const int segs = 10;
  write_segments(h.mem, segs, PAYLOAD, 7);
  h.top->i_trailers = 1;
  std::vector<Op> first = claim_program(h, segs, 2);
  for (const Op& op : first) h.ops.push_back(op);
  for (int i = 0; i < 900; i++) h.step();
  h.reset(2);
  RefModel ref(h.mem);
  ref.trailers = true;
  std::vector<Op> prog = claim_program(h, segs, 2);
  ref.run_program(prog);
  h.beat_reads.clear();
  h.req_beats = 0;
  h.crc_fail_segs.clear();
  std::string detail;
  bool ok = h.run_phase(prog) && finish(h, detail) && compare_memory(h, ref, detail) &&
            check_reads(h, ref, segs, 2, detail);
  if (ok && (h.res_crc_failures != 1 || h.crc_fail_segs != std::vector<int>{7})) {
    ok = false;
    detail = "crc_failures " + std::to_string(h.res_crc_failures);
  }
  return {"reset with claims in flight, then a phase at once", ok, detail};
}

// One or two flipped bits in the stripe-state word of segment 0 between its
// claims of stripes 0 and 1. The epoch field starts at bit 9, so one flip
// there makes the word look stale if it is not corrected.
Result test_flip_stripe_state(Harness& h, int bits) {
  h.begin(36 + uint64_t(bits));
  write_segments(h.mem, 2, PAYLOAD, -1);
  h.top->i_trailers = 1;
  RefModel ref(h.mem);
  ref.trailers = true;
  std::vector<Op> prog;
  for (int stripe = 0; stripe < STRIPES; stripe++)
    for (int s = 0; s < 2; s++) prog.push_back(crc_fetch(s, stripe, one_lane(s, true)));
  prog.push_back(make_end());
  ref.run_program(prog);
  for (int i = 0; i < 2; i++) h.ops.push_back(prog[size_t(i)]);
  for (int i = 0; i < 600; i++) h.step();
  int state = find_ram("u_claim.u_stripe_ram");
  pen_ram_flip(state, 0, 9);
  if (bits == 2) pen_ram_flip(state, 0, 1);
  for (size_t i = 2; i < prog.size(); i++) h.ops.push_back(prog[i]);
  std::string detail;
  bool ok = h.wait_done() && finish(h, detail);
  if (bits == 1) {
    ok = ok && check_reads(h, ref, 2, 1, detail);
    if (ok && (h.res_crc_failures != 0 || h.res_ecc_error || h.ecc_ce == 0)) {
      ok = false;
      detail = "a corrected stripe-state word changed the result or was not counted";
    }
  } else if (ok && (!h.res_ecc_error || h.ecc_ue == 0)) {
    ok = false;
    detail = "ecc_error or the uncorrectable count not reported";
  }
  return {std::string(bits == 1 ? "single" : "double") + " bit flip in the stripe state", ok, detail};
}

// One flipped bit in the stripe-state word of segment 0 after its claim of
// stripe 0, then REREADS more reads of that stripe, none of which claims it,
// before the stripes that follow. The first read corrects the word and
// writes it back, so the flip is counted once whatever number of reads
// follows.
Result test_flip_stripe_state_once(Harness& h) {
  constexpr int REREADS = 5;
  h.begin(40);
  write_segments(h.mem, 2, PAYLOAD, -1);
  h.top->i_trailers = 1;
  std::vector<Op> prog;
  prog.push_back(crc_fetch(0, 0, one_lane(0, true)));
  prog.push_back(crc_fetch(1, 0, one_lane(1, true)));
  for (int i = 0; i < REREADS; i++) prog.push_back(crc_fetch(0, 0, one_lane(0, false)));
  for (int stripe = 1; stripe < STRIPES; stripe++)
    for (int s = 0; s < 2; s++) prog.push_back(crc_fetch(s, stripe, one_lane(s, true)));
  prog.push_back(make_end());
  for (int i = 0; i < 2; i++) h.ops.push_back(prog[size_t(i)]);
  for (int i = 0; i < 600; i++) h.step();
  int state = find_ram("u_claim.u_stripe_ram");
  pen_ram_flip(state, 0, 1);
  for (size_t i = 2; i < prog.size(); i++) h.ops.push_back(prog[i]);
  std::string detail;
  bool ok = h.wait_done() && finish(h, detail);
  if (ok && (h.res_crc_failures != 0 || h.res_ecc_error || h.ecc_ue != 0)) {
    ok = false;
    detail = "a corrected stripe-state word changed the result";
  }
  if (ok && h.ecc_ce != 1) {
    ok = false;
    detail = "one flip counted " + std::to_string(h.ecc_ce) + " times over " + std::to_string(REREADS + 1) +
             " reads of the word";
  }
  return {"single bit flip in the stripe state counted once over " + std::to_string(REREADS) + " rereads", ok,
          detail};
}

// Two flipped bits in the CRC-value word of segment 0 fail the phase
Result test_flip_crc_value_double(Harness& h) {
  h.begin(38);
  write_segments(h.mem, 2, PAYLOAD, -1);
  h.top->i_trailers = 1;
  std::vector<Op> prog;
  for (int stripe = 0; stripe < STRIPES; stripe++)
    for (int s = 0; s < 2; s++) prog.push_back(crc_fetch(s, stripe, one_lane(s, true)));
  prog.push_back(make_end());
  for (int i = 0; i < 2; i++) h.ops.push_back(prog[size_t(i)]);
  for (int i = 0; i < 600; i++) h.step();
  int value = find_ram("u_crc.u_value_ram");
  pen_ram_flip(value, 0, 4);
  pen_ram_flip(value, 0, 20);
  for (size_t i = 2; i < prog.size(); i++) h.ops.push_back(prog[i]);
  std::string detail;
  bool ok = h.wait_done() && finish(h, detail);
  if (ok && (!h.res_ecc_error || h.ecc_ue == 0)) {
    ok = false;
    detail = "ecc_error or the uncorrectable count not reported";
  }
  return {"double bit flip in the CRC value", ok, detail};
}

// ============================================================================
// Short last stripes, the last compare and stale stripe-state words
// ============================================================================

// Segments of `payload` beats at a stride of payload + 1 beats
uint64_t short_base(int seg, int payload) { return SEG_BASE + uint64_t(seg) * uint64_t(payload + 1) * BEAT; }

int stripe_count(int payload) { return (payload + STRIPE_BEATS - 1) / STRIPE_BEATS; }

Op short_fetch(int seg, int stripe, int payload, const Group& g, bool chain = false) {
  int beats = std::min(STRIPE_BEATS, payload - STRIPE_BEATS * stripe);
  Op op = make_fetch(short_base(seg, payload) + uint64_t(stripe) * 256, beats, g, chain);
  op.crc = true;
  op.seg = seg;
  op.stripe = stripe;
  op.last_stripe = stripe == stripe_count(payload) - 1;
  return op;
}

// RS order: each stripe of every received segment in turn, each read applied
// to two targets, then the targets stored. With two segments and a one-beat
// last stripe, the second segment's last stripe continues a CRC left two jobs
// and two beats earlier.
std::vector<Op> rs_order_program(Harness& h, int segs, int payload) {
  std::vector<Op> prog;
  for (int stripe = 0; stripe < stripe_count(payload); stripe++) {
    int beats = std::min(STRIPE_BEATS, payload - STRIPE_BEATS * stripe);
    for (int s = 0; s < segs; s++) {
      Op head = short_fetch(s, stripe, payload, one_lane(0, s == 0, 1 + int(h.rng() % 255)), true);
      prog.push_back(head);
      prog.push_back(make_group(head, one_lane(1, s == 0, 1 + int(h.rng() % 255)), false));
    }
    for (int t = 0; t < 2; t++) {
      prog.push_back(make_store(t, OUT_BASE + uint64_t(t) * 0x1000 + uint64_t(stripe) * 256, beats));
    }
  }
  prog.push_back(make_end());
  return prog;
}

// Payloads of 17, 33 and 49 beats end in a stripe of one beat, and 1 beat is
// a single stripe. Reads back to back, and with the ports' default jitter.
Result test_short_last_stripes(Harness& h) {
  struct Case {
    int segs;
    int payload;
    int corrupt;
    bool tight;
  };
  const Case cases[] = {{2, 17, -1, true},  {2, 17, 1, true},  {2, 17, 0, false}, {3, 17, 2, true},
                        {8, 17, 5, true},   {2, 33, 1, true},  {4, 33, -1, false}, {4, 49, 3, true},
                        {5, 1, 4, true},    {1, 17, 0, true},  {2, 17, -1, false}};
  std::string detail;
  bool ok = true;
  int index = 0;
  for (const Case& c : cases) {
    h.begin(40 + uint64_t(index));
    if (c.tight) {
      h.ready_pct = 100;
      h.op_gap_pct = 0;
    }
    write_segments(h.mem, c.segs, c.payload, c.corrupt);
    h.top->i_trailers = 1;
    RefModel ref(h.mem);
    ref.trailers = true;
    std::vector<Op> prog = rs_order_program(h, c.segs, c.payload);
    ref.run_program(prog);
    ok = h.run_phase(prog) && finish(h, detail);
    if (ok && (h.res_ecc_error || h.res_bus_error)) {
      ok = false;
      detail = std::string(h.res_ecc_error ? "ecc_error" : "bus_error") + " reported";
    }
    if (ok && (h.res_crc_failures != ref.crc_failures || h.res_crc_error != (ref.crc_failures != 0) ||
               h.crc_fail_segs != ref.failed_segs)) {
      ok = false;
      detail = "crc_failures " + std::to_string(h.res_crc_failures) + ", model " + std::to_string(ref.crc_failures);
    }
    ok = ok && compare_memory(h, ref, detail);
    if (ok && h.req_beats != ref.read_beats) {
      ok = false;
      detail = std::to_string(h.req_beats) + " beats read, model " + std::to_string(ref.read_beats);
    }
    if (!ok) {
      detail = std::to_string(c.segs) + " segments of " + std::to_string(c.payload) + " beats: " + detail;
      break;
    }
    index++;
  }
  return {"CRC across one-beat last stripes in RS order, " + std::to_string(index) + " cases", ok, detail};
}

// The last read of the phase carries a failing trailer. Every read is held
// until all are in flight and then returned back to back, so the check, which
// needs a CRC-value lookup for each last stripe, falls behind the read data.
// The failure must be pulsed before o_done and counted in the result.
Result test_crc_fail_last_read(Harness& h, uint64_t& lag) {
  std::string detail;
  bool ok = true;
  lag = 0;
  for (int segs = 1; segs <= 8 && ok; segs++) {
    h.begin(60 + uint64_t(segs));
    h.ready_pct = 100;
    h.op_gap_pct = 0;
    const int payload = 17;
    write_segments(h.mem, segs, payload, segs - 1);
    h.top->i_trailers = 1;
    RefModel ref(h.mem);
    ref.trailers = true;
    std::vector<Op> prog;
    for (int stripe = 0; stripe < 2; stripe++)
      for (int s = 0; s < segs; s++) prog.push_back(short_fetch(s, stripe, payload, one_lane(s, stripe == 0)));
    prog.push_back(make_end());
    ref.run_program(prog);
    const size_t reads = 2 * size_t(segs);

    for (const Op& op : prog) h.ops.push_back(op);
    h.done = false;
    h.rsp_hold = true;
    uint64_t start = h.cycle;
    while (h.reads.size() < reads && !h.done && h.cycle - start < WATCHDOG) h.step();
    if (h.reads.size() < reads) {
      ok = false;
      detail = "test setup: the reads were never all in flight";
      break;
    }
    uint64_t due = h.cycle;
    for (auto& r : h.reads) r.due = due;
    h.rsp_hold = false;
    ok = h.wait_done() && finish(h, detail);
    if (ok && (ref.failed_segs != std::vector<int>{segs - 1} || h.crc_fail_segs != ref.failed_segs)) {
      ok = false;
      detail = std::to_string(h.crc_fail_segs.size()) + " failures pulsed, model " +
               std::to_string(ref.failed_segs.size());
    }
    if (ok && h.crc_fail_cycles.back() >= h.done_cycle) {
      ok = false;
      detail = "o_done came " + std::to_string(h.crc_fail_cycles.back() - h.done_cycle) +
               " cycles before the last failure pulse";
    }
    if (ok && (!h.res_crc_error || h.res_crc_failures != 1 || h.res_ecc_error || h.res_bus_error)) {
      ok = false;
      detail = "the result does not hold the last failure";
    }
    if (ok) lag = std::max(lag, h.crc_fail_cycles.back() - h.last_rsp_cycle);
    if (!ok) detail = std::to_string(segs) + " segments: " + detail;
  }
  // the check must really trail the read data for the case to mean anything
  if (ok && lag < 4) {
    ok = false;
    detail = "test setup: the last compare trailed the last beat by only " + std::to_string(lag) + " cycles";
  }
  return {"CRC failure on the last read, check " + std::to_string(lag) + " cycles behind the data", ok, detail};
}

// Two flipped bits in a stripe-state word that attempt A left behind. The
// next attempt's claim of that segment meets the word, which fails the
// attempt with one uncorrectable word, and rewrites it. The attempt after
// that, on every segment, is clean. The flip is made after the next attempt
// has written its first claim, so the sweep cannot reach the word first. A
// flip made before a stretch of idle cycles is overwritten by the sweep and
// never seen.
Result test_flip_stale_claim(Harness& h) {
  h.begin(39);
  const int segs = 12;
  const int corrupt = 3;
  write_segments(h.mem, segs, PAYLOAD, corrupt);
  h.top->i_trailers = 1;
  RefModel ref(h.mem);
  ref.trailers = true;
  int state = find_ram("u_claim.u_stripe_ram");
  std::string detail;
  bool ok = true;

  // one clean attempt on every segment, checked against the model
  auto clean_attempt = [&](const std::string& name) {
    std::vector<Op> prog = claim_program(h, segs, 2);
    ref.new_attempt();
    ref.run_program(prog);
    h.beat_reads.clear();
    h.req_beats = 0;
    h.crc_fail_segs.clear();
    uint64_t ce = h.ecc_ce, ue = h.ecc_ue;
    bool good = h.run_phase(prog) && finish(h, detail);
    if (good && (h.res_ecc_error || h.ecc_ue != ue || h.ecc_ce != ce)) {
      good = false;
      detail = "ecc_error " + std::to_string(h.res_ecc_error) + ", " + std::to_string(h.ecc_ue - ue) +
               " uncorrectable words";
    }
    if (good && (h.res_crc_failures != ref.crc_failures || h.crc_fail_segs != ref.failed_segs)) {
      good = false;
      detail = "crc_failures " + std::to_string(h.res_crc_failures) + ", model " + std::to_string(ref.crc_failures);
    }
    good = good && compare_memory(h, ref, detail) && check_reads(h, ref, segs, 2, detail);
    if (!good) detail = name + ": " + detail;
    return good;
  };

  for (int victim : {10, 2, 7}) {
    ok = clean_attempt("attempt A before segment " + std::to_string(victim));
    if (!ok) break;

    // attempt B: a first claim of another segment, then the flip, then the victim
    std::vector<Op> prog{crc_fetch((victim + 1) % segs, 0, one_lane(0, true))};
    for (int stripe = 0; stripe < STRIPES; stripe++) prog.push_back(crc_fetch(victim, stripe, one_lane(1, true)));
    prog.push_back(make_end());
    uint64_t ue = h.ecc_ue;
    uint64_t issued = h.reads_issued;
    h.ops.push_back(prog[0]);
    h.done = false;
    uint64_t start = h.cycle;
    while (h.reads_issued == issued && h.cycle - start < WATCHDOG) h.step();
    pen_ram_flip(state, victim, 1);
    pen_ram_flip(state, victim, 9);
    for (size_t i = 1; i < prog.size(); i++) h.ops.push_back(prog[i]);
    ok = h.wait_done() && finish(h, detail);
    if (ok && (!h.res_ecc_error || h.ecc_ue != ue + 1)) {
      ok = false;
      detail = "attempt B on segment " + std::to_string(victim) + ": ecc_error " + std::to_string(h.res_ecc_error) +
               ", " + std::to_string(h.ecc_ue - ue) + " uncorrectable words";
      break;
    }

    // attempt C at once, before the sweep has come round
    ok = clean_attempt("attempt C after segment " + std::to_string(victim));
    if (!ok) break;
  }

  // a flip in a stale word that the sweep passes first
  if (ok) {
    pen_ram_flip(state, 5, 2);
    pen_ram_flip(state, 5, 11);
    for (int i = 0; i < 2 * TB_SEGS; i++) h.step();
    ok = clean_attempt("attempt after an idle sweep");
  }
  return {"double bit flip in a stale stripe-state word", ok, detail};
}

// ============================================================================
// TEST of residual checks
// ============================================================================

constexpr uint64_t CASE_BASE = 0xE0000;  // stripes built by a test

Op make_test(int slot, int beats, int check, int stripe = 0) {
  Op op;
  op.kind = TEST;
  op.src_slot = slot;
  op.beats = beats;
  op.seg = check;
  op.stripe = stripe;
  return op;
}

std::string list_text(const std::vector<int>& values) {
  std::string text = "{";
  for (size_t i = 0; i < values.size(); i++) text += (i ? " " : "") + std::to_string(values[i]);
  return text + "}";
}

std::string syn_text(const Syn& syn) {
  std::string text;
  char buf[8];
  for (int q = 0; q < RS_R_MAX; q++) {
    if (syn[size_t(q)] == 0) continue;
    std::snprintf(buf, sizeof buf, "%02x", syn[size_t(q)]);
    text += (text.empty() ? "" : " ") + std::to_string(q) + ":" + buf;
  }
  return "{" + text + "}";
}

// Reports, flag, result and syndrome of one phase against the model
bool check_reports(Harness& h, const RefModel& ref, std::string& detail) {
  if (h.chk_fail_checks != ref.reported_checks) {
    detail = "reported checks " + list_text(h.chk_fail_checks) + ", model " + list_text(ref.reported_checks);
    return false;
  }
  if (h.res_check_error != ref.check_error || h.check_failed_at_done != ref.check_error) {
    detail = "check_error " + std::to_string(h.res_check_error) + " and o_check_failed " +
             std::to_string(h.check_failed_at_done) + " at done, model " + std::to_string(ref.check_error);
    return false;
  }
  for (size_t i = 0; i < h.chk_fail_syn.size() && i < ref.report_syn.size(); i++) {
    if (h.chk_fail_syn[i] != ref.report_syn[i]) {
      detail = "o_syn at report " + std::to_string(i) + " " + syn_text(h.chk_fail_syn[i]) + ", model " +
               syn_text(ref.report_syn[i]);
      return false;
    }
  }
  if (h.syn_now() != ref.syn) {
    detail = "o_syn after the phase " + syn_text(h.syn_now()) + ", model " + syn_text(ref.syn);
    return false;
  }
  return true;
}

// One phase against the model: memory, reports and no error flag
bool run_checked(Harness& h, RefModel& ref, const std::vector<Op>& prog, std::string& detail) {
  ref.new_phase();
  ref.run_program(prog);
  h.clear_reports();
  h.chk_fail_cycles.clear();
  bool ok = h.run_phase(prog) && finish(h, detail) && compare_memory(h, ref, detail) && check_reports(h, ref, detail);
  if (ok && (h.res_bus_error || h.res_ecc_error || h.res_crc_error)) {
    ok = false;
    detail = "unexpected error in the result";
  }
  return ok;
}

// A stripe at `to` equal to the one at `from` but for one bit
void copy_with_flip(std::vector<uint8_t>& mem, uint64_t from, uint64_t to, int beat, int byte, int bit) {
  std::memcpy(&mem[to], &mem[from], 256);
  mem[to + uint64_t(beat) * BEAT + uint64_t(byte)] ^= static_cast<uint8_t>(1u << bit);
}

// Zero and non-zero slots: a stripe added to itself, a clear, and two
// different stripes
Result test_check_zero_nonzero(Harness& h) {
  h.begin(70);
  RefModel ref(h.mem);
  std::vector<Op> prog;
  for (int i = 0; i < 12; i++) {
    int slot = 3 * i % SLOTS;
    uint64_t a = SRC_BASE + uint64_t(i) * 256;
    prog.push_back(make_fetch(a, 16, one_lane(slot, true)));
    if (i % 3 == 0) prog.push_back(make_fetch(a, 16, one_lane(slot, false)));
    if (i % 3 == 1) prog.push_back(make_fetch(a + 0x1000, 16, one_lane(slot, false)));
    if (i % 3 == 2) prog.push_back(make_slot(slot, 16, one_lane(slot + 1, true, 0)));
    prog.push_back(make_test(i % 3 == 2 ? slot + 1 : slot, 16, 100 + i));
  }
  prog.push_back(make_store(3, OUT_BASE, 16));
  prog.push_back(make_end());
  std::string detail;
  bool ok = run_checked(h, ref, prog, detail);
  if (ok && ref.reported_checks.size() != 4) {
    ok = false;
    detail = "test setup: the model fails " + std::to_string(ref.reported_checks.size()) + " of 12 checks";
  }
  return {"TEST of zero and non-zero slots", ok, detail};
}

// A slot that differs from zero in one bit of one word: the first, a middle
// or the last word, at several bytes, tested over all 16 words and over the
// words before and up to the non-zero one
Result test_check_single_word(Harness& h) {
  h.begin(71);
  struct Case {
    int beat;
    int byte;
    int bit;
  };
  const Case cases[] = {{0, 0, 0}, {0, 15, 7}, {7, 9, 3}, {15, 0, 5}, {15, 15, 7}, {4, 6, 1}};
  int index = 0;
  for (const Case& c : cases) {
    uint64_t x = CASE_BASE + uint64_t(index) * 512;
    std::memcpy(&h.mem[x], &h.mem[SRC_BASE + uint64_t(index) * 256], 256);
    copy_with_flip(h.mem, x, x + 256, c.beat, c.byte, c.bit);
    index++;
  }
  RefModel ref(h.mem);
  std::vector<Op> prog;
  index = 0;
  for (const Case& c : cases) {
    uint64_t x = CASE_BASE + uint64_t(index) * 512;
    int slot = 4 * index + 1;
    prog.push_back(make_fetch(x, 16, one_lane(slot, true)));
    prog.push_back(make_fetch(x + 256, 16, one_lane(slot, false)));
    prog.push_back(make_test(slot, 16, 10 + index));
    if (c.beat > 0) prog.push_back(make_test(slot, c.beat, 40 + index));
    prog.push_back(make_test(slot, c.beat + 1, 70 + index));
    index++;
  }
  prog.push_back(make_end());
  std::string detail;
  bool ok = run_checked(h, ref, prog, detail);
  if (ok && ref.reported_checks.size() != 2 * (sizeof cases / sizeof cases[0])) {
    ok = false;
    detail = "test setup: the model fails " + std::to_string(ref.reported_checks.size()) + " checks";
  }
  return {"TEST of one non-zero bit in the first, a middle or the last word", ok, detail};
}

// Short last stripes: words past `beats` hold stale non-zero data and are not
// read, words inside decide
Result test_check_short_stripe(Harness& h) {
  h.begin(72);
  std::memcpy(&h.mem[CASE_BASE], &h.mem[SRC_BASE + 0x2000], 256);
  copy_with_flip(h.mem, CASE_BASE, CASE_BASE + 256, 4, 2, 6);
  RefModel ref(h.mem);
  std::vector<Op> fill;
  for (int slot = 0; slot < 8; slot++)
    fill.push_back(make_fetch(SRC_BASE + uint64_t(slot) * 256, 16, one_lane(slot, true)));
  fill.push_back(make_end());
  std::string detail;
  bool ok = run_checked(h, ref, fill, detail);

  // a short stripe, stripe 3, as a CHECK program builds it over stale slots
  std::vector<Op> prog;
  prog.push_back(make_fetch(SRC_BASE + 0x100, 5, one_lane(0, true)));
  prog.push_back(make_fetch(SRC_BASE + 0x100, 5, one_lane(0, false)));
  prog.push_back(make_test(0, 5, 1, 3));
  prog.push_back(make_fetch(CASE_BASE, 5, one_lane(1, true)));
  prog.push_back(make_fetch(CASE_BASE + 256, 5, one_lane(1, false)));
  prog.push_back(make_test(1, 5, 2, 3));
  prog.push_back(make_test(1, 4, 3, 3));
  prog.push_back(make_fetch(SRC_BASE + 0x300, 1, one_lane(2, true)));
  prog.push_back(make_test(2, 1, 4, 3));
  prog.push_back(make_fetch(SRC_BASE + 0x300, 1, one_lane(2, false)));
  prog.push_back(make_test(2, 1, 5, 3));
  prog.push_back(make_test(2, 2, 6, 3));
  prog.push_back(make_end());
  ok = ok && run_checked(h, ref, prog, detail);
  if (ok && ref.reported_checks != std::vector<int>{2, 4, 6}) {
    ok = false;
    detail = "test setup: the model reports " + list_text(ref.reported_checks);
  }
  return {"TEST of short last stripes over stale words", ok, detail};
}

// TESTs of four stripes with failures in two: only the first failing stripe
// is reported, o_check_failed is low from the cycle after done, and the next
// phase is clean
Result test_check_stripes(Harness& h) {
  h.begin(73);
  RefModel ref(h.mem);
  std::string detail;
  bool ok = true;
  for (int first_failing : {1, 0}) {
    std::vector<Op> prog;
    for (int stripe = 0; stripe < 4; stripe++) {
      for (int c = 0; c < 5; c++) {
        int slot = 8 * (stripe % 2) + c;
        uint64_t a = SRC_BASE + uint64_t(stripe * 5 + c) * 256;
        bool failing = (stripe == first_failing && c % 2 == 1) || (stripe == first_failing + 2 && c != 3);
        prog.push_back(make_fetch(a, 16, one_lane(slot, true)));
        prog.push_back(make_fetch(failing ? a + 0x4000 : a, 16, one_lane(slot, false)));
        prog.push_back(make_test(slot, 16, 20 * stripe + c, stripe));
      }
    }
    prog.push_back(make_end());
    ok = run_checked(h, ref, prog, detail);
    if (ok && (ref.first_fail_stripe != first_failing || ref.reported_checks.size() != 2)) {
      ok = false;
      detail = "test setup: model's first failing stripe " + std::to_string(ref.first_fail_stripe);
    }
    // low between phases
    for (int i = 0; ok && i < 20; i++) {
      h.step();
      if (h.top->o_check_failed) {
        ok = false;
        detail = "o_check_failed high " + std::to_string(i + 1) + " cycles after o_done";
      }
    }
    if (!ok) {
      detail = "first failing stripe " + std::to_string(first_failing) + ": " + detail;
      break;
    }
  }

  // a clean phase after them
  if (ok) {
    std::vector<Op> clean;
    for (int c = 0; c < 4; c++) {
      clean.push_back(make_slot(c, 16, one_lane(c + 16, true)));
      clean.push_back(make_slot(c, 16, one_lane(c + 16, false)));
      clean.push_back(make_test(c + 16, 16, c, 0));
    }
    clean.push_back(make_end());
    ok = run_checked(h, ref, clean, detail);
    if (!ok) detail = "clean phase after: " + detail;
  }
  return {"TESTs of four stripes, failures in two, then a clean phase", ok, detail};
}

// Read after write: TESTs right behind the updates of their slot, at full
// rate, with updates of 1 to 4 words so that every forwarding distance is
// met, and SLOTs that share the source bank with the target
Result test_check_after_updates(Harness& h) {
  h.begin(74);
  h.ready_pct = 100;
  h.op_gap_pct = 0;
  RefModel ref(h.mem);
  std::string detail;

  // every slot starts non-zero
  std::vector<Op> fill;
  for (int slot = 0; slot < SLOTS; slot++)
    fill.push_back(make_fetch(SRC_BASE + uint64_t(slot) * 256, 16, one_lane(slot, true)));
  fill.push_back(make_end());
  bool ok = run_checked(h, ref, fill, detail);

  std::vector<Op> prog;
  int check = 0;
  // a FETCH pair that cancels, so only a TEST that waits for both passes
  for (int slot : {5, 6, 7}) {
    prog.push_back(make_fetch(SRC_BASE + 0x9000, 16, one_lane(slot, true)));
    prog.push_back(make_fetch(SRC_BASE + 0x9000, 16, one_lane(slot, false)));
    prog.push_back(make_test(slot, 16, check++));
  }
  // a zero slot copied over a non-zero one, and back
  prog.push_back(make_slot(5, 16, one_lane(9, true)));
  prog.push_back(make_test(9, 16, check++));
  prog.push_back(make_slot(10, 16, one_lane(9, true)));
  prog.push_back(make_test(9, 16, check++));
  // Updates of 1 to 4 words that turn the words zero or not, each TESTed at
  // once, so that the TEST reads every word 1 to 4 cycles after its update
  // (SLOTs of another bank) or at other distances (SLOTs within bank 0,
  // two cycles a word). Slots 5 and 24 are zero, 10 and 28 are not.
  prog.push_back(make_slot(24, 16, one_lane(24, true, 0)));
  for (int beats = 1; beats <= 4; beats++) {
    for (bool same_bank : {false, true}) {
      int target = 12 + 4 * (beats % 3);
      int zero = same_bank ? 24 : 5;
      int other = same_bank ? 28 : 10;
      prog.push_back(make_slot(zero, beats, one_lane(target, true)));
      prog.push_back(make_test(target, beats, check++));
      prog.push_back(make_slot(other, beats, one_lane(target, true)));
      prog.push_back(make_test(target, beats, check++));
      prog.push_back(make_slot(other, beats, one_lane(target, false)));
      prog.push_back(make_test(target, beats, check++));
      prog.push_back(make_slot(other, beats, one_lane(target, false)));
      prog.push_back(make_test(target, beats, check++));
    }
    uint64_t from = SRC_BASE + uint64_t(beats) * 0x800;
    int target = 32 + beats;
    prog.push_back(make_fetch(from, beats, one_lane(target, true)));
    prog.push_back(make_fetch(from, beats, one_lane(target, false)));
    prog.push_back(make_test(target, beats, check++));
    Op head = make_fetch(from + 0x100, beats, one_lane(target, true), true);
    prog.push_back(head);
    prog.push_back(make_group(head, one_lane(target + 4, true, 0), false));
    prog.push_back(make_test(target + 4, beats, check++));
    prog.push_back(make_test(target, beats, check++));
  }
  prog.push_back(make_end());
  ok = ok && run_checked(h, ref, prog, detail);
  size_t failing = ref.reported_checks.size();
  if (ok && (failing == 0 || failing == size_t(check))) {
    ok = false;
    detail = "test setup: the model fails " + std::to_string(failing) + " of " + std::to_string(check) + " checks";
  }
  return {"TEST after updates still in flight, " + std::to_string(check) + " TESTs", ok, detail};
}

// Poisoned words: a double flip in a tested word, the slot of a SLOT that
// read a flipped word, and a FETCH beat with SLVERR. The job fails and the
// TEST is not reported, although its slot is not zero.
Result test_check_poisoned(Harness& h) {
  std::string detail;
  bool ok = true;
  for (int variant = 0; variant < 4 && ok; variant++) {
    h.begin(75 + uint64_t(variant));
    h.ready_pct = 100;
    h.op_gap_pct = 0;
    std::vector<Op> fill;
    for (int slot = 0; slot < 8; slot++)
      fill.push_back(make_fetch(SRC_BASE + uint64_t(slot) * 256, 16, one_lane(slot, true)));
    fill.push_back(make_end());
    ok = h.run_phase(fill) && finish(h, detail);
    int bank = find_ram("g_lane[1].u_lane");
    std::vector<Op> prog;
    const uint64_t bad = SRC_BASE + 0x3000;
    if (variant == 0) {
      // the last word of the tested slot 5
      pen_ram_flip(bank, 16 + 15, 3);
      pen_ram_flip(bank, 16 + 15, 90);
      prog.push_back(make_test(5, 16, 1));
    } else if (variant == 1) {
      // slot 1 read by a SLOT into slot 6, which is tested at once
      pen_ram_flip(bank, 15, 7);
      pen_ram_flip(bank, 15, 8);
      prog.push_back(make_slot(1, 16, one_lane(6, true)));
      prog.push_back(make_test(6, 1, 1));
    } else if (variant == 2) {
      h.slverr = [bad](uint64_t a) { return a == bad + 15 * BEAT; };
      prog.push_back(make_fetch(bad, 16, one_lane(7, false)));
      prog.push_back(make_test(7, 16, 1));
    } else {
      // word 2 of slot 5: a failing TEST before it is reported, its own not
      pen_ram_flip(bank, 16 + 2, 40);
      pen_ram_flip(bank, 16 + 2, 41);
      prog.push_back(make_test(2, 16, 1));
      prog.push_back(make_test(5, 16, 2));
      prog.push_back(make_test(3, 16, 3));
    }
    prog.push_back(make_store(0, OUT_BASE, 16));
    prog.push_back(make_end());
    std::vector<uint8_t> before = h.mem;
    h.clear_reports();
    h.writes_presented = 0;
    ok = ok && h.run_phase(prog) && finish(h, detail);
    bool expect_ecc = variant != 2;
    std::vector<int> expected = variant == 3 ? std::vector<int>{1} : std::vector<int>{};
    if (ok && (expect_ecc ? !h.res_ecc_error : !h.res_bus_error)) {
      ok = false;
      detail = std::string(expect_ecc ? "ecc_error" : "bus_error") + " not reported";
    }
    if (ok && h.chk_fail_checks != expected) {
      ok = false;
      detail = "reported checks " + list_text(h.chk_fail_checks) + ", expected " + list_text(expected);
    }
    if (ok && (h.res_check_error != !expected.empty() || h.check_failed_at_done != !expected.empty())) {
      ok = false;
      detail = "check_error or o_check_failed does not match the reported checks";
    }
    if (ok && (h.writes_presented != 0 || std::memcmp(&h.mem[OUT_BASE], &before[OUT_BASE], 256) != 0)) {
      ok = false;
      detail = "a STORE after the error was written";
    }
    if (!ok) detail = "variant " + std::to_string(variant) + ": " + detail;
  }
  return {"TEST of poisoned words is not reported", ok, detail};
}

// TESTs at full rate: back to back with SLOTs, one cycle a word, so every
// failing TEST is reported exactly its own words and those of the operations
// between after the one before; then TESTs mixed with FETCHes
Result test_check_rate(Harness& h, double& rate) {
  h.begin(79);
  h.ready_pct = 100;
  h.op_gap_pct = 0;
  RefModel ref(h.mem);
  std::vector<Op> fill;
  for (int slot = 0; slot < SLOTS; slot++)
    fill.push_back(make_fetch(SRC_BASE + uint64_t(slot) * 256, 16, one_lane(slot, true)));
  fill.push_back(make_end());
  std::string detail;
  bool ok = run_checked(h, ref, fill, detail);

  std::vector<Op> prog;
  std::vector<uint64_t> gaps;  // cycles from each report to the next
  uint64_t since = 0;
  int check = 0;
  for (int i = 0; i < 40; i++) {
    int beats = i < 16 ? 1 : (i < 24 ? 5 : 16);
    if (i % 3 == 2) {
      // source and target in different banks: one cycle a word
      prog.push_back(make_slot(i % SLOTS, beats, one_lane((i + 1) % SLOTS, false)));
      since += uint64_t(beats);
    }
    prog.push_back(make_test(i % 32, beats, check++));
    since += uint64_t(beats);
    if (i > 0) gaps.push_back(since);
    since = 0;
  }
  prog.push_back(make_end());
  ok = ok && run_checked(h, ref, prog, detail);
  if (ok && h.chk_fail_cycles.size() != 40) {
    ok = false;
    detail = "test setup: " + std::to_string(h.chk_fail_cycles.size()) + " of 40 TESTs failed";
  }
  for (size_t i = 1; ok && i < h.chk_fail_cycles.size(); i++) {
    uint64_t got = h.chk_fail_cycles[i] - h.chk_fail_cycles[i - 1];
    if (got != gaps[i - 1]) {
      ok = false;
      detail = "report " + std::to_string(i) + " came " + std::to_string(got) +
               " cycles after the one before, expected " + std::to_string(gaps[i - 1]);
    }
  }
  if (ok) {
    uint64_t words = 0;
    for (uint64_t g : gaps) words += g;
    rate = double(words) / double(h.chk_fail_cycles.back() - h.chk_fail_cycles.front());
  }

  // FETCH, SLOT and TEST at full rate against the model
  if (ok) {
    std::vector<Op> mix;
    for (int i = 0; i < 60; i++) {
      int slot = 4 * (i % 12) + i % 4;
      mix.push_back(make_fetch(SRC_BASE + uint64_t(i) * 256, 16, one_lane(slot, i % 5 == 0)));
      if (i % 2) mix.push_back(make_slot(slot, 16, one_lane((slot + 1) % SLOTS, false)));
      mix.push_back(make_test(slot, 16, 100 + i, i / 20));
      if (i % 7 == 0) mix.push_back(make_fetch(SRC_BASE + uint64_t(i) * 256, 16, one_lane(slot, false)));
      if (i % 7 == 0) mix.push_back(make_test(slot, 16, 200 + i, i / 20));
    }
    mix.push_back(make_end());
    ok = run_checked(h, ref, mix, detail);
    if (!ok) detail = "FETCH mix: " + detail;
  }
  return {"TESTs back to back with SLOTs and FETCHes at full rate", ok, detail};
}

// Abort with TESTs queued behind held reads: nothing after the abort is
// reported or written, a report made before it stands, and the next phase
// starts clean
Result test_check_abort(Harness& h) {
  std::string detail;
  bool ok = true;
  for (int early_fail = 0; early_fail < 2 && ok; early_fail++) {
    h.begin(80 + uint64_t(early_fail));
    h.ready_pct = 100;
    h.op_gap_pct = 0;
    RefModel ref(h.mem);
    std::vector<Op> fill;
    for (int slot = 0; slot < 8; slot++)
      fill.push_back(make_fetch(SRC_BASE + uint64_t(slot) * 256, 16, one_lane(slot, true)));
    fill.push_back(make_end());
    ok = run_checked(h, ref, fill, detail);

    std::vector<Op> prog;
    prog.push_back(make_slot(1, 16, one_lane(8, false, early_fail ? 1 : 0)));
    prog.push_back(make_test(8, 16, 1));
    for (int i = 0; i < 16; i++)
      prog.push_back(make_fetch(SRC_BASE + uint64_t(i + 20) * 256, 16, one_lane(i % 8, false)));
    for (int i = 0; i < 8; i++) prog.push_back(make_test(i, 16, 10 + i));
    for (int i = 0; i < 8; i++) prog.push_back(make_store(i, OUT_BASE + uint64_t(i) * 256, 16));
    prog.push_back(make_end());
    // slot 8 is zero unless slot 1 was added into it
    std::vector<Op> zero{make_slot(0, 16, one_lane(8, true, 0)), make_end()};
    ok = ok && run_checked(h, ref, zero, detail);

    std::vector<uint8_t> before = h.mem;
    h.clear_reports();
    h.writes_presented = 0;
    for (const Op& op : prog) h.ops.push_back(op);
    h.done = false;
    h.rsp_hold = true;
    uint64_t start = h.cycle;
    while (h.reads.size() < 16 && !h.done && h.cycle - start < WATCHDOG) h.step();
    for (int i = 0; i < 60; i++) h.step();
    if (ok && (h.ops.size() > 9 || h.reads.size() < 16 || h.chk_fail_checks.size() != size_t(early_fail))) {
      ok = false;
      detail = "test setup: the TESTs were not queued behind 16 reads";
    }
    h.abort = true;
    h.step();
    h.rsp_hold = false;
    ok = ok && h.wait_done();
    for (int i = 0; i < 6; i++) h.step();
    h.abort = false;
    std::vector<int> expected = early_fail ? std::vector<int>{1} : std::vector<int>{};
    if (ok && h.chk_fail_checks != expected) {
      ok = false;
      detail = "reported checks " + list_text(h.chk_fail_checks) + ", expected " + list_text(expected);
    }
    if (ok && (h.res_check_error != bool(early_fail) || h.res_bus_error || h.res_ecc_error || h.res_crc_error)) {
      ok = false;
      detail = "result flags after the abort";
    }
    if (ok && (h.writes_presented != 0 || std::memcmp(&h.mem[OUT_BASE], &before[OUT_BASE], 8 * 256) != 0)) {
      ok = false;
      detail = "a STORE after the abort was written";
    }
    ok = ok && finish(h, detail);

    // the next phase reports its own TESTs only
    if (ok) {
      std::vector<Op> next;
      for (int i = 0; i < 4; i++) {
        next.push_back(make_fetch(SRC_BASE + uint64_t(i) * 256, 16, one_lane(20 + i, true)));
        next.push_back(make_fetch(SRC_BASE + uint64_t(i + 2 * early_fail) * 256, 16, one_lane(20 + i, false)));
        next.push_back(make_test(20 + i, 16, 30 + i));
      }
      next.push_back(make_end());
      RefModel after(h.mem);
      ok = run_checked(h, after, next, detail);
      if (!ok) detail = "phase after the abort: " + detail;
    }
    if (!ok) detail = (early_fail ? "with a report before the abort: " : "without a report: ") + detail;
  }
  return {"abort with TESTs queued behind 16 reads", ok, detail};
}

// Random FETCH, SLOT and STORE programs with TESTs
Result test_random_checks(Harness& h, uint64_t seed) {
  h.begin(seed);
  RefModel ref(h.mem);
  std::mt19937_64& r = h.rng;
  std::vector<Op> init;
  for (int s = 0; s < SLOTS; s++)
    init.push_back(make_fetch(SRC_BASE + uint64_t(s) * 256, STRIPE_BEATS, one_lane(s, true)));
  init.push_back(make_end());
  std::string detail;
  bool ok = run_checked(h, ref, init, detail);

  std::vector<Op> prog;
  int check = 0;
  for (int unit = 0; unit < 150; unit++) {
    int stripe = unit / 50;
    int beats = r() % 2 ? STRIPE_BEATS : 1 + int(r() % STRIPE_BEATS);
    int slot = int(r() % SLOTS);
    uint64_t from = SRC_BASE + (r() % 64) * 256;
    switch (r() % 4) {
      case 0:
        prog.push_back(make_fetch(from, beats, one_lane(slot, beats == STRIPE_BEATS)));
        break;
      case 1:
        // a stripe added twice leaves the slot as it was
        prog.push_back(make_fetch(from, beats, one_lane(slot, false)));
        prog.push_back(make_fetch(from, beats, one_lane(slot, false)));
        break;
      case 2: {
        int src = int(r() % SLOTS);
        if (src == slot) src = (src + 1) % SLOTS;
        if (src % 4 != slot % 4 || r() % 2) prog.push_back(make_slot(src, beats, one_lane(slot, false)));
        break;
      }
      default:
        prog.push_back(make_slot(slot, STRIPE_BEATS, one_lane(slot, true, 0)));
        break;
    }
    if (r() % 2) prog.push_back(make_test(slot, beats, check++, stripe));
    if (r() % 8 == 0) prog.push_back(make_store(slot, OUT_BASE + (r() % 32) * 256, STRIPE_BEATS));
  }
  prog.push_back(make_end());
  ok = ok && run_checked(h, ref, prog, detail);
  return {"random programs with " + std::to_string(check) + " TESTs, seed " + std::to_string(seed), ok, detail};
}

// ============================================================================
// o_check_failed across phases
// ============================================================================

// TESTs of four stripes of four checks, failing in the listed stripes
std::vector<Op> stripes_program(const std::vector<int>& failing_stripes, int check_base) {
  std::vector<Op> prog;
  for (int stripe = 0; stripe < 4; stripe++) {
    bool failing = std::count(failing_stripes.begin(), failing_stripes.end(), stripe) != 0;
    for (int c = 0; c < 4; c++) {
      int slot = 16 + 4 * stripe + c;
      uint64_t a = SRC_BASE + uint64_t(4 * stripe + c) * 256;
      prog.push_back(make_fetch(a, 16, one_lane(slot, true)));
      prog.push_back(make_fetch(failing && c != 2 ? a + 0x4000 : a, 16, one_lane(slot, false)));
      prog.push_back(make_test(slot, 16, check_base + 4 * stripe + c, stripe));
    }
  }
  prog.push_back(make_end());
  return prog;
}

// Runs a phase whose first operation is offered `delay` cycles after the
// cycle of the last o_done, and fails if o_check_failed is high in any cycle
// from the one after o_done to the phase's first report
bool run_after_done(Harness& h, RefModel& ref, const std::vector<Op>& prog, int delay, std::string& detail) {
  ref.new_phase();
  ref.run_program(prog);
  h.clear_reports();
  h.chk_fail_cycles.clear();
  h.done = false;
  int stale = 0;
  uint64_t start = h.cycle;
  for (int i = 0; !h.done; i++) {
    if (i == delay) {
      for (const Op& op : prog) h.ops.push_back(op);
    }
    h.step();
    if (h.top->o_check_failed && h.chk_fail_cycles.empty()) stale++;
    if (h.cycle - start > WATCHDOG) {
      h.violation("cycle watchdog expired");
      break;
    }
  }
  bool ok = finish(h, detail) && compare_memory(h, ref, detail) && check_reports(h, ref, detail);
  if (ok && (h.res_bus_error || h.res_ecc_error || h.res_crc_error)) {
    ok = false;
    detail = "unexpected error in the result";
  }
  if (ok && stale != 0) {
    ok = false;
    detail = "o_check_failed high in " + std::to_string(stale) + " cycles before the phase's first report";
  }
  return ok;
}

// A phase failing in stripe 2, then one failing in stripes 0 and 2, then a
// clean one, and again the failing and the clean phase. Each phase after the
// first is offered in the cycle after o_done, the earliest start of
// pen_sched, and then in the cycle of o_done, where the port is already open.
// The flag is low from the cycle after o_done, the second phase reports its
// own stripe 0 only, and a clean phase reports check_error 0.
Result test_check_flag_cleared(Harness& h) {
  h.begin(83);
  h.op_gap_pct = 0;
  RefModel ref(h.mem);
  std::string detail;
  bool ok = run_checked(h, ref, stripes_program({2}, 0), detail);
  if (ok && !h.check_failed_at_done) {
    ok = false;
    detail = "test setup: the first phase did not fail";
  }
  for (int delay : {1, 0}) {
    std::string when = delay ? "offered after o_done: " : "offered with o_done: ";
    if (ok) {
      ok = run_after_done(h, ref, stripes_program({0, 2}, 100), delay, detail);
      if (ok && (ref.first_fail_stripe != 0 || ref.reported_checks.size() != 3)) {
        ok = false;
        detail = "test setup: model's first failing stripe " + std::to_string(ref.first_fail_stripe);
      }
      if (!ok) detail = when + "failing phase: " + detail;
    }
    if (ok) {
      ok = run_after_done(h, ref, stripes_program({}, 200), delay, detail);
      if (ok && (h.res_check_error || ref.check_error)) {
        ok = false;
        detail = "check_error set";
      }
      if (!ok) detail = when + "clean phase: " + detail;
    }
  }
  return {"o_check_failed low from the cycle after o_done, then failing and clean phases", ok, detail};
}

// ============================================================================
// FETCHes with crc and no valid lane
// ============================================================================

constexpr int LANELESS_SEGS = 12;
const std::vector<int> LANELESS_CORRUPT = {2, 6, 9};

// No valid lane, and on a random half slot, load and coefficient fields of
// a well-formed group, which must be ignored
Group no_lane(std::mt19937_64& r) {
  Group g;
  if (r() % 2) {
    g.load = int(r() % 16);
    for (int l = 0; l < LANES; l++) {
      g.slot[l] = LANES * int(r() % (SLOTS / LANES)) + l;
      g.coef[l] = 1 + int(r() % 255);
    }
  }
  return g;
}

// The stripes after a failing stripe 0 under TRAILERS. Segments 0 to 3 are
// read by lane-less FETCHes only, 4 to 7 from stripe 1 on, and 8 to 11 by
// ordinary FETCHes, one of them chained, throughout. Each stripe adds plain
// FETCHes and two later reads of a claimed stripe, and stripe 0 ends with a
// failing TEST. With `lanes` each lane-less group gets one lane instead, so
// that the program is the timing reference of the lane-less one.
std::vector<Op> laneless_program(bool lanes) {
  std::mt19937_64 r(61);
  std::vector<Op> prog;
  for (int stripe = 0; stripe < STRIPES; stripe++) {
    std::vector<std::vector<Op>> units;
    for (int s = 0; s < LANELESS_SEGS; s++) {
      bool laneless = s < 4 || (s < 8 && stripe > 0);
      Group g = no_lane(r);
      if (!laneless) {
        g = one_lane(s, stripe == 0);
      } else if (lanes) {
        g = one_lane(48 + s, true);
      }
      Op head = crc_fetch(s, stripe, g, s == 9);
      std::vector<Op> unit{head};
      if (s == 9) unit.push_back(make_group(head, one_lane(32 + s, true, 3), false));
      units.push_back(unit);
    }
    for (int k = 0; k < 4; k++) {
      units.push_back({make_fetch(SRC_BASE + (r() % 64) * 256, 16, one_lane(56 + k, true))});
    }
    std::shuffle(units.begin(), units.end(), r);
    for (const auto& unit : units) prog.insert(prog.end(), unit.begin(), unit.end());

    // later reads: segment 1 without a lane, segment 3 with one
    Group again = no_lane(r);
    prog.push_back(crc_fetch(1, stripe, lanes ? one_lane(49, true) : again));
    prog.push_back(crc_fetch(3, stripe, one_lane(44, true)));
    if (stripe == 0) prog.push_back(make_test(8, 16, 500, 0));
  }
  for (int s = 0; s < SLOTS; s++) prog.push_back(make_store(s, OUT_BASE + uint64_t(s) * 256, 16));
  prog.push_back(make_end());
  return prog;
}

// Lane-less FETCHes against the model, with good and bad trailers: claims,
// trailer compares and reads of every beat as for any FETCH with crc, no
// slot changed, and the same timing as the program with a lane on each
Result test_laneless_fetch(Harness& h) {
  std::string detail;
  bool ok = true;
  std::vector<std::pair<uint64_t, uint64_t>> trace[2];
  uint64_t span[2] = {0, 0};
  for (int run = 0; run < 2 && ok; run++) {
    bool lanes = run == 1;
    h.begin(62);
    write_segments(h.mem, LANELESS_SEGS, PAYLOAD, -1);
    for (int s : LANELESS_CORRUPT) h.mem[seg_base(s) + uint64_t(PAYLOAD) * BEAT + 1] ^= 0x40;
    h.top->i_trailers = 1;
    RefModel ref(h.mem);
    ref.trailers = true;
    std::vector<Op> fill;
    for (int s = 0; s < SLOTS; s++) fill.push_back(make_fetch(SRC_BASE + uint64_t(s) * 256, 16, one_lane(s, true)));
    fill.push_back(make_end());
    ok = run_checked(h, ref, fill, detail);

    std::vector<Op> prog = laneless_program(lanes);
    ref.new_attempt();
    ref.beat_reads.clear();
    ref.run_program(prog);
    h.beat_reads.clear();
    h.req_beats = 0;
    h.crc_fail_segs.clear();
    h.clear_reports();
    h.rsp_log.clear();
    h.log_rsp = true;
    uint64_t start = h.cycle;
    bool ran = ok && h.run_phase(prog);
    ok = ok && finish(h, detail) && ran && compare_memory(h, ref, detail) && check_reports(h, ref, detail);
    h.log_rsp = false;
    span[run] = h.done_cycle - start;
    for (const auto& beat : h.rsp_log) trace[run].push_back({beat.first - start, beat.second});

    std::vector<int> model_failed = ref.failed_segs;
    std::sort(model_failed.begin(), model_failed.end());
    if (ok && (model_failed != LANELESS_CORRUPT || ref.trailer_reads.size() != size_t(LANELESS_SEGS) ||
               !ref.check_error)) {
      ok = false;
      detail = "test setup: the model failed segments " + list_text(ref.failed_segs);
    }
    if (ok && (h.crc_fail_segs != ref.failed_segs || h.res_crc_failures != ref.crc_failures || !h.res_crc_error ||
               h.res_bus_error || h.res_ecc_error)) {
      ok = false;
      detail = "failed segments " + list_text(h.crc_fail_segs) + ", model " + list_text(ref.failed_segs);
    }
    if (ok && h.beat_reads != ref.beat_reads) {
      ok = false;
      detail = "beats read differ from the model";
      for (const auto& [addr, count] : ref.beat_reads) {
        int seen = h.beat_reads.count(addr) ? h.beat_reads.at(addr) : 0;
        if (seen != count) {
          char buf[96];
          std::snprintf(buf, sizeof buf, "beat 0x%llx read %d times, model %d", static_cast<unsigned long long>(addr),
                        seen, count);
          detail = buf;
          break;
        }
      }
    }
    if (ok && h.req_beats != ref.read_beats) {
      ok = false;
      detail = std::to_string(h.req_beats) + " beats read, model " + std::to_string(ref.read_beats);
    }

    // every slot that no valid lane names still holds its fill
    if (ok && !lanes) {
      std::vector<bool> targeted(SLOTS, false);
      for (const Op& op : prog) {
        for (int l = 0; l < LANES; l++) {
          if ((op.kind == FETCH || op.kind == SLOT) && (op.grp.valid >> l & 1)) targeted[size_t(op.grp.slot[l])] = true;
        }
      }
      for (int s = 0; ok && s < SLOTS; s++) {
        if (!targeted[size_t(s)] &&
            std::memcmp(&h.mem[OUT_BASE + uint64_t(s) * 256], &h.mem[SRC_BASE + uint64_t(s) * 256], 256) != 0) {
          ok = false;
          detail = "slot " + std::to_string(s) + " changed by a FETCH without a valid lane";
        }
      }
    }
    if (!ok) detail = (lanes ? "with a lane: " : "without a lane: ") + detail;
  }
  if (ok && (trace[0] != trace[1] || span[0] != span[1])) {
    ok = false;
    size_t i = 0;
    while (i < trace[0].size() && i < trace[1].size() && trace[0][i] == trace[1][i]) i++;
    detail = "timing differs from the same FETCHes with a lane from read beat " + std::to_string(i) + ", phase of " +
             std::to_string(span[0]) + " and " + std::to_string(span[1]) + " cycles";
  }
  return {"FETCHes with crc and no valid lane over all stripes, good and bad trailers, " +
              std::to_string(trace[0].size()) + " read beats",
          ok, detail};
}

// ============================================================================
// Reset of the operation port
// ============================================================================

// The operation port stays closed in every cycle of a reset while an
// operation is offered, and an operation offered from the first cycle after
// reset is taken and executed. Once from idle and once in mid-traffic.
Result test_reset_op_port(Harness& h) {
  h.begin(85);
  std::string detail;
  bool ok = true;
  uint64_t taken_after = 0;
  for (int round = 0; round < 2 && ok; round++) {
    if (round == 1) {
      for (int i = 0; i < 30; i++) {
        h.ops.push_back(make_fetch(SRC_BASE + uint64_t(i) * 256, 16, one_lane(i % 8, true)));
        h.ops.push_back(make_test(i % 8, 16, i));
        h.ops.push_back(make_store(i % 8, OUT_BASE + uint64_t(i) * 256, 16));
      }
      h.ops.push_back(make_end());
      uint64_t start = h.cycle;
      while (h.chk_fail_checks.empty() && h.cycle - start < WATCHDOG) h.step();
      for (int i = 0; i < 7; i++) h.step();
      if (h.ops.empty() || h.reads.empty() || h.rsp_beats == 0) {
        ok = false;
        detail = "test setup: no traffic when the reset came";
        break;
      }
    }

    // reset with the next phase's first operation offered throughout
    Op first = make_fetch(SRC_BASE + 0x700, 16, one_lane(3, true));
    h.drive_op(first);
    h.top->i_op_valid = 1;
    h.top->i_rst_n = 0;
    h.top->i_rd_rsp_valid = 0;
    h.top->i_wr_rsp_valid = 0;
    for (int i = 0; i < 5; i++) {
      h.top->i_clk = 0;
      h.top->eval();
      if (h.top->o_op_ready) {
        ok = false;
        detail = "o_op_ready high in reset cycle " + std::to_string(i + 1);
      }
      if (i > 0 && (h.top->o_rd_req_valid || h.top->o_wr_req_valid || h.top->o_wr_beat_valid || h.top->o_done ||
                    h.top->o_check_failed || h.top->o_chk_fail_valid)) {
        ok = false;
        detail = "an output active in reset cycle " + std::to_string(i + 1);
      }
      h.top->i_clk = 1;
      h.ctx->timeInc(1);
      h.top->eval();
      h.cycle++;
    }
    h.top->i_rst_n = 1;
    h.forget_traffic();
    uint64_t reset_end = h.cycle;

    RefModel ref(h.mem);
    std::vector<Op> prog{first, make_slot(3, 16, one_lane(6, true)), make_test(6, 16, 7, 2),
                         make_store(6, OUT_BASE + 0x8000, 16), make_end()};
    for (const Op& op : prog) h.ops.push_back(op);
    h.op_driving = true;
    ref.run_program(prog);
    h.clear_reports();
    ok = ok && h.wait_done() && finish(h, detail) && compare_memory(h, ref, detail) && check_reports(h, ref, detail);
    taken_after = h.first_op_cycle - reset_end;
    if (ok && ref.reported_checks.size() != 1) {
      ok = false;
      detail = "test setup: the model's TEST passed";
    }
    if (!ok) detail = (round ? "in mid-traffic: " : "from idle: ") + detail;
  }
  return {"operation port closed in reset, an operation offered from the first cycle after reset taken in cycle " +
              std::to_string(taken_after),
          ok, detail};
}

// ============================================================================
// Abort while a beat waits in the CRC head register
// ============================================================================

constexpr int LOOKUP_WAIT = 1;  // lookup_e of pen_xeng_crc

struct CrcView {
  bool head_valid;
  bool active;
  int lookup;
  bool abort;
  bool head_waits() const { return head_valid && !active && lookup == LOOKUP_WAIT; }
};

// State of the CRC check, made readable by observe.vlt
CrcView crc_view(Harness& h) {
  auto* root = h.top->rootp;
  return {root->tb_xeng__DOT__u_dut__DOT__u_crc__DOT__beat_head_valid_r != 0,
          root->tb_xeng__DOT__u_dut__DOT__u_crc__DOT__active_r != 0,
          int(root->tb_xeng__DOT__u_dut__DOT__u_crc__DOT__lookup_r),
          root->tb_xeng__DOT__u_dut__DOT__u_crc__DOT__i_abort != 0};
}

// Segments 0 and 1 of 17 beats in RS order: stripe 0 of each, then the
// one-beat last stripes, every read held until all four are in flight and
// then returned back to back. The last stripe of segment 1 waits for its
// CRC-value read, which the write-back of its stripe 0 holds back a cycle,
// while its first beat sits in the head register. The step counted from the
// release at which the CRC check sees the abort is `abort_step`, or none.
// Returns the first step at which a beat waits so, or -1.
int run_head_wait(Harness& h, int abort_step, bool& hit, std::string& detail) {
  h.begin(90);
  h.ready_pct = 100;
  h.op_gap_pct = 0;
  const int payload = 17;
  write_segments(h.mem, 2, payload, 1);
  h.top->i_trailers = 1;
  std::vector<Op> prog{short_fetch(0, 0, payload, one_lane(0, true)),
                       short_fetch(1, 0, payload, one_lane(1, true)),
                       short_fetch(0, 1, payload, one_lane(0, false)),
                       short_fetch(1, 1, payload, one_lane(1, false)),
                       make_store(0, OUT_BASE, 16),
                       make_store(1, OUT_BASE + 256, 16),
                       make_end()};
  for (const Op& op : prog) h.ops.push_back(op);
  h.done = false;
  h.rsp_hold = true;
  uint64_t start = h.cycle;
  while (h.reads.size() < 4 && h.cycle - start < WATCHDOG) h.step();
  for (auto& r : h.reads) r.due = h.cycle;
  h.rsp_hold = false;
  int first_wait = -1;
  hit = false;
  for (int step = 0; !h.done && step < int(WATCHDOG); step++) {
    if (step == abort_step) h.abort = true;
    h.step();
    CrcView view = crc_view(h);
    if (view.head_waits() && first_wait < 0) first_wait = step;
    if (step == abort_step) hit = view.abort && view.head_waits();
  }
  if (!h.done) {
    h.violation("cycle watchdog expired");
    detail = "the phase did not end";
  }
  return first_wait;
}

Result test_abort_crc_head(Harness& h) {
  std::string detail;
  bool hit = false;
  int wait_step = run_head_wait(h, -1, hit, detail);
  bool ok = wait_step >= 0 && finish(h, detail);
  if (wait_step < 0 && detail.empty()) detail = "test setup: no beat waited in the head register";

  // the same run with the abort seen in that cycle
  if (ok) {
    run_head_wait(h, wait_step, hit, detail);
    ok = h.done && finish(h, detail);
    if (ok && !hit) {
      ok = false;
      detail = "test setup: the abort did not meet a beat waiting in the head register";
    }
  }
  for (int i = 0; i < 6; i++) h.step();
  h.abort = false;
  if (ok &&
      (h.writes_presented != 0 || h.res_bus_error || h.res_ecc_error || h.res_crc_error || !h.crc_fail_segs.empty())) {
    ok = false;
    detail = "the aborted phase wrote, failed a CRC or reported an error";
  }

  // the next phase starts every CRC afresh, segment 1 first
  if (ok) {
    RefModel ref(h.mem);
    ref.trailers = true;
    const int payload = 17;
    std::vector<Op> next{short_fetch(1, 0, payload, one_lane(2, true)),
                         short_fetch(0, 0, payload, one_lane(3, true)),
                         short_fetch(1, 1, payload, one_lane(2, false)),
                         short_fetch(0, 1, payload, one_lane(3, false)),
                         make_store(2, OUT_BASE + 0x1000, 16),
                         make_store(3, OUT_BASE + 0x1100, 16),
                         make_end()};
    ref.run_program(next);
    h.crc_fail_segs.clear();
    h.req_beats = 0;
    ok = h.run_phase(next) && finish(h, detail) && compare_memory(h, ref, detail);
    if (ok && (h.crc_fail_segs != ref.failed_segs || ref.failed_segs != std::vector<int>{1} ||
               h.res_crc_failures != 1 || h.req_beats != ref.read_beats)) {
      ok = false;
      detail = "phase after the abort: failed segments " + list_text(h.crc_fail_segs) + ", model " +
               list_text(ref.failed_segs);
    }
  }
  return {"abort while a beat waits in the CRC head register for its CRC value", ok, detail};
}

}  // namespace

// ============================================================================
// Syndrome of RS jobs
// ============================================================================

constexpr int PAIRS = 256;  // pairs of stripes from CASE_BASE, 512 bytes each

uint64_t pair_addr(int pair) { return CASE_BASE + uint64_t(pair % PAIRS) * 512; }

// A pair of stripes that agree before byte `first` and differ at it and at
// random bytes after it. Added with one coefficient, they leave a slot that
// is zero before `first` and not zero at it (zero throughout for first -1).
void write_pair(Harness& h, RefModel* ref, int pair, int first) {
  uint64_t at = pair_addr(pair);
  for (int i = 0; i < 256; i++) h.mem[at + uint64_t(i)] = static_cast<uint8_t>(h.rng());
  std::memcpy(&h.mem[at + 256], &h.mem[at], 256);
  if (first >= 0) {
    h.mem[at + 256 + uint64_t(first)] ^= static_cast<uint8_t>(1 + h.rng() % 255);
    for (int i = first + 1; i < 256; i++) {
      if (h.rng() % 2) h.mem[at + 256 + uint64_t(i)] = static_cast<uint8_t>(h.rng());
    }
  }
  if (ref) std::memcpy(&ref->mem[at], &h.mem[at], 512);
}

// Residual checks `segs` from one pair, in slots of distinct banks, each the
// pair scaled by its own coefficient. Without `test` only the slots are
// built. With `copy` each slot is moved by a SLOT with another coefficient
// before its TEST. Returns the first slot.
int add_checks(Harness& h, RefModel* ref, std::vector<Op>& prog, int& pair, const std::vector<int>& segs, int first,
               int beats, int stripe, bool copy = false, bool test = true) {
  write_pair(h, ref, pair, first);
  uint64_t at = pair_addr(pair);
  pair++;
  Group g;
  int base = 4 * int(h.rng() % 8);
  for (size_t l = 0; l < segs.size(); l++) {
    g.valid |= 1 << l;
    g.slot[l] = base + int(l);
    g.coef[l] = 1 + int(h.rng() % 255);
  }
  Group load = g;
  load.load = g.valid;
  prog.push_back(make_fetch(at, beats, load));
  prog.push_back(make_fetch(at + 256, beats, g));
  for (size_t l = 0; test && l < segs.size(); l++) {
    int slot = g.slot[l];
    if (copy) {
      int target = 32 + (slot + 1 + int(l)) % 32;
      prog.push_back(make_slot(slot, beats, one_lane(target, true, 1 + int(h.rng() % 255))));
      slot = target;
    }
    prog.push_back(make_test(slot, beats, segs[l], stripe));
  }
  return base;
}

struct SynCase {
  int seg;
  int first;  // first non-zero byte of the check, -1 for none
};

std::vector<Op> syn_program(Harness& h, RefModel& ref, int& pair, const std::vector<SynCase>& cases, int beats,
                            int stripe = 0) {
  std::vector<Op> prog;
  for (size_t i = 0; i < cases.size(); i++) {
    add_checks(h, &ref, prog, pair, {cases[i].seg}, cases[i].first, beats, stripe, i % 3 == 2);
  }
  prog.push_back(make_end());
  return prog;
}

size_t failing(const std::vector<SynCase>& cases) {
  return size_t(std::count_if(cases.begin(), cases.end(), [](const SynCase& c) { return c.first >= 0; }));
}

// One RS phase against the model, and o_syn against the definition of S over
// the first failing stripe
bool run_syn(Harness& h, RefModel& ref, const std::vector<Op>& prog, size_t reports, std::string& detail) {
  bool ok = run_checked(h, ref, prog, detail);
  if (ok && ref.reported_checks.size() != reports) {
    ok = false;
    detail = "test setup: the model reports " + list_text(ref.reported_checks);
  }
  if (ok && ref.check_error && ref.rs && h.syn_now() != ref.syn_of_stripe()) {
    ok = false;
    detail = "o_syn " + syn_text(h.syn_now()) + ", by definition " + syn_text(ref.syn_of_stripe());
  }
  return ok;
}

// Reports with lower, equal and higher first bytes than the kept one, in
// four orders, and checks of one group sharing a first byte
Result test_syn_order(Harness& h) {
  h.begin(90);
  h.top->i_rs = 1;
  RefModel ref(h.mem);
  ref.rs = true;
  int pair = 0;
  std::vector<SynCase> order = {{0, 37}, {1, 37},  {2, 200}, {3, -1},  {4, 146}, {5, 5}, {6, 5},
                                {7, 37}, {8, 255}, {9, 0},   {10, 0}, {31, 0},  {11, 1}};
  std::vector<SynCase> reversed(order.rbegin(), order.rend());
  std::vector<SynCase> shuffled = order;
  std::shuffle(shuffled.begin(), shuffled.end(), h.rng);
  std::string detail;
  bool ok = true;
  int phase = 0;
  for (const auto& cases : {order, reversed, shuffled}) {
    ok = run_syn(h, ref, syn_program(h, ref, pair, cases, 16), failing(cases), detail);
    if (!ok) {
      detail = "order " + std::to_string(phase) + ": " + detail;
      return {"syndrome of reports with lower, equal and higher first bytes", ok, detail};
    }
    phase++;
  }

  // groups of four lanes fed by one pair share their first byte
  std::vector<Op> prog;
  add_checks(h, &ref, prog, pair, {12, 13, 14, 15}, 64, 16, 0);
  add_checks(h, &ref, prog, pair, {16, 17}, 64, 16, 0, true);
  add_checks(h, &ref, prog, pair, {18, 19, 20}, 30, 16, 0);
  add_checks(h, &ref, prog, pair, {21}, 31, 16, 0);
  add_checks(h, &ref, prog, pair, {22, 23, 24, 25}, 30, 16, 0, true);
  add_checks(h, &ref, prog, pair, {26, 27}, -1, 16, 0);
  prog.push_back(make_end());
  ok = run_syn(h, ref, prog, 14, detail);
  if (ok && ref.syn_pos != 30) {
    ok = false;
    detail = "test setup: model's first byte " + std::to_string(ref.syn_pos);
  }
  if (!ok) detail = "groups: " + detail;
  return {"syndrome of reports with lower, equal and higher first bytes", ok, detail};
}

// First bytes in a later beat and in the last byte of a 16-beat stripe,
// single-beat stripes, short last stripes, and failing TESTs of later
// stripes, which are not reported and leave S
Result test_syn_positions(Harness& h) {
  h.begin(91);
  h.top->i_rs = 1;
  RefModel ref(h.mem);
  ref.rs = true;
  int pair = 0;
  std::string detail;
  struct Stripe {
    int beats;
    std::vector<SynCase> cases;
  };
  const std::vector<std::vector<Stripe>> phases = {
      {{16, {{0, 255}, {1, -1}, {2, 255}}}},
      {{16, {{3, 247}, {4, 192}, {5, 192}, {6, 223}, {7, 193}}}},
      {{1, {{0, 15}, {1, 3}, {2, 15}, {3, 3}, {4, -1}, {5, 4}}}, {1, {{0, 0}, {1, 0}}}, {1, {{2, 1}, {3, 2}}}},
      {{16, {{0, -1}, {1, -1}}}, {5, {{0, 79}, {1, 64}, {2, 79}}}, {16, {{0, 0}, {1, 0}, {2, 0}}}},
      {{16, {{8, 16}, {9, 17}}}, {16, {{8, 0}, {9, 0}}}},
  };
  const std::vector<Syn> kept = {
      [] { Syn s{}; s[0] = s[2] = 1; return s; }(),
      [] { Syn s{}; s[4] = s[5] = 1; return s; }(),
      [] { Syn s{}; s[1] = s[3] = 1; return s; }(),
      [] { Syn s{}; s[1] = 1; return s; }(),
      [] { Syn s{}; s[8] = 1; return s; }(),
  };
  bool ok = true;
  for (size_t p = 0; p < phases.size() && ok; p++) {
    std::vector<Op> prog;
    size_t reports = 0;
    bool failed = false;
    for (size_t stripe = 0; stripe < phases[p].size(); stripe++) {
      const Stripe& st = phases[p][stripe];
      for (size_t i = 0; i < st.cases.size(); i++) {
        add_checks(h, &ref, prog, pair, {st.cases[i].seg}, st.cases[i].first, st.beats, int(stripe), i % 2 == 1);
      }
      if (!failed) reports += failing(st.cases);
      failed = failed || failing(st.cases) != 0;
    }
    prog.push_back(make_end());
    ok = run_syn(h, ref, prog, reports, detail);
    for (int q = 0; ok && q < RS_R_MAX; q++) {
      if ((ref.syn[size_t(q)] != 0) != (kept[p][size_t(q)] != 0)) {
        ok = false;
        detail = "test setup: model's syndrome " + syn_text(ref.syn);
      }
    }
    if (!ok) detail = "phase " + std::to_string(p) + ": " + detail;
  }
  return {"syndrome in later beats, the last byte, single-beat and short stripes, later stripes ignored", ok,
          detail};
}

// S is held across o_done, an idle stretch, a binary phase with failing
// TESTs and a clean RS phase, and replaced by the first report of the next
// failing RS phase, though its first byte is higher
Result test_syn_held(Harness& h) {
  h.begin(92);
  h.op_gap_pct = 0;
  h.top->i_rs = 1;
  RefModel ref(h.mem);
  ref.rs = true;
  int pair = 0;
  std::string detail;
  bool ok = run_syn(h, ref, syn_program(h, ref, pair, {{0, 100}, {1, 100}, {2, 150}}, 16), 3, detail);
  Syn held = h.syn_now();
  if (ok && (held[0] == 0 || held[1] == 0 || held[2] != 0)) {
    ok = false;
    detail = "test setup: syndrome " + syn_text(held);
  }
  for (int i = 0; ok && i < 300; i++) {
    h.step();
    if (h.syn_now() != held) {
      ok = false;
      detail = "o_syn changed " + std::to_string(i + 1) + " cycles after o_done";
    }
  }
  if (!ok) return {"syndrome held across done, idle, binary and clean phases", ok, "first phase: " + detail};

  h.top->i_rs = 0;
  ref.rs = false;
  ok = run_syn(h, ref, syn_program(h, ref, pair, {{0, 2}, {5, 0}, {6, 1}, {7, -1}}, 16), 3, detail);
  if (ok && h.syn_now() != held) {
    ok = false;
    detail = "o_syn changed to " + syn_text(h.syn_now());
  }
  if (!ok) return {"syndrome held across done, idle, binary and clean phases", ok, "binary phase: " + detail};

  h.top->i_rs = 1;
  ref.rs = true;
  std::vector<SynCase> clean = {{0, -1}, {1, -1}, {2, -1}};
  ok = run_after_done(h, ref, syn_program(h, ref, pair, clean, 16), 0, detail);
  if (ok && (h.syn_now() != held || ref.check_error)) {
    ok = false;
    detail = "o_syn " + syn_text(h.syn_now()) + " after a clean phase";
  }
  if (!ok) return {"syndrome held across done, idle, binary and clean phases", ok, "clean RS phase: " + detail};

  for (int delay : {0, 1}) {
    std::vector<SynCase> cases = {{7, 180}, {8, 180}, {9, -1}, {10, 181}};
    ok = run_after_done(h, ref, syn_program(h, ref, pair, cases, 16), delay, detail);
    if (ok && (ref.reported_checks.size() != 3 || h.syn_now() != ref.syn_of_stripe() || h.syn_now()[0] != 0 ||
               h.syn_now()[7] == 0)) {
      ok = false;
      detail = "o_syn " + syn_text(h.syn_now()) + ", by definition " + syn_text(ref.syn_of_stripe());
    }
    if (!ok) {
      detail = "failing phase offered " + std::string(delay ? "after" : "with") + " o_done: " + detail;
      break;
    }
  }
  return {"syndrome held across done, idle, binary and clean phases", ok, detail};
}

// TESTs after an abort or a bus error are not reported and leave S: a phase
// with a report before the abort or error replaces S with that report only,
// and a phase without one keeps S of the phase before
Result test_syn_error_abort(Harness& h) {
  std::string detail;
  bool ok = true;
  for (int variant = 0; variant < 4 && ok; variant++) {
    bool abort = variant < 2;
    bool early = variant % 2 == 1;
    h.begin(93 + uint64_t(variant));
    h.ready_pct = 100;
    h.op_gap_pct = 0;
    h.top->i_rs = 1;
    RefModel ref(h.mem);
    ref.rs = true;
    int pair = 0;

    // slots 0 to 7 hold random words, slot 40 the check of the phase, and
    // slot 44 sets S before it
    std::vector<Op> fill;
    for (int slot = 0; slot < 8; slot++)
      fill.push_back(make_fetch(SRC_BASE + uint64_t(slot) * 256, 16, one_lane(slot, true)));
    int before_slot = add_checks(h, &ref, fill, pair, {3}, 50, 16, 0, false, false);
    fill.push_back(make_slot(before_slot, 16, one_lane(44, true, 1)));
    fill.push_back(make_test(44, 16, 3));
    int check_slot = add_checks(h, &ref, fill, pair, {1}, early ? 100 : -1, 16, 0, false, false);
    fill.push_back(make_slot(check_slot, 16, one_lane(40, true, 1)));
    fill.push_back(make_end());
    ok = run_syn(h, ref, fill, 1, detail);

    // the model sees the phase up to the abort or error only
    std::vector<Op> prog{make_test(40, 16, 1)};
    std::vector<Op> expected_prog = prog;
    expected_prog.push_back(make_end());
    const uint64_t bad = SRC_BASE + 0x3000;
    if (abort) {
      for (int i = 0; i < 16; i++)
        prog.push_back(make_fetch(SRC_BASE + uint64_t(i + 20) * 256, 16, one_lane(i % 8, false)));
    } else {
      h.slverr = [bad](uint64_t a) { return a == bad; };
      prog.push_back(make_fetch(bad, 16, one_lane(7, false)));
    }
    for (int i = 0; i < 8; i++) prog.push_back(make_test(i, 16, 10 + i));
    prog.push_back(make_end());
    ref.new_phase();
    ref.run_program(expected_prog);
    h.clear_reports();

    if (abort) {
      for (const Op& op : prog) h.ops.push_back(op);
      h.done = false;
      h.rsp_hold = true;
      uint64_t start = h.cycle;
      while (h.reads.size() < 16 && !h.done && h.cycle - start < WATCHDOG) h.step();
      for (int i = 0; i < 60; i++) h.step();
      if (ok && (h.reads.size() < 16 || h.chk_fail_checks.size() != size_t(early))) {
        ok = false;
        detail = "test setup: the TESTs were not queued behind 16 reads";
      }
      h.abort = true;
      h.step();
      h.rsp_hold = false;
      ok = ok && h.wait_done();
      for (int i = 0; i < 6; i++) h.step();
      h.abort = false;
    } else {
      ok = ok && h.run_phase(prog);
      if (ok && !h.res_bus_error) {
        ok = false;
        detail = "test setup: bus_error not reported";
      }
    }
    ok = ok && finish(h, detail);
    if (ok && h.chk_fail_checks != ref.reported_checks) {
      ok = false;
      detail = "reported checks " + list_text(h.chk_fail_checks) + ", model " + list_text(ref.reported_checks);
    }
    if (ok && (h.syn_now() != ref.syn || (early && h.chk_fail_syn[0] != ref.report_syn[0]))) {
      ok = false;
      detail = "o_syn " + syn_text(h.syn_now()) + ", model " + syn_text(ref.syn);
    }
    if (ok && ((ref.syn[1] != 0) != early || (ref.syn[3] != 0) == early)) {
      ok = false;
      detail = "test setup: model's syndrome " + syn_text(ref.syn);
    }
    if (!ok) {
      detail = std::string(abort ? "abort" : "bus error") + (early ? " after a report: " : " without a report: ") +
               detail;
    }
  }
  return {"TESTs after an abort or a bus error leave the syndrome", ok, detail};
}

// Reset in mid-TEST clears S, and an RS phase whose first operation is
// offered from the first cycle after reset captures its own S
Result test_syn_reset(Harness& h) {
  h.begin(97);
  h.top->i_rs = 1;
  std::string detail;
  bool ok = true;
  int pair = 0;

  std::vector<Op> prog;
  for (int i = 0; i < 12; i++) {
    int base = add_checks(h, nullptr, prog, pair, {i}, 200 - 10 * i, 16, 0, false, false);
    prog.push_back(make_slot(base, 16, one_lane(32 + i, true, 1)));
  }
  for (int i = 0; i < 12; i++) prog.push_back(make_test(32 + i, 16, i));
  prog.push_back(make_end());
  for (const Op& op : prog) h.ops.push_back(op);
  uint64_t start = h.cycle;
  while (h.chk_fail_checks.size() < 3 && h.cycle - start < WATCHDOG) h.step();
  for (int i = 0; i < 7; i++) h.step();
  Syn before = h.syn_now();
  if (h.chk_fail_checks.size() < 3 || h.ops.size() != 0 || before == Syn{}) {
    return {"syndrome cleared by a reset in mid-TEST", false, "test setup: no TEST in flight at the reset"};
  }

  // next phase's first operation offered throughout the reset
  std::vector<Op> next;
  add_checks(h, nullptr, next, pair, {4}, 90, 16, 0);
  add_checks(h, nullptr, next, pair, {5}, 90, 16, 0);
  add_checks(h, nullptr, next, pair, {6}, 120, 16, 0);
  next.push_back(make_end());
  h.drive_op(next[0]);
  h.top->i_op_valid = 1;
  h.top->i_rst_n = 0;
  h.top->i_rd_rsp_valid = 0;
  h.top->i_wr_rsp_valid = 0;
  for (int i = 0; i < 4; i++) {
    h.clock();
    if (h.syn_now() != Syn{}) {
      ok = false;
      detail = "o_syn " + syn_text(h.syn_now()) + " after reset cycle " + std::to_string(i + 1);
    }
  }
  h.top->i_rst_n = 1;
  h.forget_traffic();
  h.clear_reports();
  uint64_t reset_end = h.cycle;

  RefModel ref(h.mem);
  ref.rs = true;
  for (const Op& op : next) h.ops.push_back(op);
  h.op_driving = true;
  ref.run_program(next);
  ok = ok && h.wait_done() && finish(h, detail) && compare_memory(h, ref, detail) && check_reports(h, ref, detail);
  if (ok && (ref.reported_checks.size() != 3 || h.syn_now() != ref.syn_of_stripe())) {
    ok = false;
    detail = "o_syn " + syn_text(h.syn_now()) + ", by definition " + syn_text(ref.syn_of_stripe());
  }
  return {"syndrome cleared by a reset in mid-TEST, next phase taken in cycle " +
              std::to_string(h.first_op_cycle - reset_end) + " after reset",
          ok, detail};
}

// Random phases of RS and binary jobs: stripes of 1, 5 or 16 beats, checks
// with first bytes drawn from a few values so that ties are frequent, groups
// of up to four checks from one pair, and stripes that fail or not
Result test_syn_random(Harness& h, uint64_t seed) {
  h.begin(seed);
  RefModel ref(h.mem);
  std::mt19937_64& r = h.rng;
  int pair = 0;
  int reports = 0;
  std::string detail;
  bool ok = true;
  for (int phase = 0; phase < 10 && ok; phase++) {
    bool rs = r() % 4 != 0;
    h.top->i_rs = rs;
    ref.rs = rs;
    std::vector<Op> prog;
    int stripes = 1 + int(r() % 3);
    for (int stripe = 0; stripe < stripes; stripe++) {
      const int beat_choice[] = {16, 16, 1, 5};
      int beats = beat_choice[r() % 4];
      int checks = 3 + int(r() % 14);
      int fail_pct = int(r() % 3) * 30;
      for (int q = 0; q < checks;) {
        int lanes = std::min(checks - q, 1 + int(r() % 4));
        std::vector<int> segs;
        for (int l = 0; l < lanes; l++) segs.push_back(q + l);
        const int firsts[] = {0, 1, 15, 16, 17, 40, 79, 80, 128, 200, 255};
        int first = firsts[r() % 11] % (16 * beats);
        if (h.rand_pct() >= fail_pct) first = -1;
        add_checks(h, &ref, prog, pair, segs, first, beats, stripe, r() % 4 == 0);
        q += lanes;
      }
    }
    prog.push_back(make_end());
    ok = run_after_done(h, ref, prog, int(r() % 3), detail);
    reports += int(ref.reported_checks.size());
    if (ok && rs && ref.check_error && h.syn_now() != ref.syn_of_stripe()) {
      ok = false;
      detail = "o_syn " + syn_text(h.syn_now()) + ", by definition " + syn_text(ref.syn_of_stripe());
    }
    if (!ok) detail = "phase " + std::to_string(phase) + (rs ? " (RS): " : " (binary): ") + detail;
  }
  return {"random RS and binary phases, " + std::to_string(reports) + " reports, " +
              std::to_string(h.syn_changes) + " syndrome updates, seed " + std::to_string(seed),
          ok, detail};
}

// ============================================================================
// Main
// ============================================================================

int main(int argc, char** argv) {
  Harness h(argc, argv);
  std::vector<Result> results;

  // Stop at the first failing test, for runs that only need a verdict
  const bool first_failure = std::string(h.ctx->commandArgsPlusMatch("first_failure")).size() > 0;
  auto add = [&](const Result& r) {
    results.push_back(r);
    if (!r.pass && first_failure) {
      std::printf("FAIL %s%s%s\n", r.name.c_str(), r.detail.empty() ? "" : ": ", r.detail.c_str());
      std::printf("stopped at the first failure\n");
      std::exit(1);
    }
  };
  const uint8_t check[] = {'1', '2', '3', '4', '5', '6', '7', '8', '9'};
  add({"model CRC-32 of \"123456789\" is 0x92393BE9",
       crc32_bytes(0xFFFFFFFFu, check, sizeof check) == 0x92393BE9u, ""});
  for (uint64_t seed : {1, 2, 3, 4}) add(test_random(h, seed));
  double lane_util = 0.0;
  double fetch_rate = 0.0;
  double fetch_crc_rate = 0.0;
  add(test_rs(h, lane_util));
  add(test_record_walk(h));
  add(test_fetch_rate(h, false, fetch_rate));
  add(test_fetch_rate(h, true, fetch_crc_rate));
  add(test_crc_check(h));
  add(test_crc_same_segment(h));
  add(test_copy(h));
  add(test_slverr_store(h));
  add(test_slverr_crc(h));
  add(test_abort(h));
  add(test_wr_slverr(h));
  add(test_fence(h));
  add(test_epoch_wrap(h));
  add(test_reset_mid(h));
  add(test_flip_copy(h));
  add(test_flip_slot(h, 1));
  add(test_flip_slot(h, 2));
  add(test_flip_crc_state(h));
  add(test_clear_unwritten(h));
  double last_stripe_rate = 0.0;
  add(test_trailer_once(h, 3));
  add(test_trailer_once(h, 1));
  add(test_last_stripe_rate(h, last_stripe_rate));
  add(test_epoch_no_wait(h));
  add(test_reset_claims(h));
  add(test_flip_stripe_state(h, 1));
  add(test_flip_stripe_state(h, 2));
  add(test_flip_stripe_state_once(h));
  add(test_flip_crc_value_double(h));
  add(test_short_last_stripes(h));
  uint64_t last_compare_lag = 0;
  add(test_crc_fail_last_read(h, last_compare_lag));
  add(test_flip_stale_claim(h));
  add(test_reset_op_port(h));
  add(test_abort_crc_head(h));
  add(test_check_zero_nonzero(h));
  add(test_check_single_word(h));
  add(test_check_short_stripe(h));
  add(test_check_stripes(h));
  add(test_check_after_updates(h));
  add(test_check_poisoned(h));
  double test_rate = 0.0;
  add(test_check_rate(h, test_rate));
  add(test_check_abort(h));
  for (uint64_t seed : {5, 6, 7}) add(test_random_checks(h, seed));
  add(test_check_flag_cleared(h));
  add(test_laneless_fetch(h));
  add(test_syn_order(h));
  add(test_syn_positions(h));
  add(test_syn_held(h));
  add(test_syn_error_abort(h));
  add(test_syn_reset(h));
  for (uint64_t seed : {98, 99, 100}) add(test_syn_random(h, seed));

  int passed = 0;
  int failed = 0;
  for (const Result& r : results) {
    std::printf("%-4s %s%s%s\n", r.pass ? "PASS" : "FAIL", r.name.c_str(),
                r.detail.empty() ? "" : ": ", r.detail.c_str());
    (r.pass ? passed : failed)++;
  }
  std::printf("lane utilization in the RS-like stretch: %.3f of 4 lanes every cycle\n", lane_util);
  std::printf("FETCH beats a cycle: %.3f, with CRC check %.3f, last stripes read three times %.3f\n", fetch_rate,
              fetch_crc_rate, last_stripe_rate);
  std::printf("TEST and SLOT words a cycle between failing TESTs: %.3f\n", test_rate);
#if VM_COVERAGE
  h.ctx->coveragep()->write("coverage.dat");
#endif
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
