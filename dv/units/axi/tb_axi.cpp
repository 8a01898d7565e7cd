// ============================================================================
// tb_axi.cpp : testbench of the AXI master
// ============================================================================

#include <verilated.h>
#if VM_COVERAGE
#include <verilated_cov.h>
#endif

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <unordered_map>
#include <vector>

#include "Vpen_axi.h"
#include "pen_ram_flip.h"

namespace {

// ============================================================================
// Interface constants and packed layouts
// ============================================================================

constexpr int RD_PORTS     = 5;
constexpr int RDP_DESC     = 0;
constexpr int RDP_LOAD     = 1;
constexpr int RDP_DATA     = 3;
constexpr int RDP_STATE    = 4;
constexpr int RD_SIDE_IDS  = 4;
constexpr int RESPONSE_QUEUE = 4;
constexpr int WR_PORTS     = 3;
constexpr int WRP_STATE    = 2;
constexpr int RD_IDS       = 16;
constexpr int WR_IDS       = 8;
constexpr int RD_BURST_MAX = 16;
constexpr int WR_BURST_MAX = 64;
constexpr int RD_CMD_MAX   = 4097;
constexpr int BEAT_BYTES   = 16;
constexpr uint64_t PAGE    = 4096;

constexpr int RD_REQ_W  = 40 + 13;        // addr, beats
constexpr int RD_RSP_W  = 128 + 3;        // data, bus_error, ecc_error, last
constexpr int WR_REQ_W  = 40 + 7;         // addr, beats
constexpr int WR_BEAT_W = 128 + 16 + 1;   // data, strb, last

constexpr uint64_t READ_SPAN  = 1ull << 34;  // each read port has its own span
constexpr uint64_t READ_USE   = READ_SPAN - 32 * PAGE;
constexpr uint64_t WRITE_BASE = 1ull << 39;
constexpr uint64_t WRITE_SPAN = 1ull << 32;

constexpr long WATCHDOG_CYCLES = 20000;
constexpr double THROUGHPUT_MIN = 0.95;

struct Beat {
  uint64_t lo = 0;
  uint64_t hi = 0;
  bool operator==(const Beat& other) const { return lo == other.lo && hi == other.hi; }
  bool operator!=(const Beat& other) const { return !(*this == other); }
};

template <std::size_t N>
void setBits(VlWide<N>& word, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; ++i) {
    const int bit = lsb + i;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1u) {
      word[bit / 32] |= mask;
    } else {
      word[bit / 32] &= ~mask;
    }
  }
}

template <std::size_t N>
uint64_t getBits(const VlWide<N>& word, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    const int bit = lsb + i;
    value |= static_cast<uint64_t>((word[bit / 32] >> (bit % 32)) & 1u) << i;
  }
  return value;
}

void setBits(QData& word, int lsb, int width, uint64_t value) {
  const uint64_t mask = (width == 64) ? ~0ull : ((1ull << width) - 1) << lsb;
  word = (word & ~mask) | ((value << lsb) & mask);
}

template <typename W>
void setBeat(W& word, int lsb, const Beat& beat) {
  setBits(word, lsb, 64, beat.lo);
  setBits(word, lsb + 64, 64, beat.hi);
}

template <std::size_t N>
Beat getBeat(const VlWide<N>& word, int lsb) {
  return Beat{getBits(word, lsb, 64), getBits(word, lsb + 64, 64)};
}

// ============================================================================
// Random numbers and address functions
// ============================================================================

uint64_t mix(uint64_t x) {
  x += 0x9E3779B97F4A7C15ull;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
  return x ^ (x >> 31);
}

class Rng {
 public:
  explicit Rng(uint64_t seed) : state_(seed) {}
  uint64_t next() { return mix(state_++); }
  uint64_t below(uint64_t n) { return n ? next() % n : 0; }
  int range(int lo, int hi) { return lo + static_cast<int>(below(hi - lo + 1)); }
  bool chance(double p) { return (next() >> 11) * (1.0 / 9007199254740992.0) < p; }

 private:
  uint64_t state_;
};

// ============================================================================
// Test configuration
// ============================================================================

struct Config {
  std::string name;
  uint64_t seed = 1;
  unsigned rd_mask = 0x1F;
  unsigned wr_mask = 0x7;
  int rd_cmds = 30;
  int wr_cmds = 60;
  int rd_beats_max = RD_CMD_MAX;
  int lat_min = 20;
  int lat_max = 80;
  int blat_min = 10;
  int blat_max = 60;
  bool reorder = true;
  double r_gap = 0.1;
  double b_gap = 0.1;
  double ar_ready = 0.8;
  double aw_ready = 0.8;
  double w_ready = 0.8;
  double rd_err = 0.01;
  double wr_err = 0.05;
  // error rates of the state ports alone, negative to use the rates above
  double state_rd_err = -1.0;
  double state_wr_err = -1.0;
  double rsp_ready = 0.9;
  double cmd_gap = 0.3;
  int resets = 0;
  double flip = 0.0;
  bool throughput = false;
  // a side requester beside the data path, with its own response readiness
  int side_port = -1;
  int side_cmds = 0;
  double side_ready = 1.0;
  bool side_hold = false;  // ready low until the data path has all its beats
  bool need_rd_full = false;
  bool need_wr_full = false;
  bool need_side_cap = false;  // the side requester must reach its ID cap
  bool b_in_order = false;     // write responses in AW order
  bool need_rotation = false;  // every write port must be granted under contention
  long max_cycles = 4000000;
};

// ============================================================================
// Bench: requester models, AXI memory model and checks
// ============================================================================

class Bench {
 public:
  Bench(const Config& cfg, int argc, char** argv)
      : cfg_(cfg), rng_(cfg.seed), salt_(mix(cfg.seed ^ 0x5EED)) {
    ctx_ = std::make_unique<VerilatedContext>();
    ctx_->fatalOnError(false);
    ctx_->commandArgs(argc, argv);
    ctx_->randSeed(static_cast<int>(cfg.seed & 0x7FFFFFFF));
    top_ = std::make_unique<Vpen_axi>(ctx_.get(), "top");
    plan();
  }

  bool run();
  double throughput() const { return rate_; }

 private:
  // --------------------------------------------------------------------------
  // Model state
  // --------------------------------------------------------------------------

  struct RdCmd {
    uint64_t addr;
    int beats;
  };
  struct RdExpect {
    uint64_t addr;
    bool last;
  };
  struct RdPort {
    std::deque<RdCmd> planned;
    bool presenting = false;
    RdCmd cur{};
    std::deque<RdExpect> expect;
    bool ready = false;
    long beats = 0;
    long first_beat = -1;
    long last_beat = -1;
  };

