// ============================================================================
// pen_model_test.cpp : self-test of the reference model
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <fstream>
#include <iterator>
#include <random>
#include <string>
#include <vector>

#include "pen_model_int.h"

using namespace pen;

namespace {

int g_pass = 0;
int g_fail = 0;

void check(bool ok, const std::string& what) {
  if (ok) {
    g_pass++;
  } else {
    g_fail++;
    std::printf("FAIL %s\n", what.c_str());
  }
}

std::string g_cases;
std::string g_out;

// ============================================================================
// Block set-up
// ============================================================================

constexpr uint64_t IMAGE_BASE   = 0x10000000ull;
constexpr uint64_t BLOCK_BASE   = 0x20000000ull;
constexpr uint64_t BITMAP_BASE  = 0x30000000ull;
constexpr uint64_t UNREC_BASE   = 0x30100000ull;
constexpr uint64_t SCRATCH_BASE = 0x40000000ull;

struct Bench {
  Model        model;
  SparseMemory mem;
  uint16_t     seq = 0;

  Prediction run(const Descriptor& d, const Faults& f = {}) {
    Prediction p = model.predict(d, seq++, mem, f);
    return p;
  }

  // Apply the predicted writes as the engine would
  void apply(const Prediction& p) {
    for (const WriteChunk& w : p.writes) mem.write_block(w.addr, w.bytes);
  }

