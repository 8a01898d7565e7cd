// ============================================================================
// tb_tests_sums.cpp : profile images whose two edge orders differ in one sum
// ============================================================================
//
// The loader judges that the column and row orders of a binary profile hold
// the same edges by two sums over the (variable, check) pairs,
// S1 = sum of (v * 65,536 + c) and S2 = sum of (v + 1) * (c + 1), each
// modulo 2^32 (doc/interface.rst section 7.4). It holds each sum as two
// 16-bit halves with the carry between them registered. The images below
// differ between their orders only through that carry: summed half by half
// without the carry, both orders give the same halves, and only the full
// sum of one of S1 and S2 tells them apart. The edge sets are built here
// from the arithmetic in the comments, and every property the test relies
// on is computed again from the pairs before the load is posted.

#include <cstdint>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "tb_tests.h"

namespace tb {

namespace {

using Pair = std::pair<uint32_t, uint32_t>;   // (variable, check)

// Sizes of the profiles of both tests, and the pool offsets of their slots
constexpr uint32_t SUM_N = 512;
constexpr uint32_t SUM_K = 256;
constexpr uint32_t SUM_M = 2048;
constexpr uint32_t GOOD_EDGE = 0;
constexpr uint32_t GOOD_PTR = 0;
constexpr uint32_t BAD_EDGE = 8192;
constexpr uint32_t BAD_PTR = 4096;

// One sum as the section states it, and as the two halves would come out
// if the carry between them were lost
struct HalfSums {
  uint32_t full = 0;   // modulo 2^32
  uint32_t low = 0;    // lower halves of the terms, modulo 2^16
  uint32_t high = 0;   // upper halves of the terms, modulo 2^16, no carry
};

struct EdgeSums {
  HalfSums s1;
  HalfSums s2;
};

void add_term(HalfSums& sum, uint64_t term) {
  sum.full = static_cast<uint32_t>(sum.full + term);
  sum.low = (sum.low + (term & 0xFFFF)) & 0xFFFF;
  sum.high = (sum.high + ((term >> 16) & 0xFFFF)) & 0xFFFF;
}

// Sums over pairs, in 64-bit arithmetic, independent of the model
EdgeSums sums_of(const std::vector<Pair>& pairs) {
  EdgeSums sums;
  for (const Pair& pair : pairs) {
    uint64_t v = pair.first;
    uint64_t c = pair.second;
    add_term(sums.s1, v * 65536 + c);
    add_term(sums.s2, (v + 1) * (c + 1));
  }
  return sums;
}

bool same_halves(const HalfSums& a, const HalfSums& b) { return a.low == b.low && a.high == b.high; }

std::string sum_text(const char* name, const HalfSums& sum) {
  return std::string(name) + " " + hex(sum.full) + " (halves without carry " + hex(sum.high) + ":" +
         hex(sum.low) + ")";
}

// Edges shared by both orders: three checks a variable, leaving out any pair
// that one order holds alone, so that no list holds a pair twice
std::vector<Pair> common_edges(const std::vector<Pair>& col_only, const std::vector<Pair>& row_only) {
  std::set<Pair> apart(col_only.begin(), col_only.end());
  apart.insert(row_only.begin(), row_only.end());
  std::vector<Pair> common;
  for (uint32_t v = 0; v < SUM_N; v++)
    for (uint32_t j = 0; j < 3; j++) {
      Pair pair{v, (v * 5 + j * 701 + 11) % SUM_M};
      if (!apart.count(pair)) common.push_back(pair);
    }
  return common;
}

// A binary profile whose column order holds common and col_only and whose
// row order holds common and row_only
pen::Code two_orders(const std::vector<Pair>& common, const std::vector<Pair>& col_only,
                     const std::vector<Pair>& row_only) {
  pen::Code code;
  code.kind = pen::KIND_BINARY;
  code.n = SUM_N;
  code.k = SUM_K;
  code.m = SUM_M;
  code.cols.assign(SUM_N, {});
  code.rows.assign(SUM_M, {});
  for (const auto* list : {&common, &col_only})
    for (const Pair& pair : *list) code.cols.at(pair.first).push_back(static_cast<uint16_t>(pair.second));
  for (const auto* list : {&common, &row_only})
    for (const Pair& pair : *list) code.rows.at(pair.second).push_back(static_cast<uint16_t>(pair.first));
  return code;
}

// Pairs of one order, from the lists of the code
std::vector<Pair> column_pairs(const pen::Code& code) {
  std::vector<Pair> pairs;
  for (uint32_t v = 0; v < code.n; v++)
    for (uint16_t c : code.cols[v]) pairs.push_back({v, c});
  return pairs;
}

std::vector<Pair> row_pairs(const pen::Code& code) {
  std::vector<Pair> pairs;
  for (uint32_t c = 0; c < code.m; c++)
    for (uint16_t v : code.rows[c]) pairs.push_back({v, c});
  return pairs;
}

// Checks of the construction that hold for both images: same count, no pair
// twice in an order, every index in range, and halves that agree without
// the carry
void check_orders(const pen::Code& code, const EdgeSums& col, const EdgeSums& row) {
  Checker& c = checker();
  std::vector<Pair> cols = column_pairs(code);
  std::vector<Pair> rows = row_pairs(code);
  c.check(cols.size() == rows.size(), "test setup: the orders hold different edge counts");
  c.check(std::set<Pair>(cols.begin(), cols.end()).size() == cols.size(), "test setup: column order repeats a pair");
  c.check(std::set<Pair>(rows.begin(), rows.end()).size() == rows.size(), "test setup: row order repeats a pair");
  for (const Pair& pair : cols) c.check(pair.second < code.m, "test setup: check index out of range");
  for (const Pair& pair : rows) c.check(pair.first < code.n, "test setup: variable index out of range");
  c.check(same_halves(col.s1, row.s1) && same_halves(col.s2, row.s2),
          "test setup: the orders differ in a half summed without its carry: column " + sum_text("S1", col.s1) +
              ", " + sum_text("S2", col.s2) + "; row " + sum_text("S1", row.s1) + ", " + sum_text("S2", row.s2));
}

// Loads a valid profile into slot 0, loads the consistent form of the bad
// image into slot 1, then the bad image into slot 1 over it. The bad load
// must end PROFILE_INVALID by the model, leave slot 1 invalid and slot 0
// valid, and a decode on slot 1 then ends PROFILE_INVALID.
void load_two_orders(Env& env, Host& host, const pen::Code& bad) {
  Checker& c = checker();
  bring_up(host);
  Blocks blocks;
  pen::Code good = bad;
  good.build_rows();
  expect_outcome(host.load_profile(0, good, GOOD_EDGE, GOOD_PTR), pen::OUT_COMPLETE);
  expect_outcome(host.load_profile(1, good, BAD_EDGE, BAD_PTR), pen::OUT_COMPLETE);
  host.wait_all();
  env.run(16);
  c.check(((env.apb_read(R_STATUS) >> 4) & 0xF) == 0x3,
          "STATUS.PROFILE_VALID is " + hex((env.apb_read(R_STATUS) >> 4) & 0xF) + " before the bad load");

  // The model's own parse gives the reason of its rejection
  std::vector<uint8_t> image = bad.image();
  uint64_t addr = host.alloc.take(image.size(), 16);
  env.axi.memory.write_block(addr, image);
  pen::ImageResult parsed = pen::parse_image(env.axi.memory, addr, BAD_EDGE, BAD_PTR, {}, {});
  c.check(parsed.outcome == pen::OUT_PROFILE_INVALID && parsed.why == "orders disagree",
          "test setup: the model judges the image " + std::string(pen::outcome_name(parsed.outcome)) + " (" +
              parsed.why + "), not by its sums");
  pen::Descriptor desc;
  desc.opcode = pen::OP_LOAD_PROFILE;
  desc.profile = 1;
  desc.tag = static_cast<uint16_t>(env.rng.next());
  desc.edge_offset = static_cast<uint16_t>(BAD_EDGE);
  desc.ptr_offset = static_cast<uint16_t>(BAD_PTR);
  desc.image_addr = addr;
  expect_outcome(host.post(desc), pen::OUT_PROFILE_INVALID);
  host.wait_all();
  env.run(16);
  uint32_t valid = (env.apb_read(R_STATUS) >> 4) & 0xF;
  c.check(valid == 0x1, "STATUS.PROFILE_VALID is " + hex(valid) + " after the bad load, expected 0x1");

  Block& block = blocks.add(host, small_ldpc(), 32, 32, false, peelable_erasures(small_ldpc(), 3, env.rng));
  expect_outcome(decode(host, 1, block), pen::OUT_PROFILE_INVALID);
  host.wait_all();
}

}  // namespace

// S1 differs only in its upper half, and only by the carry out of its lower
// half; S2 is equal. Moving one pair (v, c) to (v, c') changes S1 by c' - c
// and S2 by (v + 1)(c' - c). Variable W = 128 keeps checks 300 to 303 in
// the column order and 428 to 431 in the row order (4 * 128 checks higher,
// 129 * 512 = 66,048 more of S2), and variable 0 keeps in the column order
// checks x whose sum exceeds that of its checks y in the row order by
// 65,536 + 512 = 66,048 (66,048 more of S2 there). So S2 is equal, while S1
// of the column order is larger by 66,048 - 512 = 65,536: the lower halves
// agree, the variable halves agree, and the carry alone differs. Every term
// of S2 of these pairs stays below 2^16, so S2 agrees half by half too.
TB_TEST(profile_sum_carry) {
  (void)args;
  constexpr uint32_t W = 128;
  constexpr uint32_t MOVES = 4;
  constexpr uint32_t SHIFT = 128;   // W * MOVES * SHIFT = 65,536
  std::vector<Pair> col_only, row_only;
  for (uint32_t j = 0; j < MOVES; j++) {
    col_only.push_back({W, 300 + j});
    row_only.push_back({W, 300 + SHIFT + j});
  }
  // Checks of variable 0: the top K checks against the bottom K, raised
  // evenly until the column sum exceeds the row sum by exactly `excess`
  const uint64_t excess = 65536 + MOVES * SHIFT;
  uint32_t K = 1;
  while (static_cast<uint64_t>(K) * (SUM_M - K) < excess) K++;
  uint64_t x_sum = 0, y_sum = 0;
  for (uint32_t i = 0; i < K; i++) {
    x_sum += SUM_M - 1 - i;
    y_sum += i;
  }
  uint64_t surplus = x_sum - y_sum - excess;
  uint32_t lift = static_cast<uint32_t>(surplus / K);
  uint32_t extra = static_cast<uint32_t>(surplus % K);   // one more for the top `extra` checks
  for (uint32_t i = 0; i < K; i++) {
    col_only.push_back({0, SUM_M - 1 - i});
    row_only.push_back({0, i + lift + (i >= K - extra ? 1 : 0)});
  }

  pen::Code bad = two_orders(common_edges(col_only, row_only), col_only, row_only);
  EdgeSums col = sums_of(column_pairs(bad));
  EdgeSums row = sums_of(row_pairs(bad));
  check_orders(bad, col, row);
  Checker& c = checker();
  c.check(col.s1.full - row.s1.full == 0x10000u,
          "test setup: S1 of the orders differs by " + hex(col.s1.full - row.s1.full) + ", not by 0x10000");
  c.check(col.s2.full == row.s2.full, "test setup: S2 of the orders differs");
  c.note("S1 column " + hex(col.s1.full) + ", row " + hex(row.s1.full) + "; S2 " + hex(col.s2.full) + "; " +
         std::to_string(bad.edges()) + " edges, " + std::to_string(K) + " checks of variable 0 moved");
  load_two_orders(env, host, bad);
}

// S1 is equal and S2 differs only in its upper half, by the carry out of
// its lower half. Swapping the checks of two pairs, (A, A) and (B, B) in the
// column order against (A, B) and (B, A) in the row order, keeps every sum
// of variables and of checks, so S1 is equal, and changes S2 by
// (A - B)^2 = 65,536 for A - B = 256. With B = 160 and A = 416 the terms of
// S2 are 417^2 = 173,889 and 161^2 = 25,921 (upper halves 2 and 0) against
// 417 * 161 = 67,137 twice (upper halves 1 and 1): the upper halves agree,
// and the lower halves differ by exactly 65,536.
TB_TEST(profile_sum_second) {
  (void)args;
  constexpr uint32_t B = 160;
  constexpr uint32_t A = B + 256;
  std::vector<Pair> col_only = {{A, A}, {B, B}};
  std::vector<Pair> row_only = {{A, B}, {B, A}};

  pen::Code bad = two_orders(common_edges(col_only, row_only), col_only, row_only);
  EdgeSums col = sums_of(column_pairs(bad));
  EdgeSums row = sums_of(row_pairs(bad));
  check_orders(bad, col, row);
  Checker& c = checker();
  c.check(col.s1.full == row.s1.full, "test setup: S1 of the orders differs");
  c.check(col.s2.full - row.s2.full == 0x10000u,
          "test setup: S2 of the orders differs by " + hex(col.s2.full - row.s2.full) + ", not by 0x10000");
  c.note("S1 " + hex(col.s1.full) + "; S2 column " + hex(col.s2.full) + ", row " + hex(row.s2.full) + "; " +
         std::to_string(bad.edges()) + " edges");
  load_two_orders(env, host, bad);
}

}  // namespace tb