  struct WrCmd {
    uint64_t addr;
    int beats;
    std::vector<Beat> data;
    std::vector<uint16_t> strb;
  };
  struct WrBeat {
    Beat data;
    uint16_t strb;
    bool last;
  };
  struct WrPort {
    std::deque<WrCmd> planned;
    bool presenting = false;
    WrCmd cur{};
    std::deque<WrBeat> beats;
    std::deque<WrCmd> inflight;
  };

  struct RBurst {
    int id;
    uint64_t addr;
    int len;
    int sent;
    long ready;
    bool any_err;
  };
  struct WBurst {
    int id;
    uint64_t addr;
    int len;
    int got;
  };
  struct BPend {
    int id;
    long ready;
    int resp;
  };
  struct Flip {
    long due;
    int word;
    int kind;
  };

  // --------------------------------------------------------------------------
  // Memory contents and error choices, all functions of the address
  // --------------------------------------------------------------------------

  Beat readData(uint64_t addr) const {
    return Beat{mix(addr ^ salt_), mix((addr * 7) ^ ~salt_)};
  }
  Beat fillData(uint64_t addr) const { return Beat{mix(addr + 11), mix(addr + 13)}; }
  static int readPort(uint64_t addr) { return static_cast<int>(addr / READ_SPAN); }
  static int writePort(uint64_t addr) { return static_cast<int>((addr - WRITE_BASE) / WRITE_SPAN); }
  int readResp(uint64_t addr) const {
    const uint64_t h = mix(addr ^ (salt_ * 3));
    const double rate =
        (readPort(addr) == RDP_STATE && cfg_.state_rd_err >= 0) ? cfg_.state_rd_err : cfg_.rd_err;
    if ((h % 100000) < static_cast<uint64_t>(rate * 100000)) return (h >> 40) & 1 ? 3 : 2;
    return ((h >> 20) % 16 == 0) ? 1 : 0;
  }
  int writeResp(uint64_t addr) const {
    const uint64_t h = mix(addr ^ (salt_ * 5));
    const double rate =
        (writePort(addr) == WRP_STATE && cfg_.state_wr_err >= 0) ? cfg_.state_wr_err : cfg_.wr_err;
    if ((h % 100000) < static_cast<uint64_t>(rate * 100000)) return (h >> 40) & 1 ? 3 : 2;
    return ((h >> 20) % 16 == 0) ? 1 : 0;
  }
  static bool isError(int resp) { return resp >= 2; }

  Beat memRead(uint64_t addr) const {
    auto it = wmem_.find(addr);
    return it == wmem_.end() ? fillData(addr) : it->second;
  }
  Beat shadowRead(uint64_t addr) const {
    auto it = shadow_.find(addr);
    return it == shadow_.end() ? fillData(addr) : it->second;
  }
  static Beat merge(const Beat& old, const Beat& data, uint16_t strb) {
    Beat out = old;
    for (int byte = 0; byte < 16; ++byte) {
      if (!((strb >> byte) & 1)) continue;
      const uint64_t mask = 0xFFull << ((byte % 8) * 8);
      if (byte < 8) {
        out.lo = (out.lo & ~mask) | (data.lo & mask);
      } else {
        out.hi = (out.hi & ~mask) | (data.hi & mask);
      }
    }
    return out;
  }

  // --------------------------------------------------------------------------
  // Steps
  // --------------------------------------------------------------------------

  void plan();
  RdCmd makeRdCmd();
  WrCmd makeWrCmd(int port);
  void drive();
  void observe();
  void resetModels();
  void checkQuiet();
  bool flipSafe(uint64_t addr) const;
  void checkHeld(int port);
  void observeGrant(uint64_t addr, uint64_t end);
  bool workPending() const;
  void fail(const std::string& what);

  Config cfg_;
  Rng rng_;
  uint64_t salt_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vpen_axi> top_;

  long now_ = 0;
  long last_progress_ = 0;
  bool failed_ = false;
  int errors_shown_ = 0;
  bool rst_n_ = false;
  int reset_left_ = 0;
  bool first_after_reset_ = false;
  bool first_cycle_ = false;
  std::vector<long> reset_points_;
  long accepted_ = 0;
  double rate_ = 0.0;

  RdPort rd_[RD_PORTS];
  WrPort wr_[WR_PORTS];
  std::vector<uint64_t> wr_next_;

  std::vector<RBurst> rbursts_;
  bool rd_busy_[RD_IDS] = {};
  bool r_hold_ = false;
  int r_burst_ = -1;
  std::deque<WBurst> wpending_;
  std::vector<BPend> bpend_;
  bool wr_busy_[WR_IDS] = {};
  int wr_out_ = 0;
  bool b_hold_ = false;
  int b_index_ = -1;
  std::unordered_map<uint64_t, Beat> wmem_;
  std::unordered_map<uint64_t, Beat> shadow_;
  std::map<uint64_t, uint64_t> wr_ranges_;

  int rob_array_ = -1;
  std::vector<Flip> flips_;
  std::unordered_map<uint64_t, int> flip_kind_;
  long ce_expected_ = 0;
  long ue_expected_ = 0;
  long ce_seen_ = 0;
  long ue_seen_ = 0;

  long rd_beats_ = 0;
  long wr_done_ = 0;
  long err_total_ = 0;
  long flip_total_ = 0;
  int resets_done_ = 0;

  int max_rd_out_ = 0;
  int max_wr_out_ = 0;

  // bursts of each read port from AR to the delivery of their last beat
  std::deque<int> rd_held_[RD_PORTS];
  int max_held_[RD_PORTS] = {};
  long rd_err_beats_[RD_PORTS] = {};
  long wr_err_rsp_[WR_PORTS] = {};

  // write grants: the next AW of a split command, and other commands'
  // first bursts seen while each port waited for its own first burst
  bool aw_follow_ = false;
  uint64_t aw_follow_addr_ = 0;
  int aw_waiting_[WR_PORTS] = {};
  int aw_pending_[WR_PORTS] = {};
  int max_aw_wait_ = 0;
  long wr_grants_[WR_PORTS] = {};
  long contended_grants_ = 0;
  long err_expected_ = 0;
  long err_seen_ = 0;

  // previous-cycle handshake state for stability checks
  bool ar_wait_ = false;
  uint64_t ar_prev_ = 0;
  bool aw_wait_ = false;
  uint64_t aw_prev_ = 0;
  bool w_wait_ = false;
  Beat w_prev_{};
  bool rsp_wait_[RD_PORTS] = {};
  Beat rsp_prev_[RD_PORTS] = {};
  std::vector<long> side_beats_;
};

void Bench::fail(const std::string& what) {
  failed_ = true;
  if (errors_shown_++ < 10) {
    std::printf("  %s: cycle %ld: %s\n", cfg_.name.c_str(), now_, what.c_str());
  }
}

// ============================================================================
// Traffic plan
// ============================================================================