  Prediction load(const Code& code, uint32_t slot, uint32_t edge_offset = 0, uint32_t ptr_offset = 0) {
    std::vector<uint8_t> img = code.image();
    mem.write_block(IMAGE_BASE, img);
    Descriptor d;
    d.opcode = OP_LOAD_PROFILE;
    d.profile = uint8_t(slot);
    d.edge_offset = uint16_t(edge_offset);
    d.ptr_offset = uint16_t(ptr_offset);
    d.image_addr = IMAGE_BASE;
    return run(d);
  }
};

Descriptor coding(uint8_t opcode, uint32_t slot, uint32_t t, bool trailers) {
  Descriptor d;
  d.opcode = opcode;
  d.profile = uint8_t(slot);
  d.tag = 0x1234;
  d.trailers = trailers;
  d.seg_size = t;
  d.stride = t + (trailers ? 16 : 0) + 32;
  d.block_base = BLOCK_BASE;
  d.erasure_addr = BITMAP_BASE;
  d.unrec_addr = UNREC_BASE;
  d.scratch_base = SCRATCH_BASE;
  d.scratch_slots = 0xFFFF;
  return d;
}

void write_segment(Bench& b, const Descriptor& d, uint32_t i, const std::vector<uint8_t>& x) {
  uint64_t a = d.block_base + uint64_t(i) * d.stride;
  b.mem.write_block(a, x);
  if (d.trailers) {
    uint32_t c = crc32(x.data(), x.size());
    uint8_t t[16] = {uint8_t(c >> 24), uint8_t(c >> 16), uint8_t(c >> 8), uint8_t(c)};
    b.mem.write_block(a + d.seg_size, t, 16);
  }
}

std::vector<uint8_t> read_segment(Bench& b, const Descriptor& d, uint32_t i) {
  std::vector<uint8_t> x(d.seg_size);
  b.mem.read_block(d.block_base + uint64_t(i) * d.stride, x.data(), x.size());
  return x;
}

void write_erasures(Bench& b, const std::vector<uint8_t>& erased) {
  std::vector<uint8_t> bm(((erased.size() + 127) / 128) * 16, 0);
  for (size_t i = 0; i < erased.size(); i++) {
    if (erased[i]) bm[i / 8] |= uint8_t(1u << (i % 8));
  }
  b.mem.write_block(BITMAP_BASE, bm);
}

// Codeword of random source data through an ENCODE prediction
std::vector<std::vector<uint8_t>> make_codeword(Bench& b, const Code& code, uint32_t slot, uint32_t t,
                                                std::mt19937& rng, bool* complete) {
  Descriptor d = coding(OP_ENCODE, slot, t, false);
  std::vector<std::vector<uint8_t>> cw(code.n, std::vector<uint8_t>(t, 0));
  for (uint32_t i = 0; i < code.k; i++) {
    for (auto& x : cw[i]) x = uint8_t(rng());
    write_segment(b, d, i, cw[i]);
  }
  for (uint32_t i = code.k; i < code.n; i++) write_segment(b, d, i, cw[i]);
  Prediction p = b.run(d);
  *complete = p.record.outcome == OUT_COMPLETE;
  b.apply(p);
  for (uint32_t i = code.k; i < code.n; i++) cw[i] = read_segment(b, d, i);
  return cw;
}

// Every check of a binary code sums to zero, every row of an RS table too
bool codeword_valid(const Code& code, const std::vector<std::vector<uint8_t>>& cw) {
  size_t t = cw[0].size();
  if (code.kind == KIND_BINARY) {
    for (uint32_t c = 0; c < code.m; c++) {
      std::vector<uint8_t> s(t, 0);
      for (uint16_t v : code.rows[c]) {
        for (size_t b = 0; b < t; b++) s[b] ^= cw[v][b];
      }
      if (std::any_of(s.begin(), s.end(), [](uint8_t x) { return x != 0; })) return false;
    }
    return true;
  }
  for (uint32_t i = 0; i < code.m; i++) {
    for (size_t b = 0; b < t; b++) {
      uint8_t s = 0;
      for (uint32_t j = 0; j < code.n; j++) s ^= gf_mul(code.h[i][j], cw[j][b]);
      if (s != 0) return false;
    }
  }
  return true;
}

// ============================================================================
// Formats
// ============================================================================

void test_formats() {
  const char* digits = "123456789";
  check(crc32(reinterpret_cast<const uint8_t*>(digits), 9) == 0x92393BE9u, "CRC check value");

  Descriptor d = coding(OP_DECODE, 2, 1024, true);
  d.restore_parity = true;
  d.irq = true;
  d.retry_limit = 9;
  d.erasure_addr = 0xAB12345670ull;
  d.scratch_slots = 777;
  uint8_t bytes[64];
  d.to_bytes(bytes);
  Descriptor e = Descriptor::from_bytes(bytes);
  check(e.opcode == d.opcode && e.profile == 2 && e.tag == d.tag && e.trailers && e.restore_parity &&
            e.irq && e.retry_limit == 9 && e.seg_size == 1024 && e.stride == d.stride &&
            e.block_base == d.block_base && e.erasure_addr == d.erasure_addr &&
            e.unrec_addr == d.unrec_addr && e.scratch_base == d.scratch_base &&
            e.scratch_slots == 777,
        "descriptor round trip");
  check(bytes[0] == 2 && bytes[1] == 2 && bytes[2] == 0x34 && bytes[3] == 0x12 && bytes[4] == 7 &&
            bytes[5] == 9 && bytes[0x18] == 0x70 && bytes[0x1C] == 0xAB,
        "descriptor byte layout");

  Record r;
  r.sequence = 0xBEEF;
  r.tag = 0x1234;
  r.opcode = OP_DECODE;
  r.outcome = OUT_PARTIAL;
  r.cap_inact = true;
  r.attempts = 3;
  r.recovered = 400;
  r.restored = 7;
  r.unrecovered = 11;
  r.crc_failures = 2;
  r.inactivations = 128;
  r.rank = 100;
  r.cycles = 123456;
  r.phase = true;
  uint8_t rb[32];
  r.to_bytes(rb);
  Record s = Record::from_bytes(rb);
  check(r.compare(s, 0).empty(), "record round trip");
  check(rb[5] == OUT_PARTIAL && rb[6] == 2 && rb[7] == 3 && rb[31] == 0x80, "record byte layout");
  s.rank = 99;
  check(r.compare(s).find("rank") == 0, "record compare names the field");
  s = r;
  s.cycles = 1;
  s.phase = false;
  check(r.compare(s).empty(), "record compare ignores cycles and phase");

  check(gf_mul(0x80, 2) == 0x1D && gf_mul(gf_inv(0x53), 0x53) == 1, "GF(2^8) arithmetic");
}

// ============================================================================
// Profiles
// ============================================================================

void test_profiles() {
  Bench b;
  Code ira = Code::load(g_cases + "/ira_128_64.code");
  Code rs = Code::load(g_cases + "/rs_15_11_sys.code");
  check(b.load(ira, 0, 0, 0).record.outcome == OUT_COMPLETE, "binary load");
  check(b.model.slot(0).valid && b.model.slot(0).code.edges() == ira.edges(), "binary slot valid");
  check(b.load(ira, 1, 100, 5000).record.outcome == OUT_POOL_CONFLICT, "edge pool conflict");
  check(!b.model.slot(1).valid, "slot invalid after conflict");
  check(b.load(ira, 1, ira.edges(), 0).record.outcome == OUT_POOL_CONFLICT, "pointer pool conflict");
  check(b.load(ira, 1, ira.edges(), ira.ptr_words()).record.outcome == OUT_COMPLETE, "adjacent load");
  check(b.load(ira, 0, 65536 - ira.edges() + 1, 20000).record.outcome == OUT_PROFILE_INVALID,
        "edge pool bound");
  check(b.load(rs, 0, 0, 0).record.outcome == OUT_COMPLETE,
        "reload releases the slot's own ranges");
  check(b.load(rs, 2, 65536 - 4 * 8, 0).record.outcome == OUT_COMPLETE, "RS at pool end");

  // Corrupted images
  auto corrupt = [&](size_t offset, uint8_t value, const char* what) {
    std::vector<uint8_t> img = ira.image();
    img[offset] = value;
    b.mem.write_block(IMAGE_BASE, img);
    Descriptor d;
    d.opcode = OP_LOAD_PROFILE;
    d.profile = 3;
    d.edge_offset = 30000;
    d.ptr_offset = 30000;
    d.image_addr = IMAGE_BASE;
    check(b.run(d).record.outcome == OUT_PROFILE_INVALID, what);
  };
  uint32_t colent = 32 + ((4 * (ira.n + 1) + 15) & ~15u);
  corrupt(0, 3, "bad kind");
  corrupt(4, 16, "n below 32");
  corrupt(32, 1, "column pointers not from 0");
  corrupt(colent, 0xFF, "column entry out of range");
  corrupt(colent, uint8_t(ira.cols[0][0] ^ 1), "orders disagree");

  Descriptor bad;
  bad.opcode = OP_LOAD_PROFILE;
  bad.image_addr = IMAGE_BASE + 8;
  check(b.run(bad).record.outcome == OUT_BAD_DESCRIPTOR, "unaligned image");

  Faults f;
  f.read_errors.push_back({IMAGE_BASE + 40, 1});
  b.mem.write_block(IMAGE_BASE, ira.image());
  Descriptor d;
  d.opcode = OP_LOAD_PROFILE;
  d.profile = 3;
  d.edge_offset = 30000;
  d.ptr_offset = 30000;
  d.image_addr = IMAGE_BASE;
  check(b.run(d, f).record.outcome == OUT_BUS_ERROR && !b.model.slot(3).valid, "image read error");
}

// ============================================================================
// Binary decoding
// ============================================================================

void test_binary_code(const std::string& name, int trials, double p_erase, bool trailers,
                      std::ofstream& dump) {
  Bench b;
  Code code = Code::load(g_cases + "/" + name);
  check(b.load(code, 0).record.outcome == OUT_COMPLETE, name + " load");
  std::mt19937 rng(uint32_t(code.n * 7 + trials));
  const uint32_t t = 64;
  bool complete = false;
  auto cw = make_codeword(b, code, 0, t, rng, &complete);
  check(complete, name + " encode complete");
  check(codeword_valid(code, cw), name + " encoded codeword satisfies every check");

  int consistent = 0;
  for (int trial = 0; trial < trials; trial++) {
    std::vector<uint8_t> erased(code.n, 0);
    std::bernoulli_distribution coin(p_erase);
    for (auto& x : erased) x = coin(rng) ? 1 : 0;
    Descriptor d = coding(OP_DECODE, 0, t, trailers);
    d.restore_parity = (trial & 1) != 0;
    for (uint32_t i = 0; i < code.n; i++) {
      write_segment(b, d, i, erased[i] ? std::vector<uint8_t>(t, 0xEE) : cw[i]);
    }
    write_erasures(b, erased);
    Prediction p = b.run(d);

    BinaryStructure s = binary_structure(code, erased);
    consistent += s.consistent ? 1 : 0;
    if (!s.consistent) {
      std::printf("FAIL %s trial %d: inactivation result differs from rank rule\n", name.c_str(), trial);
    }

    // Every predicted segment equals the codeword
    bool values_ok = true;
    for (const WriteChunk& w : p.writes) {
      if (w.kind == W_PAYLOAD) values_ok &= w.bytes == cw[w.segment];
      if (w.kind == W_TRAILER) {
        uint32_t c = crc32(cw[w.segment].data(), t);
        values_ok &= w.bytes[0] == uint8_t(c >> 24) && w.bytes[3] == uint8_t(c);
      }
    }
    check(values_ok, name + " trial " + std::to_string(trial) + " values");
    check(p.record.outcome == OUT_COMPLETE || p.record.outcome == OUT_PARTIAL ||
              p.record.outcome == OUT_SCRATCH_TOO_SMALL,
          name + " outcome");
    uint32_t written = uint32_t(p.written.size());
    check(p.record.recovered + p.record.restored == written, name + " counts");

    // Dump for the galois check: erased columns, rank and determined set
    if (dump && s.erased_count <= 400) {
      dump << "case " << name << " " << code.n << " " << code.m << "\n";
      for (uint32_t c = 0; c < code.m; c++) {
        dump << "r";
        for (uint16_t v : code.rows[c]) {
          if (erased[v]) dump << " " << v;
        }
        dump << "\n";
      }
      dump << "erased";
      for (uint32_t v = 0; v < code.n; v++) {
        if (erased[v]) dump << " " << v;
      }
      dump << "\nrank " << s.ml_rank << "\ndetermined";
      for (uint32_t v = 0; v < code.n; v++) {
        if (s.ml_state[v] == VS_DETERMINED) dump << " " << v;
      }
      dump << "\nend\n";
    }
  }
  check(consistent == trials, name + " inactivation agrees with rank on every trial");
}

// ============================================================================
// Directed binary cases
// ============================================================================

void test_binary_directed() {
  Bench b;
  Code code = Code::load(g_cases + "/ira_128_64.code");
  b.load(code, 0);
  std::mt19937 rng(11);
  const uint32_t t = 48;
  bool complete = false;
  auto cw = make_codeword(b, code, 0, t, rng, &complete);

  auto setup = [&](const std::vector<uint8_t>& erased, bool trailers) {
    Descriptor d = coding(OP_DECODE, 0, t, trailers);
    for (uint32_t i = 0; i < code.n; i++) {
      write_segment(b, d, i, erased[i] ? std::vector<uint8_t>(t, 0) : cw[i]);
    }
    write_erasures(b, erased);
    return d;
  };

  // No erasures
  std::vector<uint8_t> none(code.n, 0);
  Descriptor d = setup(none, true);
  Prediction p = b.run(d);
  check(p.record.outcome == OUT_COMPLETE && p.data_reads.empty() && p.record.attempts == 1 &&
            p.record.unrecovered == 0,
        "no erasures reads no data");

  // One CRC failure that a retry recovers
  std::vector<uint8_t> erased(code.n, 0);
  erased[3] = erased[70] = 1;
  d = setup(erased, true);
  d.retry_limit = 2;
  p = b.run(d);
  check(p.record.outcome == OUT_COMPLETE && p.record.attempts == 1, "clean trailer decode");
  uint32_t victim = 0;
  for (const Range& r : p.data_reads) {
    victim = uint32_t((r.base - d.block_base) / d.stride);
    if (victim < code.k) break;
  }
  uint64_t victim_addr = d.block_base + uint64_t(victim) * d.stride;
  b.mem.write(victim_addr + 5, uint8_t(b.mem.read(victim_addr + 5) ^ 0x40));
  p = b.run(d);
  check(p.record.outcome == OUT_COMPLETE && p.record.attempts == 2 && p.record.crc_failures == 1,
        "CRC failure re-decoded: " + p.record.to_string());
  check(std::find(p.written.begin(), p.written.end(), victim) != p.written.end(),
        "failed segment rebuilt");
  bool victim_ok = false;
  for (const WriteChunk& w : p.writes) {
    if (w.kind == W_PAYLOAD && w.segment == victim) victim_ok = w.bytes == cw[victim];
  }
  check(victim_ok, "failed segment rebuilt with its codeword value");
  d.retry_limit = 0;
  p = b.run(d);
  check(p.record.outcome == OUT_CRC_ERROR && p.record.attempts == 1 && p.record.recovered == 0 &&
            p.written.empty(),
        "CRC error at retry limit 0: " + p.record.to_string());
  check(p.record.unrecovered == 1u + (victim < code.k ? 1u : 0u), "CRC error bitmap");
  b.mem.write(victim_addr + 5, uint8_t(b.mem.read(victim_addr + 5) ^ 0x40));

  // Bus errors
  Faults f;
  f.read_errors.push_back({BITMAP_BASE, 1});
  p = b.run(d, f);
  check(p.record.outcome == OUT_BUS_ERROR && p.record.unrecovered == code.k, "erasure bitmap read error");
  p = b.run(d);
  f.read_errors = {p.data_reads.back()};
  p = b.run(d, f);
  check(p.record.outcome == OUT_BUS_ERROR && !p.writes_required && p.record.recovered == 0,
        "data read error");

  // Scratch too small
  p = b.run(d);
  Descriptor small = d;
  small.scratch_slots = uint16_t(p.erased.size() + p.record.rank - 1);
  p = b.run(small);
  check(p.record.outcome == OUT_SCRATCH_TOO_SMALL && p.written.empty(), "scratch too small");
  small.scratch_slots++;
  check(b.run(small).record.outcome == OUT_COMPLETE, "scratch exactly enough");

  // Parity-only DECODE without RESTORE_PARITY: no data phase, no scratch
  std::vector<uint8_t> parity_only(code.n, 0);
  for (uint32_t i = code.k; i < code.n; i += 2) parity_only[i] = 1;
  for (bool trailers : {false, true}) {
    d = setup(parity_only, trailers);
    d.scratch_slots = 0;
    p = b.run(d);
    BinaryStructure s = binary_structure(code, parity_only);
    check(p.record.outcome == OUT_COMPLETE && p.record.attempts == 1 && p.record.recovered == 0 &&
              p.record.restored == 0 && p.record.unrecovered == 0 && p.record.crc_failures == 0 &&
              p.data_reads.empty() && p.written.empty() && p.writes.size() == 1 &&
              p.writes[0].kind == W_BITMAP,
          "parity-only decode has no data phase: " + p.record.to_string());
    check(p.record.inactivations == s.inactivations && p.record.rank == s.rank,
          "parity-only decode reports the structure phase");
    d.restore_parity = true;
    p = b.run(d);
    check(p.record.outcome == OUT_SCRATCH_TOO_SMALL, "parity-only restore needs scratch");
  }

  // Bad descriptors and an invalid slot
  Descriptor bad = d;
  bad.seg_size = 40;
  check(b.run(bad).record.outcome == OUT_BAD_DESCRIPTOR, "T not a multiple of 16");
  bad = d;
  bad.stride = t + 8;
  check(b.run(bad).record.outcome == OUT_BAD_DESCRIPTOR, "stride below T + 16 with trailers");
  bad = d;
  bad.opcode = 9;
  check(b.run(bad).record.outcome == OUT_BAD_DESCRIPTOR, "bad opcode");
  bad = d;
  bad.profile = 2;
  Prediction pi = b.run(bad);
  check(pi.record.outcome == OUT_PROFILE_INVALID && pi.writes.empty(), "profile invalid");

  // Heavy erasure with inactivations, and more erasures than parity
  std::vector<uint8_t> heavy(code.n, 0);
  for (uint32_t i = 0; i < code.n; i++) heavy[i] = (rng() % 100) < 47;
  d = setup(heavy, false);
  p = b.run(d);
  check(p.record.inactivations > 0, "inactivation happens at 47%: " + p.record.to_string());
  std::vector<uint8_t> over(code.n, 0);
  for (uint32_t i = 0; i < 80; i++) over[(i * 37) % code.n] = 1;
  d = setup(over, false);
  p = b.run(d);
  check(p.record.outcome == OUT_PARTIAL && p.record.unrecovered > 0, "more erasures than parity");

  // Abort bookkeeping
  Descriptor ab;
  ab.opcode = OP_ABORT;
  ab.target_seq = uint16_t(b.seq - 1);
  check(b.run(ab).found_possible, "abort of the previous job may find it");
  ab.target_seq = uint16_t(b.seq - 9);
  check(b.run(ab).record.outcome == OUT_NOT_FOUND, "abort far behind is not found");
  ab.target_seq = uint16_t(b.seq + 5);
  check(b.run(ab).record.outcome == OUT_NOT_FOUND, "abort of an unposted job");
}

// ============================================================================
// Capacity
// ============================================================================

void test_capacity() {
  Bench b;
  Code ira = Code::load(g_cases + "/ira_4400_200.code");
  Code ring = Code::load(g_cases + "/ring_4400_200.code");
  check(b.load(ira, 0).record.outcome == OUT_COMPLETE, "large IRA load");
  check(b.load(ring, 1, ira.edges(), ira.ptr_words()).record.outcome == OUT_COMPLETE, "ring load");
  std::mt19937 rng(4400);
  bool complete = false;
  auto cw = make_codeword(b, ira, 0, 16, rng, &complete);
  check(complete && codeword_valid(ira, cw), "encode beyond erasure capacity peels");
  Descriptor d = coding(OP_ENCODE, 0, 16, false);
  Prediction p = b.run(d);
  check(p.record.cap_erasures && p.record.outcome == OUT_COMPLETE && p.record.restored == 4200,
        "IRA encode sets CAP_ERASURES: " + p.record.to_string());
  d.profile = 1;
  p = b.run(d);
  check(p.record.cap_erasures && p.record.outcome == OUT_PARTIAL && p.record.restored == 0,
        "ring encode does not peel: " + p.record.to_string());

  // 129th inactivation on the team code
  Code team = Code::load(g_cases + "/ira_2048_1024.code");
  int found = 0;
  for (int trial = 0; trial < 40 && !found; trial++) {
    std::vector<uint8_t> erased(team.n, 0);
    for (auto& x : erased) x = (rng() % 1000) < 550;
    BinaryStructure s = binary_structure(team, erased);
    if (s.cap_inact) {
      found = 1;
      check(s.inactivations == INACT_MAX && s.rank == 0 && s.state == s.iter_state,
            "129th inactivation keeps the iterative result");
    }
  }
  check(found == 1, "a pattern at 55% needs a 129th inactivation");
}

// ============================================================================
// RS decoding
// ============================================================================

void test_rs(const std::string& name, int trials, std::ofstream& dump) {
  Bench b;
  Code code = Code::load(g_cases + "/" + name);
  check(b.load(code, 1).record.outcome == OUT_COMPLETE, name + " load");
  std::mt19937 rng(uint32_t(code.n * 13 + code.k));
  const uint32_t t = 32;
  bool complete = false;
  auto cw = make_codeword(b, code, 1, t, rng, &complete);
  check(complete, name + " encode complete");
  check(codeword_valid(code, cw), name + " encoded codeword satisfies the table");
  uint32_t r = code.n - code.k;
  for (int trial = 0; trial < trials; trial++) {
    std::vector<uint8_t> erased(code.n, 0);
    uint32_t e = trial == 0 ? r : uint32_t(rng() % (r + 2));
    std::vector<uint32_t> order(code.n);
    for (uint32_t i = 0; i < code.n; i++) order[i] = i;
    std::shuffle(order.begin(), order.end(), rng);
    for (uint32_t i = 0; i < e && i < code.n; i++) erased[order[i]] = 1;
    Descriptor d = coding(OP_DECODE, 1, t, true);
    d.restore_parity = true;
    for (uint32_t i = 0; i < code.n; i++) {
      write_segment(b, d, i, erased[i] ? std::vector<uint8_t>(t, 0) : cw[i]);
    }
    write_erasures(b, erased);
    Prediction p = b.run(d);
    bool values_ok = true;
    for (const WriteChunk& w : p.writes) {
      if (w.kind == W_PAYLOAD) values_ok &= w.bytes == cw[w.segment];
    }
    check(values_ok, name + " values");
    if (e <= r) {
      check(p.record.outcome == OUT_COMPLETE && p.written.size() == e, name + " recovers e <= n - k");
    } else {
      check(p.record.outcome == OUT_PARTIAL && p.written.empty() && p.data_reads.empty(),
            name + " e > n - k recovers nothing and reads nothing");
    }
    if (dump) {
      // Received codeword with erased bytes zero, and the model's solution
      dump << "case " << name << " " << code.n << " " << code.k << "\nerased";
      for (uint32_t i = 0; i < code.n; i++) {
        if (erased[i]) dump << " " << i;
      }
      dump << "\nstatus " << (p.record.outcome == OUT_COMPLETE ? "complete" : "partial") << "\n";
      for (uint32_t col = 0; col < 4; col++) {
        dump << "received";
        for (uint32_t i = 0; i < code.n; i++) dump << " " << unsigned(erased[i] ? 0 : cw[i][col]);
        dump << "\nmodel";
        for (uint32_t i = 0; i < code.n; i++) {
          uint8_t v = erased[i] ? 0 : cw[i][col];
          for (const WriteChunk& w : p.writes) {
            if (w.kind == W_PAYLOAD && w.segment == i) v = w.bytes[col];
          }
          dump << " " << unsigned(v);
        }
        dump << "\n";
      }
      dump << "end\n";
    }
  }

  // Parity-only DECODE without RESTORE_PARITY: no data phase, no scratch
  std::vector<uint8_t> parity_only(code.n, 0);
  for (uint32_t i = code.k; i < code.n; i++) parity_only[i] = 1;
  for (bool trailers : {false, true}) {
    Descriptor d = coding(OP_DECODE, 1, t, trailers);
    d.scratch_slots = 0;
    for (uint32_t i = 0; i < code.n; i++) {
      write_segment(b, d, i, parity_only[i] ? std::vector<uint8_t>(t, 0) : cw[i]);
    }
    write_erasures(b, parity_only);
    Prediction p = b.run(d);
    check(p.record.outcome == OUT_COMPLETE && p.record.attempts == 1 && p.record.recovered == 0 &&
              p.record.restored == 0 && p.record.unrecovered == 0 && p.record.rank == 0 &&
              p.record.inactivations == 0 && p.data_reads.empty() && p.writes.size() == 1,
          name + " parity-only decode has no data phase: " + p.record.to_string());
  }
}

// ============================================================================
// CHECK decoding
// ============================================================================

Code make_binary(uint32_t n, uint32_t k, const std::vector<std::vector<uint16_t>>& rows) {
  Code code;
  code.kind = KIND_BINARY;
  code.n = n;
  code.k = k;
  code.m = uint32_t(rows.size());
  code.rows = rows;
  code.build_cols();
  code.build_rows();
  return code;
}

std::vector<uint8_t> erased_set(uint32_t n, const std::vector<uint32_t>& list) {
  std::vector<uint8_t> erased(n, 0);
  for (uint32_t i : list) erased[i] = 1;
  return erased;
}

bool has_bit(const std::vector<uint8_t>& bitmap, uint32_t i) { return (bitmap[i / 8] >> (i % 8)) & 1u; }

// A DECODE with CHECK of a codeword in slot, errors injected after the trailers
struct CheckBench {
  Bench&                                   b;
  const Code&                              code;
  uint32_t                                 slot;
  uint32_t                                 t;
  const std::vector<std::vector<uint8_t>>& cw;

