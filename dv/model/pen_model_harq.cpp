// ============================================================================
// pen_model_harq.cpp : state images, KEEP and RESUME of the reference model
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <iterator>
#include <sstream>
#include <stdexcept>

#include "pen_model_int.h"

namespace pen {

namespace {

uint32_t get32(const uint8_t* p) {
  return uint32_t(p[0]) | (uint32_t(p[1]) << 8) | (uint32_t(p[2]) << 16) | (uint32_t(p[3]) << 24);
}

void put32(uint8_t* p, uint32_t v) {
  p[0] = uint8_t(v);
  p[1] = uint8_t(v >> 8);
  p[2] = uint8_t(v >> 16);
  p[3] = uint8_t(v >> 24);
}

uint64_t get40(const uint8_t* p) { return uint64_t(get32(p)) | (uint64_t(p[4]) << 32); }

void put40(uint8_t* p, uint64_t v) {
  put32(p, uint32_t(v));
  p[4] = uint8_t(v >> 32);
}

uint32_t count(const std::vector<uint8_t>& flags) {
  return uint32_t(std::count_if(flags.begin(), flags.end(), [](uint8_t x) { return x != 0; }));
}

std::vector<uint8_t> flags_bitmap(const std::vector<uint8_t>& flags, uint32_t beats) {
  std::vector<uint8_t> bm(16ull * beats, 0);
  for (size_t i = 0; i < flags.size(); i++) {
    if (flags[i]) bm[i / 8] |= uint8_t(1u << (i % 8));
  }
  return bm;
}

// Reserved header bits, by word
constexpr uint32_t RESERVED_04 = 0xFCFC0000u;
constexpr uint32_t RESERVED_14 = 0xFFFE0000u;
constexpr uint32_t RESERVED_18 = 0xFF000000u;
constexpr uint32_t RESERVED_24 = 0xFFFFFF00u;
constexpr uint32_t RESERVED_38 = 0xFFFF0000u;

}  // namespace

// ============================================================================
// Image format
// ============================================================================

std::vector<uint8_t> StateImage::documented() const {
  uint32_t w = bitmap_beats();
  std::vector<uint8_t> b(STATE_HDR_BYTES + 32ull * w, 0);
  put32(&b[0x00], magic);
  put32(&b[0x04], uint32_t(version) | (uint32_t(kind) << 8) | (uint32_t(profile & 3u) << 16) |
                      (trailers ? 1u << 24 : 0u) | (restore_parity ? 1u << 25 : 0u));
  put32(&b[0x08], generation);
  put32(&b[0x0C], identity);
  put32(&b[0x10], (n & 0xFFFFu) | (k << 16));
  put32(&b[0x14], seg_size & 0x1FFFFu);
  put32(&b[0x18], stride & 0xFFFFFFu);
  put40(&b[0x20], block_base);
  put40(&b[0x28], scratch_base);
  put32(&b[0x30], (erased & 0xFFFFu) | (open_count << 16));
  put32(&b[0x34], (invalid_count & 0xFFFFu) | ((inactivations & 0xFFu) << 16) | (free_columns << 24));
  put32(&b[0x38], body_beats & 0xFFFFu);
  std::vector<uint8_t> inv = flags_bitmap(invalid, w);
  std::vector<uint8_t> opn = flags_bitmap(open, w);
  std::copy(inv.begin(), inv.end(), b.begin() + STATE_HDR_BYTES);
  std::copy(opn.begin(), opn.end(), b.begin() + STATE_HDR_BYTES + 16ull * w);
  return b;
}

bool StateImage::parse_header(const uint8_t* h, StateImage& image) {
  uint32_t w1 = get32(h + 0x04);
  image.magic = get32(h + 0x00);
  image.version = uint8_t(w1);
  image.kind = uint8_t(w1 >> 8);
  image.profile = uint8_t((w1 >> 16) & 3u);
  image.trailers = (w1 >> 24) & 1u;
  image.restore_parity = (w1 >> 25) & 1u;
  image.generation = get32(h + 0x08);
  image.identity = get32(h + 0x0C);
  image.n = get32(h + 0x10) & 0xFFFFu;
  image.k = get32(h + 0x10) >> 16;
  image.seg_size = get32(h + 0x14) & 0x1FFFFu;
  image.stride = get32(h + 0x18) & 0xFFFFFFu;
  image.block_base = get40(h + 0x20);
  image.scratch_base = get40(h + 0x28);
  image.erased = get32(h + 0x30) & 0xFFFFu;
  image.open_count = get32(h + 0x30) >> 16;
  image.invalid_count = get32(h + 0x34) & 0xFFFFu;
  image.inactivations = (get32(h + 0x34) >> 16) & 0xFFu;
  image.free_columns = get32(h + 0x34) >> 24;
  image.body_beats = get32(h + 0x38) & 0xFFFFu;
  image.crc = get32(h + 0x3C);
  image.reserved = (w1 & RESERVED_04) | (get32(h + 0x14) & RESERVED_14) | (get32(h + 0x18) & RESERVED_18) |
                   get32(h + 0x1C) | (get32(h + 0x24) & RESERVED_24) | (get32(h + 0x2C) & RESERVED_24) |
                   (get32(h + 0x38) & RESERVED_38);
  return image.magic == STATE_MAGIC && image.version == STATE_VERSION &&
         (image.kind == STATE_ELIM || image.kind == STATE_ERASURES);
}

void StateImage::parse_bitmaps(const uint8_t* bitmaps) {
  uint32_t w = bitmap_beats();
  invalid.assign(n, 0);
  open.assign(n, 0);
  for (uint32_t i = 0; i < n; i++) {
    invalid[i] = (bitmaps[i / 8] >> (i % 8)) & 1u;
    open[i] = (bitmaps[16 * w + i / 8] >> (i % 8)) & 1u;
  }
}

// Bitmaps and body first, then the header, which the engine writes last
uint32_t state_crc(const uint8_t* image, size_t length) {
  static const uint8_t zero[4] = {0, 0, 0, 0};
  if (length < STATE_HDR_BYTES) throw std::runtime_error("state image shorter than its header");
  uint32_t c = crc32(image + STATE_HDR_BYTES, length - STATE_HDR_BYTES);
  c = crc32(image, 0x3C, c);
  return crc32(zero, 4, c);
}

std::vector<uint8_t> assemble_state(const StateImage& image, const std::vector<uint8_t>& body) {
  if (body.size() != 16ull * image.body_beats) throw std::runtime_error("body length differs from body beats");
  std::vector<uint8_t> b = image.documented();
  b.insert(b.end(), body.begin(), body.end());
  put32(&b[0x3C], state_crc(b.data(), b.size()));
  return b;
}

std::vector<uint8_t> generation_word(uint32_t generation, uint32_t crc) {
  std::vector<uint8_t> w(BEAT_BYTES, 0);
  put32(&w[0], generation);
  put32(&w[4], crc);
  return w;
}

// ============================================================================
// Image check
// ============================================================================

std::vector<std::string> check_state_image(const MemView& mem, uint64_t addr, uint64_t gen_addr,
                                           const StateImage& want) {
  std::vector<std::string> errors;
  auto field = [&](const char* name, uint64_t expected, uint64_t got) {
    if (expected == got) return;
    std::ostringstream s;
    s << "state image " << name << ": expected " << expected << ", got " << got;
    errors.push_back(s.str());
  };

  // Header
  uint8_t h[STATE_HDR_BYTES];
  mem.read_block(addr, h, STATE_HDR_BYTES);
  StateImage got;
  StateImage::parse_header(h, got);
  field("magic", want.magic, got.magic);
  field("version", want.version, got.version);
  field("kind", want.kind, got.kind);
  field("profile", want.profile, got.profile);
  field("TRAILERS", want.trailers, got.trailers);
  field("RESTORE_PARITY", want.restore_parity, got.restore_parity);
  field("generation", want.generation, got.generation);
  field("identity", want.identity, got.identity);
  field("n", want.n, got.n);
  field("k", want.k, got.k);
  field("T", want.seg_size, got.seg_size);
  field("stride", want.stride, got.stride);
  field("block base", want.block_base, got.block_base);
  field("scratch base", want.scratch_base, got.scratch_base);
  field("erased", want.erased, got.erased);
  field("open", want.open_count, got.open_count);
  field("invalid", want.invalid_count, got.invalid_count);
  field("inactivations", want.inactivations, got.inactivations);
  field("free columns", want.free_columns, got.free_columns);
  field("body beats", want.body_beats, got.body_beats);
  if (got.reserved) errors.push_back("state image header has reserved bits set");

  // Body length and size bound
  uint32_t body = got.body_beats;
  if (got.kind == STATE_ELIM && body != elim_body_beats(got.open_count)) {
    errors.push_back("ELIM body of " + std::to_string(body) + " beats for " + std::to_string(got.open_count) +
                     " open segments");
  }
  if (got.kind == STATE_ERASURES && body != 0) errors.push_back("ERASURES image with a body");
  if (body > STATE_BODY_MAX) {
    errors.push_back("body of " + std::to_string(body) + " beats above the limit");
    body = STATE_BODY_MAX;
  }
  StateImage sized = want;
  sized.body_beats = body;
  if (sized.bytes() > 16ull * STATE_BEATS_MAX) errors.push_back("image larger than the state area");

  // Bitmaps, read with the expected n
  uint32_t w = want.bitmap_beats();
  std::vector<uint8_t> bitmaps(32ull * w);
  mem.read_block(addr + STATE_HDR_BYTES, bitmaps.data(), bitmaps.size());
  StateImage sets = want;
  sets.parse_bitmaps(bitmaps.data());
  for (uint32_t i = want.n; i < 128 * w; i++) {
    bool high = ((bitmaps[i / 8] >> (i % 8)) & 1u) || ((bitmaps[16 * w + i / 8] >> (i % 8)) & 1u);
    if (high) {
      errors.push_back("bitmap bit " + std::to_string(i) + " at n or above is set");
      break;
    }
  }
  for (uint32_t i = 0; i < want.n; i++) {
    if (sets.invalid[i] != want.invalid[i]) {
      errors.push_back("invalid bitmap differs from the model at segment " + std::to_string(i));
      break;
    }
  }
  for (uint32_t i = 0; i < want.n; i++) {
    if (sets.open[i] != want.open[i]) {
      errors.push_back("open bitmap differs from the model at segment " + std::to_string(i));
      break;
    }
  }
  for (uint32_t i = 0; i < want.n; i++) {
    if (sets.open[i] && !sets.invalid[i]) {
      errors.push_back("open segment " + std::to_string(i) + " not in the invalid set");
      break;
    }
  }
  field("invalid bits", got.invalid_count, count(sets.invalid));
  field("open bits", got.open_count, count(sets.open));

  // CRC over the image as read, and the generation word
  std::vector<uint8_t> bytes(sized.bytes());
  mem.read_block(addr, bytes.data(), bytes.size());
  uint32_t crc = state_crc(bytes.data(), bytes.size());
  field("CRC", crc, got.crc);
  uint8_t word[BEAT_BYTES];
  mem.read_block(gen_addr, word, BEAT_BYTES);
  field("generation word", got.generation, get32(word));
  field("generation word CRC", got.crc, get32(word + 4));
  if (get32(word + 8) || get32(word + 12)) errors.push_back("generation word has reserved bits set");
  return errors;
}

// ============================================================================
// Profile identity and statistics
// ============================================================================

uint32_t profile_identity(const MemView& mem, uint64_t addr) {
  uint8_t h[32];
  mem.read_block(addr, h, sizeof h);
  uint32_t kind = get32(h) & 0xFFu;
  uint64_t n = get32(h + 4) & 0xFFFFu;
  uint64_t k = get32(h + 4) >> 16;
  uint64_t m = get32(h + 8) & 0xFFFFu;
  uint64_t edges = get32(h + 12) & 0x1FFFFu;
  uint64_t beats = 0;
  if (kind == KIND_BINARY) {
    beats = (n + 1 + 3) / 4 + 2 * ((edges + 7) / 8) + (m + 1 + 3) / 4;
  } else if (kind == KIND_RS && k < n) {
    beats = (n - k) * ((n + 15) / 16);
  }
  std::vector<uint8_t> bytes(32 + 16 * beats);
  mem.read_block(addr, bytes.data(), bytes.size());
  return crc32(bytes.data(), bytes.size());
}

void HarqCounters::add(const Record& record) {
  resume += record.opcode == OP_RESUME;
  kept += record.kept;
  bad_state += record.outcome == OUT_BAD_STATE;
}

// ============================================================================
// Null space of the erased columns
// ============================================================================

std::vector<std::vector<uint32_t>> gf2_null_space(const Code& code, const std::vector<uint8_t>& erased) {
  std::vector<uint32_t> variable;
  std::vector<int32_t> ordinal(code.n, -1);
  for (uint32_t v = 0; v < code.n; v++) {
    if (!erased[v]) continue;
    ordinal[v] = int32_t(variable.size());
    variable.push_back(v);
  }
  uint32_t columns = uint32_t(variable.size());
  uint32_t words = (columns + 63) / 64;
  std::vector<std::vector<uint64_t>> rows;
  for (uint32_t c = 0; c < code.m; c++) {
    std::vector<uint64_t> row(words, 0);
    bool any = false;
    for (uint16_t v : code.rows[c]) {
      if (ordinal[v] < 0) continue;
      row[ordinal[v] / 64] ^= uint64_t(1) << (ordinal[v] % 64);
      any = true;
    }
    if (any) rows.push_back(std::move(row));
  }

  // Reduced row echelon form
  std::vector<int32_t> pivot_row(columns, -1);
  uint32_t next = 0;
  for (uint32_t j = 0; j < columns && next < rows.size(); j++) {
    uint64_t mask = uint64_t(1) << (j % 64);
    uint32_t w = j / 64;
    uint32_t r = next;
    while (r < rows.size() && !(rows[r][w] & mask)) r++;
    if (r == rows.size()) continue;
    std::swap(rows[r], rows[next]);
    for (uint32_t i = 0; i < rows.size(); i++) {
      if (i == next || !(rows[i][w] & mask)) continue;
      for (uint32_t x = 0; x < words; x++) rows[i][x] ^= rows[next][x];
    }
    pivot_row[j] = int32_t(next++);
  }

  // One vector a free column
  std::vector<std::vector<uint32_t>> basis;
  for (uint32_t f = 0; f < columns; f++) {
    if (pivot_row[f] >= 0) continue;
    std::vector<uint32_t> vec;
    for (uint32_t j = 0; j < columns; j++) {
      bool one = j == f;
      if (pivot_row[j] >= 0) one = (rows[pivot_row[j]][f / 64] >> (f % 64)) & 1u;
      if (one) vec.push_back(variable[j]);
    }
    basis.push_back(std::move(vec));
  }
  return basis;
}

// ============================================================================
// RESUME
// ============================================================================

namespace {

// Memory as the jobs posted before will have left it: their predicted
// segment writes over the memory as it is now
class PendingView : public MemView {
 public:
  PendingView(const MemView& mem, const std::vector<std::pair<uint16_t, WriteChunk>>& chunks)
      : mem_(mem), chunks_(chunks) {}
  uint8_t read(uint64_t addr) const override {
    uint8_t b;
    read_block(addr, &b, 1);
    return b;
  }
  void read_block(uint64_t addr, uint8_t* dst, size_t length) const override {
    mem_.read_block(addr, dst, length);
    for (const auto& entry : chunks_) {
      const WriteChunk& c = entry.second;
      uint64_t lo = std::max(addr, c.addr);
      uint64_t hi = std::min(addr + length, c.addr + c.bytes.size());
      for (uint64_t a = lo; a < hi; a++) dst[a - addr] = c.bytes[a - c.addr];
    }
  }

