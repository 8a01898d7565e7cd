// ============================================================================
// pen_model_harq_test.cpp : self-test of KEEP, RESUME and state images
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <fstream>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "pen_model_int.h"

using namespace pen;

namespace {

int g_pass = 0;
int g_fail = 0;

bool check(bool ok, const std::string& what) {
  if (ok) {
    g_pass++;
  } else {
    g_fail++;
    std::printf("FAIL %s\n", what.c_str());
  }
  return ok;
}

std::string g_cases;
std::string g_out;
std::ofstream g_states;    // images and profile images for check_state.py
std::ofstream g_resumes;   // RESUME steps for check_galois.py
std::ofstream g_chains;    // erased set of a whole chain, galois "case" format
std::ofstream g_rs_images; // RS image sets with their tables, galois "case" format

std::string hex_bytes(const std::vector<uint8_t>& bytes) {
  static const char* digits = "0123456789abcdef";
  std::string s;
  for (uint8_t b : bytes) {
    s += digits[b >> 4];
    s += digits[b & 15];
  }
  return s;
}

std::string join(const std::vector<uint32_t>& list) {
  std::string s;
  for (uint32_t v : list) s += " " + std::to_string(v);
  return s;
}

std::vector<uint32_t> listed(const std::vector<uint8_t>& flags) {
  std::vector<uint32_t> list;
  for (uint32_t i = 0; i < flags.size(); i++) {
    if (flags[i]) list.push_back(i);
  }
  return list;
}

uint32_t nullity(const Code& code, const std::vector<uint8_t>& erased) {
  Gf2Solve s = gf2_solve(code, erased);
  return s.columns - s.rank;
}

// ============================================================================
// Engine stand-in
// ============================================================================

constexpr uint64_t IMAGE_BASE   = 0x10000000ull;
constexpr uint64_t BLOCK_BASE   = 0x20000000ull;
constexpr uint64_t BITMAP_BASE  = 0x30000000ull;
constexpr uint64_t UNREC_BASE   = 0x30100000ull;
constexpr uint64_t SCRATCH_BASE = 0x40000000ull;
constexpr uint64_t AREA_A       = 0x50000000ull;
constexpr uint64_t AREA_B       = 0x50100000ull;

// Runs predictions and writes what the engine would: the predicted writes,
// then an image with a body of its own and its CRC, then the generation word
struct Engine {
  Model        model;
  SparseMemory mem;
  uint16_t     seq = 0;
  std::mt19937 rng{12345};
  bool         write_word = true;   // cleared to stop before the generation word

  Prediction post(const Descriptor& d, const Faults& f = {}) { return model.predict(d, seq++, mem, f); }

  std::vector<uint8_t> apply(const Prediction& p) {
    for (const WriteChunk& w : p.writes) mem.write_block(w.addr, w.bytes);
    std::vector<uint8_t> image;
    const StatePrediction& st = p.state;
    if (st.kept || st.word_open) {
      std::vector<uint8_t> body(16ull * st.image.body_beats);
      for (auto& b : body) b = uint8_t(rng());
      image = assemble_state(st.image, body);
      mem.write_block(st.addr, image);
      uint32_t crc = uint32_t(image[0x3C]) | (uint32_t(image[0x3D]) << 8) | (uint32_t(image[0x3E]) << 16) |
                     (uint32_t(image[0x3F]) << 24);
      if (write_word) mem.write_block(st.word_addr, generation_word(st.image.generation, crc));
    }
    model.job_done(p.sequence);
    return image;
  }

  Prediction run(const Descriptor& d, const Faults& f = {}) {
    Prediction p = post(d, f);
    apply(p);
    return p;
  }

  // A prediction only: the job is taken as done without writing anything
  Prediction probe(const Descriptor& d, const Faults& f = {}) {
    Prediction p = post(d, f);
    model.job_done(p.sequence);
    return p;
  }

