// ============================================================================
// tb_tests_ml.cpp : maximum-likelihood decoding of binary codes
// ============================================================================

#include <algorithm>
#include <cctype>
#include <cstdio>

#include "pen_model_int.h"
#include "tb_tests.h"

#if __has_include("pen_ram_flip.h")
#include "pen_ram_flip.h"
#define TB_HAVE_RAM_FLIP 1
#endif

namespace tb {

// ============================================================================
// Shared checks
// ============================================================================

std::vector<uint8_t> block_image(Env& env, const Block& block) {
  std::vector<uint8_t> image(block.bytes());
  env.axi.memory.read_block(block.base, image.data(), image.size());
  return image;
}

std::vector<uint32_t> expected_written(const Block& block, const pen::Descriptor& desc,
                                       const std::vector<uint8_t>& erased) {
  const pen::Code& code = *block.code;
  bool parity = desc.opcode == pen::OP_ENCODE || desc.restore_parity;
  std::vector<uint32_t> written;
  if (code.kind == pen::KIND_RS) {
    if (!pen::rs_structure(code, erased).determined) return written;
    for (uint32_t v = 0; v < code.n; v++)
      if (erased[v] && (v < code.k || parity)) written.push_back(v);
    return written;
  }
  pen::BinaryStructure s = pen::binary_structure(code, erased);
  const std::vector<uint8_t>& state = s.cap_erasures || s.cap_inact ? s.iter_state : s.ml_state;
  for (uint32_t v = 0; v < code.n; v++)
    if (erased[v] && state[v] == pen::VS_DETERMINED && (v < code.k || parity)) written.push_back(v);
  return written;
}

void check_recovered_set(Env& env, const Job& job, const Block& block, const std::vector<uint8_t>& before,
                         bool unknown) {
  Checker& c = checker();
  const pen::Code& code = *block.code;
  std::string who = "job " + std::to_string(job.seq);
  if (!job.done) {
    c.fail(who + " has no record, so its recovered set cannot be checked");
    return;
  }

  // The erased set of the last attempt, CRC failures included
  std::vector<uint8_t> erased(code.n, 0);
  for (uint32_t v : job.pred.erased) erased[v] = 1;
  bool clean = job.expect.outcome == pen::OUT_COMPLETE || job.expect.outcome == pen::OUT_PARTIAL;
  std::vector<uint32_t> written = clean ? expected_written(block, job.desc, erased) : std::vector<uint32_t>();
  if (clean && written != job.pred.written)
    c.fail(who + ": the model's written set differs from its own rank rule");

  std::vector<uint8_t> bitmap(pen::bitmap_bytes(code.k));
  env.axi.memory.read_block(job.desc.unrec_addr, bitmap.data(), bitmap.size());
  uint32_t span = block.T + (block.trailers ? 16 : 0);
  std::vector<uint8_t> got(span);
  uint32_t wrong = 0;
  for (uint32_t v = 0; v < code.n; v++) {
    bool write = std::binary_search(written.begin(), written.end(), v);
    env.axi.memory.read_block(block.segment(v), got.data(), span);
    const uint8_t* prior = before.data() + static_cast<size_t>(v) * block.stride;
    std::vector<uint8_t> value(span, 0);
    std::copy(block.data[v].begin(), block.data[v].end(), value.begin());
    if (block.trailers) {
      uint32_t crc = pen::crc32(block.data[v].data(), block.T);
      for (uint32_t b = 0; b < 4; b++) value[block.T + b] = static_cast<uint8_t>(crc >> (24 - 8 * b));
    }

    // a value decoded from an error that CHECK cannot see is the model's
    if (job.wrong_allowed.count(v))
      for (uint32_t b = 0; b < span; b++) job.pred.expected(block.segment(v) + b, value[b]);

    // A failed job may have written erased segments in part, with their final values
    bool ok = true;
    for (uint32_t b = 0; b < span; b++) {
      if (write)
        ok &= got[b] == value[b];
      else if (!clean && erased[v])
        ok &= got[b] == prior[b] || got[b] == value[b];
      else
        ok &= got[b] == prior[b];
    }
    if (!ok && wrong++ < 4)
      c.fail(who + ": segment " + std::to_string(v) + (write ? " does not hold its codeword value" : " was changed"));
    if (v < code.k) {
      bool listed = bitmap[v / 8] >> (v % 8) & 1;
      bool unrecovered = clean ? erased[v] && !write : erased[v] || unknown;
      if (listed != unrecovered && wrong++ < 4)
        c.fail(who + ": source " + std::to_string(v) + (listed ? " listed" : " not listed") +
               " in the unrecovered bitmap");
    }
  }
}

namespace {

// ============================================================================
// Patterns
// ============================================================================

std::vector<uint8_t> find_pattern(const pen::Code& code, double p, Rng& rng,
                                  const std::function<bool(const std::vector<uint8_t>&,
                                                           const pen::BinaryStructure&)>& want,
                                  const std::string& what) {
  for (int attempt = 0; attempt < 4000; attempt++) {
    std::vector<uint8_t> erased = random_erasures(code.n, p, rng);
    pen::BinaryStructure s = pen::binary_structure(code, erased);
    if (want(erased, s)) return erased;
  }
  throw TestAbort("test setup: no erasure pattern " + what);
}

uint32_t count_erased(const std::vector<uint8_t>& erased) {
  return static_cast<uint32_t>(std::count(erased.begin(), erased.end(), 1));
}

// Erased sources that the rank rule determines and leaves open
void source_split(const pen::Code& code, const std::vector<uint8_t>& erased, const std::vector<uint8_t>& state,
                  uint32_t& determined, uint32_t& open) {
  determined = open = 0;
  for (uint32_t v = 0; v < code.k; v++) {
    if (!erased[v]) continue;
    (state[v] == pen::VS_DETERMINED ? determined : open)++;
  }
}

bool rank_deficient_gain(const pen::Code& code, const std::vector<uint8_t>& erased,
                         const pen::BinaryStructure& s) {
  if (count_erased(erased) <= code.m || !s.inactivations || s.cap_inact || s.cap_erasures) return false;
  uint32_t determined, open;
  source_split(code, erased, s.ml_state, determined, open);
  return determined && open && s.ml_state != s.iter_state;
}

bool full_rank_inact(const std::vector<uint8_t>& erased, const pen::BinaryStructure& s, uint32_t inactivations) {
  if (s.inactivations < inactivations || s.cap_inact || s.cap_erasures) return false;
  for (uint32_t v = 0; v < erased.size(); v++)
    if (erased[v] && s.ml_state[v] != pen::VS_DETERMINED) return false;
  return true;
}

void expect_ml(const Job& job, uint32_t inactivations, uint32_t rank) {
  Checker& c = checker();
  c.check(job.expect.inactivations == inactivations && job.expect.rank == rank,
          "test setup: model predicts " + std::to_string(job.expect.inactivations) + " inactivations and rank " +
              std::to_string(job.expect.rank) + ", test intends " + std::to_string(inactivations) + " and " +
              std::to_string(rank));
}

// The structure phase fails, so the erased set is unknown and every bit is set
void stop_unknown(Job& job, uint8_t outcome) {
  uint32_t k = job.block->code->k;
  job.pred.record_stopped.outcome = outcome;
  job.expect = job.pred.record_stopped;
  job.expect.unrecovered = static_cast<uint16_t>(k);
  job.pred.record.outcome = outcome;
  job.pred.writes_required = false;
  std::fill(job.pred.bitmap.begin(), job.pred.bitmap.end(), 0);
  for (uint32_t v = 0; v < k; v++) job.pred.bitmap[v / 8] |= static_cast<uint8_t>(1u << (v % 8));
  job.ignore |= pen::F_TIMING;
}

struct Tracked {
  Job* job;
  const Block* block;
  std::vector<uint8_t> before;
};

void check_all(Env& env, const std::deque<Tracked>& tracked) {
  for (const Tracked& t : tracked) check_recovered_set(env, *t.job, *t.block, t.before);
}

const pen::Code& cap_code() { return case_code("inact_cap_448_256"); }

// Sources 1 to 136 and 240 to 247 of the capacity code, plus source 0 for 129
std::vector<uint8_t> cap_pattern(bool over) {
  std::vector<uint8_t> erased(cap_code().n, 0);
  for (uint32_t v = over ? 0 : 1; v < 137; v++) erased[v] = 1;
  for (uint32_t v = 240; v < 248; v++) erased[v] = 1;
  return erased;
}

}  // namespace

// ============================================================================
// Rank-deficient erased sets
// ============================================================================

TB_TEST(ml_deficient) {
  (void)args;
  noisy_memory(env);
  bring_up(host);
  Blocks blocks;
  static pen::Code code = make_code(SHAPE_TRIANGULAR, 200, 100, 62);
  host.load_profile(0, code, 0, 0);
  std::deque<Tracked> tracked;
  const bool variants[][2] = {{false, false}, {true, false}, {true, true}, {false, true}};
  for (const auto& variant : variants) {
    std::vector<uint8_t> erased = find_pattern(
        code, 0.56, env.rng,
        [&](const std::vector<uint8_t>& e, const pen::BinaryStructure& s) { return rank_deficient_gain(code, e, s); },
        "with more erasures than parity and a partly determined source set");
    Block& block = blocks.add(host, code, 64, 96, variant[0], erased);
    std::vector<uint8_t> before = block_image(env, block);
    Job& job = decode(host, 0, block, variant[1]);
    expect_outcome(job, pen::OUT_PARTIAL);
    checker().check(job.expect.recovered > 0 && job.expect.unrecovered > 0,
                    "test setup: model recovers " + std::to_string(job.expect.recovered) + " sources");
    tracked.push_back({&job, &block, before});
  }
  host.wait_all();
  check_all(env, tracked);
}

// Two inactive variables, one leftover row w0 + w1, and v, y resolved from both
TB_TEST(ml_free_dependent) {
  (void)args;
  bring_up(host);
  Blocks blocks;
  static pen::Code code = [] {
    pen::Code directed = make_code(SHAPE_IRA, 32, 16, 64);
    directed.cols[0] = {0, 1, 2};
    directed.cols[1] = {0, 1, 2};
    directed.cols[2] = {0, 2};
    directed.cols[3] = {1, 2};
    directed.build_rows();
    return directed;
  }();
  host.load_profile(0, code, 0, 0);
  std::vector<uint8_t> erased(code.n, 0);
  for (uint32_t v : {0u, 1u, 2u, 3u, 26u}) erased[v] = 1;
  pen::BinaryStructure s = pen::binary_structure(code, erased);
  Checker& c = checker();
  c.check(s.inactivations == 2 && s.rank == 1 && s.state[0] == pen::VS_UNKNOWN && s.state[1] == pen::VS_UNKNOWN &&
              s.state[2] == pen::VS_DETERMINED && s.state[3] == pen::VS_DETERMINED &&
              s.state[26] == pen::VS_DETERMINED,
          "test setup: directed pattern does not give two inactive, one free and two dependent variables");

  std::deque<Tracked> tracked;
  for (int round = 0; round < 2; round++) {
    Block& block = blocks.add(host, code, 256, 272, round == 1, erased);
    std::vector<uint8_t> before = block_image(env, block);
    Job& job = decode(host, 0, block, round == 1);
    expect_outcome(job, pen::OUT_PARTIAL);
    expect_ml(job, 2, 1);
    tracked.push_back({&job, &block, before});
  }
  host.wait_all();
  check_all(env, tracked);
}

// ============================================================================
// Capacity
// ============================================================================

TB_TEST(ml_inact_128) {
  (void)args;
  bring_up(host);
  Blocks blocks;
  host.load_profile(0, cap_code(), 0, 0);
  Block& block = blocks.add(host, cap_code(), 32, 32, false, cap_pattern(false));
  std::vector<uint8_t> before = block_image(env, block);
  Job& job = decode(host, 0, block);
  expect_outcome(job, pen::OUT_COMPLETE);
  expect_ml(job, 128, 128);
  checker().check(!job.expect.cap_inact, "test setup: CAP_INACT predicted for 128 inactivations");
  host.wait_all(20000000);
  check_recovered_set(env, job, block, before);
}

TB_TEST(ml_inact_129) {
  (void)args;
  bring_up(host);
  Blocks blocks;
  host.load_profile(0, cap_code(), 0, 0);
  std::vector<uint8_t> erased = cap_pattern(true);
  pen::BinaryStructure s = pen::binary_structure(cap_code(), erased);
  uint32_t determined, open;
  source_split(cap_code(), erased, s.ml_state, determined, open);
  checker().check(open == 0, "test setup: the rank rule leaves " + std::to_string(open) + " sources open");

  Block& block = blocks.add(host, cap_code(), 32, 48, true, erased);
  std::vector<uint8_t> before = block_image(env, block);
  Job& job = decode(host, 0, block);
  expect_outcome(job, pen::OUT_PARTIAL);
  expect_ml(job, 128, 0);
  checker().check(job.expect.cap_inact && job.expect.recovered == 8,
                  "test setup: model does not give CAP_INACT with the 8 peeled sources");
  host.wait_all(20000000);
  check_recovered_set(env, job, block, before);
}

TB_TEST(ml_cap_erasures) {
  (void)args;
  bring_up(host);
  Blocks blocks;
  const pen::Code& code = case_code("ira_4400_200");
  host.load_profile(0, code, 0, 0);

  // Runs of 99 erased parity segments that stop where erased sources meet them
  std::vector<uint8_t> erased(code.n, 0);
  for (uint32_t v = 0; v < code.k; v++) erased[v] = v % 5 == 0;
  for (uint32_t v = code.k; v < code.n; v++) erased[v] = v % 100 != 0;
  Block& block = blocks.add(host, code, 16, 32, true, erased);
  std::vector<uint8_t> before = block_image(env, block);
  Job& job = decode(host, 0, block, true);
  expect_outcome(job, pen::OUT_PARTIAL);
  checker().check(job.expect.cap_erasures && job.expect.recovered > 0 && job.expect.unrecovered > 0 &&
                      job.expect.restored > 0,
                  "test setup: decode beyond 4,096 erasures with a partial iterative result");
  host.wait_all(40000000);
  check_recovered_set(env, job, block, before);
}

// ============================================================================
// CRC failure and reset
// ============================================================================

TB_TEST(ml_crc_last_read) {
  (void)args;
  bring_up(host);
  Blocks blocks;
  static pen::Code code = make_code(SHAPE_TRIANGULAR, 200, 100, 63);
  host.load_profile(0, code, 0, 0);
  std::vector<uint8_t> erased = find_pattern(
      code, 0.40, env.rng,
      [&](const std::vector<uint8_t>& e, const pen::BinaryStructure& s) { return full_rank_inact(e, s, 3); },
      "of full rank with 3 inactivations");
  Block& clean = blocks.add(host, code, 64, 80, true, erased);
  Job& first = decode(host, 0, clean);
  expect_outcome(first, pen::OUT_COMPLETE);
  host.wait_all();

  // Received segment whose trailer was read last
  int64_t victim = -1;
  for (auto it = env.axi.reads.rbegin(); it != env.axi.reads.rend() && victim < 0; ++it) {
    if (it->addr < clean.base || it->addr >= clean.base + clean.bytes()) continue;
    uint64_t end = it->addr + it->beats * 16ull;
    for (uint32_t v = 0; v < code.n; v++) {
      uint64_t trailer = clean.segment(v) + clean.T;
      if (!clean.erased[v] && trailer >= it->addr && trailer < end) {
        victim = v;
        break;
      }
    }
  }
  if (victim < 0) throw TestAbort("no trailer read seen in the clean run");

  Block& bad = blocks.add(host, code, 64, 80, true, erased);
  uint64_t at = bad.segment(static_cast<uint32_t>(victim)) + bad.T;
  env.axi.memory.write(at, static_cast<uint8_t>(env.axi.memory.read(at) ^ 0x5A));
  std::vector<uint8_t> before = block_image(env, bad);
  pen::Descriptor desc = host.coding(pen::OP_DECODE, 0, bad, 400);
  desc.retry_limit = 2;
  Job& job = host.post(desc, true, &bad);
  Checker& c = checker();
  c.check(job.expect.attempts == 2 && job.expect.crc_failures == 1,
          "test setup: model predicts " + std::to_string(job.expect.attempts) + " attempts");
  c.check(job.expect.inactivations > 0, "test setup: the retry needs no inactivation");
  c.note("segment " + std::to_string(victim) + " fails its CRC, predicted " + pen::outcome_name(job.expect.outcome));
  host.wait_all();
  check_recovered_set(env, job, bad, before);
}

TB_TEST(ml_reset_dense) {
  (void)args;
  bring_up(host);
  Blocks blocks;
  static pen::Code code = make_code(SHAPE_TRIANGULAR, 200, 100, 65);
  host.load_profile(0, code, 0, 0);
  auto ml_pattern = [&] {
    return find_pattern(
        code, 0.42, env.rng,
        [&](const std::vector<uint8_t>& e, const pen::BinaryStructure& s) {
          return full_rank_inact(e, s, 4) && s.rank >= 4;
        },
        "of full rank with rank 4");
  };
  std::vector<uint8_t> erased = ml_pattern();
  Block& block = blocks.add(host, code, 512, 528, false, erased);
  Job& job = decode(host, 0, block);

  // Syndrome stores of stripe 1 and later go to scratch slots erased + s
  uint64_t syndromes = job.desc.scratch_base + static_cast<uint64_t>(count_erased(erased)) * block.stride;
  uint64_t syndromes_end = syndromes + static_cast<uint64_t>(job.expect.rank) * block.stride;
  auto in_dense = [&] {
    for (const OutstandingWrite& write : env.axi.outstanding_writes())
      if (write.addr >= syndromes && write.addr < syndromes_end && (write.addr - syndromes) % block.stride >= 256)
        return true;
    return false;
  };
  wait_until(env, host, [&] { return in_dense() || job.done; }, 4000000, "the dense step");
  if (job.done) throw TestAbort("the job completed without a syndrome store in stripe 1 or later");
  checker().note("syndrome store outstanding at cycle " + std::to_string(env.cycle) + ", reset");
  env.reset(3 + env.rng.below(5));
  host.after_reset();

  env.apb_first_cycle = true;
  Checker& c = checker();
  c.check(env.apb_read(R_ID) == 0x50454E46, "ID wrong in the first cycle after reset");
  c.check(env.apb_read(R_STATUS) == 0x2, "STATUS not at its reset value after reset");
  env.axi.memory.write_block(host.sq_base, std::vector<uint8_t>(64 * 64, 0));
  bring_up(host, 6, 6, 0x300000);
  host.load_profile(0, code, 0, 0);
  Block& fresh = blocks.add(host, code, 64, 64, false, ml_pattern());
  std::vector<uint8_t> before = block_image(env, fresh);
  Job& after = decode(host, 0, fresh);
  expect_outcome(after, pen::OUT_COMPLETE);
  host.wait_all();
  check_recovered_set(env, after, fresh, before);
}

// ============================================================================
// Coefficient RAM flips
// ============================================================================

#ifdef TB_HAVE_RAM_FLIP
namespace {

std::vector<int> inact_arrays() {
  std::vector<int> found;
  std::string names;
  for (int i = 0; i < pen_ram_count(); i++) {
    std::string name = pen_ram_name(i);
    names += " " + name;
    std::string lower = name;
    for (char& ch : lower) ch = static_cast<char>(std::tolower(static_cast<unsigned char>(ch)));
    if (lower.find("inact") != std::string::npos) found.push_back(i);
  }
  if (found.empty()) throw TestAbort("no RAM of pen_inact among:" + names);
  return found;
}

std::vector<int> word_bits(int array, int word) {
  std::vector<int> bits(static_cast<size_t>(pen_ram_width(array)));
  for (int b = 0; b < pen_ram_width(array); b++) bits[static_cast<size_t>(b)] = pen_ram_peek(array, word, b);
  return bits;
}

void ecc_inact_case(Env& env, Host& host, int flips) {
  bring_up(host);
  Blocks blocks;
  static pen::Code code = make_code(SHAPE_TRIANGULAR, 200, 100, 66);
  host.load_profile(0, code, 0, 0);
  host.wait_all();
  std::vector<uint8_t> erased = find_pattern(
      code, 0.42, env.rng,
      [&](const std::vector<uint8_t>& e, const pen::BinaryStructure& s) { return full_rank_inact(e, s, 4); },
      "of full rank with 4 inactivations");

  // The coefficient word of the last inactive variable is written by its INACT_UNIT
  pen::PeelRun run = pen::peel(code, erased, true);
  uint32_t last = run.inactive.back();
  int ordinal = static_cast<int>(std::count(erased.begin(), erased.begin() + last, 1));
  std::vector<int> arrays = inact_arrays();
  int array = arrays.front();
  std::vector<int> stale = word_bits(array, ordinal);

  Block& block = blocks.add(host, code, 64, 80, true, erased);
  std::vector<uint8_t> before = block_image(env, block);
  Job& job = decode(host, 0, block);
  expect_outcome(job, pen::OUT_COMPLETE);
  if (flips == 2) stop_unknown(job, pen::OUT_ECC_ERROR);
  wait_until(env, host, [&] { return word_bits(array, ordinal) != stale || job.done; }, 2000000,
             "the last INACT_UNIT write");
  if (job.done) throw TestAbort("job completed before the coefficient word of ordinal " + std::to_string(ordinal) +
                                " changed");
  for (int a : arrays) {
    int depth = pen_ram_depth(a), width = pen_ram_width(a);
    for (int word = 0; word < depth; word++) {
      int first = static_cast<int>(env.rng.below(static_cast<uint32_t>(width)));
      pen_ram_flip(a, word, first);
      if (flips == 2)
        pen_ram_flip(a, word, (first + 1 + static_cast<int>(env.rng.below(static_cast<uint32_t>(width - 1)))) % width);
    }
  }
  checker().note("flipped " + std::to_string(flips) + " bits a word at cycle " + std::to_string(env.cycle));
  host.wait_all();
  env.run(16);

  Checker& c = checker();
  uint32_t irq = env.apb_read(R_IRQ_STATUS);
  if (flips == 1) {
    c.check(env.apb_read(R_STAT_ECC_CE) > 0, "STAT_ECC_CE did not count the corrected words");
    c.check(irq & IRQ_ECC_CE, "IRQ_STATUS.ECC_CORRECTED not set");
  } else {
    c.check(env.apb_read(R_STAT_ECC_UE) > 0, "STAT_ECC_UE did not count the uncorrectable word");
    c.check(irq & IRQ_ECC_UE, "IRQ_STATUS.ECC_UNCORRECTED not set");
  }
  check_recovered_set(env, job, block, before, flips == 2);
}

}  // namespace

TB_TEST(ecc_single_inact) { (void)args; ecc_inact_case(env, host, 1); }
TB_TEST(ecc_double_inact) { (void)args; ecc_inact_case(env, host, 2); }
#else
TB_TEST(ecc_single_inact) {
  (void)env, (void)host, (void)args;
  checker().fail("dv/models/pen_ram_flip.h is absent, SRAM flips cannot be injected");
}
#endif

}  // namespace tb