 private:
  const MemView& mem_;
  const std::vector<std::pair<uint16_t, WriteChunk>>& chunks_;
};

// Bits over n variables
struct Bits {
  std::vector<uint64_t> w;
  explicit Bits(uint32_t n = 0) : w((n + 63) / 64, 0) {}
  bool test(uint32_t i) const { return (w[i / 64] >> (i % 64)) & 1u; }
  void set(uint32_t i) { w[i / 64] |= uint64_t(1) << (i % 64); }
  void add(const Bits& o) {
    for (size_t i = 0; i < w.size(); i++) w[i] ^= o.w[i];
  }
};

}  // namespace

void Model::predict_resume(const Descriptor& desc, const Code& code, const MemView& raw, const Faults& faults,
                           Prediction& p) {
  Record& rec = p.record;
  StatePrediction& st = p.state;
  const Slot& slot = slots_[desc.profile];
  const uint32_t n = code.n;
  const uint32_t k = code.k;
  PendingView mem(raw, segments_);
  st.resume = true;

  // Failures before the erased set is known set every bit
  auto unknown = [&](uint8_t outcome) {
    std::vector<uint8_t> flags(n, 0);
    std::fill(flags.begin(), flags.begin() + k, 1);
    rec.outcome = outcome;
    rec.attempts = 1;
    p.erased.clear();
    for (uint32_t i = 0; i < k; i++) p.erased.push_back(i);
    p.bitmap = source_bitmap(k, flags);
    DecodeRun none;
    finish_coding(desc, code, mem, faults, flags, none, p);
  };

  // Header and generation word: those of a job not yet done, else memory
  Range header{desc.state_in, STATE_HDR_BYTES};
  Range word{desc.scratch_base, BEAT_BYTES};
  p.meta_reads.push_back(header);
  p.meta_reads.push_back(word);
  if (any_overlap(faults.read_errors, header) || any_overlap(faults.read_errors, word)) {
    unknown(OUT_BUS_ERROR);
    return;
  }
  StateImage& in = st.in;
  bool identified = true;
  auto image = images_.find(desc.state_in);
  if (image != images_.end()) {
    in = image->second.image;
    st.in_pending = true;
    st.in_numbering = image->second.numbering;
  } else {
    uint8_t h[STATE_HDR_BYTES];
    mem.read_block(desc.state_in, h, STATE_HDR_BYTES);
    identified = StateImage::parse_header(h, in);
    auto known = numbering_.find({desc.state_in, in.generation});
    if (known != numbering_.end()) st.in_numbering = known->second;
  }
  uint32_t word_generation = 0;
  uint32_t word_crc = 0;
  bool word_pending = false;
  auto pending = words_.find(desc.scratch_base);
  if (pending != words_.end()) {
    word_generation = pending->second.generation;
    word_pending = true;
    if (pending->second.unknown) {
      st.exact = false;
      st.why = "generation word left open by a write error, taken as written";
    }
  } else {
    uint8_t w[BEAT_BYTES];
    mem.read_block(desc.scratch_base, w, BEAT_BYTES);
    word_generation = get32(w);
    word_crc = get32(w + 4);
  }

  // Header checks of section 11.7, each on its own
  uint32_t& checks = st.bad_state_checks;
  bool from_memory = !st.in_pending;
  bool valid_kind = in.kind == STATE_ELIM || in.kind == STATE_ERASURES;
  if (from_memory && in.magic != STATE_MAGIC) checks |= SC_MAGIC;
  if (from_memory && in.version != STATE_VERSION) checks |= SC_VERSION;
  if (from_memory && !valid_kind) checks |= SC_KIND;
  if (code.kind != KIND_BINARY && in.kind == STATE_ELIM) checks |= SC_ELIM_RS;
  if (in.profile != desc.profile) checks |= SC_PROFILE;
  if (in.identity != slot.identity) checks |= SC_IDENTITY;
  if (in.n != n) checks |= SC_N;
  if (in.k != k) checks |= SC_K;
  if (in.seg_size != desc.seg_size) checks |= SC_SEG_SIZE;
  if (in.stride != desc.stride) checks |= SC_STRIDE;
  if (in.block_base != desc.block_base) checks |= SC_BLOCK_BASE;
  if (in.scratch_base != desc.scratch_base) checks |= SC_SCRATCH_BASE;
  if (in.trailers != desc.trailers || in.restore_parity != desc.restore_parity) checks |= SC_FLAGS;
  if ((in.kind == STATE_ERASURES && in.body_beats != 0) || (in.kind == STATE_ELIM && in.body_beats > STATE_BODY_MAX))
    checks |= SC_BODY_BEATS;
  if (word_generation != in.generation) checks |= SC_GEN_WORD;
  if (in.generation == 0) checks |= SC_GEN_ZERO;

  // An image and word from memory must agree on the CRC too. Where either
  // is still to be written by a job in flight, that job writes both.
  if (!word_pending && !st.in_pending && word_crc != in.crc) checks |= SC_GEN_CRC;

  // Groups of the checks, in the order of section 11.7
  if (!identified || (checks & (SC_MAGIC | SC_VERSION | SC_KIND | SC_ELIM_RS))) {
    st.bad_state_cause = 1;
  } else if (checks & (SC_PROFILE | SC_IDENTITY | SC_N | SC_K)) {
    st.bad_state_cause = 2;
  } else if (checks & (SC_SEG_SIZE | SC_STRIDE | SC_BLOCK_BASE | SC_SCRATCH_BASE | SC_FLAGS)) {
    st.bad_state_cause = 3;
  } else if (checks & SC_BODY_BEATS) {
    st.bad_state_cause = 4;
  } else if (checks & (SC_GEN_WORD | SC_GEN_CRC | SC_GEN_ZERO)) {
    st.bad_state_cause = 5;
  }
  if (st.bad_state_cause) {
    unknown(OUT_BAD_STATE);
    return;
  }

  // Bitmaps and body, then the image CRC
  Range rest{desc.state_in + STATE_HDR_BYTES, in.bytes() - STATE_HDR_BYTES};
  p.meta_reads.push_back(rest);
  if (any_overlap(faults.read_errors, rest)) {
    unknown(OUT_BUS_ERROR);
    return;
  }
  if (!st.in_pending) {
    std::vector<uint8_t> bytes(in.bytes());
    mem.read_block(desc.state_in, bytes.data(), bytes.size());
    in.parse_bitmaps(bytes.data() + STATE_HDR_BYTES);
    if (state_crc(bytes.data(), bytes.size()) != in.crc) {
      st.bad_state_cause = 6;
      st.bad_state_checks = SC_IMAGE_CRC;
      unknown(OUT_BAD_STATE);
      return;
    }
  }

  // The chain holds 1 + 2E slots, which the scratch area must cover
  if (in.kind == STATE_ELIM && count(in.open) && desc.scratch_slots < 1 + 2 * in.erased) {
    st.held_slots = true;
    rec.outcome = OUT_BAD_DESCRIPTOR;
    rec.attempts = 1;
    p.has_bitmap = false;
    p.bitmap.clear();
    p.record_stopped = rec;
    p.record_stopped.outcome = OUT_ABORTED;
    p.bitmap_stopped.assign(bitmap_bytes(k), 0);
    for (uint32_t i = 0; i < k; i++) p.bitmap_stopped[i / 8] |= uint8_t(1u << (i % 8));
    p.record_stopped.unrecovered = uint16_t(k);
    return;
  }

  // Arrivals
  Range bm{desc.erasure_addr, uint64_t((n + 127) / 128) * BEAT_BYTES};
  p.meta_reads.push_back(bm);
  if (any_overlap(faults.read_errors, bm)) {
    unknown(OUT_BUS_ERROR);
    return;
  }
  std::vector<uint8_t> used(n, 0);
  for (uint32_t i = 0; i < n; i++) {
    if (!((mem.read(desc.erasure_addr + i / 8) >> (i % 8)) & 1u)) continue;
    if (in.invalid[i]) {
      used[i] = 1;
    } else {
      st.ignored.push_back(i);
    }
  }
  const uint32_t generation = in.generation == 0xFFFFFFFFu ? 1 : in.generation + 1;

  // ERASURES: a DECODE with KEEP of the invalid set less the arrivals
  if (in.kind == STATE_ERASURES) {
    std::vector<uint8_t> erased(n, 0);
    for (uint32_t i = 0; i < n; i++) erased[i] = in.invalid[i] && !used[i];
    DecodeRun run;
    decode_attempts(desc, code, mem, faults, erased, true, p, run);
    for (uint32_t i = 0; i < n; i++) {
      if (used[i] && erased[i]) used[i] = 0;
      if (used[i]) st.used.push_back(i);
      if (in.open[i] && erased[i] && run.state[i] == VS_DETERMINED) st.newly.push_back(i);
    }
    // newly determined is counted for ELIM images only
    if (rec.outcome == OUT_COMPLETE || rec.outcome == OUT_PARTIAL) rec.arrivals_used = uint16_t(st.used.size());
    if (st.keep) decode_image(desc, code, slot, erased, run, rec, generation, st);
    finish_coding(desc, code, mem, faults, erased, run, p);
    return;
  }

  // ELIM: the null space of the invalid set, cut down by each open arrival
  // in index order. An arrival adds a pivot when a remaining null vector is
  // one on it.
  std::vector<Bits> start;
  for (const std::vector<uint32_t>& vec : gf2_null_space(code, in.invalid)) {
    Bits b(n);
    for (uint32_t v : vec) b.set(v);
    start.push_back(std::move(b));
  }
  const uint32_t nullity = uint32_t(start.size());
  if (nullity != in.free_columns) {
    st.exact = false;
    st.why = "state-in holds " + std::to_string(in.free_columns) + " free columns, the rank rule " +
             std::to_string(nullity);
  }
  const bool want_parity = desc.restore_parity;
  std::vector<uint8_t> failed(n, 0);
  std::vector<uint8_t> erased(n, 0);
  DecodeRun run;
  auto finish_failed = [&](uint8_t outcome) {
    rec.outcome = outcome;
    rec.recovered = 0;
    rec.restored = 0;
    p.bitmap = source_bitmap(k, erased);
  };
  JobMemory job{desc, code, mem};

  for (uint32_t attempt = 0;; attempt++) {
    rec.attempts = uint8_t(attempt + 1);
    st.used.clear();
    st.pivots.clear();
    st.newly.clear();
    p.erased.clear();
    p.determined.clear();
    p.data_reads.clear();
    run.written.clear();
    run.values.clear();
    for (uint32_t i = 0; i < n; i++) {
      bool arrived = used[i] && !failed[i];
      erased[i] = in.invalid[i] && !arrived;
      if (arrived) st.used.push_back(i);
      if (erased[i]) p.erased.push_back(i);
    }

    // New pivots
    std::vector<Bits> basis = start;
    std::vector<uint32_t> open_arrivals;
    for (uint32_t u : st.used) {
      if (!in.open[u]) continue;
      open_arrivals.push_back(u);
      auto hit = std::find_if(basis.begin(), basis.end(), [&](const Bits& b) { return b.test(u); });
      if (hit == basis.end()) continue;
      Bits pivot = *hit;
      basis.erase(hit);
      for (Bits& b : basis) {
        if (b.test(u)) b.add(pivot);
      }
      st.pivots.push_back(u);
    }
    const uint32_t new_pivots = uint32_t(st.pivots.size());
    const uint32_t free_after = uint32_t(basis.size());
    run.state.assign(n, VS_RECEIVED);
    bool complete = true;
    for (uint32_t v : p.erased) {
      bool open = std::any_of(basis.begin(), basis.end(), [&](const Bits& b) { return b.test(v); });
      run.state[v] = open ? VS_UNKNOWN : VS_DETERMINED;
      if (!open) {
        p.determined.push_back(v);
        if (in.open[v]) st.newly.push_back(v);
        if (v < k || want_parity) run.written.push_back(v);
      } else if (v < k || want_parity) {
        complete = false;
      }
    }
    rec.inactivations = uint8_t(in.inactivations);
    rec.rank = uint8_t(in.inactivations - free_after);

    // Reads: every used open arrival under TRAILERS, else those that add a pivot
    const std::vector<uint32_t>& reads = desc.trailers ? open_arrivals : st.pivots;
    for (uint32_t u : reads) p.data_reads.push_back(job.read_range(u));

    // Scratch: slot 0, the two slots of each numbered variable, two temporaries a pivot
    uint32_t need = count(in.open) ? 1 + 2 * in.erased + 2 * new_pivots : 1;
    if (need > desc.scratch_slots) {
      finish_failed(OUT_SCRATCH_TOO_SMALL);
      run.written.clear();
      break;
    }

    bool read_error = false;
    for (const Range& r : p.data_reads) read_error |= any_overlap(faults.read_errors, r);
    run.values.assign(run.written.size(), std::vector<uint8_t>(desc.seg_size, 0));
    if (!run.written.empty()) binary_values_ml(job, erased, run.written, run.values);
    if (read_error) {
      finish_failed(OUT_BUS_ERROR);
      run.segment_writes = true;
      break;
    }

    // Trailers of the arrivals read
    if (desc.trailers) {
      std::vector<uint32_t> fresh;
      for (uint32_t u : reads) {
        if (!job.crc_ok(u)) fresh.push_back(u);
      }
      if (!fresh.empty()) {
        run.crc_total += uint32_t(fresh.size());
        for (uint32_t u : fresh) {
          run.crc_failed.push_back(u);
          failed[u] = 1;
          erased[u] = 1;
        }
        if (attempt >= desc.retry_limit) {
          p.erased.clear();
          for (uint32_t i = 0; i < n; i++) {
            if (erased[i]) p.erased.push_back(i);
          }
          st.used.clear();
          for (uint32_t i = 0; i < n; i++) {
            if (used[i] && !failed[i]) st.used.push_back(i);
          }
          finish_failed(OUT_CRC_ERROR);
          run.written.clear();
          break;
        }
        continue;
      }
    }

    // Clean attempt
    rec.outcome = complete ? OUT_COMPLETE : OUT_PARTIAL;
    run.segment_writes = true;
    for (uint32_t v : run.written) {
      if (v < k) {
        rec.recovered++;
      } else {
        rec.restored++;
      }
    }
    for (uint32_t i = 0; i < k; i++) {
      if (erased[i] && run.state[i] != VS_DETERMINED) p.bitmap[i / 8] |= uint8_t(1u << (i % 8));
    }
    rec.new_pivots = uint8_t(new_pivots);
    rec.arrivals_used = uint16_t(st.used.size());
    rec.newly_determined = uint16_t(st.newly.size());

    // State-out keeps the numbering of state-in
    if (st.keep) {
      StateImage& out = st.image;
      out = in;
      out.generation = generation;
      out.crc = 0;
      out.reserved = 0;
      out.invalid.assign(n, 0);
      out.open.assign(n, 0);
      for (uint32_t v : p.erased) {
        out.invalid[v] = !std::binary_search(run.written.begin(), run.written.end(), v);
        out.open[v] = run.state[v] != VS_DETERMINED;
      }
      out.invalid_count = count(out.invalid);
      out.open_count = count(out.open);
      out.free_columns = free_after;
      out.body_beats = elim_body_beats(out.open_count);
      st.numbering = st.in_numbering;
    }
    break;
  }
  finish_coding(desc, code, mem, faults, erased, run, p);
}

// ============================================================================
// Chains
// ============================================================================

void Model::remember_chain(const Descriptor& desc, uint16_t seq, const Prediction& p) {
  (void)desc;
  const StatePrediction& st = p.state;
  if (!st.keep && !st.resume) return;
  if (p.writes_required) {
    for (const WriteChunk& w : p.writes) {
      if (w.kind == W_PAYLOAD || w.kind == W_TRAILER) segments_.push_back({seq, w});
    }
  }
  if (st.kept || (st.word_open && !st.clears)) {
    images_[st.addr] = {seq, st.image, st.numbering};
    words_[st.word_addr] = {seq, st.image.generation, st.word_open};
    if (st.image.kind == STATE_ELIM) numbering_[{st.addr, st.image.generation}] = st.numbering;
  } else if (st.clears) {
    // Cleared, and not written again: no image of this scratch area is live
    words_[st.word_addr] = {seq, 0, st.word_open};
  }
}

void Model::job_done(uint16_t seq) {
  for (auto it = images_.begin(); it != images_.end();) {
    it = it->second.seq == seq ? images_.erase(it) : std::next(it);
  }
  for (auto it = words_.begin(); it != words_.end();) {
    it = it->second.seq == seq ? words_.erase(it) : std::next(it);
  }
  segments_.erase(std::remove_if(segments_.begin(), segments_.end(),
                                 [&](const std::pair<uint16_t, WriteChunk>& s) { return s.first == seq; }),
                  segments_.end());
}

}  // namespace pen
