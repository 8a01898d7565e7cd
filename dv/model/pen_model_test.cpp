// ============================================================================
// pen_model_test.cpp : self-test of the reference model
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <fstream>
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
  } catch (const std::exception& e) {
    std::printf("FAIL exception: %s\n", e.what());
    g_fail++;
  }
  std::printf("%d passed, %d failed\n", g_pass, g_fail);
  return g_fail == 0 ? 0 : 1;
}