  Descriptor desc(bool trailers, uint8_t retry, bool restore) const {
    Descriptor d = coding(OP_DECODE, slot, t, trailers);
    d.check = true;
    d.retry_limit = retry;
    d.restore_parity = restore;
    return d;
  }

  Prediction run(const std::vector<uint8_t>& erased, const std::vector<SegmentError>& errors,
                 bool trailers, uint8_t retry, bool restore = false, Faults f = {}) {
    Descriptor d = desc(trailers, retry, restore);
    for (uint32_t i = 0; i < code.n; i++) {
      write_segment(b, d, i, erased[i] ? std::vector<uint8_t>(t, 0xEE) : cw[i]);
    }
    write_erasures(b, erased);
    inject_errors(b.mem, d, errors);
    f.segment_errors = errors;
    return b.run(d, f);
  }

  // Every payload flagged correct holds the codeword and every other one does not
  bool values_judged(const Prediction& p) const {
    for (const WriteChunk& w : p.writes) {
      if (w.kind != W_PAYLOAD) continue;
      if ((w.bytes == cw[w.segment]) != w.correct) return false;
    }
    return true;
  }
};

SegmentError random_error(std::mt19937& rng, uint32_t segment, uint32_t t, int32_t stripe = -1) {
  SegmentError e;
  e.segment = segment;
  uint32_t stripes = (t + STRIPE_BYTES - 1) / STRIPE_BYTES;
  uint32_t s = stripe >= 0 ? uint32_t(stripe) : uint32_t(rng() % stripes);
  uint32_t begin = s * STRIPE_BYTES;
  uint32_t size = std::min(STRIPE_BYTES, t - begin);
  uint32_t length = 1 + rng() % std::min(16u, size);
  e.offset = begin + rng() % (size - length + 1);
  e.pattern.resize(length);
  for (auto& x : e.pattern) x = uint8_t(rng());
  e.pattern[rng() % length] |= uint8_t(1u << (rng() % 8));
  return e;
}

// Case dump for check_galois.py: full H, erased set, the model's H' and labels
void dump_residual(std::ofstream& dump, const std::string& name, const Code& code,
                   const std::vector<uint8_t>& erased, const ResidualInfo& res) {
  if (!dump) return;
  dump << "case " << name << " " << code.n << " " << code.m << "\n";
  for (uint32_t c = 0; c < code.m; c++) {
    dump << "h";
    for (uint16_t v : code.rows[c]) dump << " " << v;
    dump << "\n";
  }
  dump << "erased";
  for (uint32_t v = 0; v < code.n; v++) {
    if (erased[v]) dump << " " << v;
  }
  dump << "\ncapacity " << (res.capacity ? 1 : 0) << "\ncount " << res.count << "\nrank " << res.rank << "\n";
  for (const ResidualRow& r : res.rows) {
    dump << "hp " << r.check;
    for (uint32_t j : r.segments) dump << " " << j;
    dump << "\n";
  }
  dump << "mu";
  for (uint32_t j = 0; j < code.n; j++) dump << " " << res.mu[j];
  dump << "\ndetectable";
  for (uint32_t j = 0; j < code.n; j++) {
    if (res.detectable[j]) dump << " " << j;
  }
  dump << "\nlocatable";
  for (uint32_t j = 0; j < code.n; j++) {
    if (res.locatable[j]) dump << " " << j;
  }
  dump << "\nend\n";
}

// Label sums in the basis of the structure phase: each check that is neither
// a record entry nor a dense pivot source, plus the pivot rows that cancel
// its erased variables. Empty when a capacity flag is set.
std::vector<uint32_t> pivot_basis_mu(const Code& code, const std::vector<uint8_t>& erased, uint32_t* count) {
  BinaryStructure s = binary_structure(code, erased);
  *count = 0;
  if (s.cap_erasures || s.cap_inact) return {};
  const uint32_t words = (code.n + 63) / 64;
  auto row_of = [&](uint32_t c) {
    std::vector<uint64_t> r(words, 0);
    for (uint16_t v : code.rows[c]) r[v / 64] ^= uint64_t(1) << (v % 64);
    return r;
  };
  std::vector<uint8_t> pivot(code.m, 0);
  for (uint32_t c : s.record_checks) pivot[c] = 1;
  for (uint32_t c : s.pivot_checks) pivot[c] = 1;
  std::vector<std::pair<uint32_t, std::vector<uint64_t>>> reduced;
  for (uint32_t c = 0; c < code.m; c++) {
    if (!pivot[c]) continue;
    std::vector<uint64_t> r = row_of(c);
    for (const auto& p : reduced) {
      if ((r[p.first / 64] >> (p.first % 64)) & 1u) {
        for (uint32_t w = 0; w < words; w++) r[w] ^= p.second[w];
      }
    }
    uint32_t lead = code.n;
    for (uint32_t v = 0; v < code.n && lead == code.n; v++) {
      if (erased[v] && ((r[v / 64] >> (v % 64)) & 1u)) lead = v;
    }
    if (lead == code.n) return {};
    for (auto& p : reduced) {
      if ((p.second[lead / 64] >> (lead % 64)) & 1u) {
        for (uint32_t w = 0; w < words; w++) p.second[w] ^= r[w];
      }
    }
    reduced.emplace_back(lead, r);
  }
  std::vector<uint32_t> mu(code.n, 0);
  for (uint32_t c = 0; c < code.m; c++) {
    if (pivot[c]) continue;
    (*count)++;
    std::vector<uint64_t> r = row_of(c);
    for (const auto& p : reduced) {
      if ((r[p.first / 64] >> (p.first % 64)) & 1u) {
        for (uint32_t w = 0; w < words; w++) r[w] ^= p.second[w];
      }
    }
    for (uint32_t v = 0; v < code.n; v++) {
      if ((r[v / 64] >> (v % 64)) & 1u) mu[v] ^= check_label(c);
    }
  }
  return mu;
}

// Segment j is located in that basis: its label sum is not zero and no other
// received segment has it
bool pivot_basis_locates(const std::vector<uint32_t>& mu, const std::vector<uint8_t>& erased, uint32_t j) {
  if (mu[j] == 0) return false;
  for (uint32_t v = 0; v < mu.size(); v++) {
    if (v != j && !erased[v] && mu[v] == mu[j]) return false;
  }
  return true;
}

void test_check_formats() {
  check(check_label(0) == 0x08C635ADu && check_label(1) == 0xF2A50E6Au, "labels of checks 0 and 1");
  bool distinct = true;
  std::vector<uint32_t> seen;
  for (uint32_t c = 0; c < CHK_MAX; c++) seen.push_back(check_label(c));
  std::sort(seen.begin(), seen.end());
  distinct = std::adjacent_find(seen.begin(), seen.end()) == seen.end() && seen.front() != 0;
  check(distinct, "labels of every check index distinct and not zero");

  Descriptor d = coding(OP_DECODE, 1, 256, false);
  d.check = true;
  d.retry_limit = 4;
  uint8_t bytes[64];
  d.to_bytes(bytes);
  check(bytes[4] == 8 && bytes[5] == 4 && Descriptor::from_bytes(bytes).check, "descriptor CHECK bit");

  Record r;
  r.located = 0xA5;
  r.residual = 0x1234;
  r.last_located = 0x3FFF;
  uint8_t rb[32];
  r.to_bytes(rb);
  Record s = Record::from_bytes(rb);
  check(r.compare(s, 0).empty() && rb[0x12] == 0xA5 && rb[0x18] == 0x34 && rb[0x19] == 0x12 &&
            rb[0x1A] == 0xFF && rb[0x1B] == 0x3F,
        "record located, residual and last located");
  s.residual = 1;
  check(r.compare(s).find("residual") == 0, "record compare names residual");
  check(std::string(outcome_name(OUT_ERRORS_DETECTED)) == "ERRORS_DETECTED", "outcome 0x0B name");

  Descriptor enc = coding(OP_ENCODE, 0, 256, false);
  enc.check = true;
  check(descriptor_bad(enc), "ENCODE with CHECK is a bad descriptor");
}

// The rank-deficient block of review finding EE1
void test_check_ee1(std::ofstream& dump) {
  Code code = make_binary(7, 4, {{0, 3, 4}, {0, 1, 2, 5}, {1, 2, 6}});
  Bench b;
  b.model.install_profile(0, code, 0, 0);
  std::mt19937 rng(71);
  bool complete = false;
  auto cw = make_codeword(b, code, 0, 32, rng, &complete);
  check(complete && codeword_valid(code, cw), "EE1 codeword");
  std::vector<uint8_t> erased = erased_set(7, {0, 1, 2});
  ResidualInfo res = residual_info(code, erased);
  dump_residual(dump, "ee1", code, erased, res);
  BinaryStructure s = binary_structure(code, erased);
  check(s.ml_rank == 2 && res.rank == 2 && res.count == 1, "EE1 rank 2 and one residual check");
  check(res.rows.size() == 1 && res.rows[0].segments == std::vector<uint32_t>({3, 4, 5, 6}),
        "EE1 residual row is c0 + c1 + c2 on segments 3 to 6");
  check(res.detectable[3] && !res.locatable[3] && res.twin[3] == 4 && res.mu[3] == res.mu[6],
        "EE1 segment 3 seen but shares its column");

  CheckBench cb{b, code, 0, 32, cw};
  Prediction p = cb.run(erased, {}, false, 2);
  check(p.record.outcome == OUT_PARTIAL && p.record.recovered == 1 && p.record.residual == 1 &&
            p.record.attempts == 1 && p.record.located == 0 && p.written == std::vector<uint32_t>({0}) &&
            p.check.exact && cb.values_judged(p),
        "EE1 clean block: source 0 recovered, residual 1: " + p.record.to_string());
  p = cb.run(erased, {random_error(rng, 3, 32)}, false, 2);
  check(p.record.outcome == OUT_ERRORS_DETECTED && p.record.attempts == 1 && p.record.located == 0 &&
            p.record.residual == 1 && p.record.recovered == 0 && p.written.empty() &&
            p.writes.size() == 1 && p.record.unrecovered == 3 && has_bit(p.bitmap, 0) &&
            p.check.exact && p.check.errors.size() == 1 && p.check.errors[0].detectable &&
            p.check.errors[0].fate == EF_DETECTED,
        "EE1 error on segment 3 detected by c2: " + p.record.to_string());

  // Without CHECK the same error is written into source 0
  Descriptor d = cb.desc(false, 2, false);
  d.check = false;
  Faults f;
  p = b.run(d, f);
  bool wrong = false;
  for (const WriteChunk& w : p.writes) wrong |= w.kind == W_PAYLOAD && w.segment == 0 && w.bytes != cw[0];
  check(p.record.outcome == OUT_PARTIAL && wrong, "EE1 without CHECK writes source 0 wrong");
}

// The inactive variable of review finding EE2
void test_check_ee2(std::ofstream& dump) {
  Code code = make_binary(8, 3, {{0, 1, 3}, {1, 2, 4}, {0, 2, 5}, {0, 1, 2, 6}, {0, 1, 2, 7}});
  Bench b;
  b.model.install_profile(0, code, 0, 0);
  std::mt19937 rng(72);
  bool complete = false;
  auto cw = make_codeword(b, code, 0, 32, rng, &complete);
  check(complete && codeword_valid(code, cw), "EE2 codeword");
  std::vector<uint8_t> erased = erased_set(8, {0, 1, 2});
  ResidualInfo res = residual_info(code, erased);
  dump_residual(dump, "ee2", code, erased, res);
  check(res.count == 2 && res.rank == 3, "EE2 rank 3 and two residual checks");
  check(res.columns[6] == res.columns[7] && !res.columns[6].empty() && res.mu[6] == res.mu[7] &&
            res.twin[6] == 7 && res.twin[7] == 6 && !res.locatable[6] && !res.locatable[7],
        "EE2 segments 6 and 7 share their column of H'");
  check(res.columns[3] == res.columns[4] && res.columns[3] == res.columns[5] &&
            res.columns[3] != res.columns[6],
        "EE2 segments 3, 4 and 5 share the other column");

  CheckBench cb{b, code, 0, 32, cw};
  Prediction p = cb.run(erased, {}, false, 2);
  check(p.record.outcome == OUT_COMPLETE && p.record.recovered == 3 && p.record.inactivations == 1 &&
            p.record.residual == 2 && cb.values_judged(p),
        "EE2 clean block with one inactivation: " + p.record.to_string());
  p = cb.run(erased, {random_error(rng, 6, 32)}, false, 2);
  check(p.record.outcome == OUT_ERRORS_DETECTED && p.record.located == 0 && p.written.empty() &&
            p.record.unrecovered == 3 && p.check.exact,
        "EE2 error on segment 6 matches 6 and 7, so nothing is located: " + p.record.to_string());

  uint32_t pivot_count = 0;
  std::vector<uint32_t> engine_mu = pivot_basis_mu(code, erased, &pivot_count);
  check(pivot_count == 2 && engine_mu[6] == engine_mu[7] && engine_mu[6] == check_label(4) &&
            !pivot_basis_locates(engine_mu, erased, 6),
        "EE2 structure-phase basis: residual c1 and c4, segments 6 and 7 both carry the label of c4");

  // Erasing 7 as well would hide the error on 6
  ResidualInfo wrong = residual_info(code, erased_set(8, {0, 1, 2, 7}));
  check(wrong.count == 1 && !wrong.detectable[6], "EE2 segment 6 unseen once 7 is erased");
}

// Single errors on a code of the case folder
void test_check_single(const std::string& name, int trials, double p_erase, bool trailers, uint32_t t,
                       std::ofstream& dump) {
  Bench b;
  Code code = Code::load(g_cases + "/" + name);
  b.load(code, 0);
  std::mt19937 rng(uint32_t(code.n * 31 + trials));
  bool complete = false;
  auto cw = make_codeword(b, code, 0, t, rng, &complete);
  CheckBench cb{b, code, 0, t, cw};
  int located = 0, twins = 0, unseen = 0, bad = 0, bases = 0, normals = 0;
  for (int trial = 0; trial < trials; trial++) {
    std::vector<uint8_t> erased(code.n, 0);
    std::bernoulli_distribution coin(p_erase);
    for (auto& x : erased) x = coin(rng) ? 1 : 0;
    uint32_t j = 0;
    do {
      j = rng() % code.n;
    } while (erased[j]);
    ResidualInfo res = residual_info(code, erased);
    BinaryStructure s = binary_structure(code, erased);
    if (trial < 12) dump_residual(dump, name, code, erased, res);
    bool normal = !s.cap_erasures && !s.cap_inact;
    if (normal && res.count != code.m - s.ml_rank) bad++;
    uint32_t pivot_count = 0;
    std::vector<uint32_t> engine_mu = pivot_basis_mu(code, erased, &pivot_count);
    if (normal) {
      bool agree = !engine_mu.empty() && pivot_count == res.count;
      for (uint32_t v = 0; v < code.n && agree; v++) {
        if (!erased[v]) agree = pivot_basis_locates(engine_mu, erased, v) == (res.locatable[v] != 0);
      }
      std::vector<uint32_t> pivots = s.record_checks;
      pivots.insert(pivots.end(), s.pivot_checks.begin(), s.pivot_checks.end());
      ResidualInfo engine = residual_info_pivots(code, erased, false, pivots);
      agree &= engine.mu == engine_mu && engine.count == res.count && engine.detectable == res.detectable &&
               engine.locatable == res.locatable && engine.twin == res.twin;
      bases += agree;
      normals++;
    }
    bool restore = (trial & 1) != 0;
    SegmentError e = random_error(rng, j, t);
    Prediction p = cb.run(erased, {e}, trailers, 2, restore);
    const std::string what = name + " trial " + std::to_string(trial) + " segment " + std::to_string(j);
    check((p.check.exact || !res.labels_unique) && cb.values_judged(p) && p.check.errors.size() == 1 &&
              p.check.errors[0].detectable == (res.detectable[j] != 0),
          what + " prediction exact and values judged");
    if (res.locatable[j]) {
      located++;
      std::vector<uint8_t> after = erased;
      after[j] = 1;
      Prediction q = cb.run(after, {}, trailers, 2, restore);
      Record want = q.record;
      want.sequence = p.record.sequence;
      want.attempts = 2;
      want.located = 1;
      want.last_located = uint16_t(j);
      check(want.compare(p.record).empty() && p.check.located == std::vector<uint32_t>({j}) &&
                p.check.wrong.empty() && p.check.errors[0].fate == EF_LOCATED && p.bitmap == q.bitmap &&
                p.written == q.written,
            what + " located and decoded as if erased: " + want.compare(p.record));
    } else if (res.detectable[j]) {
      twins++;
      check(p.record.outcome == OUT_ERRORS_DETECTED && p.record.located == 0 && p.written.empty() &&
                p.check.errors[0].fate == EF_DETECTED,
            what + " shares its column: " + p.record.to_string());
    } else {
      unseen++;
      check((p.record.outcome == OUT_COMPLETE || p.record.outcome == OUT_PARTIAL) &&
                p.record.attempts == 1 && p.check.errors[0].fate == EF_UNSEEN,
            what + " unseen: " + p.record.to_string());
    }
  }
  check(bad == 0, name + " residual count is m minus the rank on every trial");
  check(bases == normals, name + " structure-phase basis locates the same segments as the model's");
  std::printf("%s: %d single errors located, %d in shared columns, %d unseen\n", name.c_str(), located, twins,
              unseen);
  check(located >= trials / 3, name + " " + std::to_string(located) + " of " + std::to_string(trials) +
                                   " single errors located (" + std::to_string(twins) + " shared columns, " +
                                   std::to_string(unseen) + " unseen)");
}

// Residual values are the plain check sums over the block that the model's
// own pivots decode, whatever the received data
void test_check_residual_values() {
  Bench b;
  Code code = Code::load(g_cases + "/ldpc_irr_96.code");
  b.load(code, 0);
  std::mt19937 rng(96);
  bool complete = false;
  const uint32_t t = 32;
  auto cw = make_codeword(b, code, 0, t, rng, &complete);
  int cases = 0, good = 0;
  for (int trial = 0; trial < 40 && cases < 10; trial++) {
    std::vector<uint8_t> erased(code.n, 0);
    for (auto& x : erased) x = (rng() % 100) < 25;
    BinaryStructure s = binary_structure(code, erased);
    if (s.ml_rank != s.erased_count) continue;
    cases++;
    Descriptor d = coding(OP_DECODE, 0, t, false);
    for (uint32_t i = 0; i < code.n; i++) {
      std::vector<uint8_t> x(t);
      for (auto& y : x) y = uint8_t(rng());
      write_segment(b, d, i, x);
    }
    std::vector<std::vector<uint8_t>> block(code.n);
    for (uint32_t i = 0; i < code.n; i++) block[i] = read_segment(b, d, i);
    std::vector<uint32_t> wanted;
    for (uint32_t i = 0; i < code.n; i++) {
      if (erased[i]) wanted.push_back(i);
    }
    std::vector<std::vector<uint8_t>> values(wanted.size(), std::vector<uint8_t>(t));
    JobMemory job{d, code, b.mem};
    binary_values_ml(job, erased, wanted, values);
    for (size_t w = 0; w < wanted.size(); w++) block[wanted[w]] = values[w];
    ResidualInfo res = residual_info(code, erased, false);
    bool ok = true;
    for (const ResidualRow& r : res.rows) {
      std::vector<uint8_t> plain(t, 0), row(t, 0);
      for (uint16_t v : code.rows[r.check]) {
        for (uint32_t y = 0; y < t; y++) plain[y] ^= block[v][y];
      }
      for (uint32_t v : r.segments) {
        for (uint32_t y = 0; y < t; y++) row[y] ^= block[v][y];
      }
      ok &= plain == row;
    }
    good += ok;
  }
  check(cases == 10 && good == cases, "residual rows equal plain check sums over the decoded block");
}

// Jobs that section 7.3 gives no data phase
void test_check_no_skip() {
  Bench b;
  Code code = Code::load(g_cases + "/ira_128_64.code");
  b.load(code, 0);
  std::mt19937 rng(128);
  const uint32_t t = 64;
  bool complete = false;
  auto cw = make_codeword(b, code, 0, t, rng, &complete);
  CheckBench cb{b, code, 0, t, cw};

  // No erasures: every check is residual and every segment is read
  std::vector<uint8_t> none(code.n, 0);
  Prediction p = cb.run(none, {}, true, 1);
  check(p.record.outcome == OUT_COMPLETE && p.record.residual == code.m && p.record.attempts == 1 &&
            p.data_reads.size() == code.n && p.written.empty() && p.record.crc_failures == 0,
        "no erasures: residual m and every segment read: " + p.record.to_string());
  ResidualInfo all = residual_info(code, none);
  uint32_t source = 0;
  while (!all.locatable[source]) source++;
  p = cb.run(none, {random_error(rng, source, t)}, true, 1);
  check(p.record.outcome == OUT_COMPLETE && p.record.attempts == 2 && p.record.located == 1 &&
            p.record.last_located == source && p.record.recovered == (source < code.k ? 1 : 0) &&
            p.check.exact && p.check.wrong.empty() && cb.values_judged(p),
        "no erasures: a wrong segment is located and rewritten: " + p.record.to_string());
  p = cb.run(none, {random_error(rng, source, t)}, true, 0);
  check(p.record.outcome == OUT_ERRORS_DETECTED && p.record.attempts == 1 && p.record.located == 0 &&
            p.record.unrecovered == 0 && p.writes.size() == 1,
        "no erasures, retry limit 0: ERRORS_DETECTED: " + p.record.to_string());

  // Parity lost without RESTORE_PARITY
  std::vector<uint8_t> parity(code.n, 0);
  for (uint32_t i = code.k; i < code.n; i += 3) parity[i] = 1;
  ResidualInfo res = residual_info(code, parity);
  p = cb.run(parity, {}, false, 1);
  check(p.record.outcome == OUT_COMPLETE && p.record.residual == res.count && res.count > 0 &&
            !p.data_reads.empty() && p.written.empty() && p.record.recovered == 0,
        "parity-only loss keeps its data phase: " + p.record.to_string());
  uint32_t victim = 0;
  while (!res.locatable[victim] || victim >= code.k) victim++;
  p = cb.run(parity, {random_error(rng, victim, t)}, false, 1);
  check(p.record.outcome == OUT_COMPLETE && p.record.located == 1 && p.record.last_located == victim &&
            p.written == std::vector<uint32_t>({victim}) && cb.values_judged(p) && p.check.wrong.empty(),
        "parity-only loss: wrong source located and rewritten: " + p.record.to_string());
  Descriptor d = cb.desc(false, 1, false);
  d.scratch_slots = uint16_t(p.erased.size() + p.record.rank - 1);
  check(b.run(d).record.outcome == OUT_SCRATCH_TOO_SMALL, "CHECK data phase needs its scratch slots");

  // Nothing determined, yet residual checks remain
  Code small = make_binary(7, 4, {{0, 3, 4}, {0, 1, 2, 5}, {1, 2, 6}});
  Bench b2;
  b2.model.install_profile(0, small, 0, 0);
  auto cw2 = make_codeword(b2, small, 0, 16, rng, &complete);
  CheckBench cb2{b2, small, 0, 16, cw2};
  std::vector<uint8_t> erased = erased_set(7, {1, 2});
  ResidualInfo r2 = residual_info(small, erased);
  p = cb2.run(erased, {}, false, 0);
  check(r2.count == 2 && p.record.outcome == OUT_PARTIAL && p.record.residual == 2 && p.written.empty() &&
            !p.data_reads.empty() && p.record.unrecovered == 2,
        "nothing determined keeps its data phase: " + p.record.to_string());
  p = cb2.run(erased, {random_error(rng, 0, 16)}, false, 0);
  check(p.record.outcome == OUT_ERRORS_DETECTED && p.record.unrecovered == 2,
        "nothing determined: an error is still detected: " + p.record.to_string());
}

// No residual check: the errors reach the written values
void test_check_unseen() {
  Bench b;
  Code code = Code::load(g_cases + "/ira_32_16.code");
  b.load(code, 0);
  std::mt19937 rng(32);
  const uint32_t t = 32;
  bool complete = false;
  auto cw = make_codeword(b, code, 0, t, rng, &complete);
  CheckBench cb{b, code, 0, t, cw};
  std::vector<uint8_t> parity(code.n, 0);
  for (uint32_t i = code.k; i < code.n; i++) parity[i] = 1;
  ResidualInfo res = residual_info(code, parity);
  Prediction p = cb.run(parity, {random_error(rng, 3, t)}, false, 2, true);
  check(res.count == 0 && p.record.residual == 0 && p.record.outcome == OUT_COMPLETE &&
            p.record.restored == code.n - code.k && !p.check.wrong.empty() && p.check.exact &&
            p.check.wrong_write_possible && !p.check.errors[0].detectable &&
            p.check.errors[0].fate == EF_UNSEEN && cb.values_judged(p),
        "no residual check: error unseen and parity written wrong: " + p.record.to_string());
  bool flagged = false;
  for (const WriteChunk& w : p.writes) flagged |= !w.correct;
  check(flagged, "wrong writes flagged on their chunks");

  // Without RESTORE_PARITY and no erased source, there is no data phase
  p = cb.run(parity, {random_error(rng, 3, t)}, false, 2, false);
  check(p.record.outcome == OUT_COMPLETE && p.data_reads.empty() && p.writes.size() == 1,
        "no residual check and nothing requested: no data phase: " + p.record.to_string());
}

// Two wrong segments
void test_check_two_errors() {
  Bench b;
  Code code = Code::load(g_cases + "/ldpc_reg_64.code");
  b.load(code, 0);
  std::mt19937 rng(64);
  const uint32_t t = 512;
  bool complete = false;
  auto cw = make_codeword(b, code, 0, t, rng, &complete);
  CheckBench cb{b, code, 0, t, cw};
  int detected = 0, inexact = 0, searched = 0, equal_exact = 0, apart = 0, trials = 0;
  for (int trial = 0; trial < 60; trial++) {
    std::vector<uint8_t> erased(code.n, 0);
    for (auto& x : erased) x = (rng() % 100) < 15;
    ResidualInfo res = residual_info(code, erased);
    std::vector<uint32_t> seen;
    for (uint32_t j = 0; j < code.n; j++) {
      if (res.locatable[j]) seen.push_back(j);
    }
    if (seen.size() < 2) continue;
    std::shuffle(seen.begin(), seen.end(), rng);
    uint32_t i = seen[0], j = seen[1];
    trials++;

    // Different values in one stripe, retry limit 0: detected, exact
    Prediction p = cb.run(erased, {random_error(rng, i, t, 0), random_error(rng, j, t, 0)}, false, 0);
    detected += p.record.outcome == OUT_ERRORS_DETECTED && p.check.exact && p.written.empty();

    // The same with retries: only bounds
    p = cb.run(erased, {random_error(rng, i, t, 1), random_error(rng, j, t, 1)}, false, 2);
    bool bounds = std::find(p.check.outcomes.begin(), p.check.outcomes.end(), p.record.outcome) !=
                  p.check.outcomes.end();
    uint32_t thirds = 0;
    for (uint32_t v = 0; v < code.n; v++) {
      std::vector<uint32_t> sum;
      std::set_symmetric_difference(res.columns[i].begin(), res.columns[i].end(), res.columns[j].begin(),
                                    res.columns[j].end(), std::back_inserter(sum));
      thirds += !erased[v] && res.columns[v] == sum;
    }
    bool inexact_ok = !p.check.exact && bounds && !p.check.why.empty() &&
                      p.check.wrong_write_possible == (thirds > 0) &&
                      std::find(p.check.outcomes.begin(), p.check.outcomes.end(), OUT_ERRORS_DETECTED) !=
                          p.check.outcomes.end();
    if (!inexact_ok) {
      std::printf("note: two errors, retry 2: exact %d bounded %d in bounds %d wrong %d thirds %u %s\n",
                  p.check.exact, p.check.bounded, bounds, p.check.wrong_write_possible, thirds,
                  p.record.to_string().c_str());
    }
    inexact += inexact_ok;

    // One retry: every branch is visited, and none can pass
    p = cb.run(erased, {random_error(rng, i, t, 1), random_error(rng, j, t, 1)}, false, 1);
    searched += !p.check.exact && p.check.bounded && !p.check.wrong_write_possible &&
                p.check.outcomes == std::vector<uint8_t>({OUT_ERRORS_DETECTED});

    // Identical bytes at the same offsets: the failing set is the XOR of the columns
    SegmentError a = random_error(rng, i, t, 0);
    SegmentError c = a;
    c.segment = j;
    p = cb.run(erased, {a, c}, false, 2);
    std::vector<uint32_t> sum;
    std::set_symmetric_difference(res.columns[i].begin(), res.columns[i].end(), res.columns[j].begin(),
                                  res.columns[j].end(), std::back_inserter(sum));
    uint32_t third = code.n, count = 0;
    for (uint32_t v = 0; v < code.n; v++) {
      if (!erased[v] && res.columns[v] == sum) {
        third = v;
        count++;
      }
    }
    bool ok = p.check.exact && cb.values_judged(p);
    if (count == 1) {
      ok &= !p.check.located.empty() && p.check.located[0] == third;
    } else {
      ok &= p.record.outcome == OUT_ERRORS_DETECTED && p.record.located == 0;
    }
    equal_exact += ok;

    // Different stripes: one located an attempt
    SegmentError first = random_error(rng, i, t, 0), second = random_error(rng, j, t, 1);
    p = cb.run(erased, {first, second}, false, 3);
    std::vector<uint8_t> after = erased;
    after[i] = 1;
    ResidualInfo next = residual_info(code, after);
    if (next.locatable[j]) {
      apart += p.check.exact && p.check.located == std::vector<uint32_t>({i, j}) &&
               p.record.attempts == 3 && p.record.last_located == j && p.check.wrong.empty() &&
               (p.record.outcome == OUT_COMPLETE || p.record.outcome == OUT_PARTIAL);
    } else {
      apart++;
    }
  }
  check(trials >= 30, "two-error trials set up: " + std::to_string(trials));
  check(detected == trials, "two errors in one stripe detected at retry limit 0");
  check(inexact == trials, "two errors of different values give bounds only");
  check(searched == trials, "two errors with one retry: every branch ends ERRORS_DETECTED");
  check(equal_exact == trials, "two equal errors follow the XOR of their columns");
  check(apart == trials, "errors in different stripes located one an attempt");
}

// CRC failures are erased before any location
void test_check_crc_first() {
  Bench b;
  Code code = Code::load(g_cases + "/ira_128_64.code");
  b.load(code, 0);
  std::mt19937 rng(44);
  const uint32_t t = 1024;
  bool complete = false;
  auto cw = make_codeword(b, code, 0, t, rng, &complete);
  CheckBench cb{b, code, 0, t, cw};
  int cases = 0;
  for (int trial = 0; trial < 40 && cases < 8; trial++) {
    std::vector<uint8_t> erased(code.n, 0);
    for (auto& x : erased) x = (rng() % 100) < 20;
    uint32_t crc = rng() % code.n, hidden = rng() % code.n;
    if (erased[crc] || erased[hidden] || crc == hidden) continue;
    std::vector<uint8_t> after = erased;
    after[crc] = 1;
    ResidualInfo res = residual_info(code, after);
    if (!res.locatable[hidden] || !residual_info(code, erased).read[crc]) continue;
    cases++;
    SegmentError loud = random_error(rng, crc, t, 0);
    loud.recompute_trailer = false;
    SegmentError quiet = random_error(rng, hidden, t, 0);
    Prediction p = cb.run(erased, {loud, quiet}, true, 2);
    check(p.record.outcome <= OUT_PARTIAL && p.record.attempts == 3 && p.record.crc_failures == 1 &&
              p.record.located == 1 && p.record.last_located == hidden && p.check.exact &&
              p.check.attempts.size() == 3 && p.check.attempts[0].located < 0 &&
              p.check.attempts[0].failing_stripe == 0 && p.check.errors[0].fate == EF_CRC &&
              p.check.errors[1].fate == EF_LOCATED && p.check.wrong.empty() && cb.values_judged(p),
          "CRC failure erased first, then the hidden error located: " + p.record.to_string());
    p = cb.run(erased, {loud, quiet}, true, 0);
    check(p.record.outcome == OUT_CRC_ERROR && p.record.attempts == 1 && p.record.located == 0 &&
              p.written.empty() && has_bit(p.bitmap, crc) == (crc < code.k),
          "CRC failure at retry limit 0 is CRC_ERROR: " + p.record.to_string());
    p = cb.run(erased, {loud, quiet}, true, 1);
    check(p.record.outcome == OUT_ERRORS_DETECTED && p.record.attempts == 2 && p.record.crc_failures == 1,
          "hidden error at the retry limit is ERRORS_DETECTED: " + p.record.to_string());
  }
  check(cases == 8, "CRC-first cases set up");

  // A read error in a stripe after the failing one may or may not be met
  std::vector<uint8_t> erased(code.n, 0);
  erased[5] = 1;
  ResidualInfo res = residual_info(code, erased);
  uint32_t victim = 0;
  while (!res.locatable[victim]) victim++;
  uint32_t other = victim + 1;
  while (!res.read[other]) other++;
  Faults f;
  f.read_errors.push_back({cb.desc(false, 0, false).block_base + uint64_t(other) * (t + 32) + 600, 16});
  Prediction p = cb.run(erased, {random_error(rng, victim, t, 0)}, false, 0, false, f);
  check(!p.check.exact && p.record.outcome == OUT_ERRORS_DETECTED &&
            std::find(p.check.outcomes.begin(), p.check.outcomes.end(), OUT_BUS_ERROR) != p.check.outcomes.end(),
        "read error after the failing stripe: both outcomes allowed: " + p.record.to_string());
  p = cb.run(erased, {random_error(rng, victim, t, 2)}, false, 0, false, f);
  check(p.check.exact && p.record.outcome == OUT_BUS_ERROR && p.written.empty() && p.writes.size() == 1,
        "read error before the failing stripe is BUS_ERROR without writes: " + p.record.to_string());
}

// Capacity flags keep the iterative result and its narrower residual rule
void test_check_capacity(std::ofstream& dump) {
  auto narrow = [](const Code& code, const std::vector<uint8_t>& erased, const BinaryStructure& s) {
    uint32_t kept = 0, rows = 0;
    for (uint32_t v = 0; v < code.n; v++) kept += erased[v] && s.iter_state[v] == VS_DETERMINED;
    for (uint32_t c = 0; c < code.m; c++) {
      bool in = true;
      for (uint16_t v : code.rows[c]) in &= !erased[v] || s.iter_state[v] == VS_DETERMINED;
      rows += in;
    }
    return rows - kept;
  };

  // 129th inactivation
  {
    Bench b;
    Code code = Code::load(g_cases + "/inact_cap_448_256.code");
    b.load(code, 0);
    std::mt19937 rng(448);
    const uint32_t t = 32;
    bool complete = false;
    auto cw = make_codeword(b, code, 0, t, rng, &complete);
    CheckBench cb{b, code, 0, t, cw};
    std::vector<uint8_t> erased(code.n, 0);
    for (uint32_t i = 0; i <= 136; i++) erased[i] = 1;
    for (uint32_t i = 240; i <= 247; i++) erased[i] = 1;
    BinaryStructure s = binary_structure(code, erased);
    ResidualInfo res = residual_info(code, erased);
    dump_residual(dump, "inact_cap_448_256", code, erased, res);
    check(s.cap_inact && res.capacity && res.count == narrow(code, erased, s),
          "129th inactivation: residual checks of the iterative result, " + std::to_string(res.count));
    check(res.count < code.m - s.ml_rank, "capacity rule is narrower than m minus the rank");
    ResidualInfo kept = residual_info_pivots(code, erased, true, s.record_checks);
    check(kept.count == res.count && kept.detectable == res.detectable && kept.locatable == res.locatable,
          "capacity: the kept record entries as pivots give the same row space");
    Prediction p = cb.run(erased, {}, false, 1, true);
    check(p.record.cap_inact && p.record.residual == res.count && p.check.exact && cb.values_judged(p) &&
              (p.record.outcome == OUT_PARTIAL || p.record.outcome == OUT_COMPLETE),
          "129th inactivation with CHECK: " + p.record.to_string());
    uint32_t hidden = code.n, seen = code.n;
    for (uint32_t j = 0; j < code.n; j++) {
      if (erased[j]) continue;
      if (!res.read[j] && hidden == code.n) hidden = j;
      if (res.locatable[j] && seen == code.n) seen = j;
    }
    if (hidden < code.n) {
      p = cb.run(erased, {random_error(rng, hidden, t)}, false, 1, true);
      check(!p.check.errors[0].detectable && p.check.errors[0].fate == EF_UNSEEN && p.check.wrong.empty() &&
                p.record.attempts == 1,
            "capacity: a segment outside the kept checks is neither read nor seen");
    }
    check(seen < code.n, "capacity: some received segment is locatable");
    p = cb.run(erased, {random_error(rng, seen, t)}, false, 1, true);
    check(p.check.exact && p.record.located == 1 && p.record.last_located == seen && p.check.wrong.empty() &&
              cb.values_judged(p),
          "capacity: single error located: " + p.record.to_string());
  }

  // More than 4,096 erasures
  {
    Bench b;
    Code code = Code::load(g_cases + "/ira_4400_200.code");
    b.load(code, 0);
    std::mt19937 rng(4400);
    const uint32_t t = 16;
    bool complete = false;
    auto cw = make_codeword(b, code, 0, t, rng, &complete);
    CheckBench cb{b, code, 0, t, cw};
    std::vector<uint8_t> erased(code.n, 0);
    for (uint32_t i = code.k; i < code.n; i++) erased[i] = (i % 80) != 7;
    BinaryStructure s = binary_structure(code, erased);
    ResidualInfo res = residual_info(code, erased);
    uint32_t received_parity = 0;
    for (uint32_t i = code.k; i < code.n; i++) received_parity += !erased[i];
    check(s.cap_erasures && res.capacity && res.count == narrow(code, erased, s) &&
              res.count == received_parity,
          "more than 4,096 erasures: one residual check a received parity segment, " +
              std::to_string(res.count));
    Prediction p = cb.run(erased, {}, false, 1, true);
    check(p.record.cap_erasures && p.record.outcome == OUT_COMPLETE && p.record.residual == res.count &&
              cb.values_judged(p),
          "more than 4,096 erasures with CHECK: " + p.record.to_string());
    uint32_t seen = 0;
    while (seen < code.k && !res.locatable[seen]) seen++;
    check(seen < code.k, "more than 4,096 erasures: a source is locatable");
    p = cb.run(erased, {random_error(rng, seen, t)}, false, 1, true);
    check(p.check.exact && p.record.located == 1 && p.record.last_located == seen && p.check.wrong.empty() &&
              cb.values_judged(p),
          "more than 4,096 erasures: single error located: " + p.record.to_string());
  }
}

// Dispatch rules
void test_check_dispatch() {
  Bench b;
  Code rs = Code::load(g_cases + "/rs_15_11_sys.code");
  b.load(rs, 1);
  Descriptor d = coding(OP_DECODE, 1, 32, false);
  d.check = true;
  write_erasures(b, std::vector<uint8_t>(rs.n, 0));
  Prediction p = b.run(d);
  check(p.record.outcome != OUT_BAD_DESCRIPTOR && p.has_bitmap && p.check.enabled && p.record.attempts >= 1 &&
            p.record.residual == rs.m,
        "CHECK on an RS slot runs with every table row residual: " + p.record.to_string());
  d.profile = 2;
  check(b.run(d).record.outcome == OUT_PROFILE_INVALID, "CHECK on an empty slot: PROFILE_INVALID");
  d.profile = 1;
  d.check = false;
  check(b.run(d).record.residual == 0, "no residual count without CHECK");
}

// ============================================================================
// CHECK decoding of RS profiles
// ============================================================================

// A single-byte error at offset, never zero
SegmentError byte_error(uint32_t segment, uint32_t offset, uint8_t value, bool recompute_trailer = true) {
  SegmentError e;
  e.segment = segment;
  e.offset = offset;
  e.pattern = {value};
  e.recompute_trailer = recompute_trailer;
  return e;
}

// Erased set of e positions drawn from rng, none of them in keep
std::vector<uint8_t> random_erased(std::mt19937& rng, uint32_t n, uint32_t e,
                                   const std::vector<uint32_t>& keep = {}) {
  std::vector<uint32_t> order;
  for (uint32_t i = 0; i < n; i++) {
    if (std::find(keep.begin(), keep.end(), i) == keep.end()) order.push_back(i);
  }
  std::shuffle(order.begin(), order.end(), rng);
  std::vector<uint8_t> erased(n, 0);
  for (uint32_t i = 0; i < e && i < order.size(); i++) erased[order[i]] = 1;
  return erased;
}

uint32_t random_received(std::mt19937& rng, const std::vector<uint8_t>& erased, uint32_t avoid = ~0u) {
  for (;;) {
    uint32_t j = uint32_t(rng() % erased.size());
    if (!erased[j] && j != avoid) return j;
  }
}

// Case dump for check_galois.py and check_reedsolo.py: the first attempt's
// H', the byte column at its first non-zero residual value, the model's
// syndrome and location, and the segments wrong in that column
void dump_rs_check(std::ofstream& dump, const std::string& name, const Code& code, const Descriptor& d,
                   Bench& b, const std::vector<uint8_t>& erased, const std::vector<SegmentError>& errors,
                   const Prediction& p) {
  if (!dump || p.check.attempts.empty() || p.check.attempts[0].failing_byte < 0) return;
  const AttemptTrace& first = p.check.attempts[0];
  ResidualInfo res = rs_residual_info(code, erased);
  uint32_t byte = uint32_t(first.failing_byte);
  dump << "case " << name << " " << code.n << " " << code.k << "\nerased";
  for (uint32_t i = 0; i < code.n; i++) {
    if (erased[i]) dump << " " << i;
  }
  dump << "\n";
  for (const auto& row : res.gf_rows) {
    dump << "hp";
    for (uint8_t x : row) dump << " " << unsigned(x);
    dump << "\n";
  }
  dump << "column";
  for (uint32_t i = 0; i < code.n; i++) {
    dump << " " << unsigned(b.mem.read(d.block_base + uint64_t(i) * d.stride + byte));
  }
  dump << "\nsyndrome";
  for (uint8_t x : first.syndrome) dump << " " << unsigned(x);
  dump << "\nlocated " << first.located << "\nwrong";
  std::vector<uint32_t> wrong;
  for (const SegmentError& e : errors) {
    if (erased[e.segment] || byte < e.offset || byte >= e.offset + e.pattern.size()) continue;
    if (e.pattern[byte - e.offset] != 0) wrong.push_back(e.segment);
  }
  std::sort(wrong.begin(), wrong.end());
  for (uint32_t j : wrong) dump << " " << j;
  dump << "\nend\n";
}

// Syndrome values and location of the model against a plain evaluation of
// its own H' over memory
bool syndrome_consistent(const Code& code, const Descriptor& d, Bench& b, const std::vector<uint8_t>& erased,
                         const AttemptTrace& trace) {
  ResidualInfo res = rs_residual_info(code, erased);
  if (trace.failing_byte < 0 || trace.syndrome.size() != res.count) return false;
  uint32_t stripe_start = uint32_t(trace.failing_byte) / STRIPE_BYTES * STRIPE_BYTES;
  for (uint32_t byte = stripe_start; byte <= uint32_t(trace.failing_byte); byte++) {
    std::vector<uint8_t> s(res.count, 0);
    for (uint32_t q = 0; q < res.count; q++) {
      for (uint32_t j = 0; j < code.n; j++) {
        s[q] ^= gf_mul(res.gf_rows[q][j], b.mem.read(d.block_base + uint64_t(j) * d.stride + byte));
      }
    }
    bool zero = std::all_of(s.begin(), s.end(), [](uint8_t x) { return x == 0; });
    if (byte < uint32_t(trace.failing_byte) && !zero) return false;
    if (byte == uint32_t(trace.failing_byte) && (zero || s != trace.syndrome)) return false;
  }
  return true;
}

// Directed cases
void test_rs_check_directed() {
  std::mt19937 rng(2023);

  // s = 2 and s = 1: detected, never located (review case EE3)
  {
    Bench b;
    Code code = Code::load(g_cases + "/rs_255_223_root.code");
    b.load(code, 1);
    const uint32_t t = 64;
    bool complete = false;
    auto cw = make_codeword(b, code, 1, t, rng, &complete);
    CheckBench cb{b, code, 1, t, cw};
    for (uint32_t s : {2u, 1u}) {
      std::vector<uint8_t> erased = random_erased(rng, code.n, code.m - s);
      uint32_t x = random_received(rng, erased);
      uint32_t y = random_received(rng, erased, x);
      ResidualInfo res = rs_residual_info(code, erased);
      check(res.count == s && res.detectable[x] && !res.locatable[x], "RS s = " + std::to_string(s) + ": H'");
      Prediction p = cb.run(erased, {byte_error(x, 7, 0x5A)}, false, 2);
      check(p.record.outcome == OUT_ERRORS_DETECTED && p.record.attempts == 1 && p.record.located == 0 &&
                p.record.residual == s && p.written.empty() && p.writes.size() == 1 && p.check.exact &&
                p.record.unrecovered == std::count(erased.begin(), erased.begin() + code.k, 1),
            "RS s = " + std::to_string(s) + ", one error: ERRORS_DETECTED: " + p.record.to_string());
      p = cb.run(erased, {byte_error(x, 7, 0x5A), byte_error(y, 7, 0xC3)}, false, 2);
      check(p.record.outcome == OUT_ERRORS_DETECTED && p.record.located == 0 && p.written.empty(),
            "RS s = " + std::to_string(s) + ", two errors: ERRORS_DETECTED: " + p.record.to_string());
      p = cb.run(erased, {}, false, 2);
      check(p.record.outcome == OUT_COMPLETE && p.record.residual == s && cb.values_judged(p) &&
                p.record.recovered == std::count(erased.begin(), erased.begin() + code.k, 1),
            "RS s = " + std::to_string(s) + ", clean block: COMPLETE: " + p.record.to_string());
    }
  }

  Bench b;
  Code code = Code::load(g_cases + "/rs_64_56_sys.code");
  b.load(code, 1);
  const uint32_t t = 1024;
  bool complete = false;
  auto cw = make_codeword(b, code, 1, t, rng, &complete);
  CheckBench cb{b, code, 1, t, cw};

  // s = 0: nothing checked, an error reaches the decoded values
  {
    std::vector<uint8_t> erased = erased_set(code.n, {1, 2, 40, 60, 61, 62, 63, 0});
    check(rs_residual_info(code, erased).count == 0, "RS s = 0: no residual row");
    Prediction p = cb.run(erased, {byte_error(10, 300, 0x11)}, false, 2);
    check(p.record.outcome == OUT_COMPLETE && p.record.residual == 0 && p.record.attempts == 1 &&
              !p.check.wrong.empty() && !p.check.errors[0].detectable && p.check.errors[0].fate == EF_UNSEEN &&
              cb.values_judged(p),
          "RS s = 0: error unseen and decoded values flagged wrong: " + p.record.to_string());
    erased[30] = 1;
    p = cb.run(erased, {byte_error(10, 300, 0x11)}, false, 2);
    check(p.record.outcome == OUT_PARTIAL && p.record.residual == 0 && p.data_reads.empty() &&
              p.written.empty() && p.record.unrecovered == 5,
          "RS e > n - k: no check and no data phase: " + p.record.to_string());
  }

  // e = 0: every segment read and every row residual
  {
    std::vector<uint8_t> none(code.n, 0);
    Prediction p = cb.run(none, {}, true, 1);
    check(p.record.outcome == OUT_COMPLETE && p.record.residual == code.m && p.data_reads.size() == code.n &&
              p.written.empty() && p.writes.size() == 1 && p.record.attempts == 1,
          "RS no erasures: residual n - k and every segment read: " + p.record.to_string());
    p = cb.run(none, {byte_error(3, 700, 0x80)}, false, 2);
    check(p.record.outcome == OUT_COMPLETE && p.record.attempts == 2 && p.record.located == 1 &&
              p.record.last_located == 3 && p.record.recovered == 1 && p.written == std::vector<uint32_t>({3}) &&
              p.check.wrong.empty() && cb.values_judged(p) && p.record.unrecovered == 0 &&
              p.check.attempts[0].failing_stripe == 2 &&
              syndrome_consistent(code, cb.desc(false, 2, false), b, none, p.check.attempts[0]),
          "RS no erasures: wrong source located and rewritten: " + p.record.to_string());
    p = cb.run(none, {byte_error(3, 700, 0x80)}, false, 0);
    check(p.record.outcome == OUT_ERRORS_DETECTED && p.record.attempts == 1 && p.record.located == 0 &&
              p.record.unrecovered == 0 && p.writes.size() == 1 && p.record.residual == code.m,
          "RS no erasures, retry limit 0: ERRORS_DETECTED: " + p.record.to_string());
    Descriptor d = cb.desc(false, 2, false);
    d.scratch_slots = 0;
    check(b.run(d).record.outcome == OUT_SCRATCH_TOO_SMALL, "RS located segment needs its scratch slot");
    cb.run(none, {}, false, 2);
    check(b.run(d).record.outcome == OUT_COMPLETE, "RS no erasures needs no scratch slot");
  }

  // Parity errors, with and without RESTORE_PARITY
  {
    std::vector<uint8_t> erased = erased_set(code.n, {60});
    Prediction p = cb.run(erased, {}, false, 1);
    check(p.record.outcome == OUT_COMPLETE && p.record.residual == code.m - 1 && !p.data_reads.empty() &&
              p.written.empty() && p.record.restored == 0,
          "RS parity-only loss keeps its data phase: " + p.record.to_string());
    p = cb.run(erased, {byte_error(58, 5, 0x3C)}, false, 1);
    check(p.record.outcome == OUT_COMPLETE && p.record.located == 1 && p.record.last_located == 58 &&
              p.written.empty() && p.record.restored == 0 && p.record.unrecovered == 0 && p.check.wrong.empty(),
          "RS parity error without RESTORE_PARITY: located, nothing written: " + p.record.to_string());
    p = cb.run(erased, {byte_error(58, 5, 0x3C)}, false, 1, true);
    check(p.record.outcome == OUT_COMPLETE && p.record.located == 1 && p.record.last_located == 58 &&
              p.written == std::vector<uint32_t>({58, 60}) && p.record.restored == 2 && p.check.wrong.empty() &&
              cb.values_judged(p),
          "RS parity error with RESTORE_PARITY: both parities rewritten: " + p.record.to_string());
    Descriptor d = cb.desc(false, 1, false);
    d.scratch_slots = 0;
    cb.run(erased, {}, false, 1);
    check(b.run(d).record.outcome == OUT_SCRATCH_TOO_SMALL, "RS CHECK data phase needs e scratch slots");
    d.scratch_slots = 1;
    check(b.run(d).record.outcome == OUT_COMPLETE, "RS CHECK data phase with exactly e scratch slots");
  }

  // CRC failure beside an undetected error in stripe 0 (review case EE4)
  {
    std::vector<uint8_t> erased = erased_set(code.n, {4, 50});
    SegmentError loud = byte_error(9, 20, 0x44, false);
    SegmentError quiet = byte_error(7, 30, 0x21);
    Prediction p = cb.run(erased, {loud, quiet}, true, 2);
    check(p.record.outcome == OUT_COMPLETE && p.record.attempts == 3 && p.record.crc_failures == 1 &&
              p.record.located == 1 && p.record.last_located == 7 && p.check.attempts[0].failing_stripe == 0 &&
              p.check.attempts[0].crc_failed == std::vector<uint32_t>({9}) && p.check.attempts[0].located < 0 &&
              p.check.errors[0].fate == EF_CRC && p.check.errors[1].fate == EF_LOCATED &&
              p.written == std::vector<uint32_t>({4, 7, 9, 50}) && p.check.wrong.empty() && cb.values_judged(p) &&
              p.record.residual == code.m - 4,
          "RS CRC failure erased first, then the hidden error located: " + p.record.to_string());
    bool whole = true;
    for (const Range& r : p.data_reads) whole &= r.size == t + 16;
    check(whole, "RS with trailers: every segment read whole");
    p = cb.run(erased, {loud, quiet}, true, 0);
    check(p.record.outcome == OUT_CRC_ERROR && p.record.attempts == 1 && p.record.located == 0 &&
              p.record.crc_failures == 1 && p.written.empty() && has_bit(p.bitmap, 9) && has_bit(p.bitmap, 4) &&
              p.record.unrecovered == 3,
          "RS CRC failure at retry limit 0 is CRC_ERROR: " + p.record.to_string());
    p = cb.run(erased, {loud, quiet}, true, 1);
    check(p.record.outcome == OUT_ERRORS_DETECTED && p.record.attempts == 2 && p.record.crc_failures == 1 &&
              p.record.located == 0 && p.record.unrecovered == 3,
          "RS hidden error at the retry limit is ERRORS_DETECTED: " + p.record.to_string());
  }

  // Errors in two stripes, located one an attempt
  {
    std::vector<uint8_t> erased = erased_set(code.n, {0, 33, 57});
    std::vector<SegmentError> errors = {byte_error(12, 100, 0x0F), byte_error(20, 600, 0xF0)};
    Prediction p = cb.run(erased, errors, false, 2);
    check(p.record.outcome == OUT_COMPLETE && p.record.attempts == 3 && p.record.located == 2 &&
              p.record.last_located == 20 && p.check.located == std::vector<uint32_t>({12, 20}) &&
              p.check.attempts[0].failing_stripe == 0 && p.check.attempts[1].failing_stripe == 2 &&
              p.record.recovered == 4 && p.check.wrong.empty() && cb.values_judged(p) &&
              p.record.residual == code.m - 5,
          "RS errors in two stripes located one an attempt: " + p.record.to_string());
    p = cb.run(erased, errors, false, 1);
    uint64_t end = 3 * STRIPE_BYTES;
    bool to_stripe = !p.data_reads.empty();
    for (const Range& r : p.data_reads) to_stripe &= r.size == end;
    check(p.record.outcome == OUT_ERRORS_DETECTED && p.record.attempts == 2 && p.record.located == 1 &&
              p.record.last_located == 12 && has_bit(p.bitmap, 12) && p.record.unrecovered == 3 && to_stripe,
          "RS second error at retry limit 1: ERRORS_DETECTED, reads up to stripe 2: " + p.record.to_string());
  }

  // Two errors in one stripe
  {
    std::vector<uint8_t> erased = erased_set(code.n, {2, 45});
    Prediction p = cb.run(erased, {byte_error(11, 40, 0x99), byte_error(30, 40, 0x17)}, false, 3);
    check(p.record.outcome == OUT_ERRORS_DETECTED && p.record.attempts == 1 && p.record.located == 0 &&
              p.written.empty(),
          "RS two errors in one byte column: nothing located: " + p.record.to_string());
    p = cb.run(erased, {byte_error(11, 40, 0x99), byte_error(30, 41, 0x17)}, false, 3);
    check(p.record.outcome == OUT_COMPLETE && p.record.attempts == 3 &&
              p.check.located == std::vector<uint32_t>({11, 30}) && p.check.wrong.empty() && cb.values_judged(p),
          "RS two errors at different bytes of one stripe, one located at a time: " + p.record.to_string());
  }

  // Retry limits 0 and 2 with one error
  {
    std::vector<uint8_t> erased = erased_set(code.n, {8});
    Prediction p = cb.run(erased, {byte_error(41, 1000, 0x01)}, true, 0);
    check(p.record.outcome == OUT_ERRORS_DETECTED && p.record.attempts == 1 && p.record.located == 0 &&
              p.check.attempts[0].failing_stripe == 3 && p.record.unrecovered == 1,
          "RS retry limit 0: ERRORS_DETECTED: " + p.record.to_string());
    p = cb.run(erased, {byte_error(41, 1000, 0x01)}, true, 2);
    check(p.record.outcome == OUT_COMPLETE && p.record.attempts == 2 && p.record.located == 1 &&
              p.record.last_located == 41 && p.record.recovered == 2 && cb.values_judged(p),
          "RS retry limit 2: located and COMPLETE: " + p.record.to_string());
  }

  // Read errors before and after the failing stripe
  {
    std::vector<uint8_t> erased = erased_set(code.n, {8});
    Faults f;
    f.read_errors.push_back({cb.desc(false, 0, false).block_base + uint64_t(17) * (t + 32) + 900, 16});
    Prediction p = cb.run(erased, {byte_error(41, 10, 0x01)}, false, 0, false, f);
    check(!p.check.exact && p.record.outcome == OUT_ERRORS_DETECTED &&
              p.check.outcomes == std::vector<uint8_t>({OUT_BUS_ERROR, OUT_ERRORS_DETECTED}),
          "RS read error after the failing stripe: both outcomes allowed: " + p.record.to_string());
    p = cb.run(erased, {byte_error(41, 1000, 0x01)}, false, 2, false, f);
    check(p.check.exact && p.record.outcome == OUT_BUS_ERROR && p.written.empty() && p.writes.size() == 1,
          "RS read error before the failing stripe is BUS_ERROR: " + p.record.to_string());
  }

  // The harness's residual_info takes an RS code
  std::vector<uint8_t> erased = erased_set(code.n, {3, 4});
  ResidualInfo a = residual_info(code, erased);
  ResidualInfo c = rs_residual_info(code, erased);
  check(a.count == 6 && a.gf_rows == c.gf_rows && a.detectable == c.detectable && !a.detectable[3] &&
            a.detectable[5] && a.locatable[5],
        "residual_info of an RS code");
}

// Random erased sets with s >= 3: one wrong segment located, two in one byte
// column never located, fewer than three residual rows never located
void test_rs_check_random(const std::string& name, int trials, std::ofstream& dump) {
  Bench b;
  Code code = Code::load(g_cases + "/" + name);
  b.load(code, 1);
  std::mt19937 rng(uint32_t(code.n * 7 + code.k));
  const uint32_t t = 512;
  bool complete = false;
  auto cw = make_codeword(b, code, 1, t, rng, &complete);
  CheckBench cb{b, code, 1, t, cw};
  const uint32_t m = code.m;
  int one = 0, two = 0, few = 0;
  for (int trial = 0; trial < trials; trial++) {
    bool trailers = trial % 2;
    uint32_t e = m >= 3 ? uint32_t(rng() % (m - 2)) : 0;
    std::vector<uint8_t> erased = random_erased(rng, code.n, e);
    uint32_t x = random_received(rng, erased);
    uint32_t offset = uint32_t(rng() % t);
    SegmentError ex = byte_error(x, offset, uint8_t(1 + rng() % 255));
    Prediction p = cb.run(erased, {ex}, trailers, 2, trial % 3 == 0);
    one += p.record.outcome == OUT_COMPLETE && p.record.located == 1 && p.record.last_located == x &&
           p.record.attempts == 2 && p.record.residual == m - e - 1 && p.check.exact && p.check.wrong.empty() &&
           cb.values_judged(p) && p.check.attempts[0].failing_stripe == int32_t(offset / STRIPE_BYTES) &&
           p.check.attempts[0].failing_byte == int32_t(offset) &&
           syndrome_consistent(code, cb.desc(trailers, 2, false), b, erased, p.check.attempts[0]);
    dump_rs_check(dump, name, code, cb.desc(trailers, 2, false), b, erased, {ex}, p);

    uint32_t y = random_received(rng, erased, x);
    SegmentError ey = byte_error(y, offset, uint8_t(1 + rng() % 255));
    p = cb.run(erased, {ex, ey}, trailers, 2);
    two += p.record.outcome == OUT_ERRORS_DETECTED && p.record.located == 0 && p.record.attempts == 1 &&
           p.written.empty() && p.check.attempts[0].located < 0;
    dump_rs_check(dump, name, code, cb.desc(trailers, 2, false), b, erased, {ex, ey}, p);
  }
  check(one == trials, name + ": one wrong segment located in " + std::to_string(one) + " of " +
                           std::to_string(trials));
  check(two == trials, name + ": two wrong segments in a byte column never located, " + std::to_string(two) +
                           " of " + std::to_string(trials));

  // s = 1 and 2 where the table allows
  for (uint32_t s = 1; s <= 2 && s < m; s++) {
    for (int trial = 0; trial < 4; trial++) {
      std::vector<uint8_t> erased = random_erased(rng, code.n, m - s);
      uint32_t x = random_received(rng, erased);
      Prediction p = cb.run(erased, {byte_error(x, uint32_t(rng() % t), 0x77)}, false, 3);
      few += p.record.outcome == OUT_ERRORS_DETECTED && p.record.located == 0 && p.record.residual == s;
    }
  }
  uint32_t expected = m > 2 ? 8 : (m == 2 ? 4 : 0);
  check(uint32_t(few) == expected, name + ": s of 1 and 2 end ERRORS_DETECTED");
}

}  // namespace

