// ============================================================================
// tb_state.cpp : pen_state testbench, state image load and save
// ============================================================================

#include <algorithm>
#include <array>
#include <bitset>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "Vtb_state.h"
#include "verilated.h"

namespace {

// ============================================================================
// Formats of the interface specification, section 11, and of the units
// specification, sections 8.1 and 14
// ============================================================================

constexpr uint32_t MAGIC = 0x50454E53u;
constexpr int VERSION = 1;
constexpr int KIND_ELIM = 1;
constexpr int KIND_ERASURES = 2;
constexpr int HDR_BEATS = 4;
constexpr int BODY_MAX = 5121;
constexpr int IMAGE_BYTES = 86096;
constexpr int SEG_MAX = 16384;
constexpr int ORD_MAX = 4096;
constexpr int COLS = 128;
constexpr int OPC_DECODE = 2;
constexpr int OPC_RESUME = 5;
constexpr int PROF_BINARY = 1;
constexpr int PROF_RS = 2;
constexpr int QSLOT_NONE = 0;
constexpr int QSLOT_A = 1;
constexpr int QSLOT_B = 2;
constexpr int CMD_MAX = 4096;
constexpr int VAR_READS = 4;
constexpr uint64_t WATCHDOG = 400000;

using Beat = std::array<uint8_t, 16>;
using Vec = std::bitset<COLS>;

// ============================================================================
// GF(2^8) with polynomial 0x11D, for the RS tables of the save cases
// ============================================================================

uint8_t gf_mul(uint8_t a, uint8_t b) {
  unsigned product = 0;
  unsigned x = a;
  for (int bit = 0; bit < 8; ++bit) {
    if ((b >> bit) & 1u) product ^= x;
    x <<= 1;
    if (x & 0x100u) x ^= 0x11Du;
  }
  return uint8_t(product);
}

uint8_t gf_inv(uint8_t a) {
  for (unsigned x = 1; x < 256; ++x)
    if (gf_mul(a, uint8_t(x)) == 1) return uint8_t(x);
  return 0;
}

using RsTable = std::vector<std::vector<uint8_t>>;  // r rows of n bytes

// Table of an MDS code: H[i][j] = a^(i j) with a = 2, a Vandermonde matrix
// on the n distinct points a^j, so every r columns are independent
RsTable mds_table(int n, int r) {
  RsTable h(size_t(r), std::vector<uint8_t>(size_t(n), 0));
  for (int j = 0; j < n; ++j) {
    uint8_t point = 1;
    for (int e = 0; e < j; ++e) point = gf_mul(point, 2);
    uint8_t x = 1;
    for (int i = 0; i < r; ++i) {
      h[size_t(i)][size_t(j)] = x;
      x = gf_mul(x, point);
    }
  }
  return h;
}

// Rank of the columns of h named in cols, by Gauss-Jordan elimination
int gf_rank(const RsTable &h, const std::vector<int> &cols) {
  std::vector<std::vector<uint8_t>> a;
  for (const auto &row : h) {
    std::vector<uint8_t> sub;
    for (int c : cols) sub.push_back(row[size_t(c)]);
    a.push_back(sub);
  }
  int rank = 0;
  for (size_t c = 0; c < cols.size() && rank < int(a.size()); ++c) {
    int pivot = -1;
    for (int i = rank; i < int(a.size()); ++i)
      if (a[size_t(i)][c]) {
        pivot = i;
        break;
      }
    if (pivot < 0) continue;
    std::swap(a[size_t(pivot)], a[size_t(rank)]);
    uint8_t inv = gf_inv(a[size_t(rank)][c]);
    for (auto &x : a[size_t(rank)]) x = gf_mul(x, inv);
    for (int i = 0; i < int(a.size()); ++i) {
      if (i == rank || !a[size_t(i)][c]) continue;
      uint8_t f = a[size_t(i)][c];
      for (size_t k = 0; k < cols.size(); ++k) a[size_t(i)][k] ^= gf_mul(f, a[size_t(rank)][k]);
    }
    ++rank;
  }
  return rank;
}

// CRC-32 of the segment trailers: generator 0x00A00805, register preset to
// all ones, bits most significant first within each byte, no final inversion
uint32_t crc_update(uint32_t crc, const uint8_t *bytes, size_t len) {
  for (size_t i = 0; i < len; ++i) {
    for (int bit = 7; bit >= 0; --bit) {
      uint32_t feedback = (crc >> 31) ^ ((bytes[i] >> bit) & 1u);
      crc <<= 1;
      if (feedback) crc ^= 0x00A00805u;
    }
  }
  return crc;
}

Beat vec_beat(const Vec &v) {
  Beat b{};
  for (int i = 0; i < COLS; ++i)
    if (v.test(i)) b[i / 8] |= uint8_t(1u << (i % 8));
  return b;
}

Vec beat_vec(const Beat &b) {
  Vec v;
  for (int i = 0; i < COLS; ++i)
    if ((b[i / 8] >> (i % 8)) & 1u) v.set(i);
  return v;
}

void put_le(Beat *beats, int offset, uint64_t value, int bytes) {
  for (int i = 0; i < bytes; ++i) {
    int o = offset + i;
    beats[o / 16][o % 16] = uint8_t(value >> (8 * i));
  }
}

uint64_t get_le(const Beat *beats, int offset, int bytes) {
  uint64_t value = 0;
  for (int i = 0; i < bytes; ++i) {
    int o = offset + i;
    value |= uint64_t(beats[o / 16][o % 16]) << (8 * i);
  }
  return value;
}

// Variable state word of the units specification, section 8.1
struct VState {
  bool erased = false;
  bool resolved = false;
  bool inactive = false;
  bool zero_vec = false;
  uint32_t ordinal = 0;    // 14 bits
  uint32_t rec_index = 0;  // 14 bits

  uint32_t pack() const {
    return uint32_t(erased) << 31 | uint32_t(resolved) << 30 | uint32_t(inactive) << 29 |
           uint32_t(zero_vec) << 28 | (ordinal & 0x3FFFu) << 14 | (rec_index & 0x3FFFu);
  }
  static VState unpack(uint32_t w) {
    VState s;
    s.erased = (w >> 31) & 1u;
    s.resolved = (w >> 30) & 1u;
    s.inactive = (w >> 29) & 1u;
    s.zero_vec = (w >> 28) & 1u;
    s.ordinal = (w >> 14) & 0x3FFFu;
    s.rec_index = w & 0x3FFFu;
    return s;
  }
};

// Slot of an open variable: work slot pair and which one holds q
uint32_t slot_bits(int qslot, uint32_t ordinal) { return uint32_t(qslot) << 12 | (ordinal & 0xFFFu); }

// Body entry word: index, slot bits, reserved
uint32_t entry_word(uint32_t index, uint32_t slot) { return (index & 0x3FFFu) | (slot & 0x3FFFu) << 14; }

// ============================================================================
// State images written from the specification
// ============================================================================

struct Header {
  uint32_t magic = MAGIC;
  int version = VERSION;
  int kind = KIND_ELIM;
  int profile = 0;
  bool trailers = false;
  bool restore_parity = false;
  uint32_t generation = 1;
  uint32_t identity = 0;
  int n = 0;
  int k = 0;
  uint32_t seg_size = 0;
  uint32_t stride = 0;
  uint64_t block_base = 0;
  uint64_t scratch_base = 0;
  int erased = 0;
  int open = 0;
  int invalid = 0;
  int inactivations = 0;
  int free_columns = 0;
  int body_beats = 0;
  uint32_t crc = 0;
};

void write_header(Beat *hdr, const Header &h) {
  for (int i = 0; i < HDR_BEATS; ++i) hdr[i].fill(0);
  put_le(hdr, 0x00, h.magic, 4);
  put_le(hdr, 0x04, uint32_t(h.version & 0xFF) | uint32_t(h.kind & 0xFF) << 8 |
                        uint32_t(h.profile & 3) << 16 | uint32_t(h.trailers) << 24 |
                        uint32_t(h.restore_parity) << 25,
         4);
  put_le(hdr, 0x08, h.generation, 4);
  put_le(hdr, 0x0C, h.identity, 4);
  put_le(hdr, 0x10, uint32_t(h.n & 0xFFFF) | uint32_t(h.k & 0xFFFF) << 16, 4);
  put_le(hdr, 0x14, h.seg_size & 0x1FFFFu, 4);
  put_le(hdr, 0x18, h.stride & 0xFFFFFFu, 4);
  put_le(hdr, 0x20, h.block_base & 0xFFFFFFFFFFull, 5);
  put_le(hdr, 0x28, h.scratch_base & 0xFFFFFFFFFFull, 5);
  put_le(hdr, 0x30, uint32_t(h.erased & 0xFFFF) | uint32_t(h.open & 0xFFFF) << 16, 4);
  put_le(hdr, 0x34, uint32_t(h.invalid & 0xFFFF) | uint32_t(h.inactivations & 0xFF) << 16 |
                        uint32_t(h.free_columns & 0xFF) << 24,
         4);
  put_le(hdr, 0x38, uint32_t(h.body_beats & 0xFFFF), 4);
  put_le(hdr, 0x3C, h.crc, 4);
}

Header read_header(const Beat *hdr) {
  Header h;
  h.magic = uint32_t(get_le(hdr, 0x00, 4));
  uint32_t w = uint32_t(get_le(hdr, 0x04, 4));
  h.version = w & 0xFF;
  h.kind = (w >> 8) & 0xFF;
  h.profile = (w >> 16) & 3;
  h.trailers = (w >> 24) & 1;
  h.restore_parity = (w >> 25) & 1;
  h.generation = uint32_t(get_le(hdr, 0x08, 4));
  h.identity = uint32_t(get_le(hdr, 0x0C, 4));
  w = uint32_t(get_le(hdr, 0x10, 4));
  h.n = w & 0xFFFF;
  h.k = w >> 16;
  h.seg_size = uint32_t(get_le(hdr, 0x14, 4)) & 0x1FFFFu;
  h.stride = uint32_t(get_le(hdr, 0x18, 4)) & 0xFFFFFFu;
  h.block_base = get_le(hdr, 0x20, 5);
  h.scratch_base = get_le(hdr, 0x28, 5);
  w = uint32_t(get_le(hdr, 0x30, 4));
  h.erased = w & 0xFFFF;
  h.open = w >> 16;
  w = uint32_t(get_le(hdr, 0x34, 4));
  h.invalid = w & 0xFFFF;
  h.inactivations = (w >> 16) & 0xFF;
  h.free_columns = w >> 24;
  h.body_beats = uint32_t(get_le(hdr, 0x38, 4)) & 0xFFFF;
  h.crc = uint32_t(get_le(hdr, 0x3C, 4));
  return h;
}

// CRC of an image: bitmaps and body, then the header with its CRC field zero
uint32_t image_crc(const std::vector<Beat> &image) {
  uint32_t crc = 0xFFFFFFFFu;
  for (size_t i = HDR_BEATS; i < image.size(); ++i) crc = crc_update(crc, image[i].data(), 16);
  std::vector<Beat> hdr(image.begin(), image.begin() + HDR_BEATS);
  put_le(hdr.data(), 0x3C, 0, 4);
  for (const auto &b : hdr) crc = crc_update(crc, b.data(), 16);
  return crc;
}

struct OpenVar {
  uint32_t index = 0;
  uint32_t slot = 0;  // slot bits of the entry
  Vec vec;
};

// Content of an image as the harness writes or expects it
struct ImageSpec {
  Header h;
  std::vector<bool> invalid;
  std::vector<bool> open;
  Vec free;
  std::vector<OpenVar> opens;  // ELIM body, in index order
};

int bitmap_beats(int n) { return (n + 127) / 128; }

int body_beats_for(int u) { return 1 + u + (u + 3) / 4; }

std::vector<Beat> encode_image(ImageSpec &spec, bool set_counts = true) {
  const int w = bitmap_beats(spec.h.n);
  std::vector<Beat> image(size_t(HDR_BEATS + 2 * w), Beat{});
  int invalid = 0, open = 0;
  for (int v = 0; v < spec.h.n; ++v) {
    if (spec.invalid[size_t(v)]) {
      image[size_t(HDR_BEATS + v / 128)][(v % 128) / 8] |= uint8_t(1u << (v % 8));
      ++invalid;
    }
    if (spec.open[size_t(v)]) {
      image[size_t(HDR_BEATS + w + v / 128)][(v % 128) / 8] |= uint8_t(1u << (v % 8));
      ++open;
    }
  }
  if (spec.h.kind == KIND_ELIM) {
    image.push_back(vec_beat(spec.free));
    for (size_t g = 0; g < spec.opens.size(); g += 4) {
      Beat entries{};
      size_t count = std::min<size_t>(4, spec.opens.size() - g);
      for (size_t j = 0; j < count; ++j)
        put_le(&entries, int(4 * j), entry_word(spec.opens[g + j].index, spec.opens[g + j].slot), 4);
      image.push_back(entries);
      for (size_t j = 0; j < count; ++j) image.push_back(vec_beat(spec.opens[g + j].vec));
    }
  }
  if (set_counts) {
    spec.h.invalid = invalid;
    spec.h.open = open;
    spec.h.free_columns = int(spec.free.count());
    spec.h.body_beats = int(image.size()) - HDR_BEATS - 2 * w;
  }
  write_header(image.data(), spec.h);
  spec.h.crc = image_crc(image);
  put_le(image.data(), 0x3C, spec.h.crc, 4);
  return image;
}

// Recomputes the CRC of an image changed after encoding
void reseal(std::vector<Beat> &image) { put_le(image.data(), 0x3C, image_crc(image), 4); }

Beat gen_beat(uint32_t generation, uint32_t crc) {
  Beat b{};
  put_le(&b, 0, generation, 4);
  put_le(&b, 4, crc, 4);
  return b;
}

// ============================================================================
// Job and models of the neighbour units
// ============================================================================

struct Job {
  int opcode = OPC_DECODE;
  int profile = 0;
  bool trailers = false;
  bool restore_parity = false;
  uint32_t seg_size = 1024;
  uint32_t stride = 1040;
  uint64_t block_base = 0;
  uint64_t scratch_base = 0;
  uint64_t state_in = 0;
  uint64_t state_out = 0;
  int kind = PROF_BINARY;
  int n = 0;
  int k = 0;
  int m = 0;
  uint32_t identity = 0;
};

// pen_dense as seen by a save: pivot rows in reduced echelon form
struct Dense {
  Vec pivots;
  std::array<Vec, COLS> rows{};
  Vec free;