Bench::RdCmd Bench::makeRdCmd() {
  RdCmd cmd{};
  if (cfg_.throughput) {
    cmd.addr = rng_.below(READ_SPAN / PAGE) * PAGE;
    cmd.beats = 4096;
    return cmd;
  }
  const int kind = rng_.range(0, 99);
  if (kind < 40) {
    cmd.beats = rng_.range(1, 16);
  } else if (kind < 70) {
    cmd.beats = rng_.range(17, 300);
  } else if (kind < 95) {
    cmd.beats = rng_.range(2, 600);
  } else {
    cmd.beats = rng_.chance(0.5) ? RD_CMD_MAX : rng_.range(1, RD_CMD_MAX);
  }
  cmd.beats = std::min(cmd.beats, cfg_.rd_beats_max);
  cmd.addr = rng_.below(READ_SPAN / BEAT_BYTES) * BEAT_BYTES;
  if (rng_.chance(0.4)) {
    // place the command across a 4 KiB boundary
    const uint64_t page = rng_.below(READ_SPAN / PAGE - 2) + 1;
    cmd.addr = page * PAGE - BEAT_BYTES * static_cast<uint64_t>(rng_.range(1, 20));
  }
  return cmd;
}

Bench::WrCmd Bench::makeWrCmd(int port) {
  WrCmd cmd{};
  cmd.beats = rng_.chance(0.5) ? rng_.range(1, WR_BURST_MAX) : WR_BURST_MAX;
  uint64_t& next = wr_next_[port];
  next += BEAT_BYTES * rng_.below(4);
  if (rng_.chance(0.3)) {
    // end the command past the next 4 KiB boundary, never moving backwards
    const uint64_t boundary = (next / PAGE + 1) * PAGE;
    uint64_t start = boundary - BEAT_BYTES * static_cast<uint64_t>(rng_.range(1, cmd.beats));
    if (start < next) start += PAGE;
    next = start;
  }
  cmd.addr = next;
  next += BEAT_BYTES * static_cast<uint64_t>(cmd.beats);
  for (int i = 0; i < cmd.beats; ++i) {
    cmd.data.push_back(Beat{rng_.next(), rng_.next()});
    uint16_t strb = 0xFFFF;
    if (rng_.chance(0.3)) strb = static_cast<uint16_t>(rng_.next());
    cmd.strb.push_back(strb);
  }
  return cmd;
}

void Bench::plan() {
  for (int p = 0; p < RD_PORTS; ++p) {
    if (!((cfg_.rd_mask >> p) & 1)) continue;
    const int cmds = p == cfg_.side_port ? cfg_.side_cmds : cfg_.rd_cmds;
    for (int i = 0; i < cmds; ++i) {
      RdCmd cmd = makeRdCmd();
      cmd.addr = cmd.addr % READ_USE + static_cast<uint64_t>(p) * READ_SPAN;
      rd_[p].planned.push_back(cmd);
    }
  }
  for (int q = 0; q < WR_PORTS; ++q) {
    wr_next_.push_back(WRITE_BASE + WRITE_SPAN * static_cast<uint64_t>(q));
  }
  for (int q = 0; q < WR_PORTS; ++q) {
    if (!((cfg_.wr_mask >> q) & 1)) continue;
    for (int i = 0; i < cfg_.wr_cmds; ++i) wr_[q].planned.push_back(makeWrCmd(q));
  }
  long total = 0;
  for (auto& port : rd_) total += static_cast<long>(port.planned.size());
  for (auto& port : wr_) total += static_cast<long>(port.planned.size());
  for (int i = 0; i < cfg_.resets; ++i) {
    reset_points_.push_back(1 + static_cast<long>(rng_.below(static_cast<uint64_t>(total * 3 / 4))));
  }
  std::sort(reset_points_.begin(), reset_points_.end());
}

// ============================================================================
// Reset
// ============================================================================

void Bench::resetModels() {
  for (auto& port : rd_) {
    port.expect.clear();
  }
  for (auto& port : wr_) {
    port.beats.clear();
    port.inflight.clear();
  }
  rbursts_.clear();
  for (auto& held : rd_held_) held.clear();
  aw_follow_ = false;
  std::fill(std::begin(aw_waiting_), std::end(aw_waiting_), 0);
  std::fill(std::begin(aw_pending_), std::end(aw_pending_), 0);
  std::fill(std::begin(rd_busy_), std::end(rd_busy_), false);
  r_hold_ = false;
  wpending_.clear();
  bpend_.clear();
  std::fill(std::begin(wr_busy_), std::end(wr_busy_), false);
  wr_out_ = 0;
  b_hold_ = false;
  wmem_.clear();
  shadow_.clear();
  wr_ranges_.clear();
  err_expected_ = 0;
  err_seen_ = 0;
  flips_.clear();
  flip_kind_.clear();
  ce_expected_ = ue_expected_ = ce_seen_ = ue_seen_ = 0;
  ar_wait_ = aw_wait_ = w_wait_ = false;
  std::fill(std::begin(rsp_wait_), std::end(rsp_wait_), false);
}

void Bench::checkQuiet() {
  auto& t = *top_;
  if (t.o_arvalid || t.o_awvalid || t.o_wvalid || t.o_rready || t.o_bready || t.o_rd_req_ready ||
      t.o_rd_rsp_valid || t.o_wr_req_ready || t.o_wr_beat_ready || t.o_wr_rsp_valid) {
    fail("valid or ready output high in reset");
  }
}

// The buffer reads a requester's beats in order, at most one a cycle, and a
// read of the word written in the previous cycle is served from the wrapper's
// write buffer. A flip is placed only in a beat with enough earlier beats of
// its requester still to be read, so that it lands in the array first.
bool Bench::flipSafe(uint64_t addr) const {
  constexpr std::size_t AHEAD_MIN = 12;
  for (const auto& port : rd_) {
    for (std::size_t i = 0; i < port.expect.size(); ++i) {
      if (port.expect[i].addr == addr) return i >= AHEAD_MIN;
    }
  }
  return false;
}

bool Bench::workPending() const {
  for (const auto& port : rd_) {
    if (!port.planned.empty() || port.presenting || !port.expect.empty()) return true;
  }
  for (const auto& port : wr_) {
    if (!port.planned.empty() || port.presenting || !port.inflight.empty()) return true;
  }
  return false;
}

// ============================================================================
// Side requester IDs and write grants
// ============================================================================

// An ID is released when its last beat leaves the buffer, and up to four
// beats then wait in the port's response queue. Bursts whose remaining beats
// all fit in that queue may already be released, so they are not counted.
void Bench::checkHeld(int port) {
  int queued = 0;
  std::size_t skip = 0;
  for (int left : rd_held_[port]) {
    if (queued + left > RESPONSE_QUEUE) break;
    queued += left;
    ++skip;
  }
  const int held = static_cast<int>(rd_held_[port].size() - skip);
  max_held_[port] = std::max(max_held_[port], held);
  if (port != RDP_DATA && held > RD_SIDE_IDS) {
    fail("side requester " + std::to_string(port) + " holds " + std::to_string(held) + " IDs");
  }
}