  Prediction load(const Code& code, uint32_t slot, uint64_t at = IMAGE_BASE, uint32_t edge_offset = 0,
                  uint32_t ptr_offset = 0) {
    mem.write_block(at, code.image());
    Descriptor d;
    d.opcode = OP_LOAD_PROFILE;
    d.profile = uint8_t(slot);
    d.image_addr = at;
    d.edge_offset = uint16_t(edge_offset);
    d.ptr_offset = uint16_t(ptr_offset);
    return run(d);
  }
};

Descriptor coding(uint8_t opcode, uint32_t slot, uint32_t t, bool trailers) {
  Descriptor d;
  d.opcode = opcode;
  d.profile = uint8_t(slot);
  d.tag = 0x5A5A;
  d.trailers = trailers;
  d.seg_size = t;
  d.stride = t + (trailers ? 16 : 0) + 16;
  d.block_base = BLOCK_BASE;
  d.erasure_addr = BITMAP_BASE;
  d.unrec_addr = UNREC_BASE;
  d.scratch_base = SCRATCH_BASE;
  d.scratch_slots = 0xFFFF;
  return d;
}

void write_segment(SparseMemory& mem, const Descriptor& d, uint32_t i, const std::vector<uint8_t>& x) {
  uint64_t a = d.block_base + uint64_t(i) * d.stride;
  mem.write_block(a, x);
  if (d.trailers) {
    uint32_t c = crc32(x.data(), x.size());
    uint8_t t[16] = {uint8_t(c >> 24), uint8_t(c >> 16), uint8_t(c >> 8), uint8_t(c)};
    mem.write_block(a + d.seg_size, t, 16);
  }
}

std::vector<uint8_t> read_segment(const SparseMemory& mem, const Descriptor& d, uint32_t i) {
  std::vector<uint8_t> x(d.seg_size);
  mem.read_block(d.block_base + uint64_t(i) * d.stride, x.data(), x.size());
  return x;
}

void write_bitmap(SparseMemory& mem, uint64_t addr, const std::vector<uint8_t>& flags) {
  std::vector<uint8_t> bm(((flags.size() + 127) / 128) * 16, 0);
  for (size_t i = 0; i < flags.size(); i++) {
    if (flags[i]) bm[i / 8] |= uint8_t(1u << (i % 8));
  }
  mem.write_block(addr, bm);
}

// Codeword of random source data, through an ENCODE prediction
std::vector<std::vector<uint8_t>> make_codeword(Engine& eng, const Code& code, uint32_t slot, uint32_t t) {
  Descriptor d = coding(OP_ENCODE, slot, t, false);
  std::vector<std::vector<uint8_t>> cw(code.n, std::vector<uint8_t>(t, 0));
  for (uint32_t i = 0; i < code.k; i++) {
    for (auto& x : cw[i]) x = uint8_t(eng.rng());
    write_segment(eng.mem, d, i, cw[i]);
  }
  Prediction p = eng.run(d);
  check(p.record.outcome == OUT_COMPLETE, "codeword encode complete");
  for (uint32_t i = code.k; i < code.n; i++) cw[i] = read_segment(eng.mem, d, i);
  return cw;
}

// Block with the codeword on received segments and garbage on erased ones
void write_block(Engine& eng, const Descriptor& d, const std::vector<std::vector<uint8_t>>& cw,
                 const std::vector<uint8_t>& erased) {
  for (uint32_t i = 0; i < cw.size(); i++) {
    std::vector<uint8_t> x = cw[i];
    if (erased[i]) {
      for (auto& b : x) b = uint8_t(eng.rng() | 1);
      eng.mem.write_block(d.block_base + uint64_t(i) * d.stride, x);
      std::vector<uint8_t> junk(d.stride - d.seg_size, 0xA5);
      eng.mem.write_block(d.block_base + uint64_t(i) * d.stride + d.seg_size, junk);
    } else {
      write_segment(eng.mem, d, i, x);
    }
  }
}

bool has_bit(const std::vector<uint8_t>& bitmap, uint32_t i) { return (bitmap[i / 8] >> (i % 8)) & 1u; }

void dump_state(const std::string& name, const std::vector<uint8_t>& image, const StateImage& want) {
  if (!g_states || image.empty()) return;
  g_states << "state " << name << "\n"
           << "fields " << want.magic << " " << unsigned(want.version) << " " << unsigned(want.kind) << " "
           << unsigned(want.profile) << " " << want.trailers << " " << want.restore_parity << " " << want.generation
           << " " << want.identity << " " << want.n << " " << want.k << " " << want.seg_size << " " << want.stride
           << " " << want.block_base << " " << want.scratch_base << " " << want.erased << " " << want.open_count
           << " " << want.invalid_count << " " << want.inactivations << " " << want.free_columns << " "
           << want.body_beats << "\n"
           << "invalid" << join(listed(want.invalid)) << "\n"
           << "open" << join(listed(want.open)) << "\n"
           << "bytes " << hex_bytes(image) << "\nend\n";
}

// ============================================================================
// Formats
// ============================================================================

void test_formats() {
  Descriptor d = coding(OP_RESUME, 3, 512, true);
  d.keep = true;
  d.state_in = 0xC312345670ull;
  d.state_out = 0x7D89ABCDE0ull;
  d.restore_parity = true;
  uint8_t b[DESC_BYTES];
  d.to_bytes(b);
  Descriptor e = Descriptor::from_bytes(b);
  check(e.opcode == OP_RESUME && e.keep && e.state_in == d.state_in && e.state_out == d.state_out &&
            e.profile == 3 && e.restore_parity && e.trailers,
        "RESUME descriptor round trip");
  check(b[0] == 5 && (b[4] & 0x10) && b[0x36] == 0xC3 && b[0x37] == 0x7D && b[0x38] == 0x70 && b[0x3B] == 0x12 &&
            b[0x3C] == 0xE0 && b[0x3F] == 0x89,
        "RESUME descriptor byte layout");
  Descriptor a;
  a.opcode = OP_ABORT;
  a.target_seq = 0xBEEF;
  a.to_bytes(b);
  check(b[0x34] == 0xEF && b[0x35] == 0xBE && b[0x36] == 0 && Descriptor::from_bytes(b).target_seq == 0xBEEF,
        "ABORT target beside the state address bytes");

  Record r;
  r.opcode = OP_RESUME;
  r.outcome = OUT_BAD_STATE;
  r.inactivations = 39;
  r.rank = 31;
  r.located = 0;
  r.new_pivots = 0xA5;
  r.arrivals_used = 0x7ABC;
  r.newly_determined = 0x5432;
  r.kept = true;
  r.phase = true;
  uint8_t rb[RECORD_BYTES];
  r.to_bytes(rb);
  Record s = Record::from_bytes(rb);
  check(r.compare(s, 0).empty(), "RESUME record round trip");
  uint32_t w7 = uint32_t(rb[28]) | (uint32_t(rb[29]) << 8) | (uint32_t(rb[30]) << 16) | (uint32_t(rb[31]) << 24);
  check(rb[5] == 0x0C && rb[0x13] == 0xA5 && (w7 & 0x7FFF) == 0x7ABC && ((w7 >> 15) & 0x7FFF) == 0x5432 &&
            ((w7 >> 30) & 1) && (w7 >> 31),
        "RESUME record byte layout");
  s.kept = false;
  check(r.compare(s).find("kept") == 0, "record compare names KEPT");
  check(std::string(outcome_name(OUT_BAD_STATE)) == "BAD_STATE" && std::string(opcode_name(OP_RESUME)) == "RESUME",
        "names of RESUME and BAD_STATE");

  // Image round trip
  StateImage img;
  img.kind = STATE_ELIM;
  img.profile = 2;
  img.trailers = true;
  img.generation = 0xFFFFFFFFu;
  img.identity = 0x12345678u;
  img.n = 300;
  img.k = 150;
  img.seg_size = 65536;
  img.stride = 0xFFFFF0;
  img.block_base = 0xFEDCBA9870ull;
  img.scratch_base = 0x0123456780ull;
  img.invalid.assign(300, 0);
  img.open.assign(300, 0);
  for (uint32_t v : {0u, 7u, 127u, 128u, 255u, 299u}) img.invalid[v] = 1;
  for (uint32_t v : {7u, 128u, 299u}) img.open[v] = 1;
  img.invalid_count = 6;
  img.open_count = 3;
  img.erased = 17;
  img.inactivations = 128;
  img.free_columns = 100;
  img.body_beats = elim_body_beats(3);
  std::vector<uint8_t> body(16ull * img.body_beats, 0x3C);
  std::vector<uint8_t> bytes = assemble_state(img, body);
  check(bytes.size() == img.bytes() && img.bytes() == 64 + 32 * 3 + 16 * 5, "image size of n = 300, u = 3");
  StateImage back;
  check(StateImage::parse_header(bytes.data(), back) && back.reserved == 0, "image header parses");
  back.parse_bitmaps(bytes.data() + STATE_HDR_BYTES);
  std::vector<uint8_t> again = back.documented();
  check(std::equal(again.begin(), again.begin() + 0x3C, bytes.begin()) &&
            std::equal(again.begin() + 0x40, again.end(), bytes.begin() + 0x40) && back.invalid == img.invalid &&
            back.open == img.open,
        "image header and bitmaps round trip");
  check(bytes[0] == 0x53 && bytes[3] == 0x50 && bytes[4] == 1 && bytes[5] == 1 && bytes[6] == 2 && bytes[7] == 1 &&
            bytes[0x14] == 0 && bytes[0x16] == 1 && bytes[0x24] == 0xFE && bytes[0x35] == 0 && bytes[0x36] == 128 &&
            bytes[0x37] == 100 && bytes[0x40] == 0x81 && bytes[0x40 + 48] == 0x80,
        "image byte layout");
  uint32_t crc = state_crc(bytes.data(), bytes.size());
  std::vector<uint8_t> other = bytes;
  other[0x3C] ^= 0xFF;
  check(state_crc(other.data(), other.size()) == crc && bytes[0x3C] == uint8_t(crc) && bytes[0x3F] == uint8_t(crc >> 24),
        "image CRC skips its own field and is stored little-endian");
  other = bytes;
  other.back() ^= 1;
  check(state_crc(other.data(), other.size()) != crc, "image CRC covers the body");
  std::vector<uint8_t> order(bytes.begin() + STATE_HDR_BYTES, bytes.end());
  order.insert(order.end(), bytes.begin(), bytes.begin() + 0x3C);
  order.insert(order.end(), 4, 0);
  check(crc32(order.data(), order.size()) == crc, "image CRC takes the header last");
  std::vector<uint8_t> word = generation_word(img.generation, crc);
  check(word.size() == 16 && word[0] == 0xFF && word[4] == uint8_t(crc) && word[15] == 0, "generation word layout");
  dump_state("format", bytes, img);

  // The checker finds what it is meant to
  SparseMemory mem;
  mem.write_block(AREA_A, bytes);
  mem.write_block(SCRATCH_BASE, word);
  std::vector<std::string> errors = check_state_image(mem, AREA_A, SCRATCH_BASE, img);
  check(errors.empty(), "image check passes on a good image" + (errors.empty() ? "" : ": " + errors[0]));
  auto fails = [&](size_t offset, uint8_t flip, const char* what) {
    SparseMemory bad;
    std::vector<uint8_t> copy = bytes;
    copy[offset] ^= flip;
    bad.write_block(AREA_A, copy);
    bad.write_block(SCRATCH_BASE, word);
    check(!check_state_image(bad, AREA_A, SCRATCH_BASE, img).empty(), what);
  };
  fails(0x00, 1, "image check: magic");
  fails(0x06, 1, "image check: profile");
  fails(0x1C, 1, "image check: reserved word");
  fails(0x3C, 1, "image check: CRC field");
  fails(0x40 + 37, 0x10, "image check: bit at n and above");
  fails(0x40 + 16, 1, "image check: invalid bitmap");
  fails(bytes.size() - 1, 0x80, "image check: body under the CRC");
  SparseMemory stale;
  stale.write_block(AREA_A, bytes);
  stale.write_block(SCRATCH_BASE, generation_word(img.generation - 1, crc));
  check(!check_state_image(stale, AREA_A, SCRATCH_BASE, img).empty(), "image check: generation word");
}

// ============================================================================
// Descriptor rules
// ============================================================================

void test_descriptor_rules() {
  Descriptor d = coding(OP_RESUME, 0, 64, false);
  d.state_in = AREA_A;
  check(!descriptor_bad(d), "plain RESUME is well formed");
  auto bad = [&](Descriptor x, const char* what) { check(descriptor_bad(x), what); };
  auto good = [&](Descriptor x, const char* what) { check(!descriptor_bad(x), what); };
  Descriptor x = d;
  x.opcode = 6;
  bad(x, "opcode 6");
  x = d;
  x.check = true;
  bad(x, "RESUME with CHECK");
  x = d;
  x.state_in += 8;
  bad(x, "unaligned state-in");
  x = d;
  x.keep = true;
  x.state_out = AREA_B + 4;
  bad(x, "unaligned state-out");
  x.keep = false;
  good(x, "state-out ignored without KEEP");
  x = d;
  x.scratch_slots = 0;
  bad(x, "RESUME with no scratch slot");
  x = d;
  x.erasure_addr += 1;
  bad(x, "unaligned arrival bitmap");
  x = d;
  x.seg_size = 0;
  bad(x, "RESUME with T of 0");
  x = d;
  x.trailers = true;
  x.stride = x.seg_size + 8;
  bad(x, "RESUME stride below T + 16 with TRAILERS");
  x = coding(OP_ENCODE, 0, 64, false);
  x.keep = true;
  x.state_out = AREA_B;
  bad(x, "ENCODE with KEEP");
  x = coding(OP_DECODE, 0, 64, false);
  x.keep = true;
  x.state_out = AREA_B;
  good(x, "DECODE with KEEP");
  x.check = true;
  bad(x, "DECODE with CHECK and KEEP");
  x.check = false;
  x.scratch_slots = 0;
  bad(x, "DECODE with KEEP and no scratch slot");
  x.keep = false;
  good(x, "DECODE without KEEP and no scratch slot");
  Descriptor l;
  l.opcode = OP_LOAD_PROFILE;
  l.keep = true;
  l.image_addr = IMAGE_BASE;
  l.state_out = 3;
  good(l, "KEEP ignored for LOAD_PROFILE");

  // Overlaps need n and k, so they are found at dispatch, without a bitmap
  Engine eng;
  Code code = Code::load(g_cases + "/ira_128_64.code");
  eng.load(code, 0);
  Descriptor r = coding(OP_RESUME, 0, 64, false);
  r.keep = true;
  r.scratch_slots = 100;
  r.state_in = AREA_A;
  r.state_out = AREA_B;
  const uint64_t block_end = r.block_base + uint64_t(code.n) * r.stride;
  struct Case {
    uint64_t in, out;
    bool keep, bad;
    const char* what;
  };
  const Case cases[] = {
      {AREA_A, AREA_A + STATE_AREA_BYTES - 16, true, true, "state-out over state-in"},
      {AREA_A, AREA_A + STATE_AREA_BYTES, true, false, "state-out just after state-in"},
      {AREA_A, block_end - 16, true, true, "state-out over the block end"},
      {AREA_A, r.block_base - STATE_AREA_BYTES, true, false, "state-out just below the block"},
      {AREA_A, BITMAP_BASE, true, true, "state-out over the arrival bitmap"},
      {AREA_A, BITMAP_BASE + 16, true, false, "state-out after the one-beat arrival bitmap"},
      {AREA_A, UNREC_BASE - STATE_AREA_BYTES + 16, true, true, "state-out over the unrecovered bitmap"},
      {AREA_A, SCRATCH_BASE + 100ull * r.stride - 16, true, true, "state-out over the scratch end"},
      {AREA_A, SCRATCH_BASE + 100ull * r.stride, true, false, "state-out after the scratch area"},
      {block_end - 16, AREA_B, true, true, "state-in over the block"},
      {UNREC_BASE, AREA_B, true, true, "state-in over the unrecovered bitmap"},
      {SCRATCH_BASE - STATE_AREA_BYTES + 16, AREA_B, true, true, "state-in over the scratch area"},
      {BITMAP_BASE, AREA_B, true, false, "state-in over the arrival bitmap is allowed"},
      {AREA_A, AREA_A, false, false, "state-out ignored without KEEP"},
  };
  for (const Case& c : cases) {
    Descriptor y = r;
    y.state_in = c.in;
    y.state_out = c.out;
    y.keep = c.keep;
    Prediction p = eng.post(y);
    bool was_bad = p.record.outcome == OUT_BAD_DESCRIPTOR;
    check(was_bad == c.bad && (!was_bad || (!p.has_bitmap && p.writes.empty())),
          std::string("overlap: ") + c.what + ": " + p.record.to_string());
  }
  Descriptor y = coding(OP_DECODE, 0, 64, false);
  y.keep = true;
  y.state_out = UNREC_BASE - STATE_AREA_BYTES + 16;
  check(eng.post(y).record.outcome == OUT_BAD_DESCRIPTOR, "overlap: DECODE state-out over its unrecovered bitmap");
  y.keep = false;
  check(eng.post(y).record.outcome != OUT_BAD_DESCRIPTOR, "overlap: not checked for a DECODE without KEEP");
  y = r;
  y.profile = 2;
  y.state_out = AREA_A;
  check(eng.post(y).record.outcome == OUT_PROFILE_INVALID, "invalid profile is found before the overlap");

  // The scratch area against the block and both bitmaps
  const uint64_t scratch_bytes = 100ull * r.stride;
  struct Scratch {
    uint64_t base;
    bool bad;
    const char* what;
  };
  const Scratch scratches[] = {
      {block_end - 16, true, "scratch over the block end"},
      {block_end, false, "scratch just after the block"},
      {BITMAP_BASE - scratch_bytes + 16, true, "scratch over the arrival bitmap"},
      {UNREC_BASE + 16 - scratch_bytes, true, "scratch over the unrecovered bitmap"},
  };
  for (const Scratch& c : scratches) {
    Descriptor z = r;
    z.scratch_base = c.base;
    bool was_bad = eng.post(z).record.outcome == OUT_BAD_DESCRIPTOR;
    check(was_bad == c.bad, std::string("overlap: ") + c.what);
    z.opcode = OP_DECODE;
    z.keep = false;
    check(eng.post(z).record.outcome != OUT_BAD_DESCRIPTOR, std::string("not checked without KEEP: ") + c.what);
  }
}

// ============================================================================
// Profile identity
// ============================================================================

void test_identity() {
  Engine eng;
  Code ira = Code::load(g_cases + "/ira_256_128.code");
  Code rs = Code::load(g_cases + "/rs_64_56_sys.code");
  eng.load(ira, 0, IMAGE_BASE, 0, 0);
  uint32_t a = eng.model.slot(0).identity;
  check(a == profile_identity(eng.mem, IMAGE_BASE), "binary identity of the loader and of the image");
  eng.load(ira, 1, IMAGE_BASE + 0x100000, 20000, 10000);
  check(eng.model.slot(1).identity == a, "identity kept by a reload at another address and offsets");
  Model other;
  other.install_profile(2, ira, 0, 0);
  check(other.slot(2).identity == a, "identity of an installed profile");
  Code changed = ira;
  std::swap(changed.cols[0], changed.cols[1]);
  changed.build_rows();
  eng.load(changed, 2, IMAGE_BASE + 0x200000, 30000, 20000);
  check(eng.model.slot(2).identity != a, "another image gives another identity");
  eng.load(rs, 3, IMAGE_BASE + 0x300000, 60000, 0);
  check(eng.model.slot(3).identity == profile_identity(eng.mem, IMAGE_BASE + 0x300000),
        "RS identity of the loader and of the image");

  // Image bytes and identities for the second CRC implementation
  for (const auto& entry : {std::make_pair(IMAGE_BASE, a), std::make_pair(IMAGE_BASE + 0x300000,
                                                                          eng.model.slot(3).identity)}) {
    std::vector<uint8_t> head(32);
    eng.mem.read_block(entry.first, head.data(), 32);
    std::vector<uint8_t> bytes(entry.first == IMAGE_BASE ? ira.image().size() : rs.image().size());
    eng.mem.read_block(entry.first, bytes.data(), bytes.size());
    g_states << "profile " << entry.second << "\nbytes " << hex_bytes(bytes) << "\nend\n";
  }
}

// ============================================================================
// Chains
// ============================================================================

struct ChainOptions {
  uint32_t t          = 64;
  bool     trailers   = false;
  bool     restore    = false;
  int      resumes    = 4;
  bool     last_keep  = true;
  double   p_erase    = 0.45;
  uint32_t arrivals   = 6;       // open arrivals per RESUME, at most
  bool     dump       = true;
};

struct ChainStats {
  uint32_t steps = 0, pivots = 0, newly = 0, ignored = 0, not_open = 0, erasures_images = 0;
};

// A DECODE with KEEP and RESUMEs with random arrivals. Every step is checked
// against the codeword, the rank rule of its erased set and the image that
// the stand-in engine wrote, and the chain against a decode of everything
// received.
void run_chain(const std::string& name, const Code& code, const ChainOptions& opt, uint32_t seed,
               ChainStats& stats) {
  Engine eng;
  eng.rng.seed(seed);
  eng.load(code, 0);
  std::mt19937 rng(seed);
  auto cw = make_codeword(eng, code, 0, opt.t);
  const uint32_t n = code.n;
  const uint32_t k = code.k;
  std::string who = name + " chain " + std::to_string(seed);

  std::vector<uint8_t> erased(n, 0);
  std::bernoulli_distribution coin(opt.p_erase);
  for (auto& x : erased) x = coin(rng);
  Descriptor d = coding(OP_DECODE, 0, opt.t, opt.trailers);
  d.keep = true;
  d.restore_parity = opt.restore;
  d.state_out = AREA_A;
  write_block(eng, d, cw, erased);
  write_bitmap(eng.mem, BITMAP_BASE, erased);
  Prediction p = eng.run(d);
  if (!check(p.record.kept && p.state.kept, who + ": DECODE keeps a state: " + p.record.to_string())) return;
  std::vector<uint8_t> received(n, 0);
  for (uint32_t i = 0; i < n; i++) received[i] = !erased[i];
  check(check_state_image(eng.mem, AREA_A, SCRATCH_BASE, p.state.image).empty(), who + ": DECODE image round trip");
  BinaryStructure first = binary_structure(code, erased);
  bool elim = !first.cap_erasures && !first.cap_inact;
  check(p.state.image.kind == (elim ? STATE_ELIM : STATE_ERASURES) && p.state.image.generation == 1 &&
            p.state.image.erased == (elim ? first.erased_count : 0) &&
            p.state.image.free_columns == (elim ? nullity(code, erased) : 0),
        who + ": DECODE image kind, generation, erased and free columns");

  StateImage image = p.state.image;
  std::vector<uint8_t> invalid_now = image.invalid;
  std::vector<uint8_t> open_now = image.open;
  uint64_t areas[2] = {AREA_A, AREA_B};
  int live = 0;
  for (int step = 0; step < opt.resumes; step++) {
    // Arrivals: open segments, parity first, plus others of each class
    std::vector<uint32_t> open, closed, valid;
    for (uint32_t i = 0; i < n; i++) {
      if (image.open[i]) {
        open.push_back(i);
      } else if (image.invalid[i]) {
        closed.push_back(i);
      } else {
        valid.push_back(i);
      }
    }
    std::shuffle(open.begin(), open.end(), rng);
    std::stable_partition(open.begin(), open.end(), [&](uint32_t v) { return v >= k || rng() % 4 == 0; });
    std::vector<uint8_t> arrive(n, 0);
    uint32_t want = step == 1 ? 0 : 1 + rng() % opt.arrivals;
    for (uint32_t i = 0; i < open.size() && i < want; i++) arrive[open[i]] = 1;
    if (!closed.empty() && rng() % 2) arrive[closed[rng() % closed.size()]] = 1;
    if (!valid.empty() && rng() % 2) arrive[valid[rng() % valid.size()]] = 1;

    Descriptor r = coding(OP_RESUME, 0, opt.t, opt.trailers);
    r.restore_parity = opt.restore;
    r.state_in = areas[live];
    r.state_out = areas[1 - live];
    r.keep = step + 1 < opt.resumes || opt.last_keep;
    r.irq = step % 2;
    r.retry_limit = uint8_t(step % 3);
    r.unrec_addr = UNREC_BASE + 0x1000ull * uint64_t(step + 1);
    for (uint32_t i = 0; i < n; i++) {
      if (arrive[i]) write_segment(eng.mem, r, i, cw[i]);
    }
    write_bitmap(eng.mem, BITMAP_BASE, arrive);
    std::vector<uint8_t> before_in(image.bytes());
    eng.mem.read_block(r.state_in, before_in.data(), before_in.size());
    p = eng.post(r);
    std::string at = who + " step " + std::to_string(step);
    const StatePrediction& st = p.state;
    if (!check(p.record.outcome == OUT_COMPLETE || p.record.outcome == OUT_PARTIAL, at + ": " + p.record.to_string()))
      return;

    // Erased set X: the invalid set less the arrivals in it
    std::vector<uint8_t> x(n, 0);
    for (uint32_t i = 0; i < n; i++) x[i] = image.invalid[i] && !arrive[i];
    check(p.erased == listed(x), at + ": erased set is the invalid set less the arrivals");
    for (uint32_t i : st.ignored) stats.ignored += arrive[i] && !image.invalid[i];
    for (uint32_t i : st.used) stats.not_open += !image.open[i];

    // Determined set and new pivots by rank, counts of the record
    Gf2Solve solve = gf2_solve(code, x);
    std::vector<uint8_t> determined(n, 0);
    for (uint32_t j = 0; j < solve.columns; j++) determined[solve.variable[j]] = solve.determined[j];
    bool elim_in = image.kind == STATE_ELIM;
    if (elim_in) {
      check(p.determined == listed(determined), at + ": determined set is the rank rule of X");
      uint32_t pivots = nullity(code, image.invalid) - nullity(code, x);
      check(p.record.new_pivots == pivots && st.pivots.size() == pivots,
            at + ": new pivots " + std::to_string(p.record.new_pivots) + ", ranks give " + std::to_string(pivots));
      check(p.record.rank == image.inactivations - nullity(code, x) &&
                p.record.inactivations == image.inactivations && !p.record.cap_erasures && !p.record.cap_inact,
            at + ": inactivations and rank of an ELIM RESUME");
      uint32_t open_used = 0;
      for (uint32_t u : st.used) open_used += image.open[u];
      check(p.data_reads.size() == (opt.trailers ? open_used : pivots), at + ": arrivals read");
      stats.pivots += pivots;
    } else {
      stats.erasures_images++;
    }
    uint32_t newly = 0;
    for (uint32_t i = 0; i < n; i++) newly += image.open[i] && x[i] && std::binary_search(p.determined.begin(), p.determined.end(), i);
    uint32_t used = 0;
    for (uint32_t i = 0; i < n; i++) used += arrive[i] && image.invalid[i];
    check(p.record.newly_determined == (elim_in ? newly : 0) && p.record.arrivals_used == used,
          at + ": newly determined and arrivals used");
    stats.newly += newly;

    // First invariant: only newly determined requested segments, with codeword values
    std::vector<uint32_t> requested;
    for (uint32_t v : p.determined) {
      if (v < k || opt.restore) requested.push_back(v);
    }
    check(p.written == requested, at + ": written set is the requested part of the determined set");
    bool values = true;
    for (const WriteChunk& w : p.writes) {
      if (w.kind == W_PAYLOAD) values &= x[w.segment] && w.bytes == cw[w.segment];
      if (w.kind == W_STATE) values &= w.addr >= r.state_out && w.addr + w.bytes.size() <= r.state_out + st.image.bytes();
      if (w.kind == W_BITMAP) values &= w.addr == r.unrec_addr;
    }
    check(values, at + ": writes hold codeword values, the bitmap and state-out only");
    for (uint32_t v = 0; v < k; v++) {
      bool unrec = x[v] && !std::binary_search(p.written.begin(), p.written.end(), v);
      if (has_bit(p.bitmap, v) != unrec) {
        check(false, at + ": unrecovered bit " + std::to_string(v));
        break;
      }
    }

    // The engine stand-in writes, and state-in is left as it was
    std::vector<uint8_t> out = eng.apply(p);
    std::vector<uint8_t> after_in(before_in.size());
    eng.mem.read_block(r.state_in, after_in.data(), after_in.size());
    check(after_in == before_in, at + ": state-in unchanged");
    for (uint32_t i = 0; i < n; i++) {
      received[i] |= arrive[i];
      invalid_now[i] = x[i] && !std::binary_search(p.written.begin(), p.written.end(), i);
      open_now[i] = x[i] && !std::binary_search(p.determined.begin(), p.determined.end(), i);
    }
    if (r.keep) {
      check(p.record.kept && st.image.generation == image.generation + 1 &&
                check_state_image(eng.mem, r.state_out, SCRATCH_BASE, st.image).empty(),
            at + ": state-out round trip");
      if (opt.dump && step == 0) dump_state(at, out, st.image);
      image = st.image;
      live = 1 - live;
    } else {
      check(!p.record.kept && !st.kept, at + ": no state without KEEP");
    }
    stats.steps++;

    // RESUME step for galois (the first and third of a chain): invalid set,
    // X and the model's result
    if (opt.dump && elim_in && g_resumes && (step == 0 || step == 2)) {
      g_resumes << "case " << name << " " << n << " " << code.m << "\n";
      for (uint32_t c = 0; c < code.m; c++) {
        g_resumes << "r";
        for (uint16_t v : code.rows[c]) {
          if (st.in.invalid[v]) g_resumes << " " << v;
        }
        g_resumes << "\n";
      }
      g_resumes << "invalid" << join(listed(st.in.invalid)) << "\nerased" << join(p.erased)
                << "\ndetermined" << join(p.determined) << "\npivots " << unsigned(p.record.new_pivots)
                << "\nend\n";
    }
    if (!r.keep) break;
  }

  // Second invariant: the chain holds what a decode of everything received determines
  std::vector<uint8_t> total(n, 0);
  for (uint32_t i = 0; i < n; i++) total[i] = !received[i];
  if (elim) {
    BinaryStructure all = binary_structure(code, total);
    bool ok = true;
    for (uint32_t i = 0; i < n && ok; i++) {
      bool valid = received[i] || (all.ml_state[i] == VS_DETERMINED && (i < k || opt.restore));
      std::vector<uint8_t> now = read_segment(eng.mem, d, i);
      if (valid) ok = now == cw[i] && !invalid_now[i];
      else ok = invalid_now[i] && (open_now[i] != 0) == (all.ml_state[i] != VS_DETERMINED);
      if (!ok) check(false, who + ": segment " + std::to_string(i) + " after the chain");
    }
    check(ok, who + ": valid set after the chain is the decode of everything received");
    if (opt.dump && g_chains && all.erased_count <= 1200) {
      g_chains << "case " << name << " " << n << " " << code.m << "\n";
      for (uint32_t c = 0; c < code.m; c++) {
        g_chains << "r";
        for (uint16_t v : code.rows[c]) {
          if (total[v]) g_chains << " " << v;
        }
        g_chains << "\n";
      }
      std::vector<uint32_t> chain_determined;
      for (uint32_t i = 0; i < n; i++) {
        if (total[i] && !open_now[i]) chain_determined.push_back(i);
      }
      g_chains << "erased" << join(listed(total)) << "\nrank " << gf2_solve(code, total).rank << "\ndetermined"
               << join(chain_determined) << "\nend\n";
    }
  }
}

void test_chains() {
  struct Plan {
    const char* code;
    int chains;
    ChainOptions opt;
  };
  ChainOptions plain;
  ChainOptions trailers = plain;
  trailers.trailers = true;
  ChainOptions restore = trailers;
  restore.restore = true;
  ChainOptions short_chain = plain;
  short_chain.resumes = 3;
  short_chain.last_keep = false;
  ChainOptions sparse = plain;
  sparse.p_erase = 0.52;
  ChainOptions sparse_trailers = restore;
  sparse_trailers.p_erase = 0.52;
  ChainOptions dense = plain;
  dense.p_erase = 0.48;
  dense.arrivals = 3;
  dense.resumes = 6;
  const Plan plans[] = {
      {"ira_32_16.code", 12, plain},      {"ira_32_16.code", 8, trailers},   {"ira_128_64.code", 12, dense},
      {"ira_128_64.code", 8, restore},   {"ldpc_reg_64.code", 12, plain},   {"ldpc_irr_96.code", 10, short_chain},
      {"ira_256_128.code", 6, dense},     {"ldpc_reg_256.code", 6, sparse_trailers}, {"ldpc_irr_384.code", 4, sparse},
  };
  for (const Plan& plan : plans) {
    Code code = Code::load(g_cases + "/" + plan.code);
    ChainStats stats;
    for (int c = 0; c < plan.chains; c++) run_chain(plan.code, code, plan.opt, uint32_t(1000 + 37 * c), stats);
    std::printf("%s: %u RESUMEs, %u new pivots, %u newly determined, %u arrivals ignored, %u used closed, %u from ERASURES\n",
                plan.code, stats.steps, stats.pivots, stats.newly, stats.ignored, stats.not_open,
                stats.erasures_images);
    check(stats.steps > 0 && stats.pivots > 0, std::string(plan.code) + ": chains ran with new pivots");
  }
}

// ============================================================================
// Team code near the threshold
// ============================================================================

void test_team_chain() {
  Engine eng;
  Code code = Code::load(g_cases + "/ira_2048_1024.code");
  eng.load(code, 0);
  auto cw = make_codeword(eng, code, 0, 64);
  std::mt19937 rng(47);
  std::vector<uint8_t> erased;
  BinaryStructure s;
  int tries = 0;
  for (; tries < 200; tries++) {
    erased.assign(code.n, 0);
    std::bernoulli_distribution coin(0.47);
    for (auto& x : erased) x = coin(rng);
    s = binary_structure(code, erased);
    if (!s.cap_inact && !s.cap_erasures && s.inactivations > s.rank) break;
  }
  if (!check(tries < 200, "team code: PARTIAL pattern near 0.47 found")) return;
  Descriptor d = coding(OP_DECODE, 0, 64, true);
  d.keep = true;
  d.state_out = AREA_A;
  write_block(eng, d, cw, erased);
  write_bitmap(eng.mem, BITMAP_BASE, erased);
  Prediction p = eng.run(d);
  const StateImage& img = p.state.image;
  check(p.record.kept && img.kind == STATE_ELIM && img.free_columns == s.inactivations - s.rank &&
            check_state_image(eng.mem, AREA_A, SCRATCH_BASE, img).empty(),
        "team code DECODE with KEEP: " + p.record.to_string());
  std::printf("team code: %u erased, %u inactivations, rank %u, %u open, image %llu beats\n", s.erased_count,
              s.inactivations, s.rank, img.open_count, (unsigned long long)(img.bytes() / 16));

  // Eight open parity arrivals
  Descriptor r = coding(OP_RESUME, 0, 64, true);
  r.state_in = AREA_A;
  r.state_out = AREA_B;
  r.keep = true;
  std::vector<uint8_t> arrive(code.n, 0);
  uint32_t count = 0;
  for (uint32_t v = code.n; v-- > code.k && count < 8;) {
    if (img.open[v]) {
      arrive[v] = 1;
      write_segment(eng.mem, r, v, cw[v]);
      count++;
    }
  }
  write_bitmap(eng.mem, BITMAP_BASE, arrive);
  Prediction q = eng.run(r);
  std::vector<uint8_t> x(code.n, 0);
  for (uint32_t i = 0; i < code.n; i++) x[i] = img.invalid[i] && !arrive[i];
  bool values = true;
  for (const WriteChunk& w : q.writes) {
    if (w.kind == W_PAYLOAD) values &= w.bytes == cw[w.segment];
  }
  check(values && q.record.arrivals_used == count &&
            q.record.new_pivots == nullity(code, img.invalid) - nullity(code, x) &&
            q.data_reads.size() == count && check_state_image(eng.mem, AREA_B, SCRATCH_BASE, q.state.image).empty(),
        "team code RESUME with eight parity arrivals: " + q.record.to_string());
  std::printf("team code RESUME: %u arrivals, %u new pivots, %u newly determined, %u written, %u open left\n", count,
              q.record.new_pivots, q.record.newly_determined, unsigned(q.written.size()), q.state.image.open_count);
}

// ============================================================================
// ERASURES images
// ============================================================================

// A RESUME from an ERASURES image predicts as a DECODE of X, checked here
// against the model's own DECODE of X on the same memory
void compare_with_decode(Engine& eng, const Prediction& q, const Descriptor& r, const std::string& what) {
  Descriptor d = r;
  d.opcode = OP_DECODE;
  d.keep = false;
  d.erasure_addr = BITMAP_BASE + 0x10000;
  std::vector<uint8_t> x(q.state.in.n, 0);
  for (uint32_t i = 0; i < x.size(); i++) x[i] = q.state.in.invalid[i];
  for (uint32_t u : q.state.used) x[u] = 0;
  write_bitmap(eng.mem, d.erasure_addr, x);
  Prediction p = eng.model.predict(d, 0, eng.mem);
  check(p.written == q.written && p.record.outcome == q.record.outcome &&
            p.record.cap_erasures == q.record.cap_erasures && p.record.cap_inact == q.record.cap_inact &&
            p.record.inactivations == q.record.inactivations && p.record.rank == q.record.rank &&
            p.bitmap == q.bitmap,
        what + ": RESUME from ERASURES equals a DECODE of X: " + q.record.to_string() + " against " +
            p.record.to_string());
  bool values = true;
  for (size_t i = 0; i < p.writes.size() && i < q.writes.size(); i++) {
    if (p.writes[i].kind == W_PAYLOAD) values &= p.writes[i].bytes == q.writes[i].bytes;
  }
  check(values, what + ": same values as the DECODE of X");
}

void test_erasures() {
  // Capacity: a 129th inactivation keeps the iterative result
  {
    Engine eng;
    Code code = Code::load(g_cases + "/inact_cap_448_256.code");
    eng.load(code, 0);
    auto cw = make_codeword(eng, code, 0, 32);
    std::vector<uint8_t> erased(code.n, 0);
    for (uint32_t v = 0; v < 137; v++) erased[v] = 1;
    for (uint32_t v = 240; v < 248; v++) erased[v] = 1;
    Descriptor d = coding(OP_DECODE, 0, 32, false);
    d.keep = true;
    d.state_out = AREA_A;
    write_block(eng, d, cw, erased);
    write_bitmap(eng.mem, BITMAP_BASE, erased);
    Prediction p = eng.post(d);
    std::vector<uint8_t> bytes = eng.apply(p);
    const StateImage& img = p.state.image;
    check(p.record.cap_inact && img.kind == STATE_ERASURES && img.body_beats == 0 && img.erased == 0 &&
              img.inactivations == 0 && img.free_columns == 0 &&
              check_state_image(eng.mem, AREA_A, SCRATCH_BASE, img).empty(),
          "CAP_INACT keeps an ERASURES image: " + p.record.to_string());
    dump_state("erasures", bytes, img);

    // Source 0 arrives: 128 inactivations suffice, and the image turns ELIM
    Descriptor r = coding(OP_RESUME, 0, 32, false);
    r.state_in = AREA_A;
    r.state_out = AREA_B;
    r.keep = true;
    std::vector<uint8_t> arrive(code.n, 0);
    arrive[0] = 1;
    write_segment(eng.mem, r, 0, cw[0]);
    write_bitmap(eng.mem, BITMAP_BASE, arrive);
    Prediction q = eng.post(r);
    compare_with_decode(eng, q, r, "capacity code");
    check(!q.record.cap_inact && q.state.image.kind == STATE_ELIM && q.record.new_pivots == 0 &&
              q.state.numbering.size() == q.state.image.erased,
          "ELIM image after the capacity is met: " + q.record.to_string());
    eng.apply(q);
    check(check_state_image(eng.mem, AREA_B, SCRATCH_BASE, q.state.image).empty(), "capacity chain image round trip");
  }

  // More than 4,096 erasures (the chain of the review's fifth case, at the
  // team's 4,400-segment code)
  {
    Engine eng;
    Code code = Code::load(g_cases + "/ira_4400_200.code");
    eng.load(code, 0);
    auto cw = make_codeword(eng, code, 0, 16);
    std::mt19937 rng(5);
    std::vector<uint8_t> erased(code.n, 0);
    uint32_t e = 0;
    for (uint32_t v = 0; v < code.n && e < 4150; v++) {
      if (v < code.k || rng() % 32) {
        erased[v] = 1;
        e++;
      }
    }
    Descriptor d = coding(OP_DECODE, 0, 16, false);
    d.keep = true;
    d.restore_parity = true;
    d.state_out = AREA_A;
    write_block(eng, d, cw, erased);
    write_bitmap(eng.mem, BITMAP_BASE, erased);
    Prediction p = eng.run(d);
    check(p.record.cap_erasures && p.state.image.kind == STATE_ERASURES,
          "CAP_ERASURES keeps an ERASURES image: " + p.record.to_string());
    Descriptor r = coding(OP_RESUME, 0, 16, false);
    r.restore_parity = true;
    r.state_in = AREA_A;
    r.state_out = AREA_B;
    r.keep = true;
    std::vector<uint8_t> arrive(code.n, 0);
    uint32_t count = 0;
    for (uint32_t v = code.n; v-- > 0 && count < 120;) {
      if (p.state.image.invalid[v]) {
        arrive[v] = 1;
        write_segment(eng.mem, r, v, cw[v]);
        count++;
      }
    }
    write_bitmap(eng.mem, BITMAP_BASE, arrive);
    Prediction q = eng.post(r);
    compare_with_decode(eng, q, r, "4,400-segment code");
    check(!q.record.cap_erasures && q.record.arrivals_used == count, "below 4,096 after the arrivals: " + q.record.to_string());
    eng.apply(q);
  }

  // RS: nothing determined beyond n - k, everything once enough arrive
  for (const char* name : {"rs_15_11_sys.code", "rs_255_223_root.code"}) {
    Engine eng;
    Code code = Code::load(g_cases + "/" + name);
    eng.load(code, 1);
    auto cw = make_codeword(eng, code, 1, 256);
    const uint32_t m = code.n - code.k;
    for (int trailers = 0; trailers < 2; trailers++) {
      std::vector<uint8_t> erased(code.n, 0);
      for (uint32_t v = 0; v < m + 3; v++) erased[(v * 7 + 1) % code.n] = 1;
      Descriptor d = coding(OP_DECODE, 1, 256, trailers);
      d.keep = true;
      d.state_out = AREA_A;
      write_block(eng, d, cw, erased);
      write_bitmap(eng.mem, BITMAP_BASE, erased);
      Prediction p = eng.run(d);
      check(p.record.outcome == OUT_PARTIAL && p.written.empty() && p.state.image.kind == STATE_ERASURES &&
                p.state.image.open_count == m + 3 && p.data_reads.empty(),
            std::string(name) + ": RS DECODE with KEEP beyond n - k: " + p.record.to_string());

      // First RESUME: two arrivals, still one too many erased
      Descriptor r = coding(OP_RESUME, 1, 256, trailers);
      r.state_in = AREA_A;
      r.state_out = AREA_B;
      r.keep = true;
      std::vector<uint8_t> arrive(code.n, 0);
      std::vector<uint32_t> invalid = listed(p.state.image.invalid);
      for (uint32_t i = 0; i < 2; i++) arrive[invalid[i]] = 1;
      for (uint32_t i = 0; i < code.n; i++) {
        if (arrive[i]) write_segment(eng.mem, r, i, cw[i]);
      }
      write_bitmap(eng.mem, BITMAP_BASE, arrive);
      Prediction q = eng.run(r);
      check(q.record.outcome == OUT_PARTIAL && q.written.empty() && q.record.newly_determined == 0 &&
                q.record.arrivals_used == 2 && q.state.image.generation == 2,
            std::string(name) + ": RS RESUME one short: " + q.record.to_string());

      // Second RESUME without KEEP: one more arrival determines the rest
      Descriptor s = r;
      s.state_in = AREA_B;
      s.keep = false;
      arrive.assign(code.n, 0);
      arrive[invalid[2]] = 1;
      write_segment(eng.mem, s, invalid[2], cw[invalid[2]]);
      write_bitmap(eng.mem, BITMAP_BASE, arrive);
      Prediction t = eng.post(s);
      compare_with_decode(eng, t, s, name);
      bool values = true;
      for (const WriteChunk& w : t.writes) {
        if (w.kind == W_PAYLOAD) values &= w.bytes == cw[w.segment];
      }
      uint32_t sources = 0;
      for (uint32_t v : invalid) sources += v < code.k;
      check(t.record.outcome == OUT_COMPLETE && values && !t.record.kept && t.state.newly.size() == m &&
                t.record.newly_determined == 0 && t.record.recovered == sources - (invalid[0] < code.k) -
                                                                            (invalid[1] < code.k) - (invalid[2] < code.k),
            std::string(name) + ": RS RESUME completes: " + t.record.to_string());
      eng.apply(t);
    }
  }
}

// ============================================================================
// RS determinacy of an image
// ============================================================================

// Systematic table [A | I] with A drawn without zeros
Code systematic_rs(uint32_t n, uint32_t k, uint32_t seed) {
  std::mt19937 rng(seed);
  Code code;
  code.kind = KIND_RS;
  code.n = n;
  code.k = k;
  code.m = n - k;
  code.h.assign(code.m, std::vector<uint8_t>(n, 0));
  for (uint32_t i = 0; i < code.m; i++) {
    for (uint32_t j = 0; j < k; j++) code.h[i][j] = uint8_t(1 + rng() % 255);
    code.h[i][k + i] = 1;
  }
  return code;
}

// Rows 0 and 1 on columns a and b made singular. With two rows the columns
// are then dependent, with more rows only that minor is.
void singular_minor(Code& code, uint32_t a, uint32_t b) {
  uint8_t ratio = gf_mul(code.h[1][a], gf_inv(code.h[0][a]));
  code.h[1][b] = gf_mul(code.h[0][b], ratio);
}

// Column b a multiple of column a on every row
void dependent_columns(Code& code, uint32_t a, uint32_t b, uint8_t factor) {
  for (uint32_t i = 0; i < code.m; i++) code.h[i][b] = gf_mul(code.h[i][a], factor);
}

void dump_rs_image(const std::string& name, const Code& code, bool restore, const std::vector<uint8_t>& erased,
                   const Prediction& p) {
  if (!g_rs_images) return;
  g_rs_images << "case " << name << " " << code.n << " " << code.k << " " << restore << "\n";
  for (const auto& row : code.h) {
    g_rs_images << "h";
    for (uint8_t x : row) g_rs_images << " " << unsigned(x);
    g_rs_images << "\n";
  }
  g_rs_images << "erased" << join(listed(erased)) << "\n"
              << "written" << join(p.written) << "\n"
              << "kept " << p.state.kept << "\n"
              << "open" << join(listed(p.state.image.open)) << "\n"
              << "invalid" << join(listed(p.state.image.invalid)) << "\nend\n";
}

void test_rs_determinacy() {
  struct Table {
    std::string name;
    Code        code;
  };
  std::vector<Table> tables;
  tables.push_back({"rs_15_11_sys", Code::load(g_cases + "/rs_15_11_sys.code")});
  Code two = systematic_rs(16, 14, 71);
  singular_minor(two, 3, 9);
  tables.push_back({"sys_16_14_minor_3_9", two});
  Code four = systematic_rs(20, 16, 72);
  singular_minor(four, 3, 9);
  tables.push_back({"sys_20_16_minor_3_9", four});
  Code dependent = systematic_rs(20, 16, 73);
  dependent_columns(dependent, 3, 9, 0x1D);
  tables.push_back({"sys_20_16_dependent_3_9", dependent});

  // The minor is singular by the model's own arithmetic
  check((gf_mul(two.h[0][3], two.h[1][9]) ^ gf_mul(two.h[0][9], two.h[1][3])) == 0, "2x2 minor on columns 3 and 9 singular");
  check(gf_mul(four.h[2][3], four.h[3][9]) != gf_mul(four.h[2][9], four.h[3][3]), "rows 2 and 3 of the 20-segment table keep columns 3 and 9 apart");

  for (const Table& table : tables) {
    const Code& code = table.code;
    const uint32_t n = code.n, k = code.k, m = code.n - code.k;
    std::vector<std::pair<std::string, std::vector<uint32_t>>> sets = {
        {"none", {}},
        {"one parity", {k}},
        {"all parity", {}},
        {"source 3", {3}},
        {"sources 3 and 9", {3, 9}},
        {"sources 3 and 9 and a parity", {3, 9, k + 1}},
        {"sources 3 and 5", {3, 5}},
        {"n - k sources with 3 and 9", {}},
        {"n - k + 1", {}},
    };
    for (uint32_t j = k; j < n; j++) sets[2].second.push_back(j);
    sets[7].second = {3, 9};
    for (uint32_t j = 0; sets[7].second.size() < m; j++)
      if (j != 3 && j != 9) sets[7].second.push_back(j);
    std::sort(sets[7].second.begin(), sets[7].second.end());
    for (uint32_t j = 0; j <= m; j++) sets[8].second.push_back(j * 3 + 1);
    for (int restore = 0; restore < 2; restore++) {
      for (const auto& set : sets) {
        Engine eng;
        eng.load(code, 2);
        auto cw = make_codeword(eng, code, 2, 32);
        std::vector<uint8_t> erased(n, 0);
        for (uint32_t v : set.second) erased[v] = 1;
        Descriptor d = coding(OP_DECODE, 2, 32, false);
        d.keep = true;
        d.restore_parity = restore;
        d.state_out = AREA_A;
        write_block(eng, d, cw, erased);
        write_bitmap(eng.mem, BITMAP_BASE, erased);
        Prediction p = eng.run(d);
        std::string what = table.name + ", " + set.first + (restore ? ", RESTORE_PARITY" : "");
        dump_rs_image(table.name + "_" + std::to_string(restore) + "_" + std::to_string(&set - sets.data()), code,
                      restore, erased, p);

        // Open is all of X or none of it, and none exactly when the segments were written
        bool solved = rs_image_determined(code, erased, restore);
        uint32_t x = uint32_t(set.second.size());
        const StateImage& img = p.state.image;
        bool sets_ok = p.state.kept && img.kind == STATE_ERASURES && img.open_count == (solved ? 0 : x);
        for (uint32_t v : set.second) {
          bool written = std::binary_search(p.written.begin(), p.written.end(), v);
          sets_ok &= written == (solved && (v < k || restore));
          sets_ok &= img.invalid[v] == !written;
        }
        check(sets_ok, what + ": image sets follow the inversion: " + p.record.to_string());
        check(check_state_image(eng.mem, AREA_A, SCRATCH_BASE, img).empty(), what + ": image round trip");

        // A lost parity without RESTORE_PARITY is never inverted
        bool parity_only = x && set.second.front() >= k;
        if (parity_only && !restore) check(img.open_count == x && img.invalid_count == x, what + ": no inversion, X open");
      }
    }
  }

  // The singular pair: nothing written, both open, one arrival brings the other
  for (bool keep : {true, false}) {
    Engine eng;
    eng.load(two, 2);
    auto cw = make_codeword(eng, two, 2, 48);
    std::vector<uint8_t> erased(two.n, 0);
    erased[3] = erased[9] = 1;
    Descriptor d = coding(OP_DECODE, 2, 48, true);
    d.keep = true;
    d.state_out = AREA_A;
    write_block(eng, d, cw, erased);
    write_bitmap(eng.mem, BITMAP_BASE, erased);
    Prediction p = eng.run(d);
    check(p.record.outcome == OUT_PARTIAL && p.written.empty() && p.data_reads.empty() && p.record.unrecovered == 2 &&
              p.state.image.open_count == 2 && p.state.image.invalid_count == 2,
          "singular pair: DECODE with KEEP determines neither: " + p.record.to_string());
    Descriptor r = coding(OP_RESUME, 2, 48, true);
    r.state_in = AREA_A;
    r.state_out = AREA_B;
    r.keep = keep;
    std::vector<uint8_t> arrive(two.n, 0);
    arrive[9] = 1;
    write_segment(eng.mem, r, 9, cw[9]);
    write_bitmap(eng.mem, BITMAP_BASE, arrive);
    Prediction q = eng.run(r);
    bool value = false;
    for (const WriteChunk& w : q.writes) value |= w.kind == W_PAYLOAD && w.segment == 3 && w.bytes == cw[3];
    check(q.record.outcome == OUT_COMPLETE && q.written == std::vector<uint32_t>{3} && value &&
              q.record.recovered == 1 && q.record.arrivals_used == 1 && q.record.unrecovered == 0 &&
              q.record.kept == keep && (!keep || (q.state.image.open_count == 0 && q.state.image.invalid_count == 0)),
          std::string("singular pair: RESUME with one of them writes the other") + (keep ? " and keeps" : "") + ": " +
              q.record.to_string());
    std::vector<uint8_t> left(two.n, 0);
    left[3] = 1;
    if (keep) dump_rs_image("sys_16_14_minor_resume", two, false, left, q);
  }
}

// ============================================================================
// BAD_STATE and errors
// ============================================================================

struct Setup {
  Engine eng;
  Code code;
  std::vector<std::vector<uint8_t>> cw;
  Descriptor decode;
  Prediction first;
  std::vector<uint8_t> image;   // bytes of the DECODE's image