  Vec reduce(const Vec &v, bool *touched) const {
    Vec r = v;
    *touched = (v & pivots).any();
    for (int c = 0; c < COLS; ++c)
      if (pivots.test(c) && v.test(c)) r ^= rows[size_t(c)];
    return r;
  }
};

// Readiness and latency of the neighbours, in percent and cycles
struct Knobs {
  int rd_req_pct = 80;
  int rd_rsp_pct = 85;
  int rd_lat_min = 3;
  int rd_lat_max = 40;
  int rd_long_pct = 5;  // chance of a 150-cycle latency
  int wr_req_pct = 80;
  int wr_beat_pct = 85;
  int wr_lat_min = 2;
  int wr_lat_max = 30;
  int vs_pct = 85;
  int var_pct = 85;
  int vw_pct = 85;
  int vr_pct = 85;
  int red_pct = 85;
};

// Faults of one operation
struct Faults {
  int rd_error_beat = -1;  // beat of the operation, counted from 0
  bool rd_error_ecc = false;
  int var_ecc_rsp = -1;  // variable state response of the operation
  int vr_ecc_rsp = -1;   // vector response of the operation
  int wr_error_cmd = -1;  // write command of the operation
  int64_t abort_cycle = -1;  // cycle of the operation at which i_abort rises
  int64_t reset_cycle = -1;  // cycle of the operation at which reset starts
  int reset_cycles = 2;
};

enum class Op { LOAD, SAVE, CLEAR };

struct Result {
  bool done = false;
  bool bad = false;
  bool bus_error = false;
  bool ecc_error = false;
  uint64_t cycles = 0;
  bool reset_hit = false;
  bool fault_seen = false;
};

// ============================================================================
// Bench
// ============================================================================

class Bench {
 public:
  explicit Bench(VerilatedContext *ctx) : top_(new Vtb_state(ctx)), ctx_(ctx) {
    vstate_.assign(SEG_MAX, 0);
    vecs_.assign(ORD_MAX, Vec());
  }

  std::mt19937_64 rng;
  Knobs knobs;
  Faults faults;
  Job job;
  Dense dense;
  std::vector<uint32_t> vstate_;  // pen_peel variable state
  std::vector<Vec> vecs_;         // pen_inact vectors
  std::vector<std::string> errors;

  // what the last operation did at the ports
  std::vector<std::pair<uint64_t, int>> reads;  // accepted read commands
  struct WriteRec {
    uint64_t addr;
    int beats;
    uint64_t accept_cycle;
    uint64_t rsp_cycle = 0;
    bool responded = false;
    bool error = false;
  };
  std::vector<WriteRec> writes;
  std::set<uint32_t> vs_written;
  std::set<uint32_t> vw_written;
  uint64_t cycle = 0;
  int var_rsp_count = 0;
  int vr_rsp_count = 0;
  int rd_beat_count = 0;
  int wr_cmd_count = 0;

  // RS inversion presented before a save
  bool rs_ran = false;
  bool rs_ok = false;
  bool rs_stale_ok = false;

  void fail(const std::string &what) {
    if (errors.size() < 12) errors.push_back(what);
  }

  int pct() { return int(rng() % 100); }

  // ------------------------------------------------------------------------
  // Memory
  // ------------------------------------------------------------------------

  Beat mem_read(uint64_t addr) const {
    auto it = mem_.find(addr >> 4);
    if (it != mem_.end()) return it->second;
    Beat b;
    uint64_t x = (addr >> 4) * 0x9E3779B97F4A7C15ull;
    for (int i = 0; i < 16; ++i) {
      x ^= x >> 29;
      x *= 0xBF58476D1CE4E5B9ull;
      b[size_t(i)] = uint8_t(x >> 56);
    }
    return b;
  }
  void mem_write(uint64_t addr, const Beat &b) { mem_[addr >> 4] = b; }
  void mem_write(uint64_t addr, const std::vector<Beat> &beats) {
    for (size_t i = 0; i < beats.size(); ++i) mem_write(addr + 16 * i, beats[i]);
  }
  bool mem_has(uint64_t addr) const { return mem_.count(addr >> 4) != 0; }
  void mem_clear() { mem_.clear(); }

  // ------------------------------------------------------------------------
  // Reset and clock
  // ------------------------------------------------------------------------

  void reset(int cycles) {
    top_->i_rst_n = 0;
    top_->i_peel_start = 0;
    top_->i_gfinv_done = 0;
    top_->i_gfinv_ok = 0;
    top_->i_load = 0;
    top_->i_save = 0;
    top_->i_clear = 0;
    top_->i_abort = 0;
    forget();
    for (int i = 0; i < cycles; ++i) step();
    top_->i_rst_n = 1;
  }

  // The memory side and the neighbours are reset with the unit, so nothing
  // issued before a reset is answered after it
  void forget() {
    rd_cmds_.clear();
    rd_cur_valid_ = false;
    wr_cmds_.clear();
    wr_rsps_.clear();
    var_rsps_.clear();
    vr_rsps_.clear();
    red_rsps_.clear();
    wr_gap_check_ = false;
  }

  void drive_job() {
    top_->i_opcode = uint8_t(job.opcode);
    top_->i_profile = uint8_t(job.profile);
    top_->i_trailers = job.trailers;
    top_->i_restore_parity = job.restore_parity;
    top_->i_seg_size = job.seg_size;
    top_->i_stride = job.stride;
    top_->i_block_base = job.block_base;
    top_->i_scratch_base = job.scratch_base;
    top_->i_state_in = job.state_in;
    top_->i_state_out = job.state_out;
    top_->i_kind = uint8_t(job.kind);
    top_->i_n = uint16_t(job.n);
    top_->i_k = uint16_t(job.k);
    top_->i_m = uint16_t(job.m);
    top_->i_identity = job.identity;
    set_wide(top_->i_free, vec_beat(dense.free));
  }

  static void set_wide(VlWide<4> &w, const Beat &b) {
    for (int i = 0; i < 4; ++i)
      w[i] = uint32_t(b[size_t(4 * i)]) | uint32_t(b[size_t(4 * i + 1)]) << 8 |
             uint32_t(b[size_t(4 * i + 2)]) << 16 | uint32_t(b[size_t(4 * i + 3)]) << 24;
  }
  static Beat get_wide(const VlWide<4> &w) {
    Beat b;
    for (int i = 0; i < 16; ++i) b[size_t(i)] = uint8_t(w[i / 4] >> (8 * (i % 4)));
    return b;
  }

  // One clock cycle with every port model
  void step();

  // Runs one operation from its start pulse to o_done, with the faults set
  Result run(Op op, int save_kind = 0, int save_erased = 0, int save_inact = 0, int source = 0);

  Vtb_state *top() { return top_.get(); }

 private:
  std::unique_ptr<Vtb_state> top_;
  VerilatedContext *ctx_;
  std::unordered_map<uint64_t, Beat> mem_;

  // read port
  struct RdCmd {
    uint64_t addr;
    int beats;
    int sent;
    uint64_t due;
  };
  std::deque<RdCmd> rd_cmds_;
  bool rd_cur_valid_ = false;
  Beat rd_cur_data_{};
  bool rd_cur_bus_ = false;
  bool rd_cur_ecc_ = false;
  bool rd_cur_last_ = false;

  // write port
  struct WrCmd {
    uint64_t addr;
    int beats;
    std::vector<Beat> data;
    size_t rec;
  };
  std::deque<WrCmd> wr_cmds_;
  struct WrRsp {
    WrCmd cmd;
    uint64_t due;
    bool error;
  };
  std::deque<WrRsp> wr_rsps_;
  bool wr_gap_check_ = false;

  // neighbour responses: due cycle and payload
  struct VarRsp {
    uint64_t due;
    uint32_t word;
    bool ecc;
  };
  std::deque<VarRsp> var_rsps_;
  struct VecRsp {
    uint64_t due;
    Vec vec;
    bool ecc;
    bool touched;
  };
  std::deque<VecRsp> vr_rsps_;
  std::deque<VecRsp> red_rsps_;
  uint64_t var_last_due_ = 0;

  int errors_seen_ = 0;