// The second burst of a command split at 4 KiB must follow the first on AW.
// A waiting port may see one grant more than the other ports, the one
// already in the AW register when its command was taken. A command taken
// before the previous one's last AW handshake counts from that handshake.
void Bench::observeGrant(uint64_t addr, uint64_t end) {
  const int port = writePort(addr);
  if (port < 0 || port >= WR_PORTS) return;
  if (aw_follow_ && addr != aw_follow_addr_) fail("AW of another command between two bursts of one");
  aw_follow_ = false;
  auto it = wr_ranges_.find(addr);
  const bool first = it != wr_ranges_.end();
  if (first && end < it->second) {
    aw_follow_ = true;
    aw_follow_addr_ = end;
  }
  if (!first) return;
  ++wr_grants_[port];
  if (aw_pending_[port] > 0) --aw_pending_[port];
  aw_waiting_[port] = 0;
  bool contended = false;
  for (int q = 0; q < WR_PORTS; ++q) {
    if (q == port || !aw_pending_[q]) continue;
    contended = true;
    max_aw_wait_ = std::max(max_aw_wait_, ++aw_waiting_[q]);
    if (cfg_.need_rotation && aw_waiting_[q] > WR_PORTS) {
      fail("write port " + std::to_string(q) + " passed over " + std::to_string(aw_waiting_[q]) +
           " times");
    }
  }
  if (contended) ++contended_grants_;
}

// ============================================================================
// Drive inputs for the coming edge
// ============================================================================

void Bench::drive() {
  auto& t = *top_;
  t.i_rst_n = rst_n_;

  // read requesters
  t.i_rd_req_valid = 0;
  t.i_rd_rsp_ready = 0;
  for (int p = 0; p < RD_PORTS; ++p) {
    RdPort& port = rd_[p];
    if (!port.presenting && !port.planned.empty() &&
        (first_after_reset_ || !rng_.chance(cfg_.cmd_gap))) {
      port.presenting = true;
      port.cur = port.planned.front();
      port.planned.pop_front();
    }
    if (port.presenting) {
      t.i_rd_req_valid |= 1u << p;
      setBits(t.i_rd_req, p * RD_REQ_W, 13, static_cast<uint64_t>(port.cur.beats));
      setBits(t.i_rd_req, p * RD_REQ_W + 13, 40, port.cur.addr);
    }
    if (p == cfg_.side_port) {
      const RdPort& data = rd_[RDP_DATA];
      const bool data_busy = !data.planned.empty() || data.presenting || !data.expect.empty();
      port.ready = cfg_.side_hold ? !data_busy : rng_.chance(cfg_.side_ready);
    } else {
      port.ready = cfg_.throughput || rng_.chance(cfg_.rsp_ready);
    }
    if (port.ready) t.i_rd_rsp_ready |= 1u << p;
  }

  // write requesters
  t.i_wr_req_valid = 0;
  t.i_wr_beat_valid = 0;
  for (int q = 0; q < WR_PORTS; ++q) {
    WrPort& port = wr_[q];
    if (!port.presenting && !port.planned.empty() &&
        (first_after_reset_ || !rng_.chance(cfg_.cmd_gap))) {
      port.presenting = true;
      port.cur = port.planned.front();
      port.planned.pop_front();
    }
    if (port.presenting) {
      t.i_wr_req_valid |= 1u << q;
      setBits(t.i_wr_req, q * WR_REQ_W, 7, static_cast<uint64_t>(port.cur.beats));
      setBits(t.i_wr_req, q * WR_REQ_W + 7, 40, port.cur.addr);
    }
    if (!port.beats.empty()) {
      const WrBeat& beat = port.beats.front();
      t.i_wr_beat_valid |= 1u << q;
      setBits(t.i_wr_beat, q * WR_BEAT_W, 1, beat.last);
      setBits(t.i_wr_beat, q * WR_BEAT_W + 1, 16, beat.strb);
      setBeat(t.i_wr_beat, q * WR_BEAT_W + 17, beat.data);
    }
  }
  first_after_reset_ = false;

  // address and data channel readiness
  const bool full = cfg_.throughput;
  t.i_arready = full || rng_.chance(cfg_.ar_ready);
  t.i_awready = full || rng_.chance(cfg_.aw_ready);
  t.i_wready = full || rng_.chance(cfg_.w_ready);

  // read data: a held beat stays, otherwise pick a ready burst
  if (!r_hold_) {
    r_burst_ = -1;
    std::vector<int> ready;
    for (int i = 0; i < static_cast<int>(rbursts_.size()); ++i) {
      if (rbursts_[i].ready <= now_) ready.push_back(i);
    }
    if (!ready.empty() && (full || !rng_.chance(cfg_.r_gap))) {
      r_burst_ = cfg_.reorder ? ready[rng_.below(ready.size())] : ready.front();
    }
  }
  if (r_burst_ >= 0) {
    const RBurst& burst = rbursts_[r_burst_];
    const uint64_t addr = burst.addr + static_cast<uint64_t>(burst.sent) * BEAT_BYTES;
    const Beat data = readData(addr);
    t.i_rvalid = 1;
    t.i_rid = burst.id;
    t.i_rdata[0] = static_cast<uint32_t>(data.lo);
    t.i_rdata[1] = static_cast<uint32_t>(data.lo >> 32);
    t.i_rdata[2] = static_cast<uint32_t>(data.hi);
    t.i_rdata[3] = static_cast<uint32_t>(data.hi >> 32);
    t.i_rresp = readResp(addr);
    t.i_rlast = burst.sent + 1 == burst.len;
  } else {
    t.i_rvalid = 0;
    t.i_rid = rng_.below(RD_IDS);
    t.i_rlast = rng_.below(2);
    t.i_rresp = rng_.below(4);
  }

  // write responses
  if (!b_hold_) {
    b_index_ = -1;
    std::vector<int> ready;
    for (int i = 0; i < static_cast<int>(bpend_.size()); ++i) {
      if (bpend_[i].ready <= now_) ready.push_back(i);
    }
    if (cfg_.b_in_order && !ready.empty() && ready.front() != 0) ready.clear();
    if (!ready.empty() && !rng_.chance(cfg_.b_gap)) {
      b_index_ = cfg_.b_in_order ? 0 : ready[rng_.below(ready.size())];
    }
  }
  if (b_index_ >= 0) {
    t.i_bvalid = 1;
    t.i_bid = bpend_[b_index_].id;
    t.i_bresp = bpend_[b_index_].resp;
  } else {
    t.i_bvalid = 0;
    t.i_bid = rng_.below(RD_IDS);
    t.i_bresp = rng_.below(4);
  }
}