  explicit Setup(const std::string& name, uint32_t slot = 0, double p = 0.48, uint32_t seed = 3) {
    code = Code::load(g_cases + "/" + name);
    eng.load(code, slot);
    cw = make_codeword(eng, code, slot, 64);
    std::mt19937 rng(seed);
    std::vector<uint8_t> erased;
    for (int tries = 0; tries < 500; tries++) {
      erased.assign(code.n, 0);
      std::bernoulli_distribution coin(p);
      for (auto& x : erased) x = coin(rng);
      BinaryStructure s = binary_structure(code, erased);
      if (!s.cap_inact && s.inactivations > s.rank + 1) break;
    }
    decode = coding(OP_DECODE, slot, 64, true);
    decode.keep = true;
    decode.state_out = AREA_A;
    decode.erasure_addr = BITMAP_BASE + 0x8000;
    write_block(eng, decode, cw, erased);
    write_bitmap(eng.mem, decode.erasure_addr, erased);
    first = eng.post(decode);
    image = eng.apply(first);
  }

  // RESUME from AREA_A with the given open arrivals, parity first
  Descriptor resume(uint32_t count, std::vector<uint32_t>* chosen = nullptr) {
    Descriptor r = coding(OP_RESUME, decode.profile, 64, true);
    r.state_in = AREA_A;
    r.state_out = AREA_B;
    r.keep = true;
    r.retry_limit = 1;
    std::vector<uint8_t> arrive(code.n, 0);
    uint32_t got = 0;
    for (uint32_t v = code.n; v-- > 0 && got < count;) {
      if (first.state.image.open[v]) {
        arrive[v] = 1;
        write_segment(eng.mem, r, v, cw[v]);
        if (chosen) chosen->push_back(v);
        got++;
      }
    }
    write_bitmap(eng.mem, BITMAP_BASE, arrive);
    return r;
  }
};

bool all_bits(const Prediction& p, uint32_t k) {
  for (uint32_t i = 0; i < k; i++) {
    if (!has_bit(p.bitmap, i)) return false;
  }
  return p.record.unrecovered == k;
}

void expect_bad_state(Engine& eng, const Descriptor& r, uint32_t cause, const std::string& what, uint32_t k,
                      uint32_t checks = 0) {
  Prediction p = eng.probe(r);
  check(!checks || p.state.bad_state_checks == checks,
        "BAD_STATE " + what + ": checks " + std::to_string(p.state.bad_state_checks) + ", expected " +
            std::to_string(checks));
  check(p.record.outcome == OUT_BAD_STATE && p.state.bad_state_cause == cause && all_bits(p, k) &&
            p.writes.size() == 1 && p.writes[0].kind == W_BITMAP && !p.record.kept && p.record.attempts == 1 &&
            p.record.recovered == 0,
        "BAD_STATE " + what + ": " + p.record.to_string() + " cause " + std::to_string(p.state.bad_state_cause));
}

void test_bad_state() {
  Setup s("ira_128_64.code");
  const uint32_t k = s.code.k;
  Descriptor r = s.resume(2);
  Prediction good = s.eng.probe(r);
  check(good.record.outcome == OUT_COMPLETE || good.record.outcome == OUT_PARTIAL,
        "the RESUME before any corruption passes: " + good.record.to_string());

  // Header fields, each with a valid CRC so that only the field decides
  auto corrupt = [&](size_t offset, uint8_t flip, uint32_t cause, const char* what, uint32_t checks,
                     bool fix_crc = true) {
    std::vector<uint8_t> bad = s.image;
    bad[offset] ^= flip;
    if (fix_crc) {
      uint32_t crc = state_crc(bad.data(), bad.size());
      for (int i = 0; i < 4; i++) bad[0x3C + i] = uint8_t(crc >> (8 * i));
      // the generation word carries the CRC of the live image
      s.eng.mem.write_block(SCRATCH_BASE, generation_word(s.first.state.image.generation, crc));
    }
    s.eng.mem.write_block(AREA_A, bad);
    expect_bad_state(s.eng, r, cause, what, k, checks);
    s.eng.mem.write_block(AREA_A, s.image);
    uint32_t crc = state_crc(s.image.data(), s.image.size());
    s.eng.mem.write_block(SCRATCH_BASE, generation_word(s.first.state.image.generation, crc));
  };
  corrupt(0x00, 0x01, 1, "magic", SC_MAGIC);
  corrupt(0x04, 0x02, 1, "version", SC_VERSION);
  corrupt(0x05, 0x02, 1, "kind 3", SC_KIND);
  corrupt(0x06, 0x01, 2, "profile slot", SC_PROFILE);
  corrupt(0x0C, 0x10, 2, "identity", SC_IDENTITY);
  corrupt(0x10, 0x01, 2, "n", SC_N);
  corrupt(0x13, 0x01, 2, "k", SC_K);
  corrupt(0x14, 0x10, 3, "T", SC_SEG_SIZE);
  corrupt(0x18, 0x10, 3, "stride", SC_STRIDE);
  corrupt(0x21, 0x01, 3, "block base", SC_BLOCK_BASE);
  corrupt(0x2C, 0x01, 3, "scratch base", SC_SCRATCH_BASE);
  corrupt(0x07, 0x01, 3, "TRAILERS", SC_FLAGS);
  corrupt(0x07, 0x02, 3, "RESTORE_PARITY", SC_FLAGS);
  corrupt(0x39, 0x20, 4, "ELIM body above 5,121 beats", SC_BODY_BEATS);
  corrupt(0x08, 0x01, 5, "generation against the word", SC_GEN_WORD | SC_GEN_ZERO);
  corrupt(0x40, 0x01, 6, "invalid bitmap under the CRC", SC_IMAGE_CRC, false);
  corrupt(s.image.size() - 3, 0x40, 6, "body under the CRC", SC_IMAGE_CRC, false);
  corrupt(0x3C, 0x01, 5, "CRC field against the word", SC_GEN_CRC, false);

  // Generation 0 in both the header and the word fails that check alone
  {
    std::vector<uint8_t> bad = s.image;
    for (int i = 0; i < 4; i++) bad[0x08 + i] = 0;
    uint32_t crc = state_crc(bad.data(), bad.size());
    for (int i = 0; i < 4; i++) bad[0x3C + i] = uint8_t(crc >> (8 * i));
    s.eng.mem.write_block(AREA_A, bad);
    s.eng.mem.write_block(SCRATCH_BASE, generation_word(0, crc));
    expect_bad_state(s.eng, r, 5, "generation 0", k, SC_GEN_ZERO);
    s.eng.mem.write_block(AREA_A, s.image);
    s.eng.mem.write_block(SCRATCH_BASE, generation_word(s.first.state.image.generation,
                                                        state_crc(s.image.data(), s.image.size())));
  }

  // An ERASURES image with a body, and an ELIM image on an RS profile
  {
    StateImage img = s.first.state.image;
    img.kind = STATE_ERASURES;
    std::vector<uint8_t> body(16ull * img.body_beats, 0);
    std::vector<uint8_t> bytes = assemble_state(img, body);
    uint32_t crc = state_crc(bytes.data(), bytes.size());
    s.eng.mem.write_block(AREA_A, bytes);
    s.eng.mem.write_block(SCRATCH_BASE, generation_word(img.generation, crc));
    expect_bad_state(s.eng, r, 4, "ERASURES image with a body", k);
    s.eng.mem.write_block(AREA_A, s.image);
    s.eng.mem.write_block(SCRATCH_BASE, generation_word(1, state_crc(s.image.data(), s.image.size())));
  }
  {
    Engine eng;
    Code rs = Code::load(g_cases + "/rs_15_11_sys.code");
    eng.load(rs, 0);
    StateImage img;
    img.kind = STATE_ELIM;
    img.generation = 1;
    img.identity = eng.model.slot(0).identity;
    img.n = rs.n;
    img.k = rs.k;
    img.seg_size = 64;
    img.stride = 80;
    img.block_base = BLOCK_BASE;
    img.scratch_base = SCRATCH_BASE;
    img.invalid.assign(rs.n, 0);
    img.open.assign(rs.n, 0);
    img.body_beats = elim_body_beats(0);
    std::vector<uint8_t> bytes = assemble_state(img, std::vector<uint8_t>(16 * img.body_beats, 0));
    eng.mem.write_block(AREA_A, bytes);
    eng.mem.write_block(SCRATCH_BASE, generation_word(1, state_crc(bytes.data(), bytes.size())));
    Descriptor x = coding(OP_RESUME, 0, 64, false);
    x.state_in = AREA_A;
    write_bitmap(eng.mem, BITMAP_BASE, std::vector<uint8_t>(rs.n, 0));
    expect_bad_state(eng, x, 1, "ELIM image on an RS profile", rs.k, SC_ELIM_RS);
    img.kind = STATE_ERASURES;
    img.body_beats = 0;
    bytes = assemble_state(img, {});
    eng.mem.write_block(AREA_A, bytes);
    eng.mem.write_block(SCRATCH_BASE, generation_word(1, state_crc(bytes.data(), bytes.size())));
    check(eng.post(x).record.outcome == OUT_COMPLETE, "empty ERASURES image on an RS profile resumes");
  }

  // Descriptor against the image: these fields must agree, the others may differ
  {
    auto differ = [&](void (*change)(Descriptor&), uint32_t cause, const char* what) {
      Descriptor x = r;
      change(x);
      expect_bad_state(s.eng, x, cause, what, k);
    };
    differ([](Descriptor& x) { x.seg_size = 48; }, 3, "descriptor T");
    differ([](Descriptor& x) { x.stride += 16; }, 3, "descriptor stride");
    differ([](Descriptor& x) { x.block_base += 16; }, 3, "descriptor block base");
    differ([](Descriptor& x) { x.trailers = false; }, 3, "descriptor TRAILERS");
    differ([](Descriptor& x) { x.restore_parity = true; }, 3, "descriptor RESTORE_PARITY");
    Descriptor x = r;
    x.keep = false;
    x.irq = !x.irq;
    x.retry_limit = 9;
    x.scratch_slots = 4000;
    x.unrec_addr += 0x10000;
    Prediction p = s.eng.probe(x);
    check(p.record.outcome == good.record.outcome && p.written == good.written,
          "KEEP, IRQ, retry limit, slots and bitmap address may differ: " + p.record.to_string());
    x = r;
    x.scratch_base += 16;
    Prediction q = s.eng.probe(x);
    check(q.record.outcome == OUT_BAD_STATE && q.state.bad_state_cause == 3, "descriptor scratch base");
  }

  // Slot identity: a reload of the same image keeps the state, another image does not
  {
    s.eng.load(s.code, 0, IMAGE_BASE + 0x80000, 5000, 5000);
    Prediction p = s.eng.probe(r);
    check(p.record.outcome == good.record.outcome, "state kept across a reload of the same image");
    Code changed = s.code;
    std::swap(changed.cols[3], changed.cols[4]);
    changed.build_rows();
    s.eng.load(changed, 0, IMAGE_BASE + 0x100000, 10000, 10000);
    expect_bad_state(s.eng, r, 2, "after a reload of another image", k);
    s.eng.load(s.code, 1, IMAGE_BASE + 0x180000, 20000, 20000);
    Descriptor x = r;
    x.profile = 1;
    expect_bad_state(s.eng, x, 2, "same code in another slot", k, SC_PROFILE);
    s.eng.load(s.code, 0, IMAGE_BASE, 0, 0);
  }
}

// A chain posted ahead of the engine, and a stale image behind a failed RESUME
void test_sequences() {
  // Posted back to back: each RESUME is predicted from what the jobs before
  // it will have written
  {
    Setup a("ira_128_64.code", 0, 0.48, 9);
    Setup b("ira_128_64.code", 0, 0.48, 9);
    std::vector<uint32_t> chosen;
    Descriptor r1 = a.resume(2, &chosen);
    b.resume(2);
    Descriptor r2 = r1;
    r2.state_in = AREA_B;
    r2.state_out = AREA_A;
    Prediction a1 = a.eng.run(r1);
    Prediction a2 = a.eng.run(r2);
    Prediction b1 = b.eng.post(r1);
    Prediction b2 = b.eng.post(r2);
    b.eng.apply(b1);
    b.eng.apply(b2);
    check(a2.record.compare(b2.record).empty() && a2.state.image.documented() == b2.state.image.documented() &&
              b2.state.in_pending && !a2.state.in_pending,
          "RESUME posted before the job it follows is done: " + b2.record.to_string());
  }

  // The review's second case: A written, R1 A to B, R2 B to A fails, R3 A to B
  {
    Setup s("ira_128_64.code", 0, 0.48, 11);
    Descriptor r1 = s.resume(1);
    Prediction p1 = s.eng.run(r1);
    Descriptor r2 = r1;
    r2.state_in = AREA_B;
    r2.state_out = AREA_A;
    write_bitmap(s.eng.mem, BITMAP_BASE, std::vector<uint8_t>(s.code.n, 0));
    Faults f;
    f.read_errors.push_back({BITMAP_BASE, 16});
    Prediction p2 = s.eng.post(r2, f);
    Descriptor r3 = r1;
    Prediction p3 = s.eng.post(r3);
    check(p1.record.kept && p2.record.outcome == OUT_BUS_ERROR && all_bits(p2, s.code.k) &&
              p3.record.outcome == OUT_BAD_STATE && p3.state.bad_state_cause == 5,
          "RESUME behind a failed one meets the older image: " + p3.record.to_string());
    s.eng.apply(p2);
    s.eng.apply(p3);
    Descriptor r4 = r2;
    write_bitmap(s.eng.mem, BITMAP_BASE, std::vector<uint8_t>(s.code.n, 0));
    Prediction p4 = s.eng.run(r4);
    check(p4.record.kept && p4.state.image.generation == 3 && p4.written.empty(),
          "the newest image still resumes: " + p4.record.to_string());
  }

  // Reset between the header and the generation word
  {
    Setup s("ira_128_64.code", 0, 0.48, 13);
    Descriptor r1 = s.resume(2);
    s.eng.write_word = false;
    Prediction p1 = s.eng.run(r1);
    s.eng.write_word = true;
    s.eng.model.reset();
    s.eng.load(s.code, 0);
    Descriptor from_new = r1;
    from_new.state_in = AREA_B;
    from_new.state_out = AREA_A;
    expect_bad_state(s.eng, from_new, 5, "image whose generation word was never written", s.code.k);
    Prediction again = s.eng.probe(r1);
    std::string diff = p1.record.compare(again.record, F_SEQUENCE | F_CYCLES | F_PHASE);
    check(diff.empty() && again.written == p1.written, "the same RESUME posted again after the reset: " + diff);
  }
}

void test_resume_errors() {
  Setup s("ira_128_64.code", 0, 0.48, 21);
  const uint32_t k = s.code.k;
  std::vector<uint32_t> chosen;
  Descriptor r = s.resume(3, &chosen);
  Prediction good = s.eng.probe(r);
  const uint32_t E = s.first.state.image.erased;
  const uint32_t pivots = good.record.new_pivots;
  check(pivots >= 1 && good.record.kept, "RESUME with three open arrivals: " + good.record.to_string());

  // Read errors on state-in and the arrival bitmap set every bit
  auto read_error = [&](Range range, const char* what) {
    Faults f;
    f.read_errors.push_back(range);
    Prediction p = s.eng.probe(r, f);
    check(p.record.outcome == OUT_BUS_ERROR && all_bits(p, k) && p.writes.size() == 1 && !p.record.kept &&
              p.record.new_pivots == 0 && p.record.arrivals_used == 0,
          std::string("read error on ") + what + ": " + p.record.to_string());
  };
  read_error({AREA_A + 0x30, 1}, "the state-in header");
  read_error({SCRATCH_BASE + 4, 1}, "the generation word");
  read_error({AREA_A + s.image.size() - 1, 1}, "the state-in body");
  read_error({BITMAP_BASE, 1}, "the arrival bitmap");

  // Scratch: slot 0, two slots a numbered variable, two a new pivot
  Descriptor x = r;
  x.scratch_slots = uint16_t(1 + 2 * E + 2 * pivots);
  check(s.eng.probe(x).record.outcome == good.record.outcome, "RESUME with exactly 1 + 2E + 2p slots");
  x.scratch_slots--;
  Prediction small = s.eng.probe(x);
  check(small.record.outcome == OUT_SCRATCH_TOO_SMALL && small.writes.size() == 1 && !small.record.kept,
        "RESUME one slot short: " + small.record.to_string());
  Descriptor none = r;
  write_bitmap(s.eng.mem, BITMAP_BASE, std::vector<uint8_t>(s.code.n, 0));
  none.scratch_slots = uint16_t(1 + 2 * E);
  Prediction idle = s.eng.probe(none);
  check(idle.record.outcome == s.first.record.outcome && idle.record.kept && idle.written.empty() &&
            idle.data_reads.empty() && idle.record.new_pivots == 0 &&
            idle.state.image.open_count == s.first.state.image.open_count,
        "RESUME without open arrivals needs the 1 + 2E held slots and keeps a state: " + idle.record.to_string());
  none.scratch_slots = uint16_t(2 * E);
  Prediction held = s.eng.probe(none);
  check(held.record.outcome == OUT_BAD_DESCRIPTOR && held.state.held_slots && !held.has_bitmap &&
            held.writes.empty(),
        "RESUME given fewer than the 1 + 2E held slots: " + held.record.to_string());
  r = s.resume(3);

  // DECODE with KEEP: 1 + 2e + r slots
  {
    Descriptor d = s.decode;
    d.scratch_slots = uint16_t(1 + 2 * s.first.erased.size() + s.first.record.rank);
    d.state_out = AREA_B + 0x100000;
    Prediction exact = s.eng.probe(d);
    check(exact.record.outcome == s.first.record.outcome, "DECODE with KEEP with exactly 1 + 2e + r slots: " + exact.record.to_string());
    d.scratch_slots--;
    check(s.eng.probe(d).record.outcome == OUT_SCRATCH_TOO_SMALL, "DECODE with KEEP one slot short");
  }

  // The review's first case: a failing arrival trailer, then a retry without it
  {
    uint64_t victim = r.block_base + uint64_t(chosen[0]) * r.stride;
    s.eng.mem.write(victim + 3, uint8_t(s.eng.mem.read(victim + 3) ^ 0x20));
    Prediction p = s.eng.probe(r);
    bool values = true;
    for (const WriteChunk& w : p.writes) {
      if (w.kind == W_PAYLOAD) values &= w.bytes == s.cw[w.segment];
    }
    check(p.record.attempts == 2 && p.record.crc_failures == 1 && p.record.arrivals_used == 2 && values &&
              std::find(p.erased.begin(), p.erased.end(), chosen[0]) != p.erased.end() &&
              (p.record.outcome == OUT_COMPLETE || p.record.outcome == OUT_PARTIAL) && p.state.image.invalid[chosen[0]] ==
                                                                                          !std::binary_search(p.written.begin(), p.written.end(), chosen[0]),
          "arrival failing its CRC is erased in the retry: " + p.record.to_string());
    Descriptor y = r;
    y.retry_limit = 0;
    Prediction q = s.eng.probe(y);
    check(q.record.outcome == OUT_CRC_ERROR && q.written.empty() && q.writes.size() == 1 && !q.record.kept &&
              q.record.new_pivots == 0 && q.record.recovered == 0,
          "arrival failing its CRC at retry limit 0: " + q.record.to_string());
    s.eng.mem.write(victim + 3, uint8_t(s.eng.mem.read(victim + 3) ^ 0x20));
  }

  // Write errors on state-out: no generation word, or an open one
  {
    Faults f;
    f.write_errors.push_back({AREA_B + STATE_HDR_BYTES + 4, 1});
    Prediction p = s.eng.post(r, f);
    check(p.record.outcome == OUT_BUS_ERROR && !p.record.kept && p.record.recovered == 0 &&
              p.record.newly_determined == 0 && !p.state.word_open,
          "write error on the state-out body: " + p.record.to_string());
    bool header = false;
    for (const WriteChunk& w : p.writes) header |= w.kind == W_STATE && w.addr == AREA_B;
    for (const Range& w : p.free_writes) header |= w.overlaps({AREA_B, STATE_HDR_BYTES});
    check(!p.writes_required && p.written.empty() && !header,
          "write error on the state-out body still requires its writes or permits the header");
    s.eng.apply(p);
    Prediction again = s.eng.probe(r);
    std::string diff = good.record.compare(again.record, F_SEQUENCE | F_CYCLES | F_PHASE);
    check(diff.empty(), "state-in still resumes after a failed save: " + diff);
    f.write_errors = {{SCRATCH_BASE + 8, 1}};
    Prediction q = s.eng.post(r, f);
    check(q.record.outcome == OUT_BUS_ERROR && q.state.word_open, "write error on the generation word: " + q.record.to_string());
    Descriptor next = r;
    next.state_in = AREA_B;
    next.state_out = AREA_A;
    write_bitmap(s.eng.mem, BITMAP_BASE, std::vector<uint8_t>(s.code.n, 0));
    Prediction open = s.eng.post(next);
    check(!open.state.exact && open.state.in_pending, "a RESUME behind an open generation word is not exact");
    s.eng.apply(q);
    s.eng.apply(open);
  }

  // Statistics of the records
  HarqCounters counters;
  for (const Prediction* p : {&good, &small, &idle, &s.first}) counters.add(p->record);
  Record bad;
  bad.opcode = OP_RESUME;
  bad.outcome = OUT_BAD_STATE;
  counters.add(bad);
  check(counters.resume == 4 && counters.kept == 3 && counters.bad_state == 1,
        "RESUME, KEPT and BAD_STATE counters: " + std::to_string(counters.resume) + " " +
            std::to_string(counters.kept) + " " + std::to_string(counters.bad_state));
}

// Generations: the wrap skips 0, 0 is never live, and a DECODE with KEEP
// clears the word of its scratch area before it reads anything
void test_generation() {
  Setup s("ira_128_64.code", 0, 0.48, 31);
  Descriptor r = s.resume(1);
  auto rewrite = [&](uint32_t generation) {
    StateImage img = s.first.state.image;
    img.generation = generation;
    std::vector<uint8_t> body(16ull * img.body_beats, 0x5A);
    std::vector<uint8_t> bytes = assemble_state(img, body);
    s.eng.mem.write_block(AREA_A, bytes);
    s.eng.mem.write_block(SCRATCH_BASE, generation_word(generation, state_crc(bytes.data(), bytes.size())));
  };
  rewrite(0xFFFFFFFFu);
  Prediction p = s.eng.probe(r);
  check(p.record.kept && p.state.image.generation == 1, "generation after 0xFFFFFFFF skips 0");
  rewrite(0);
  expect_bad_state(s.eng, r, 5, "image and word of generation 0", s.code.k);
  rewrite(1);

  // A new DECODE with KEEP on the chain's scratch area drops the chain, also
  // when it fails after its clear
  Descriptor d = s.decode;
  d.state_out = AREA_B;
  Faults f;
  f.read_errors.push_back({d.erasure_addr, 1});
  Prediction failed = s.eng.post(d, f);
  check(failed.state.clears && failed.record.outcome == OUT_BUS_ERROR && !failed.record.kept,
        "DECODE with KEEP fails after its clear: " + failed.record.to_string());
  Prediction stale = s.eng.post(r);
  check(stale.record.outcome == OUT_BAD_STATE && stale.state.bad_state_cause == 5,
        "RESUME posted behind it meets a cleared word: " + stale.record.to_string());
  s.eng.apply(failed);
  s.eng.mem.write_block(SCRATCH_BASE, generation_word(0, 0));
  s.eng.apply(stale);
  expect_bad_state(s.eng, r, 5, "old chain after the clear reached memory", s.code.k);

  // A write error on the clear: BUS_ERROR with every bit, the word left open
  rewrite(1);
  f.read_errors.clear();
  f.write_errors.push_back({SCRATCH_BASE + 4, 1});
  Prediction cleared = s.eng.post(d, f);
  check(cleared.record.outcome == OUT_BUS_ERROR && all_bits(cleared, s.code.k) && cleared.state.word_open &&
            cleared.meta_reads.empty(),
        "write error on the clear of the generation word: " + cleared.record.to_string());
  Prediction open = s.eng.post(r);
  check(!open.state.exact && open.record.outcome == OUT_BAD_STATE,
        "RESUME behind an open clear is not exact: " + open.record.to_string());
  s.eng.apply(cleared);
  s.eng.apply(open);
}

// KEEP on a DECODE that lost only parity, without RESTORE_PARITY
void test_keep_rules() {
  Engine eng;
  Code code = Code::load(g_cases + "/ira_128_64.code");
  eng.load(code, 0);
  auto cw = make_codeword(eng, code, 0, 64);
  std::vector<uint8_t> erased(code.n, 0);
  for (uint32_t v = code.k; v < code.n; v += 2) erased[v] = 1;
  Descriptor d = coding(OP_DECODE, 0, 64, false);
  write_block(eng, d, cw, erased);
  write_bitmap(eng.mem, BITMAP_BASE, erased);
  Prediction plain = eng.probe(d);
  d.keep = true;
  d.state_out = AREA_A;
  Prediction kept = eng.probe(d);
  check(plain.data_reads.empty() && plain.written.empty() && kept.written.empty() && kept.record.kept &&
            kept.state.image.open_count == 0 && kept.state.image.invalid_count == code.m / 2 &&
            kept.data_reads.empty(),
        "parity determined without RESTORE_PARITY stays invalid and not open: " + kept.record.to_string());

  // Nothing determined: no data phase without KEEP, all of it with KEEP
  erased.assign(code.n, 1);
  write_bitmap(eng.mem, BITMAP_BASE, erased);
  BinaryStructure s = binary_structure(code, erased);
  d.keep = false;
  d.scratch_slots = 1;
  Prediction without = eng.probe(d);
  d.keep = true;
  Prediction with = eng.probe(d);
  d.scratch_slots = uint16_t(1 + 2 * code.n + s.rank);
  Prediction enough = eng.probe(d);
  check(s.ml_rank < code.n && without.record.outcome == OUT_PARTIAL && with.record.outcome == OUT_SCRATCH_TOO_SMALL &&
            enough.record.outcome == OUT_PARTIAL && enough.record.kept && enough.state.image.open_count == code.n,
        "KEEP runs the data phase for an open set with nothing determined: " + with.record.to_string());
  Prediction empty;
  erased.assign(code.n, 0);
  write_bitmap(eng.mem, BITMAP_BASE, erased);
  empty = eng.probe(d);
  check(empty.record.outcome == OUT_COMPLETE && empty.record.kept && empty.state.image.kind == STATE_ELIM &&
            empty.state.image.body_beats == 1 && empty.state.image.erased == 0,
        "DECODE with KEEP and no erasures keeps an empty ELIM image");
}

}  // namespace

int main(int argc, char** argv) {
  if (argc < 3) {
    std::fprintf(stderr, "usage: %s CASES_DIR OUT_DIR\n", argv[0]);
    return 2;
  }
  g_cases = argv[1];
  g_out = argv[2];
  g_states.open(g_out + "/state_cases.txt");
  g_resumes.open(g_out + "/resume_cases.txt");
  g_chains.open(g_out + "/chain_cases.txt");
  g_rs_images.open(g_out + "/rs_image_cases.txt");
  try {
    test_formats();
    test_descriptor_rules();
    test_identity();
    test_keep_rules();
    test_chains();
    test_team_chain();
    test_erasures();
    test_rs_determinacy();
    test_bad_state();
    test_sequences();
    test_resume_errors();
    test_generation();
  } catch (const std::exception& e) {
    std::printf("FAIL exception: %s\n", e.what());
    g_fail++;
  }
  std::printf("%d passed, %d failed\n", g_pass, g_fail);
  return g_fail == 0 ? 0 : 1;
}