  // requests to pen_peel, pen_inact and pen_dense offered and not taken in
  // the last step, with their fields
  struct Offer {
    bool held = false;
    std::vector<uint8_t> fields;
  };
  Offer vs_offer_, var_offer_, vw_offer_, vr_offer_, red_offer_;
  void hold_check(Offer &offer, const char *port, bool valid, bool taken, std::vector<uint8_t> fields) {
    if (offer.held && (!valid || fields != offer.fields)) fail(std::string(port) + " request withdrawn or changed");
    offer.held = valid && !taken;
    offer.fields = std::move(fields);
  }
  static std::vector<uint8_t> fields_of(std::initializer_list<uint32_t> words, const Beat &wide = Beat{}) {
    std::vector<uint8_t> f(wide.begin(), wide.end());
    for (uint32_t w : words)
      for (int b = 0; b < 4; ++b) f.push_back(uint8_t(w >> (8 * b)));
    return f;
  }

  // events of the last step
  bool fault_now_ = false;
  bool step_rd_req_valid_ = false;
  bool step_wr_req_valid_ = false;
};

void Bench::step() {
  auto *t = top_.get();
  const bool in_reset = !t->i_rst_n;

  // read responses hold until taken
  if (!rd_cur_valid_ && !in_reset && !rd_cmds_.empty() && rd_cmds_.front().due <= cycle &&
      pct() < knobs.rd_rsp_pct) {
    RdCmd &c = rd_cmds_.front();
    rd_cur_data_ = mem_read(c.addr + 16ull * uint64_t(c.sent));
    rd_cur_bus_ = (rd_beat_count == faults.rd_error_beat) && !faults.rd_error_ecc;
    rd_cur_ecc_ = (rd_beat_count == faults.rd_error_beat) && faults.rd_error_ecc;
    rd_cur_last_ = (c.sent + 1 == c.beats);
    rd_cur_valid_ = true;
  }
  t->i_rd_rsp_valid = rd_cur_valid_;
  set_wide(t->i_rd_rsp_data, rd_cur_data_);
  t->i_rd_rsp_bus_error = rd_cur_bus_;
  t->i_rd_rsp_ecc_error = rd_cur_ecc_;
  t->i_rd_rsp_last = rd_cur_last_;
  t->i_rd_req_ready = !in_reset && pct() < knobs.rd_req_pct;

  // write port: beats are taken only for an accepted command
  t->i_wr_req_ready = !in_reset && pct() < knobs.wr_req_pct;
  t->i_wr_beat_ready = !in_reset && !wr_cmds_.empty() && pct() < knobs.wr_beat_pct;
  bool wr_rsp = !in_reset && !wr_rsps_.empty() && wr_rsps_.front().due <= cycle;
  t->i_wr_rsp_valid = wr_rsp;
  t->i_wr_rsp_bus_error = wr_rsp && wr_rsps_.front().error;

  // pen_peel, pen_inact and pen_dense
  t->i_vs_wr_ready = !in_reset && pct() < knobs.vs_pct;
  t->i_var_req_ready = !in_reset && pct() < knobs.var_pct;
  bool var_rsp = !var_rsps_.empty() && var_rsps_.front().due == cycle;
  t->i_var_rsp_valid = var_rsp;
  t->i_var_rsp = var_rsp ? var_rsps_.front().word : 0;
  t->i_var_rsp_ecc = var_rsp && var_rsps_.front().ecc;
  t->i_vw_ready = !in_reset && pct() < knobs.vw_pct;
  t->i_vr_ready = !in_reset && pct() < knobs.vr_pct;
  bool vr_rsp = !vr_rsps_.empty() && vr_rsps_.front().due == cycle;
  t->i_vr_rsp_valid = vr_rsp;
  set_wide(t->i_vr_rsp, vr_rsp ? vec_beat(vr_rsps_.front().vec) : Beat{});
  t->i_vr_rsp_ecc = vr_rsp && vr_rsps_.front().ecc;
  t->i_red_ready = !in_reset && pct() < knobs.red_pct;
  bool red_rsp = !red_rsps_.empty() && red_rsps_.front().due == cycle;
  t->i_red_rsp_valid = red_rsp;
  set_wide(t->i_red_rsp, red_rsp ? vec_beat(red_rsps_.front().vec) : Beat{});
  t->i_red_touched = red_rsp && red_rsps_.front().touched;

  t->i_clk = 0;
  t->eval();

  // handshakes of this cycle
  bool rd_req = t->o_rd_req_valid && t->i_rd_req_ready;
  bool rd_take = t->i_rd_rsp_valid && t->o_rd_rsp_ready;
  bool wr_req = t->o_wr_req_valid && t->i_wr_req_ready;
  bool wr_beat = t->o_wr_beat_valid && t->i_wr_beat_ready;
  bool vs = t->o_vs_wr_valid && t->i_vs_wr_ready;
  bool var_req = t->o_var_req_valid && t->i_var_req_ready;
  bool vw = t->o_vw_valid && t->i_vw_ready;
  bool vr = t->o_vr_valid && t->i_vr_ready;
  bool red = t->o_red_valid && t->i_red_ready;

  if (in_reset) {
    for (Offer *o : {&vs_offer_, &var_offer_, &vw_offer_, &vr_offer_, &red_offer_}) o->held = false;
  } else {
    hold_check(vs_offer_, "variable state write", t->o_vs_wr_valid, vs,
               fields_of({uint32_t(t->o_vs_wr_index), uint32_t(t->o_vs_wr)}));
    hold_check(var_offer_, "variable state read", t->o_var_req_valid, var_req,
               fields_of({uint32_t(t->o_var_req)}));
    hold_check(vw_offer_, "vector write", t->o_vw_valid, vw,
               fields_of({uint32_t(t->o_vw_ordinal)}, get_wide(t->o_vw_vec)));
    hold_check(vr_offer_, "vector read", t->o_vr_valid, vr, fields_of({uint32_t(t->o_vr_ordinal)}));
    hold_check(red_offer_, "reduction", t->o_red_valid, red, fields_of({}, get_wide(t->o_red_vec)));
  }

  step_rd_req_valid_ = t->o_rd_req_valid;
  step_wr_req_valid_ = t->o_wr_req_valid;
  fault_now_ = (rd_take && (t->i_rd_rsp_bus_error || t->i_rd_rsp_ecc_error)) ||
               (var_rsp && t->i_var_rsp_ecc) || (vr_rsp && t->i_vr_rsp_ecc) ||
               (wr_rsp && t->i_wr_rsp_bus_error) ||
               (t->i_abort && !in_reset && !t->i_load && !t->i_clear);

  if (!in_reset) {
    if (rd_req) {
      int lat = knobs.rd_lat_min + int(rng() % uint64_t(knobs.rd_lat_max - knobs.rd_lat_min + 1));
      if (pct() < knobs.rd_long_pct) lat = 150;
      rd_cmds_.push_back({t->o_rd_req_addr, int(t->o_rd_req_beats), 0, cycle + uint64_t(lat)});
      reads.emplace_back(t->o_rd_req_addr, int(t->o_rd_req_beats));
      if (t->o_rd_req_beats == 0 || t->o_rd_req_beats > 4097) fail("read command of bad length");
      if (t->o_rd_req_addr & 15) fail("unaligned read command");
    }
    if (rd_take) {
      RdCmd &c = rd_cmds_.front();
      ++rd_beat_count;
      rd_cur_valid_ = false;
      if (++c.sent == c.beats) rd_cmds_.pop_front();
    }

    // a command's beats follow it without a gap
    if (wr_gap_check_ && !t->o_wr_beat_valid) fail("gap in the beats of a write command");
    if (wr_beat) {
      WrCmd &c = wr_cmds_.front();
      c.data.push_back(get_wide(t->o_wr_beat_data));
      if (t->o_wr_beat_strb != 0xFFFF) fail("write beat without every strobe");
      if (bool(t->o_wr_beat_last) != (int(c.data.size()) == c.beats)) fail("wrong last flag");
      if (int(c.data.size()) == c.beats) {
        int lat = knobs.wr_lat_min + int(rng() % uint64_t(knobs.wr_lat_max - knobs.wr_lat_min + 1));
        uint64_t due = std::max<uint64_t>(cycle + uint64_t(lat),
                                          wr_rsps_.empty() ? 0 : wr_rsps_.back().due + 1);
        bool error = int(c.rec) == faults.wr_error_cmd;
        wr_rsps_.push_back({c, due, error});
        wr_cmds_.pop_front();
      }
    }
    if (wr_req) {
      WrCmd c{t->o_wr_req_addr, int(t->o_wr_req_beats), {}, writes.size()};
      if (c.beats == 0 || c.beats > 64) fail("write command of bad length");
      if (c.addr & 15) fail("unaligned write command");
      if (!wr_cmds_.empty()) fail("write command before the beats of the one before");
      wr_cmds_.push_back(c);
      writes.push_back({c.addr, c.beats, cycle});
      ++wr_cmd_count;
    }
    if (wr_rsp) {
      const WrRsp &r = wr_rsps_.front();
      writes[r.cmd.rec].responded = true;
      writes[r.cmd.rec].rsp_cycle = cycle;
      writes[r.cmd.rec].error = r.error;
      if (!r.error)
        for (size_t i = 0; i < r.cmd.data.size(); ++i) mem_write(r.cmd.addr + 16 * i, r.cmd.data[i]);
      wr_rsps_.pop_front();
    }

    if (vs) {
      uint32_t index = t->o_vs_wr_index;
      vstate_[index] = t->o_vs_wr;
      vs_written.insert(index);
    }
    if (var_req) {
      uint32_t index = t->o_var_req;
      uint64_t due = std::max<uint64_t>(cycle + 2 + rng() % 2, var_last_due_ + 1);
      var_last_due_ = due;
      bool ecc = var_rsp_count + int(var_rsps_.size()) == faults.var_ecc_rsp;
      var_rsps_.push_back({due, vstate_[index], ecc});
      if (int(var_rsps_.size()) > VAR_READS) fail("more than four variable state reads outstanding");
    }
    if (var_rsp) {
      var_rsps_.pop_front();
      ++var_rsp_count;
    }
    if (vw) {
      uint32_t ordinal = t->o_vw_ordinal;
      vecs_[ordinal] = beat_vec(get_wide(t->o_vw_vec));
      vw_written.insert(ordinal);
    }
    if (vr) {
      bool ecc = vr_rsp_count + int(vr_rsps_.size()) == faults.vr_ecc_rsp;
      vr_rsps_.push_back({cycle + 2, vecs_[t->o_vr_ordinal], ecc, false});
    }
    if (vr_rsp) {
      vr_rsps_.pop_front();
      ++vr_rsp_count;
    }
    if (red) {
      bool touched = false;
      Vec r = dense.reduce(beat_vec(get_wide(t->o_red_vec)), &touched);
      red_rsps_.push_back({cycle + 1, r, false, touched});
    }
    if (red_rsp) red_rsps_.pop_front();
  }

  t->i_clk = 1;
  t->eval();
  ctx_->timeInc(1);
  ++cycle;
  if (ctx_->errorCount() > errors_seen_ || ctx_->gotError()) {
    errors_seen_ = ctx_->errorCount();
    ctx_->gotError(false);
    fail("assertion failed in the design at cycle " + std::to_string(cycle));
  }

  // from the cycle after a command is taken its beats must flow
  wr_gap_check_ = !wr_cmds_.empty();
}

Result Bench::run(Op op, int save_kind, int save_erased, int save_inact, int source) {
  auto *t = top_.get();
  Result res;
  reads.clear();
  writes.clear();
  vs_written.clear();
  vw_written.clear();
  var_rsp_count = 0;
  vr_rsp_count = 0;
  rd_beat_count = 0;
  wr_cmd_count = 0;
  drive_job();

  // an inversion of an earlier job, the structure phase of this one and its
  // inversion, if it has one
  if (op == Op::SAVE) {
    t->i_gfinv_done = 1;
    t->i_gfinv_ok = rs_stale_ok;
    step();
    t->i_gfinv_done = 0;
    t->i_gfinv_ok = 0;
    t->i_peel_start = 1;
    step();
    t->i_peel_start = 0;
    step();
    if (rs_ran) {
      t->i_gfinv_done = 1;
      t->i_gfinv_ok = rs_ok;
      step();
      t->i_gfinv_done = 0;
      t->i_gfinv_ok = 0;
    }
    step();
  }
  t->i_save_kind = uint8_t(save_kind);
  t->i_save_erased = uint16_t(save_erased);
  t->i_save_inact = uint8_t(save_inact);
  t->i_save_source = uint8_t(source);
  t->i_load = op == Op::LOAD;
  t->i_save = op == Op::SAVE;
  t->i_clear = op == Op::CLEAR;
  const uint64_t start = cycle;
  int dones = 0;
  bool fault_seen = false;
  size_t rd_allowed = 0;
  size_t wr_allowed = 0;
  while (cycle - start < WATCHDOG) {
    const int64_t rel = int64_t(cycle - start);
    if (rel == faults.reset_cycle) {
      res.reset_hit = true;
      return res;
    }
    if (faults.abort_cycle >= 0 && rel >= faults.abort_cycle) t->i_abort = 1;
    const size_t reads_before = reads.size();
    const size_t writes_before = writes.size();
    step();
    t->i_load = 0;
    t->i_save = 0;
    t->i_clear = 0;

    // after a stop only a request that was already presented may be taken
    if (!fault_seen && fault_now_) {
      fault_seen = true;
      rd_allowed = reads_before + (step_rd_req_valid_ ? 1 : 0);
      wr_allowed = writes_before + (step_wr_req_valid_ ? 1 : 0);
    }
    if (fault_seen && reads.size() > rd_allowed) fail("read request issued after a stop");
    if (fault_seen && writes.size() > wr_allowed) fail("write command issued after a stop");

    if (t->o_done) {
      ++dones;
      res.done = true;
      res.bad = t->o_bad;
      res.bus_error = t->o_bus_error;
      res.ecc_error = t->o_ecc_error;
      res.cycles = cycle - start;
      t->i_abort = 0;
      // nothing of the operation is left at the ports
      for (int i = 0; i < 8; ++i) {
        step();
        if (t->o_done) ++dones;
      }
      if (!rd_cmds_.empty() || rd_cur_valid_) fail("done with read beats outstanding");
      if (!wr_cmds_.empty() || !wr_rsps_.empty()) fail("done with writes outstanding");
      if (!var_rsps_.empty() || !vr_rsps_.empty() || !red_rsps_.empty())
        fail("done with neighbour reads outstanding");
      if (dones != 1) fail("done pulsed " + std::to_string(dones) + " times");
      res.fault_seen = fault_seen;
      return res;
    }
  }
  fail("watchdog: no done within " + std::to_string(WATCHDOG) + " cycles");
  t->i_abort = 0;
  return res;
}

// ============================================================================
// Scenario builders
// ============================================================================

// Logical content of a state with its image fields and job
struct Scenario {
  Job job;
  ImageSpec spec;
};

// Random ELIM or ERASURES image for a load
Scenario make_image(std::mt19937_64 &rng, int n, int kind, int opens_wanted) {
  Scenario s;
  Job &j = s.job;
  j.opcode = OPC_RESUME;
  j.profile = int(rng() % 4);
  j.trailers = rng() & 1;
  j.restore_parity = rng() & 1;
  j.seg_size = 16u * (1 + uint32_t(rng() % 64));
  j.stride = j.seg_size + (j.trailers ? 16u : 0u) + 16u * uint32_t(rng() % 3);
  j.block_base = (uint64_t(rng() % 0x1000) << 24) | 0x10000000000ull / 2;
  j.block_base &= 0xFFFFFFFFF0ull;
  j.scratch_base = (0x2000000000ull + (uint64_t(rng() % 0x100000) << 8)) & 0xFFFFFFFFF0ull;
  j.state_in = 0x4000000000ull + (uint64_t(rng() % 0x1000) << 4);
  j.state_out = 0x6000000000ull + (uint64_t(rng() % 0x1000) << 4);
  j.kind = (kind == KIND_ELIM || (rng() & 1)) ? PROF_BINARY : PROF_RS;
  j.n = n;
  j.k = std::max(1, n / 2 + int(rng() % uint64_t(n / 4 + 1)) - n / 8);
  if (j.k >= n) j.k = n - 1;
  j.m = n - j.k;
  j.identity = uint32_t(rng());

  ImageSpec &sp = s.spec;
  Header &h = sp.h;
  h.kind = kind;
  h.profile = j.profile;
  h.trailers = j.trailers;
  h.restore_parity = j.restore_parity;
  h.generation = uint32_t(rng());
  h.identity = j.identity;
  h.n = n;
  h.k = j.k;
  h.seg_size = j.seg_size;
  h.stride = j.stride;
  h.block_base = j.block_base;
  h.scratch_base = j.scratch_base;
  sp.invalid.assign(size_t(n), false);
  sp.open.assign(size_t(n), false);

  // open variables first, then further invalid segments
  std::vector<int> order(static_cast<size_t>(n));
  for (int v = 0; v < n; ++v) order[size_t(v)] = v;
  std::shuffle(order.begin(), order.end(), rng);
  int u = std::min(opens_wanted, n);
  for (int i = 0; i < u; ++i) {
    sp.open[size_t(order[size_t(i)])] = true;
    sp.invalid[size_t(order[size_t(i)])] = true;
  }
  int more = int(rng() % uint64_t(n - u + 1)) / 2;
  for (int i = u; i < u + more; ++i) sp.invalid[size_t(order[size_t(i)])] = true;

  if (kind == KIND_ELIM) {
    int inact = 1 + int(rng() % 128);
    h.inactivations = inact;
    h.erased = u + more + int(rng() % 100);
    for (int c = 0; c < inact; ++c)
      if (rng() % 3 == 0) sp.free.set(size_t(c));
    for (int v = 0; v < n; ++v) {
      if (!sp.open[size_t(v)]) continue;
      OpenVar o;
      o.index = uint32_t(v);
      int q = int(rng() % 3);
      o.slot = slot_bits(q, uint32_t(rng() % uint64_t(std::max(1, h.erased))));
      for (int c = 0; c < COLS; ++c)
        if (sp.free.test(size_t(c)) && (rng() & 1)) o.vec.set(size_t(c));
      sp.opens.push_back(o);
    }
  }
  return s;
}

// Variable state and vectors that a load of a valid image leaves
struct LoadExpect {
  std::vector<uint32_t> vstate;
  std::vector<Vec> vecs;
};

LoadExpect expect_load(const ImageSpec &sp) {
  LoadExpect e;
  e.vstate.assign(size_t(sp.h.n), 0);
  for (int v = 0; v < sp.h.n; ++v) {
    VState s;
    s.erased = s.resolved = s.zero_vec = sp.invalid[size_t(v)];
    e.vstate[size_t(v)] = s.pack();
  }
  if (sp.h.kind == KIND_ELIM) {
    for (size_t r = 0; r < sp.opens.size(); ++r) {
      VState s;
      s.erased = true;
      s.ordinal = uint32_t(r);
      s.rec_index = sp.opens[r].slot;
      e.vstate[sp.opens[r].index] = s.pack();
      e.vecs.push_back(sp.opens[r].vec);
    }
  }
  return e;
}

// State left by a structure phase, for a save
struct SaveSetup {
  Job job;
  int save_kind = KIND_ELIM;
  int source = 0;  // kind of state-in, 0 for a DECODE
  int erased = 0;  // erased count given with the save
  int inact = 0;
  std::vector<uint32_t> vstate;
  std::vector<Vec> vecs;
  Dense dense;
  // RS inversion of the last attempt, as pen_gfinv reports it: whether it
  // ran, whether every erased column found a pivot, and the result left by
  // an earlier job
  bool rs_ran = false;
  bool rs_ok = false;
  bool rs_stale_ok = false;
  // image loaded before a RESUME
  int loaded_kind = 0;
  uint32_t loaded_generation = 0;
  Vec loaded_free;
};

// Expected image of a save, from the rules of the units specification,
// section 14.3, applied to the variable state, vectors and pivots
ImageSpec expect_save(const SaveSetup &s) {
  const Job &j = s.job;
  ImageSpec sp;
  Header &h = sp.h;
  h.kind = s.save_kind;
  h.profile = j.profile;
  h.trailers = j.trailers;
  h.restore_parity = j.restore_parity;
  h.generation = s.source == 0 ? 1 : s.loaded_generation + 1;
  if (h.generation == 0) h.generation = 1;
  h.identity = j.identity;
  h.n = j.n;
  h.k = j.k;
  h.seg_size = j.seg_size;
  h.stride = j.stride;
  h.block_base = j.block_base;
  h.scratch_base = j.scratch_base;
  const bool elim = s.save_kind == KIND_ELIM;
  h.erased = elim ? s.erased : 0;
  h.inactivations = elim ? s.inact : 0;
  // An RS job determines its erased segments together, exactly when the
  // inversion of its last attempt ran and found every pivot
  const bool rs_all = (j.kind == PROF_RS) && s.rs_ran && s.rs_ok;
  const bool resume_elim = s.source == KIND_ELIM;
  sp.invalid.assign(size_t(j.n), false);
  sp.open.assign(size_t(j.n), false);
  for (int v = 0; v < j.n; ++v) {
    VState w = VState::unpack(s.vstate[size_t(v)]);
    bool det = w.resolved || rs_all;
    bool written = det && (v < j.k || j.restore_parity);
    sp.invalid[size_t(v)] = w.erased && !written;
    sp.open[size_t(v)] = w.erased && !det;
    if (elim && sp.open[size_t(v)]) {
      OpenVar o;
      o.index = uint32_t(v);
      bool touched = false;
      o.vec = s.dense.reduce(s.vecs[w.ordinal & 0xFFF], &touched);
      if (resume_elim) {
        int q = int(w.rec_index >> 12) & 3;
        uint32_t ord = w.rec_index & 0xFFF;
        if (touched) q = (q == QSLOT_A) ? QSLOT_B : QSLOT_A;
        o.slot = slot_bits(q, ord);
      } else {
        o.slot = slot_bits((w.inactive && w.zero_vec) ? QSLOT_NONE : QSLOT_A, w.ordinal & 0xFFF);
      }
      sp.opens.push_back(o);
    }
  }
  if (elim) sp.free = resume_elim ? (s.dense.free & s.loaded_free) : s.dense.free;
  return sp;
}

// Random structure-phase result for a save
SaveSetup make_save(std::mt19937_64 &rng, int n, int save_kind, int opcode, int prof_kind) {
  SaveSetup s;
  Job &j = s.job;
  j.opcode = opcode;
  j.profile = int(rng() % 4);
  j.trailers = rng() & 1;
  j.restore_parity = rng() & 1;
  j.seg_size = 16u * (1 + uint32_t(rng() % 64));
  j.stride = j.seg_size + 16u * (1 + uint32_t(rng() % 2));
  j.block_base = (0x0100000000ull + (uint64_t(rng() % 0x10000) << 12)) & 0xFFFFFFFFF0ull;
  j.scratch_base = (0x2000000000ull + (uint64_t(rng() % 0x100000) << 8)) & 0xFFFFFFFFF0ull;
  j.state_in = 0x4000000000ull + (uint64_t(rng() % 0x1000) << 4);
  // a state area that crosses a 4 KiB boundary now and then
  j.state_out = 0x6000000000ull + (uint64_t(rng() % 0x1000) << 4);
  j.kind = prof_kind;
  j.n = n;
  j.k = std::max(1, n / 2);
  j.m = n - j.k;
  if (prof_kind == PROF_RS) {
    j.k = std::max(1, n - 1 - int(rng() % uint64_t(std::min(32, n - 1))));
    j.m = n - j.k;
  }
  j.identity = uint32_t(rng());
  s.save_kind = save_kind;
  s.vstate.assign(SEG_MAX, 0);
  s.vecs.assign(ORD_MAX, Vec());

  // inactive columns and pivots in reduced echelon form
  s.inact = 1 + int(rng() % 128);
  for (int c = 0; c < s.inact; ++c)
    if (rng() % 2) s.dense.pivots.set(size_t(c));
  for (int c = 0; c < s.inact; ++c)
    if (!s.dense.pivots.test(size_t(c))) s.dense.free.set(size_t(c));
  for (int c = 0; c < COLS; ++c) {
    if (!s.dense.pivots.test(size_t(c))) continue;
    Vec row;
    row.set(size_t(c));
    for (int f = 0; f < s.inact; ++f)
      if (s.dense.free.test(size_t(f)) && (rng() & 1)) row.set(size_t(f));
    s.dense.rows[size_t(c)] = row;
  }

  // erased set with ordinals in index order
  int ordinal = 0;
  int erase_pct = 5 + int(rng() % 60);
  for (int v = 0; v < n; ++v) {
    VState w;
    if (int(rng() % 100) < erase_pct && ordinal < ORD_MAX) {
      w.erased = true;
      w.ordinal = uint32_t(ordinal++);
      w.resolved = prof_kind == PROF_RS ? false : (rng() % 3 == 0);
      w.inactive = (rng() % 6 == 0);
      w.zero_vec = w.inactive ? (rng() & 1) : (w.resolved && (rng() & 1));
      w.rec_index = uint32_t(rng() & 0x3FFF);
      Vec vec;
      if (w.inactive && w.zero_vec) {
        vec.set(size_t(rng() % uint64_t(s.inact)));
      } else {
        for (int c = 0; c < s.inact; ++c)
          if (rng() & 1) vec.set(size_t(c));
      }
      s.vecs[w.ordinal] = vec;
    } else {
      // fields of received variables must not matter
      w.resolved = rng() & 1;
      w.inactive = rng() & 1;
      w.zero_vec = rng() & 1;
      w.ordinal = uint32_t(rng() & 0x3FFF);
      w.rec_index = uint32_t(rng() & 0x3FFF);
    }
    s.vstate[size_t(v)] = w.pack();
  }
  s.erased = ordinal;
  return s;
}

// ============================================================================
// Checks
// ============================================================================

struct Tally {
  int passed = 0;
  int failed = 0;
  std::vector<std::string> failures;
};

bool finish_case(Bench &b, Tally &tally, const std::string &name, const std::string &note = "") {
  if (b.errors.empty()) {
    ++tally.passed;
    std::printf("pass %s%s%s\n", name.c_str(), note.empty() ? "" : ": ", note.c_str());
    return true;
  }
  ++tally.failed;
  tally.failures.push_back(name);
  std::printf("FAIL %s\n", name.c_str());
  for (const auto &e : b.errors) std::printf("       %s\n", e.c_str());
  b.errors.clear();
  return false;
}

void expect_reads(Bench &b, const Job &j, const Header &h, bool header_only) {
  std::vector<std::pair<uint64_t, int>> want;
  want.emplace_back(j.state_in, HDR_BEATS);
  want.emplace_back(j.scratch_base, 1);
  if (!header_only) {
    int total = 2 * bitmap_beats(j.n) + h.body_beats;
    uint64_t addr = j.state_in + 64;
    while (total > 0) {
      int chunk = std::min(total, CMD_MAX);
      want.emplace_back(addr, chunk);
      addr += 16ull * uint64_t(chunk);
      total -= chunk;
    }
  }
  if (b.reads != want) {
    std::string got;
    for (const auto &r : b.reads) got += " " + std::to_string(r.second) + "@" + std::to_string(r.first);
    b.fail("read commands differ from the image layout:" + got);
  }
}

void check_load_state(Bench &b, const ImageSpec &sp) {
  LoadExpect e = expect_load(sp);
  for (int v = 0; v < sp.h.n; ++v) {
    if (!b.vs_written.count(uint32_t(v))) {
      b.fail("variable " + std::to_string(v) + " not written");
      return;
    }
    if (b.vstate_[size_t(v)] != e.vstate[size_t(v)]) {
      char buf[128];
      std::snprintf(buf, sizeof buf, "variable %d state %08x, expected %08x", v, b.vstate_[size_t(v)],
                    e.vstate[size_t(v)]);
      b.fail(buf);
      return;
    }
  }
  for (uint32_t index : b.vs_written)
    if (int(index) >= sp.h.n) b.fail("variable state written at " + std::to_string(index));
  if (b.vw_written.size() != e.vecs.size()) b.fail("vector writes differ from the open set");
  for (size_t r = 0; r < e.vecs.size(); ++r) {
    if (!b.vw_written.count(uint32_t(r)) || b.vecs_[r] != e.vecs[r]) {
      b.fail("vector of ordinal " + std::to_string(r) + " wrong");
      return;
    }
  }
}

void check_info(Bench &b, const ImageSpec &sp) {
  auto *t = b.top();
  if (t->o_info_kind != sp.h.kind) b.fail("info kind");
  if (t->o_info_generation != sp.h.generation) b.fail("info generation");
  if (int(t->o_info_erased) != (sp.h.erased & 0x7FFF)) b.fail("info erased");
  if (int(t->o_info_open) != (sp.h.open & 0x7FFF)) b.fail("info open count");
  if (int(t->o_info_inact) != sp.h.inactivations) b.fail("info inactivations");
  if (int(t->o_info_free_count) != sp.h.free_columns) b.fail("info free count");
  Vec free = beat_vec(Bench::get_wide(t->o_info_free));
  if (free != (sp.h.kind == KIND_ELIM ? sp.free : Vec())) b.fail("info free columns");
}

// Whole image and generation word of a save against the model
void check_saved(Bench &b, const SaveSetup &s, ImageSpec &expect) {
  std::vector<Beat> image = encode_image(expect);
  const Job &j = s.job;
  for (size_t i = 0; i < image.size(); ++i) {
    uint64_t addr = j.state_out + 16 * i;
    if (!b.mem_has(addr) || b.mem_read(addr) != image[i]) {
      b.fail("image beat " + std::to_string(i) + " of " + std::to_string(image.size()) +
             " differs from the model");
      Header got = read_header(&image[0]);
      (void)got;
      return;
    }
  }
  if (b.mem_read(j.scratch_base) != gen_beat(expect.h.generation, expect.h.crc))
    b.fail("generation word differs from the model");

  // writes: the image region and the generation word only, in the order
  // body, header, generation word, each after the responses of the one before
  const uint64_t body_lo = j.state_out + 64;
  const uint64_t body_hi = j.state_out + 16 * image.size();
  int stage = 0;  // 0 body, 1 header, 2 generation word
  uint64_t last_body_rsp = 0;
  uint64_t header_rsp = 0;
  int body_beats = 0;
  for (const auto &w : b.writes) {
    if (w.addr >= body_lo && w.addr + 16ull * uint64_t(w.beats) <= body_hi) {
      if (stage != 0) b.fail("body write after the header");
      last_body_rsp = std::max(last_body_rsp, w.rsp_cycle);
      body_beats += w.beats;
    } else if (w.addr == j.state_out && w.beats == HDR_BEATS) {
      if (stage != 0) b.fail("second header write");
      stage = 1;
      if (w.accept_cycle <= last_body_rsp) b.fail("header write before the last body response");
      header_rsp = w.rsp_cycle;
    } else if (w.addr == j.scratch_base && w.beats == 1) {
      if (stage != 1) b.fail("generation word not after the header");
      stage = 2;
      if (w.accept_cycle <= header_rsp) b.fail("generation word before the header response");
    } else {
      b.fail("write outside the image and the generation word");
    }
  }
  if (body_beats != int(image.size()) - HDR_BEATS) b.fail("body beats written differ from the image");
  if (stage != 2) b.fail("save did not end with the generation word");
}

// ============================================================================
// Test cases
// ============================================================================

Bench *g_bench = nullptr;

void load_case(Tally &tally, const std::string &name, Scenario sc, std::vector<Beat> image,
               bool expect_bad, bool header_only, uint64_t seed) {
  Bench &b = *g_bench;
  b.rng.seed(seed);
  b.mem_write(sc.job.state_in, image);
  b.mem_write(sc.job.scratch_base, gen_beat(sc.spec.h.generation, sc.spec.h.crc));
  b.job = sc.job;
  Result r = b.run(Op::LOAD);
  if (!r.done) {
    finish_case(b, tally, name);
    return;
  }
  if (r.bad != expect_bad) b.fail(expect_bad ? "image passed" : "image refused");
  if (r.bus_error || r.ecc_error) b.fail("error flag without a faulty beat");
  Header h = read_header(image.data());
  expect_reads(b, sc.job, h, header_only);
  if (!expect_bad) {
    check_load_state(b, sc.spec);
    check_info(b, sc.spec);
  }
  if (!b.writes.empty()) b.fail("a load wrote memory");
  finish_case(b, tally, name, std::to_string(r.cycles) + " cycles");
}

}  // namespace