// ============================================================================
// Observe handshakes before the edge
// ============================================================================

void Bench::observe() {
  auto& t = *top_;
  if (!rst_n_) {
    checkQuiet();
    return;
  }

  if (!t.o_rready || !t.o_bready) fail("RREADY or BREADY low out of reset");
  err_seen_ += t.o_bus_err_cnt;
  ce_seen_ += t.o_ecc_ce;
  ue_seen_ += t.o_ecc_ue;

  // bit flips in reorder buffer words written at the last edge
  for (auto it = flips_.begin(); it != flips_.end();) {
    if (it->due != now_) {
      ++it;
      continue;
    }
    const int width = pen_ram_width(rob_array_);
    const int first = static_cast<int>(rng_.below(width));
    pen_ram_flip(rob_array_, it->word, first);
    if (it->kind == 2) {
      pen_ram_flip(rob_array_, it->word, (first + 1 + static_cast<int>(rng_.below(width - 1))) % width);
      ++ue_expected_;
    } else {
      ++ce_expected_;
    }
    ++flip_total_;
    it = flips_.erase(it);
  }

  // a command presented in the first cycle after reset is taken at once
  if (first_cycle_ && ((t.i_rd_req_valid & ~t.o_rd_req_ready) || (t.i_wr_req_valid & ~t.o_wr_req_ready))) {
    fail("command refused in the first cycle after reset");
  }

  // read commands
  for (int p = 0; p < RD_PORTS; ++p) {
    RdPort& port = rd_[p];
    if (!port.presenting) continue;
    if (!((t.o_rd_req_ready >> p) & 1)) continue;
    for (int i = 0; i < port.cur.beats; ++i) {
      port.expect.push_back(
          RdExpect{port.cur.addr + static_cast<uint64_t>(i) * BEAT_BYTES, i + 1 == port.cur.beats});
    }
    port.presenting = false;
    ++accepted_;
    last_progress_ = now_;
  }

  // read responses
  const unsigned rsp_valid = t.o_rd_rsp_valid;
  for (int p = 0; p < RD_PORTS; ++p) {
    const bool valid = (rsp_valid >> p) & 1;
    const Beat rsp_data = getBeat(t.o_rd_rsp, p * RD_RSP_W + 3);
    if (rsp_wait_[p] && (!valid || rsp_data != rsp_prev_[p])) {
      fail("read response on port " + std::to_string(p) + " changed while stalled");
    }
    rsp_wait_[p] = false;
    if (!valid) continue;
    RdPort& port = rd_[p];
    if (!port.ready) {
      rsp_wait_[p] = true;
      rsp_prev_[p] = rsp_data;
      continue;
    }
    if (port.expect.empty()) {
      fail("read beat on port " + std::to_string(p) + " with nothing outstanding");
      continue;
    }
    const RdExpect exp = port.expect.front();
    port.expect.pop_front();
    int flipped = 0;
    if (auto it = flip_kind_.find(exp.addr); it != flip_kind_.end()) {
      flipped = it->second;
      flip_kind_.erase(it);
    }
    const bool last = getBits(t.o_rd_rsp, p * RD_RSP_W, 1);
    const bool ecc_error = getBits(t.o_rd_rsp, p * RD_RSP_W + 1, 1);
    const bool bus_error = getBits(t.o_rd_rsp, p * RD_RSP_W + 2, 1);
    char text[160];
    if (flipped == 2) {
      // an uncorrectable word carries no usable data or response bit
      if (!ecc_error) fail("uncorrectable buffer word delivered without ecc_error");
    } else if (rsp_data != readData(exp.addr)) {
      std::snprintf(text, sizeof text, "port %d beat at 0x%010llx has wrong data", p,
                    static_cast<unsigned long long>(exp.addr));
      fail(text);
    }
    if (flipped != 2 && bus_error != isError(readResp(exp.addr))) {
      std::snprintf(text, sizeof text, "port %d beat at 0x%010llx bus_error %d", p,
                    static_cast<unsigned long long>(exp.addr), bus_error);
      fail(text);
    }
    if (flipped != 2 && ecc_error) fail("ecc_error on a word with at most one flipped bit");
    if (last != exp.last) fail("port " + std::to_string(p) + " last flag wrong");
    if (bus_error) ++rd_err_beats_[p];
    if (rd_held_[p].empty()) {
      fail("port " + std::to_string(p) + " beat with no burst issued for it");
    } else if (--rd_held_[p].front() == 0) {
      rd_held_[p].pop_front();
    }
    if (port.first_beat < 0) port.first_beat = now_;
    port.last_beat = now_;
    if (p == cfg_.side_port) side_beats_.push_back(now_);
    ++port.beats;
    ++rd_beats_;
    last_progress_ = now_;
  }

  // write commands and beats
  for (int q = 0; q < WR_PORTS; ++q) {
    WrPort& port = wr_[q];
    if (port.presenting && ((t.o_wr_req_ready >> q) & 1)) {
      const WrCmd& cmd = port.cur;
      for (int i = 0; i < cmd.beats; ++i) {
        const uint64_t addr = cmd.addr + static_cast<uint64_t>(i) * BEAT_BYTES;
        port.beats.push_back(WrBeat{cmd.data[i], cmd.strb[i], i + 1 == cmd.beats});
        shadow_[addr] = merge(shadowRead(addr), cmd.data[i], cmd.strb[i]);
      }
      wr_ranges_[cmd.addr] = cmd.addr + static_cast<uint64_t>(cmd.beats) * BEAT_BYTES;
      port.inflight.push_back(cmd);
      if (aw_pending_[q]++ == 0) aw_waiting_[q] = 0;
      port.presenting = false;
      ++accepted_;
      last_progress_ = now_;
    }
    if (!port.beats.empty() && ((t.o_wr_beat_ready >> q) & 1)) {
      port.beats.pop_front();
    }
  }

  // write responses to requesters
  const unsigned wr_rsp = t.o_wr_rsp_valid;
  if (wr_rsp & (wr_rsp - 1)) fail("write responses on two ports in one cycle");
  for (int q = 0; q < WR_PORTS; ++q) {
    if (!((wr_rsp >> q) & 1)) continue;
    WrPort& port = wr_[q];
    if (port.inflight.empty()) {
      fail("write response on port " + std::to_string(q) + " with nothing outstanding");
      continue;
    }
    const WrCmd cmd = port.inflight.front();
    port.inflight.pop_front();
    const uint64_t end = cmd.addr + static_cast<uint64_t>(cmd.beats) * BEAT_BYTES;
    bool exp_err = isError(writeResp(cmd.addr));
    for (uint64_t boundary = (cmd.addr / PAGE + 1) * PAGE; boundary < end; boundary += PAGE) {
      exp_err = exp_err || isError(writeResp(boundary));
    }
    if ((t.o_wr_rsp & 1) != exp_err) fail("write response bus_error wrong");
    if (exp_err) ++wr_err_rsp_[q];
    for (uint64_t addr = cmd.addr; addr < end; addr += BEAT_BYTES) {
      if (memRead(addr) != shadowRead(addr)) {
        char text[120];
        std::snprintf(text, sizeof text, "memory at 0x%010llx wrong at write response",
                      static_cast<unsigned long long>(addr));
        fail(text);
        break;
      }
    }
    wr_ranges_.erase(cmd.addr);
    ++wr_done_;
    last_progress_ = now_;
  }

  // AR channel
  const uint64_t ar_now = (static_cast<uint64_t>(t.o_araddr) << 12) |
                          (static_cast<uint64_t>(t.o_arlen) << 4) | t.o_arid;
  if (ar_wait_ && (!t.o_arvalid || ar_now != ar_prev_)) fail("AR changed before ARREADY");
  ar_wait_ = t.o_arvalid && !t.i_arready;
  ar_prev_ = ar_now;
  if (t.o_arvalid && t.i_arready) {
    const uint64_t addr = t.o_araddr;
    const int len = t.o_arlen + 1;
    const int id = t.o_arid;
    if (t.o_arsize != 4 || t.o_arburst != 1 || t.o_arcache != 3 || t.o_arprot != 0) {
      fail("AR attributes wrong");
    }
    if (addr % BEAT_BYTES) fail("AR address not aligned");
    if (len > RD_BURST_MAX) fail("AR burst longer than 16 beats");
    if (addr / PAGE != (addr + static_cast<uint64_t>(len) * BEAT_BYTES - 1) / PAGE) {
      fail("AR burst crosses 4 KiB");
    }
    if (rd_busy_[id]) fail("AR reuses an outstanding ID");
    rd_busy_[id] = true;
    const int port = readPort(addr);
    if (port >= RD_PORTS) {
      fail("AR outside every read port's span");
    } else {
      rd_held_[port].push_back(len);
      checkHeld(port);
    }
    const int span = cfg_.lat_max - cfg_.lat_min;
    rbursts_.push_back(RBurst{id, addr, len, 0, now_ + cfg_.lat_min + rng_.range(0, span), false});
    max_rd_out_ = std::max(max_rd_out_, static_cast<int>(rbursts_.size()));
    if (rbursts_.size() > RD_IDS) fail("more than 16 reads outstanding");
  }

  // R channel
  r_hold_ = false;
  if (r_burst_ >= 0) {
    if (t.o_rready) {
      RBurst& burst = rbursts_[r_burst_];
      const uint64_t addr = burst.addr + static_cast<uint64_t>(burst.sent) * BEAT_BYTES;
      burst.any_err = burst.any_err || isError(readResp(addr));
      if (cfg_.flip > 0 && rng_.chance(cfg_.flip) && !flip_kind_.count(addr) && flipSafe(addr)) {
        const int kind = rng_.chance(0.5) ? 1 : 2;
        flips_.push_back(Flip{now_ + 3, burst.id * RD_BURST_MAX + burst.sent, kind});
        flip_kind_[addr] = kind;
      }
      if (++burst.sent == burst.len) {
        if (burst.any_err) {
          ++err_expected_;
          ++err_total_;
        }
        rd_busy_[burst.id] = false;
        rbursts_.erase(rbursts_.begin() + r_burst_);
      }
      r_burst_ = -1;
    } else {
      r_hold_ = true;
    }
  }

  // AW channel
  const uint64_t aw_now = (static_cast<uint64_t>(t.o_awaddr) << 12) |
                          (static_cast<uint64_t>(t.o_awlen) << 4) | t.o_awid;
  if (aw_wait_ && (!t.o_awvalid || aw_now != aw_prev_)) fail("AW changed before AWREADY");
  aw_wait_ = t.o_awvalid && !t.i_awready;
  aw_prev_ = aw_now;
  if (t.o_awvalid && t.i_awready) {
    const uint64_t addr = t.o_awaddr;
    const int len = t.o_awlen + 1;
    const int id = t.o_awid;
    const uint64_t end = addr + static_cast<uint64_t>(len) * BEAT_BYTES;
    if (t.o_awsize != 4 || t.o_awburst != 1 || t.o_awcache != 3 || t.o_awprot != 0) {
      fail("AW attributes wrong");
    }
    if (addr % BEAT_BYTES) fail("AW address not aligned");
    if (len > WR_BURST_MAX) fail("AW burst longer than 64 beats");
    if (addr / PAGE != (end - 1) / PAGE) fail("AW burst crosses 4 KiB");
    if (id >= WR_IDS) fail("AW ID above 7");
    if (id < WR_IDS && wr_busy_[id]) fail("AW reuses an outstanding ID");
    // the burst must be exactly one 4 KiB piece of a command
    auto it = wr_ranges_.upper_bound(addr);
    if (it == wr_ranges_.begin()) {
      fail("AW outside every write command");
    } else {
      --it;
      const uint64_t piece_end = std::min(it->second, (addr / PAGE + 1) * PAGE);
      if (addr >= it->second || (addr != it->first && addr % PAGE) || end != piece_end) {
        fail("AW is not a 4 KiB piece of its command");
      }
    }
    if (id < WR_IDS) wr_busy_[id] = true;
    observeGrant(addr, end);
    wpending_.push_back(WBurst{id, addr, len, 0});
    ++wr_out_;
    max_wr_out_ = std::max(max_wr_out_, wr_out_);
    if (wr_out_ > WR_IDS) fail("more than 8 writes outstanding");
  }

  // W channel
  const Beat w_now = getBeat(t.o_wdata, 0);
  if (w_wait_ && (!t.o_wvalid || w_now != w_prev_)) fail("W changed before WREADY");
  w_wait_ = t.o_wvalid && !t.i_wready;
  w_prev_ = w_now;
  if (t.o_wvalid && t.i_wready) {
    WBurst* burst = nullptr;
    for (auto& pending : wpending_) {
      if (pending.got < pending.len) {
        burst = &pending;
        break;
      }
    }
    if (!burst) {
      fail("W beat ahead of its address");
    } else {
      const uint64_t addr = burst->addr + static_cast<uint64_t>(burst->got) * BEAT_BYTES;
      wmem_[addr] = merge(memRead(addr), w_now, t.o_wstrb);
      ++burst->got;
      if (t.o_wlast != (burst->got == burst->len)) fail("WLAST wrong");
      if (burst->got == burst->len) {
        const int span = cfg_.blat_max - cfg_.blat_min;
        bpend_.push_back(BPend{burst->id, now_ + cfg_.blat_min + rng_.range(0, span),
                               writeResp(burst->addr)});
      }
    }
    while (!wpending_.empty() && wpending_.front().got == wpending_.front().len) {
      wpending_.pop_front();
    }
  }

  // B channel
  b_hold_ = false;
  if (b_index_ >= 0) {
    if (t.o_bready) {
      const BPend done = bpend_[b_index_];
      if (isError(done.resp)) {
        ++err_expected_;
        ++err_total_;
      }
      if (done.id < WR_IDS) wr_busy_[done.id] = false;
      --wr_out_;
      bpend_.erase(bpend_.begin() + b_index_);
      b_index_ = -1;
    } else {
      b_hold_ = true;
    }
  }
}