int main(int argc, char** argv) {
  if (argc < 3) {
    std::fprintf(stderr, "usage: %s CASES_DIR OUT_DIR\n", argv[0]);
    return 2;
  }
  g_cases = argv[1];
  g_out = argv[2];
  try {
    test_formats();
    test_profiles();
    std::ofstream gf2(g_out + "/gf2_cases.txt");
    test_binary_code("ira_32_16.code", 30, 0.45, false, gf2);
    test_binary_code("ira_128_64.code", 40, 0.45, true, gf2);
    test_binary_code("ira_256_128.code", 20, 0.46, false, gf2);
    test_binary_code("ldpc_reg_64.code", 40, 0.42, false, gf2);
    test_binary_code("ldpc_reg_256.code", 20, 0.45, true, gf2);
    test_binary_code("ldpc_irr_96.code", 40, 0.45, false, gf2);
    test_binary_code("ldpc_irr_384.code", 10, 0.44, false, gf2);
    test_binary_code("ira_2048_1024.code", 6, 0.44, true, gf2);
    test_binary_directed();
    test_capacity();
    std::ofstream rs(g_out + "/rs_cases.txt");
    for (const char* name : {"rs_15_11_root.code", "rs_15_11_sys.code", "rs_64_56_root.code",
                             "rs_64_56_sys.code", "rs_40_8_root.code", "rs_40_8_sys.code",
                             "rs_255_223_root.code", "rs_255_223_sys.code"}) {
      test_rs(name, 12, rs);
    }
    std::ofstream residual(g_out + "/residual_cases.txt");
    test_check_formats();
    test_check_dispatch();
    test_check_ee1(residual);
    test_check_ee2(residual);
    test_check_single("ira_32_16.code", 40, 0.25, false, 64, residual);
    test_check_single("ira_128_64.code", 40, 0.30, true, 512, residual);
    test_check_single("ldpc_reg_64.code", 40, 0.20, false, 64, residual);
    test_check_single("ldpc_irr_96.code", 40, 0.30, true, 64, residual);
    test_check_single("ira_256_128.code", 20, 0.35, false, 256, residual);
    test_check_residual_values();
    test_check_no_skip();
    test_check_unseen();
    test_check_two_errors();
    test_check_crc_first();
    test_check_capacity(residual);
    test_rs_check_directed();
    std::ofstream rs_check(g_out + "/rs_check_cases.txt");
    for (const char* name : {"rs_15_11_root.code", "rs_15_11_sys.code", "rs_64_56_root.code",
                             "rs_64_56_sys.code", "rs_40_8_root.code", "rs_40_8_sys.code",
                             "rs_255_223_root.code", "rs_255_223_sys.code"}) {
      test_rs_check_random(name, 16, rs_check);
    }
  } catch (const std::exception& e) {
    std::printf("FAIL exception: %s\n", e.what());
    g_fail++;
  }
  std::printf("%d passed, %d failed\n", g_pass, g_fail);
  return g_fail == 0 ? 0 : 1;
}