// ============================================================================
// Main
// ============================================================================

int main(int argc, char **argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  ctx->fatalOnError(false);
  Bench bench(ctx.get());
  g_bench = &bench;
  Bench &b = bench;
  Tally tally;
  b.rng.seed(1);
  b.reset(4);

  // ------------------------------------------------------------------------
  // CRC of the harness against the check value of the specification
  // ------------------------------------------------------------------------
  {
    const char *text = "123456789";
    uint32_t crc = crc_update(0xFFFFFFFFu, reinterpret_cast<const uint8_t *>(text), 9);
    if (crc != 0x92393BE9u) b.fail("harness CRC of 123456789 is not 0x92393BE9");
    finish_case(b, tally, "harness_crc_check_value");
  }

  // ------------------------------------------------------------------------
  // Loads of good images
  // ------------------------------------------------------------------------
  const int sizes[] = {32, 100, 128, 129, 255, 1000, 2048};
  for (int i = 0; i < 14; ++i) {
    std::mt19937_64 rng(1000 + uint64_t(i));
    int n = sizes[i % 7];
    int kind = (i % 3 == 2) ? KIND_ERASURES : KIND_ELIM;
    int u = kind == KIND_ELIM ? int(rng() % uint64_t(std::min(n, 300) + 1)) : 0;
    Scenario sc = make_image(rng, n, kind, u);
    auto image = encode_image(sc.spec);
    load_case(tally, "load_" + std::string(kind == KIND_ELIM ? "elim" : "erasures") + "_n" +
                         std::to_string(n) + "_u" + std::to_string(u),
              sc, image, false, false, 2000 + uint64_t(i));
  }

  // reserved header bits and entry padding are covered by the CRC only
  {
    std::mt19937_64 rng(77);
    Scenario sc = make_image(rng, 300, KIND_ELIM, 7);
    auto image = encode_image(sc.spec);
    put_le(image.data(), 0x04, get_le(image.data(), 0x04, 4) | 0xFC000000ull | 0x00FC0000ull, 4);
    put_le(image.data(), 0x1C, 0xA5A5A5A5ull, 4);
    put_le(image.data(), 0x3A, 0xBEEFull, 2);
    image[size_t(4 + 2 * bitmap_beats(300) + 1)][15] |= 0xF0;  // reserved bits of entry 3
    reseal(image);
    sc.spec.h.crc = uint32_t(get_le(image.data(), 0x3C, 4));
    load_case(tally, "load_reserved_bits_ignored", sc, image, false, false, 78);
  }

  // ------------------------------------------------------------------------
  // BAD_STATE causes of the interface specification, section 11.7
  // ------------------------------------------------------------------------
  struct Cause {
    const char *name;
    std::function<void(Scenario &, std::vector<Beat> &)> apply;
    bool header_only;
    int kind;
  };
  const std::vector<Cause> causes = {
      {"magic", [](Scenario &, std::vector<Beat> &im) { im[0][0] ^= 1; }, true, KIND_ELIM},
      {"version", [](Scenario &, std::vector<Beat> &im) { im[0][4] = 2; }, true, KIND_ELIM},
      {"kind_zero", [](Scenario &, std::vector<Beat> &im) { im[0][5] = 0; }, true, KIND_ELIM},
      {"kind_three", [](Scenario &, std::vector<Beat> &im) { im[0][5] = 3; }, true, KIND_ERASURES},
      {"elim_on_rs", [](Scenario &sc, std::vector<Beat> &) { sc.job.kind = PROF_RS; }, true, KIND_ELIM},
      {"profile", [](Scenario &sc, std::vector<Beat> &) { sc.job.profile ^= 1; }, true, KIND_ELIM},
      {"identity", [](Scenario &sc, std::vector<Beat> &) { sc.job.identity ^= 0x80000000u; }, true,
       KIND_ELIM},
      {"n", [](Scenario &sc, std::vector<Beat> &) { sc.job.n -= 1; }, true, KIND_ELIM},
      {"k", [](Scenario &sc, std::vector<Beat> &) { sc.job.k -= 1; }, true, KIND_ERASURES},
      {"seg_size", [](Scenario &sc, std::vector<Beat> &) { sc.job.seg_size += 16; }, true, KIND_ELIM},
      {"stride", [](Scenario &sc, std::vector<Beat> &) { sc.job.stride += 16; }, true, KIND_ELIM},
      {"block_base", [](Scenario &sc, std::vector<Beat> &) { sc.job.block_base ^= 0x8000000000ull; },
       true, KIND_ELIM},
      {"scratch_base",
       [](Scenario &sc, std::vector<Beat> &) { sc.job.scratch_base ^= 0x0000000010ull; }, true,
       KIND_ERASURES},
      {"trailers", [](Scenario &sc, std::vector<Beat> &) { sc.job.trailers = !sc.job.trailers; }, true,
       KIND_ELIM},
      {"restore_parity",
       [](Scenario &sc, std::vector<Beat> &) { sc.job.restore_parity = !sc.job.restore_parity; }, true,
       KIND_ELIM},
      {"erasures_with_body", [](Scenario &, std::vector<Beat> &im) { put_le(im.data(), 0x38, 1, 2); },
       true, KIND_ERASURES},
      {"body_over_max",
       [](Scenario &, std::vector<Beat> &im) { put_le(im.data(), 0x38, BODY_MAX + 1, 2); }, true,
       KIND_ELIM},
      {"generation", [](Scenario &sc, std::vector<Beat> &) { sc.spec.h.generation += 1; }, true,
       KIND_ELIM},
      {"generation_zero",
       [](Scenario &sc, std::vector<Beat> &im) {
         put_le(im.data(), 0x08, 0, 4);
         sc.spec.h.generation = 0;
       },
       true, KIND_ELIM},
      {"generation_word_cleared",
       [](Scenario &sc, std::vector<Beat> &) {
         sc.spec.h.generation = 0;
         sc.spec.h.crc = 0;
       },
       true, KIND_ERASURES},
      {"generation_crc", [](Scenario &sc, std::vector<Beat> &) { sc.spec.h.crc ^= 0x100; }, true,
       KIND_ERASURES},
      {"crc_invalid_bitmap", [](Scenario &, std::vector<Beat> &im) { im[4][0] ^= 0x01; }, false,
       KIND_ELIM},
      {"crc_open_bitmap",
       [](Scenario &sc, std::vector<Beat> &im) { im[size_t(4 + bitmap_beats(sc.job.n))][1] ^= 0x10; },
       false, KIND_ERASURES},
      {"crc_free_beat",
       [](Scenario &sc, std::vector<Beat> &im) { im[size_t(4 + 2 * bitmap_beats(sc.job.n))][15] ^= 0x80; },
       false, KIND_ELIM},
      {"crc_last_vector", [](Scenario &, std::vector<Beat> &im) { im.back()[7] ^= 0x04; }, false,
       KIND_ELIM},
      {"crc_header_reserved", [](Scenario &, std::vector<Beat> &im) { im[1][12] ^= 0x40; }, false,
       KIND_ELIM},
      {"crc_header_counts", [](Scenario &, std::vector<Beat> &im) { im[3][1] ^= 0x02; }, false,
       KIND_ELIM},
  };
  for (size_t c = 0; c < causes.size(); ++c) {
    std::mt19937_64 rng(3000 + c);
    int n = 64 + int(rng() % 400);
    Scenario sc = make_image(rng, n, causes[c].kind, causes[c].kind == KIND_ELIM ? 9 : 0);
    if (std::string(causes[c].name) == "elim_on_rs") sc.job.kind = PROF_BINARY;
    auto image = encode_image(sc.spec);
    // header fields changed in the image keep a valid CRC, so that only the
    // named check can fail; descriptor fields are changed in the job
    Scenario changed = sc;
    causes[c].apply(changed, image);
    if (causes[c].header_only) {
      reseal(image);
      changed.spec.h.crc = uint32_t(get_le(image.data(), 0x3C, 4));
      if (std::string(causes[c].name) == "generation_crc") changed.spec.h.crc ^= 0x100;
      if (std::string(causes[c].name) == "generation_word_cleared") changed.spec.h.crc = 0;
    }
    load_case(tally, std::string("bad_state_") + causes[c].name, changed, image, true,
              causes[c].header_only, 4000 + c);
  }

  // ------------------------------------------------------------------------
  // Saves against the model
  // ------------------------------------------------------------------------
  auto save_case = [&](const std::string &name, SaveSetup s, uint64_t seed) {
    b.rng.seed(seed);
    b.rs_ran = s.rs_ran;
    b.rs_ok = s.rs_ok;
    b.rs_stale_ok = s.rs_stale_ok;
    b.job = s.job;
    b.vstate_ = s.vstate;
    b.vecs_ = s.vecs;
    b.dense = s.dense;
    Result r = b.run(Op::SAVE, s.save_kind, s.erased, s.inact, s.source);
    ImageSpec expect = expect_save(s);
    if (r.done) {
      if (r.bad || r.bus_error || r.ecc_error) b.fail("save reported an error");
      check_saved(b, s, expect);
    }
    int invalid = 0;
    int open = 0;
    for (int v = 0; v < s.job.n; ++v) {
      invalid += expect.invalid[size_t(v)];
      open += expect.open[size_t(v)];
    }
    finish_case(b, tally, name,
                std::to_string(r.cycles) + " cycles, " + std::to_string(invalid) + " invalid, " +
                    std::to_string(open) + " open");
  };

  for (int i = 0; i < 12; ++i) {
    std::mt19937_64 rng(5000 + uint64_t(i));
    int n = sizes[i % 7];
    int kind = (i % 4 == 3) ? KIND_ERASURES : KIND_ELIM;
    SaveSetup s = make_save(rng, n, kind, OPC_DECODE, PROF_BINARY);
    save_case("save_decode_" + std::string(kind == KIND_ELIM ? "elim" : "erasures") + "_n" +
                  std::to_string(n),
              s, 6000 + uint64_t(i));
  }
  // RS saves: the erased set is given, and the inversion result that the
  // model presents as pen_gfinv comes from the rank of the erased columns
  auto rs_save = [&](std::mt19937_64 &rng, int n, int k, bool restore, const RsTable &table,
                     const std::vector<int> &erased) {
    SaveSetup s = make_save(rng, n, KIND_ERASURES, OPC_DECODE, PROF_RS);
    s.job.k = k;
    s.job.m = n - k;
    s.job.restore_parity = restore;
    bool source_lost = false;
    for (int v = 0; v < n; ++v) {
      VState w = VState::unpack(s.vstate[size_t(v)]);
      w.erased = false;
      s.vstate[size_t(v)] = w.pack();
    }
    for (size_t e = 0; e < erased.size(); ++e) {
      VState w = VState::unpack(s.vstate[size_t(erased[e])]);
      w.erased = true;
      w.resolved = false;
      w.ordinal = uint32_t(e);
      s.vstate[size_t(erased[e])] = w.pack();
      source_lost = source_lost || erased[e] < k;
    }
    s.erased = int(erased.size());
    s.rs_ran = !erased.empty() && (source_lost || restore);
    s.rs_ok = s.rs_ran && int(erased.size()) <= n - k &&
              gf_rank(table, erased) == int(erased.size());
    s.rs_stale_ok = rng() & 1;
    return s;
  };

  for (int i = 0; i < 4; ++i) {
    std::mt19937_64 rng(5100 + uint64_t(i));
    int n = 20 + int(rng() % 236);
    int r = 1 + int(rng() % uint64_t(std::min(32, n - 1)));
    // erased counts on both sides of n - k
    std::vector<int> erased;
    for (int v = 0; v < n; ++v)
      if ((i % 2 == 0 || int(erased.size()) < r) && rng() % 3 == 0) erased.push_back(v);
    SaveSetup s = rs_save(rng, n, n - r, rng() & 1, mds_table(n, r), erased);
    save_case("save_rs_n" + std::to_string(n) + (s.rs_ok ? "_determined" : "_open"), s,
              6100 + uint64_t(i));
  }

  // A table that is not MDS: n - k = 2 and column 7 a multiple of column 3,
  // so the minor on columns 3 and 7 is singular, as is the one on the two
  // parity columns after the second change
  {
    const int n = 40;
    const int k = 38;
    RsTable table = mds_table(n, 2);
    for (int i = 0; i < 2; ++i) table[size_t(i)][7] = gf_mul(0x53, table[size_t(i)][3]);
    RsTable parity_table = table;
    for (int i = 0; i < 2; ++i) parity_table[size_t(i)][39] = gf_mul(0x1D, parity_table[size_t(i)][38]);
    struct RsCase {
      const char *name;
      const RsTable *table;
      bool restore;
      std::vector<int> erased;
    };
    const std::vector<RsCase> cases = {
        {"save_rs_singular_minor", &table, false, {3, 7}},
        {"save_rs_singular_minor_restore", &table, true, {3, 7}},
        {"save_rs_independent_pair", &table, false, {3, 11}},
        {"save_rs_independent_pair_restore", &table, true, {7, 39}},
        {"save_rs_one_of_the_pair", &table, false, {7}},
        {"save_rs_singular_parity_restore", &parity_table, true, {38, 39}},
        {"save_rs_parity_only", &parity_table, false, {38, 39}},
        {"save_rs_nothing_erased", &table, false, {}},
    };
    for (size_t i = 0; i < cases.size(); ++i) {
      std::mt19937_64 rng(5200 + uint64_t(i));
      SaveSetup s = rs_save(rng, n, k, cases[i].restore, *cases[i].table, cases[i].erased);
      // the result of an earlier job must not leak into one without an inversion
      s.rs_stale_ok = !s.rs_ran;
      save_case(cases[i].name, s, 6200 + uint64_t(i));
    }
  }

  // ------------------------------------------------------------------------
  // Chains: a saved image loads back, and a RESUME saves the next one
  // ------------------------------------------------------------------------
  for (int i = 0; i < 4; ++i) {
    std::mt19937_64 rng(7000 + uint64_t(i));
    int n = sizes[(i * 3) % 7];
    SaveSetup s = make_save(rng, n, KIND_ELIM, OPC_DECODE, PROF_BINARY);
    save_case("chain_save_" + std::to_string(i), s, 7100 + uint64_t(i));
    ImageSpec saved = expect_save(s);
    encode_image(saved);

    // load it as a RESUME's state-in
    Scenario sc;
    sc.job = s.job;
    sc.job.opcode = OPC_RESUME;
    sc.job.state_in = s.job.state_out;
    sc.job.state_out = s.job.state_out + 0x100000;
    sc.spec = saved;
    b.rng.seed(7200 + uint64_t(i));
    b.job = sc.job;
    Result r = b.run(Op::LOAD);
    if (r.done && (r.bad || r.bus_error || r.ecc_error)) b.fail("saved image refused");
    if (r.done) {
      expect_reads(b, sc.job, saved.h, false);
      check_load_state(b, saved);
      check_info(b, saved);
    }
    finish_case(b, tally, "chain_load_" + std::to_string(i), std::to_string(r.cycles) + " cycles");

    // the RESUME's structure phase marks some open variables determined and
    // leaves new pivots, then its save writes the next image
    SaveSetup next;
    next.job = sc.job;
    next.save_kind = KIND_ELIM;
    next.erased = saved.h.erased;
    next.inact = saved.h.inactivations;
    next.vstate.assign(SEG_MAX, 0);
    next.vecs = b.vecs_;
    for (int v = 0; v < n; ++v) {
      VState w = VState::unpack(b.vstate_[size_t(v)]);
      if (w.erased && !w.resolved && rng() % 4 == 0) w.resolved = true;
      if (w.erased && rng() % 9 == 0) w.erased = false;  // an arrival
      next.vstate[size_t(v)] = w.pack();
    }
    next.dense.free = saved.free;
    for (int c = 0; c < COLS; ++c) {
      if (saved.free.test(size_t(c)) && rng() % 3 == 0) {
        next.dense.pivots.set(size_t(c));
        next.dense.free.reset(size_t(c));
      }
    }
    for (int c = 0; c < COLS; ++c) {
      if (!next.dense.pivots.test(size_t(c))) continue;
      Vec row;
      row.set(size_t(c));
      for (int f = 0; f < COLS; ++f)
        if (next.dense.free.test(size_t(f)) && (rng() & 1)) row.set(size_t(f));
      next.dense.rows[size_t(c)] = row;
    }
    // pen_dense registers every column of the image, so old pivot columns
    // read as free there
    for (int c = 0; c < saved.h.inactivations; ++c)
      if (!next.dense.pivots.test(size_t(c)) && rng() % 2) next.dense.free.set(size_t(c));
    next.loaded_kind = KIND_ELIM;
    next.source = KIND_ELIM;
    next.loaded_generation = saved.h.generation;
    next.loaded_free = saved.free;
    save_case("chain_resume_save_" + std::to_string(i), next, 7300 + uint64_t(i));
  }

  // ------------------------------------------------------------------------
  // Generation after the largest one, and a RESUME from an ERASURES image
  // ------------------------------------------------------------------------
  for (int source = KIND_ELIM; source <= KIND_ERASURES; ++source) {
    std::mt19937_64 rng(7500 + uint64_t(source));
    Scenario sc = make_image(rng, 333, source, source == KIND_ELIM ? 50 : 0);
    sc.spec.h.generation = source == KIND_ELIM ? 0xFFFFFFFFu : 0x7FFFFFFFu;
    if (source == KIND_ERASURES) sc.job.kind = PROF_BINARY;
    auto image = encode_image(sc.spec);
    std::string tag = source == KIND_ELIM ? "elim_generation_wrap" : "erasures";
    load_case(tally, "resume_" + tag + "_load", sc, image, false, false, 7510 + uint64_t(source));
    SaveSetup next;
    if (source == KIND_ELIM) {
      next.job = sc.job;
      next.save_kind = KIND_ELIM;
      next.erased = sc.spec.h.erased;
      next.inact = sc.spec.h.inactivations;
      next.vstate = b.vstate_;
      next.vecs = b.vecs_;
      next.dense.free = sc.spec.free;
      next.vstate.resize(SEG_MAX, 0);
    } else {
      // the RESUME ran as a DECODE, so its state has the form of a DECODE's
      next = make_save(rng, 333, KIND_ELIM, OPC_RESUME, PROF_BINARY);
      next.job = sc.job;
      next.job.state_out = sc.job.state_out;
    }
    next.job.opcode = OPC_RESUME;
    next.source = source;
    next.loaded_kind = source;
    next.loaded_generation = sc.spec.h.generation;
    next.loaded_free = source == KIND_ELIM ? sc.spec.free : Vec();
    save_case("resume_" + tag + "_save", next, 7520 + uint64_t(source));
    ImageSpec saved = expect_save(next);
    uint32_t want = source == KIND_ELIM ? 1u : 0x80000000u;
    if (saved.h.generation != want) b.fail("model generation " + std::to_string(saved.h.generation));
    finish_case(b, tally, "resume_" + tag + "_generation");
  }

  // ------------------------------------------------------------------------
  // Generation clear of a DECODE with KEEP
  // ------------------------------------------------------------------------
  {
    std::mt19937_64 rng(7600);
    Job j;
    j.scratch_base = 0x2000001230ull;
    j.state_out = 0x6000000000ull;
    j.n = 64;
    j.k = 32;
    const Beat old_gen = gen_beat(0x11112222u, 0x33334444u);
    auto clear_case = [&](const std::string &name, const Faults &f, uint64_t seed) {
      b.rng.seed(seed);
      b.job = j;
      b.mem_write(j.scratch_base, old_gen);
      b.faults = f;
      Result r = b.run(Op::CLEAR);
      b.faults = Faults();
      if (r.reset_hit) {
        finish_case(b, tally, name, "reset at cycle " + std::to_string(f.reset_cycle));
        return r;
      }
      bool error_expected = f.wr_error_cmd == 0;
      if (r.done) {
        if (r.bad || r.ecc_error) b.fail("clear reported a wrong flag");
        if (r.bus_error != error_expected) b.fail("clear bus error flag");
        for (const auto &w : b.writes)
          if (w.addr != j.scratch_base || w.beats != 1) b.fail("clear wrote elsewhere");
        if (b.writes.size() > 1) b.fail("clear wrote more than once");
        bool written = !b.writes.empty() && !error_expected;
        if (f.abort_cycle < 0 && b.writes.size() != 1) b.fail("clear wrote nothing");
        if (written && b.mem_read(j.scratch_base) != Beat{}) b.fail("generation word not cleared");
        if (b.writes.empty() && b.mem_read(j.scratch_base) != old_gen) b.fail("word changed");
      }
      finish_case(b, tally, name, std::to_string(r.cycles) + " cycles, " +
                                      std::to_string(b.writes.size()) + " write");
      return r;
    };
    clear_case("clear", Faults(), 7601);
    Faults f;
    f.wr_error_cmd = 0;
    clear_case("clear_slverr", f, 7602);
    for (int at = 1; at < 12; ++at) {
      Faults a;
      a.abort_cycle = at;
      clear_case("clear_abort_at_" + std::to_string(at), a, 7610 + uint64_t(at));
    }
    for (int at = 1; at < 8; ++at) {
      Faults r;
      r.reset_cycle = at;
      clear_case("clear_reset_at_" + std::to_string(at), r, 7630 + uint64_t(at));
      b.reset(1 + at % 3);
      clear_case("clear_first_cycle_after_reset_" + std::to_string(at), Faults(), 7640 + uint64_t(at));
    }
  }

  // ------------------------------------------------------------------------
  // Load stopped by an error response or an uncorrectable beat, at every beat
  // ------------------------------------------------------------------------
  {
    std::mt19937_64 rng(8000);
    Scenario sc = make_image(rng, 200, KIND_ELIM, 9);
    auto image = encode_image(sc.spec);
    const int beats = HDR_BEATS + 1 + int(image.size()) - HDR_BEATS;
    for (int ecc = 0; ecc < 2; ++ecc) {
      for (int beat = 0; beat < beats; ++beat) {
        b.rng.seed(8100 + uint64_t(beat) + 100 * uint64_t(ecc));
        b.mem_write(sc.job.state_in, image);
        b.mem_write(sc.job.scratch_base, gen_beat(sc.spec.h.generation, sc.spec.h.crc));
        b.job = sc.job;
        b.faults = Faults();
        b.faults.rd_error_beat = beat;
        b.faults.rd_error_ecc = ecc;
        Result r = b.run(Op::LOAD);
        b.faults = Faults();
        if (r.done) {
          if (r.bad) b.fail("error beat reported as a bad image");
          if (ecc ? (!r.ecc_error || r.bus_error) : (!r.bus_error || r.ecc_error))
            b.fail("wrong error flag");
          if (!r.fault_seen) b.fail("the faulty beat was not read");
        }
        finish_case(b, tally, std::string("load_") + (ecc ? "ecc" : "slverr") + "_beat_" +
                                  std::to_string(beat));
      }
    }
    load_case(tally, "load_after_errors", sc, image, false, false, 8300);
  }

  // ------------------------------------------------------------------------
  // Load stopped by an abort at any cycle
  // ------------------------------------------------------------------------
  {
    std::mt19937_64 rng(8400);
    Scenario sc = make_image(rng, 300, KIND_ELIM, 40);
    auto image = encode_image(sc.spec);
    b.mem_write(sc.job.state_in, image);
    b.mem_write(sc.job.scratch_base, gen_beat(sc.spec.h.generation, sc.spec.h.crc));
    b.job = sc.job;
    b.rng.seed(8401);
    Result ref = b.run(Op::LOAD);
    finish_case(b, tally, "load_abort_reference", std::to_string(ref.cycles) + " cycles");
    for (int i = 0; i < 30; ++i) {
      int64_t at = i < 4 ? i : int64_t(rng() % (ref.cycles + 4));
      b.rng.seed(8410 + uint64_t(i));
      b.faults = Faults();
      b.faults.abort_cycle = at;
      Result r = b.run(Op::LOAD);
      b.faults = Faults();
      if (r.done && (r.bus_error || r.ecc_error || r.bad)) b.fail("aborted load reported a flag");
      finish_case(b, tally, "load_abort_at_" + std::to_string(at),
                  std::to_string(r.cycles) + " cycles");
    }
    load_case(tally, "load_after_aborts", sc, image, false, false, 8450);
  }

  // ------------------------------------------------------------------------
  // Save stopped by an uncorrectable word or a write error at any point
  // ------------------------------------------------------------------------
  {
    std::mt19937_64 rng(8500);
    SaveSetup s = make_save(rng, 150, KIND_ELIM, OPC_DECODE, PROF_BINARY);
    ImageSpec expect = expect_save(s);
    auto image = encode_image(expect);
    int open = int(expect.opens.size());
    int commands = (int(image.size()) - HDR_BEATS + 15) / 16 + 2;
    const Beat old_gen = gen_beat(0xDEAD0001u, 0x12345678u);
    auto save_fault = [&](const std::string &name, const Faults &f, bool ecc, uint64_t seed) {
      b.rng.seed(seed);
      b.mem_write(s.job.scratch_base, old_gen);
      b.job = s.job;
      b.vstate_ = s.vstate;
      b.vecs_ = s.vecs;
      b.dense = s.dense;
      b.faults = f;
      Result r = b.run(Op::SAVE, s.save_kind, s.erased, s.inact, s.source);
      b.faults = Faults();
      if (r.done) {
        if (!r.fault_seen) b.fail("the fault was not reached");
        if (ecc ? (!r.ecc_error || r.bus_error) : (!r.bus_error || r.ecc_error))
          b.fail("wrong error flag");
        // steps after the failing one are not written
        bool header = false, gen = false, header_failed = false, body_failed = false;
        for (const auto &w : b.writes) {
          bool is_header = w.addr == s.job.state_out && w.beats == HDR_BEATS;
          bool is_gen = w.addr == s.job.scratch_base && w.beats == 1;
          if (is_header) header = true;
          if (is_gen) gen = true;
          if (w.error && is_header) header_failed = true;
          if (w.error && !is_header && !is_gen) body_failed = true;
        }
        if ((ecc || body_failed) && (header || gen)) b.fail("header or generation word after a stop");
        if (header_failed && gen) b.fail("generation word after a header error");
        if (gen && f.wr_error_cmd != int(b.writes.size()) - 1)
          b.fail("generation word written although an earlier step failed");
        if (!gen && b.mem_read(s.job.scratch_base) != old_gen) b.fail("generation word changed");
      }
      finish_case(b, tally, name, std::to_string(r.cycles) + " cycles");
    };
    const int var_rsps = 3 * s.job.n;
    std::vector<int> picks = {0, 1, 2, 127, 128, s.job.n - 1, s.job.n, s.job.n + 1, 2 * s.job.n - 1,
                              2 * s.job.n, 2 * s.job.n + 5, var_rsps - 2, var_rsps - 1};
    for (int i = 0; i < 8; ++i) picks.push_back(int(rng() % uint64_t(var_rsps)));
    for (size_t i = 0; i < picks.size(); ++i) {
      Faults f;
      f.var_ecc_rsp = picks[i];
      save_fault("save_var_ecc_at_" + std::to_string(picks[i]), f, true, 8600 + i);
    }
    for (int v = 0; v < open; v += std::max(1, open / 10)) {
      Faults f;
      f.vr_ecc_rsp = v;
      save_fault("save_vector_ecc_at_" + std::to_string(v), f, true, 8700 + uint64_t(v));
    }
    {
      Faults f;
      f.vr_ecc_rsp = open - 1;
      save_fault("save_vector_ecc_at_last", f, true, 8790);
    }
    for (int c = 0; c < commands; ++c) {
      Faults f;
      f.wr_error_cmd = c;
      save_fault("save_slverr_command_" + std::to_string(c) + "_of_" + std::to_string(commands), f,
                 false, 8800 + uint64_t(c));
    }
    save_case("save_after_errors", s, 8900);
  }

  // ------------------------------------------------------------------------
  // Clear and save after a save stopped with a bitmap beat assembled
  // ------------------------------------------------------------------------
  {
    const Beat old_gen = gen_beat(0xBEEF0002u, 0x87654321u);

    // The stopped save must report its error, and the clear after it must
    // write one beat of zeros at the scratch base (interface section 11.8)
    auto stop_then_clear = [&](const std::string &name, const SaveSetup &s, const Faults &f,
                               uint64_t seed) {
      b.rng.seed(seed);
      b.job = s.job;
      b.vstate_ = s.vstate;
      b.vecs_ = s.vecs;
      b.dense = s.dense;
      b.faults = f;
      Result saved = b.run(Op::SAVE, s.save_kind, s.erased, s.inact, s.source);
      b.faults = Faults();
      if (!saved.done) b.fail("stopped save did not finish");
      if (!saved.fault_seen) b.fail("the fault was not reached");
      if (!saved.ecc_error || saved.bus_error) b.fail("stopped save error flag");

      b.mem_write(s.job.scratch_base, old_gen);
      Result cleared = b.run(Op::CLEAR);
      if (!cleared.done) b.fail("clear did not finish");
      if (cleared.bad || cleared.bus_error || cleared.ecc_error) b.fail("clear reported a flag");
      if (b.writes.size() != 1) b.fail(std::to_string(b.writes.size()) + " clear writes");
      for (const auto &w : b.writes)
        if (w.addr != s.job.scratch_base || w.beats != 1) b.fail("clear wrote elsewhere");
      if (b.mem_read(s.job.scratch_base) != Beat{}) b.fail("generation word not cleared");
      finish_case(b, tally, name, std::to_string(cleared.cycles) + " cycles");
    };

    // n of 1, the first response completes the only bitmap beat
    {
      std::mt19937_64 rng(8950);
      SaveSetup one = make_save(rng, 1, KIND_ELIM, OPC_DECODE, PROF_BINARY);
      Faults f;
      f.var_ecc_rsp = 0;
      stop_then_clear("clear_after_var_ecc_n1", one, f, 8951);
    }

    // the responses that complete the first and the last bitmap beat, and
    // vector errors with reductions in flight
    std::mt19937_64 rng(8960);
    SaveSetup s = make_save(rng, 150, KIND_ELIM, OPC_DECODE, PROF_BINARY);
    const int open = int(expect_save(s).opens.size());
    for (int at : {127, s.job.n - 1, 2 * s.job.n - 1}) {
      Faults f;
      f.var_ecc_rsp = at;
      stop_then_clear("clear_after_var_ecc_at_" + std::to_string(at), s, f, 8961 + uint64_t(at));
    }
    for (int v : {0, open / 2, open - 1}) {
      Faults f;
      f.vr_ecc_rsp = v;
      stop_then_clear("clear_after_vector_ecc_at_" + std::to_string(v), s, f, 8970 + uint64_t(v));
    }

    // a save after a save stopped in the same place
    Faults f;
    f.var_ecc_rsp = 127;
    b.rng.seed(8990);
    b.job = s.job;
    b.vstate_ = s.vstate;
    b.vecs_ = s.vecs;
    b.dense = s.dense;
    b.faults = f;
    Result stopped = b.run(Op::SAVE, s.save_kind, s.erased, s.inact, s.source);
    b.faults = Faults();
    if (!stopped.done || !stopped.ecc_error) b.fail("stopped save error flag");
    finish_case(b, tally, "save_stopped_at_127");
    save_case("save_after_stopped_save", s, 8991);
  }

  // ------------------------------------------------------------------------
  // Reset in mid-stream, and an operation in the first cycle after it
  // ------------------------------------------------------------------------
  {
    std::mt19937_64 rng(9000);
    Scenario sc = make_image(rng, 400, KIND_ELIM, 60);
    auto image = encode_image(sc.spec);
    SaveSetup s = make_save(rng, 400, KIND_ELIM, OPC_DECODE, PROF_BINARY);
    for (int i = 0; i < 16; ++i) {
      bool load = i % 2 == 0;
      int64_t at = i < 4 ? i / 2 : int64_t(1 + rng() % (load ? 550 : 1450));
      b.rng.seed(9100 + uint64_t(i));
      b.faults = Faults();
      b.faults.reset_cycle = at;
      if (load) {
        b.mem_write(sc.job.state_in, image);
        b.mem_write(sc.job.scratch_base, gen_beat(sc.spec.h.generation, sc.spec.h.crc));
        b.job = sc.job;
        if (!b.run(Op::LOAD).reset_hit) b.fail("the load ended before the reset");
      } else {
        b.job = s.job;
        b.vstate_ = s.vstate;
        b.vecs_ = s.vecs;
        b.dense = s.dense;
        if (!b.run(Op::SAVE, s.save_kind, s.erased, s.inact, s.source).reset_hit)
          b.fail("the save ended before the reset");
      }
      b.faults = Faults();
      b.reset(1 + int(rng() % 4));
      finish_case(b, tally, std::string("reset_in_") + (load ? "load" : "save") + "_at_" +
                                std::to_string(at));
      // the next operation starts in the first cycle out of reset
      if (i % 4 < 2) {
        load_case(tally, "load_first_cycle_after_reset_" + std::to_string(i), sc, image, false, false,
                  9200 + uint64_t(i));
      } else {
        save_case("save_first_cycle_after_reset_" + std::to_string(i), s, 9300 + uint64_t(i));
      }
    }
  }

  // ------------------------------------------------------------------------
  // Largest image: 16,384 segments and 4,096 open variables
  // ------------------------------------------------------------------------
  {
    std::mt19937_64 rng(9500);
    SaveSetup s = make_save(rng, SEG_MAX, KIND_ELIM, OPC_DECODE, PROF_BINARY);
    int e = 0;
    for (int v = 0; v < SEG_MAX; ++v) {
      VState w = VState::unpack(s.vstate[size_t(v)]);
      w.erased = (v % 4 == 1) && e < ORD_MAX;
      if (w.erased) {
        w.ordinal = uint32_t(e++);
        w.resolved = false;
        w.inactive = false;
        w.zero_vec = false;
      }
      s.vstate[size_t(v)] = w.pack();
    }
    s.erased = e;
    b.knobs = Knobs();
    save_case("save_largest_image", s, 9501);
    ImageSpec saved = expect_save(s);
    auto image = encode_image(saved);
    if (saved.h.body_beats != BODY_MAX) b.fail("largest body is not 5,121 beats");
    if (int(image.size()) * 16 != IMAGE_BYTES) b.fail("largest image is not 86,096 bytes");
    finish_case(b, tally, "largest_image_size", std::to_string(image.size()) + " beats");
    Scenario sc;
    sc.job = s.job;
    sc.job.opcode = OPC_RESUME;
    sc.job.state_in = s.job.state_out;
    sc.spec = saved;
    load_case(tally, "load_largest_image", sc, image, false, false, 9502);
  }

  // ------------------------------------------------------------------------
  // Neighbours always ready, and nearly never ready
  // ------------------------------------------------------------------------
  for (int slow = 0; slow < 2; ++slow) {
    Knobs k;
    int p = slow ? 15 : 100;
    k.rd_req_pct = k.rd_rsp_pct = k.wr_req_pct = k.wr_beat_pct = p;
    k.vs_pct = k.var_pct = k.vw_pct = k.vr_pct = k.red_pct = p;
    k.rd_lat_min = slow ? 100 : 1;
    k.rd_lat_max = slow ? 200 : 1;
    k.rd_long_pct = 0;
    b.knobs = k;
    std::mt19937_64 rng(9600 + uint64_t(slow));
    SaveSetup s = make_save(rng, 700, KIND_ELIM, OPC_DECODE, PROF_BINARY);
    std::string tag = slow ? "slow" : "ready";
    save_case("save_" + tag, s, 9610 + uint64_t(slow));
    ImageSpec saved = expect_save(s);
    auto image = encode_image(saved);
    Scenario sc;
    sc.job = s.job;
    sc.job.opcode = OPC_RESUME;
    sc.job.state_in = s.job.state_out;
    sc.spec = saved;
    load_case(tally, "load_" + tag, sc, image, false, false, 9620 + uint64_t(slow));
  }
  b.knobs = Knobs();

#if VM_COVERAGE
  ctx->coveragep()->write("coverage.dat");
#endif
  std::printf("%d passed, %d failed\n", tally.passed, tally.failed);
  for (const auto &f : tally.failures) std::printf("failed: %s\n", f.c_str());
  return tally.failed == 0 ? 0 : 1;
}