// ============================================================================
// Run one test
// ============================================================================

bool Bench::run() {
  auto& t = *top_;
  std::size_t next_reset = 0;
  rst_n_ = false;
  reset_left_ = 4;
  long drain = -1;

  while (!failed_) {
    // reset sequencing
    const bool was_reset = !rst_n_;
    if (reset_left_ == 0 && next_reset < reset_points_.size() &&
        accepted_ >= reset_points_[next_reset]) {
      ++next_reset;
      reset_left_ = rng_.range(1, 5);
      ++resets_done_;
      resetModels();
    }
    if (reset_left_ > 0) {
      rst_n_ = false;
      --reset_left_;
    } else {
      rst_n_ = true;
      first_after_reset_ = was_reset;
    }
    first_cycle_ = first_after_reset_;

    drive();
    t.i_clk = 0;
    t.eval();
    if (cfg_.flip > 0 && rob_array_ < 0) {
      rob_array_ = pen_ram_find("u_rob");
      if (rob_array_ < 0) {
        fail("reorder buffer not found for bit flips");
        break;
      }
    }
    observe();
    t.i_clk = 1;
    t.eval();
    ++now_;

    if (ctx_->errorCount() > 0 || ctx_->gotError()) {
      fail("assertion failed in the design");
      break;
    }
    if (now_ > cfg_.max_cycles) {
      fail("cycle limit reached");
      break;
    }
    if (rst_n_ && workPending() && now_ - last_progress_ > WATCHDOG_CYCLES) {
      fail("watchdog: no progress");
      break;
    }
    if (rst_n_ && !workPending() && next_reset >= reset_points_.size()) {
      if (drain < 0) drain = now_;
      if (now_ - drain > 40) break;
    }
  }

  // final checks after drain
  if (!failed_) {
    t.i_clk = 0;
    t.eval();
    if (!t.o_idle) fail("o_idle low after every transaction completed");
    if (err_seen_ != err_expected_) {
      fail("bus error count " + std::to_string(err_seen_) + ", memory model gave " +
           std::to_string(err_expected_));
    }
    for (const auto& [addr, beat] : wmem_) {
      if (beat != shadowRead(addr)) {
        fail("stray or wrong write found at the end");
        break;
      }
    }
    for (const auto& [addr, beat] : shadow_) {
      if (beat != memRead(addr)) {
        fail("requested write missing at the end");
        break;
      }
    }
    if (ce_seen_ != ce_expected_ || ue_seen_ != ue_expected_) {
      fail("SEC-DED events " + std::to_string(ce_seen_) + " corrected and " +
           std::to_string(ue_seen_) + " uncorrectable, flips gave " +
           std::to_string(ce_expected_) + " and " + std::to_string(ue_expected_));
    }
    if (cfg_.flip > 0 && (ce_expected_ == 0 || ue_expected_ == 0)) {
      fail("no corrected or no uncorrectable flip was injected");
    }
    if (cfg_.need_rd_full && max_rd_out_ != RD_IDS) {
      fail("only " + std::to_string(max_rd_out_) + " reads were outstanding at most");
    }
    if (cfg_.need_side_cap && max_held_[cfg_.side_port] != RD_SIDE_IDS) {
      fail("side requester held " + std::to_string(max_held_[cfg_.side_port]) +
           " IDs at most, not its cap");
    }
    if (cfg_.need_rotation) {
      std::printf("  %s: write grants %ld %ld %ld, %ld under contention, at most %d passed over\n",
                  cfg_.name.c_str(), wr_grants_[0], wr_grants_[1], wr_grants_[2],
                  contended_grants_, max_aw_wait_);
      if (contended_grants_ < cfg_.wr_cmds) fail("write ports hardly contended");
    }
    if (cfg_.state_rd_err > 0 && rd_err_beats_[RDP_STATE] == 0) {
      fail("no error beat reached the state port");
    }
    if (cfg_.state_wr_err > 0 && wr_err_rsp_[WRP_STATE] == 0) {
      fail("no error response reached the state port");
    }
    if (cfg_.need_wr_full && max_wr_out_ != WR_IDS) {
      fail("only " + std::to_string(max_wr_out_) + " writes were outstanding at most");
    }
    if (cfg_.throughput) {
      const RdPort& port = rd_[RDP_DATA];
      const long window = port.last_beat - port.first_beat;
      rate_ = port.beats > 1 ? static_cast<double>(port.beats - 1) / static_cast<double>(window)
                             : 0.0;
      // The side requester's beats inside the window are bus time the data
      // path could not have used, so the target scales with what is left.
      long side_in_window = 0;
      for (long when : side_beats_) {
        if (when > port.first_beat && when <= port.last_beat) ++side_in_window;
      }
      const double side_share =
          window > 0 ? static_cast<double>(side_in_window) / static_cast<double>(window) : 0.0;
      const double target = THROUGHPUT_MIN * (1.0 - side_share);
      std::printf("  %s: %.3f beats a cycle over %ld beats, %d reads outstanding at most, "
                  "side requester %.3f beats a cycle, target %.3f\n",
                  cfg_.name.c_str(), rate_, port.beats, max_rd_out_, side_share, target);
      if (rate_ < target) fail("sustained read rate of the data path below its target");
      if (cfg_.side_port >= 0 && rd_[cfg_.side_port].beats == 0) {
        fail("side requester received no beat");
      }
    }
  }
  top_->final();
#if VM_COVERAGE
  ctx_->coveragep()->write(("coverage_" + cfg_.name + ".dat").c_str());
#endif
  std::printf("%s %s (seed %llu, %ld cycles, %ld read beats, %ld write commands, "
              "%ld error responses, %d resets, %ld flipped words)\n",
              failed_ ? "FAIL" : "PASS", cfg_.name.c_str(),
              static_cast<unsigned long long>(cfg_.seed), now_, rd_beats_, wr_done_, err_total_,
              resets_done_, flip_total_);
  return !failed_;
}

}  // namespace

// ============================================================================
// Test list
// ============================================================================

int main(int argc, char** argv) {
  std::vector<Config> tests;

  Config base;

  // The bit-flip registry resolves its arrays once a process, so the only
  // test that flips bits runs first.
  Config flips = base;
  flips.name = "rob_bit_flips";
  flips.seed = 3;
  flips.wr_mask = 0;
  flips.flip = 0.02;
  flips.rd_beats_max = 600;
  tests.push_back(flips);

  Config rd_single = base;
  rd_single.name = "rd_single_port";
  rd_single.seed = 1;
  rd_single.rd_mask = 0x8;
  rd_single.wr_mask = 0;
  rd_single.reorder = false;
  rd_single.rd_err = 0;
  rd_single.rd_cmds = 40;
  tests.push_back(rd_single);

  for (uint64_t seed : {11, 12, 13}) {
    Config test = base;
    test.name = "rd_random_" + std::to_string(seed);
    test.seed = seed;
    test.wr_mask = 0;
    tests.push_back(test);
  }

  for (uint64_t seed : {21, 22}) {
    Config test = base;
    test.name = "wr_random_" + std::to_string(seed);
    test.seed = seed;
    test.rd_mask = 0;
    test.wr_cmds = 150;
    tests.push_back(test);
  }

  for (uint64_t seed : {31, 32, 33}) {
    Config test = base;
    test.name = "mixed_random_" + std::to_string(seed);
    test.seed = seed;
    test.rd_err = 0.02;
    test.wr_err = 0.1;
    tests.push_back(test);
  }

  Config backpressure = base;
  backpressure.name = "rsp_backpressure";
  backpressure.seed = 41;
  backpressure.rsp_ready = 0.4;
  backpressure.ar_ready = 0.3;
  backpressure.aw_ready = 0.3;
  backpressure.w_ready = 0.3;
  backpressure.r_gap = 0.5;
  backpressure.b_gap = 0.5;
  backpressure.rd_beats_max = 600;
  tests.push_back(backpressure);

  Config wr_full = base;
  wr_full.name = "wr_outstanding";
  wr_full.seed = 51;
  wr_full.rd_mask = 0;
  wr_full.wr_cmds = 120;
  wr_full.blat_min = 150;
  wr_full.blat_max = 150;
  wr_full.aw_ready = 1.0;
  wr_full.w_ready = 1.0;
  wr_full.b_gap = 0;
  wr_full.cmd_gap = 0;
  wr_full.wr_err = 0;
  wr_full.need_wr_full = true;
  tests.push_back(wr_full);

  for (uint64_t seed : {61, 62}) {
    Config test = base;
    test.name = "reset_mid_traffic_" + std::to_string(seed);
    test.seed = seed;
    test.resets = 4;
    test.rd_beats_max = 600;
    tests.push_back(test);
  }

  Config rate = base;
  rate.name = "rd_throughput";
  rate.seed = 71;
  rate.rd_mask = 0x8;
  rate.wr_mask = 0;
  rate.rd_cmds = 8;
  rate.lat_min = 150;
  rate.lat_max = 150;
  rate.reorder = false;
  rate.r_gap = 0;
  rate.rd_err = 0;
  rate.cmd_gap = 0;
  rate.throughput = true;
  rate.need_rd_full = true;
  tests.push_back(rate);

  // A profile load whose response ready is held low, then throttled, must
  // not slow the data path beyond the bus time the load itself takes.
  Config side_hold = rate;
  side_hold.name = "rd_side_stalled";
  side_hold.seed = 72;
  side_hold.rd_mask = (1u << RDP_LOAD) | (1u << RDP_DATA);
  side_hold.need_rd_full = false;
  side_hold.side_port = RDP_LOAD;
  side_hold.side_cmds = 2;
  side_hold.side_hold = true;
  tests.push_back(side_hold);

  Config side_slow = side_hold;
  side_slow.name = "rd_side_throttled";
  side_slow.seed = 73;
  side_slow.side_cmds = 1;
  side_slow.side_hold = false;
  side_slow.side_ready = 0.125;
  tests.push_back(side_slow);

  // The state requester stalled with four IDs while the data path streams
  Config state_hold = side_hold;
  state_hold.name = "rd_state_stalled";
  state_hold.seed = 74;
  state_hold.rd_mask = (1u << RDP_STATE) | (1u << RDP_DATA);
  state_hold.side_port = RDP_STATE;
  state_hold.need_side_cap = true;
  tests.push_back(state_hold);

  Config state_slow = side_slow;
  state_slow.name = "rd_state_throttled";
  state_slow.seed = 75;
  state_slow.rd_mask = (1u << RDP_STATE) | (1u << RDP_DATA);
  state_slow.side_port = RDP_STATE;
  tests.push_back(state_slow);

  // Every requester at once, the state port throttled but never stalled
  for (uint64_t seed : {81, 82}) {
    Config test = base;
    test.name = "state_interleave_" + std::to_string(seed);
    test.seed = seed;
    test.side_port = RDP_STATE;
    test.side_cmds = 40;
    test.side_ready = 0.5;
    test.rd_beats_max = 600;
    tests.push_back(test);
  }

  // Three write ports that always present a command
  for (uint64_t seed : {91, 92}) {
    Config test = base;
    test.name = "wr_round_robin_" + std::to_string(seed);
    test.seed = seed;
    test.rd_mask = 0;
    test.wr_cmds = 100;
    test.cmd_gap = 0;
    test.blat_min = 20;
    test.blat_max = 40;
    test.b_in_order = true;
    test.need_rotation = true;
    tests.push_back(test);
  }

  // Error responses on the state ports, the other ports error free
  Config state_err = base;
  state_err.name = "state_errors";
  state_err.seed = 101;
  state_err.rd_err = 0;
  state_err.wr_err = 0;
  state_err.state_rd_err = 0.2;
  state_err.state_wr_err = 0.3;
  state_err.rd_beats_max = 600;
  tests.push_back(state_err);

  Config state_reset = base;
  state_reset.name = "state_reset_mid_traffic";
  state_reset.seed = 111;
  state_reset.rd_mask = (1u << RDP_STATE) | (1u << RDP_DATA) | (1u << RDP_DESC);
  state_reset.wr_mask = 0x7;
  state_reset.resets = 6;
  state_reset.state_rd_err = 0.05;
  state_reset.state_wr_err = 0.1;
  state_reset.rd_beats_max = 600;
  tests.push_back(state_reset);

  // Stop at the first failing test, for runs that only need a verdict
  const bool first_failure = std::find(argv + 1, argv + argc, std::string("+first_failure")) != argv + argc;
  int passed = 0;
  int failed = 0;
  for (const Config& cfg : tests) {
    Bench bench(cfg, argc, argv);
    const bool ok = bench.run();
    ok ? ++passed : ++failed;
    if (!ok && first_failure) {
      std::printf("stopped at the first failure\n");
      std::exit(1);
    }
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
