// ============================================================================
// tb_tests_xeng.cpp : trailer reads and CRC-state timing of the symbol engine
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <string>
#include <vector>

#include "tb_ctl.h"
#include "tb_tests.h"

namespace tb {

namespace {

// Reads of each received segment's trailer beat in the whole log
std::vector<uint32_t> trailer_reads(Env& env, const Block& block) {
  std::vector<uint32_t> count(block.code->n, 0);
  for (const ReadLog& read : env.axi.reads) {
    uint64_t end = read.addr + 16ull * read.beats;
    for (uint32_t v = 0; v < block.code->n; v++) {
      uint64_t trailer = block.segment(v) + block.T;
      if (trailer >= read.addr && trailer < end) count[v]++;
    }
  }
  return count;
}

// Received segments whose last payload beat was read at all
std::vector<uint8_t> last_stripe_read(Env& env, const Block& block) {
  std::vector<uint8_t> seen(block.code->n, 0);
  for (const ReadLog& read : env.axi.reads) {
    uint64_t end = read.addr + 16ull * read.beats;
    for (uint32_t v = 0; v < block.code->n; v++) {
      uint64_t last = block.segment(v) + block.T - 16;
      if (last >= read.addr && last < end) seen[v] = 1;
    }
  }
  return seen;
}

// Every trailer beat is read at most once an attempt, and exactly once in a
// single-attempt job for a segment whose last stripe was read
void check_trailer_reads(Env& env, const Job& job, const Block& block) {
  Checker& c = checker();
  std::vector<uint32_t> count = trailer_reads(env, block);
  std::vector<uint8_t> seen = last_stripe_read(env, block);
  uint32_t attempts = job.record.attempts;
  uint32_t most = 0, segments = 0;
  for (uint32_t v = 0; v < block.code->n; v++) {
    most = std::max(most, count[v]);
    segments += seen[v];
    if (block.erased[v]) continue;
    c.check(count[v] <= attempts, "segment " + std::to_string(v) + " trailer beat read " + std::to_string(count[v]) +
                                      " times in " + std::to_string(attempts) + " attempts");
    if (attempts == 1 && seen[v])
      c.check(count[v] == 1, "segment " + std::to_string(v) + " last stripe read without its trailer beat");
  }
  c.check(segments > 0, "test setup: no last stripe was read");
  c.note(std::to_string(segments) + " segments read, at most " + std::to_string(most) + " trailer reads each in " +
         std::to_string(attempts) + " attempts");
}

void corrupt(Env& env, const Block& block, uint32_t v) {
  uint64_t at = block.segment(v) + block.T;
  env.axi.memory.write(at, static_cast<uint8_t>(env.axi.memory.read(at) ^ 0x5A));
}

// RS (3, 2) in systematic form: the parity is the XOR of the two sources
Block& add_rs_3_2(Blocks& blocks, Host& host, const pen::Code& code, uint32_t T, const std::vector<uint8_t>& erased) {
  if (code.n != 3 || code.k != 2 || code.h.size() != 1 || code.h[0] != std::vector<uint8_t>{1, 1, 1})
    throw TestAbort("test setup: rs_3_2_sys is not the parity code");
  blocks.list.emplace_back();
  Block& block = blocks.list.back();
  block.code = &code;
  block.T = T;
  block.stride = T + 16;
  block.trailers = true;
  block.erased = erased;
  block.base = host.alloc.take(3ull * block.stride + 4096);
  block.data.assign(3, std::vector<uint8_t>(T, 0));
  for (uint32_t v = 0; v < 2; v++)
    for (auto& byte : block.data[v]) byte = static_cast<uint8_t>(host.env.rng.next());
  for (uint32_t b = 0; b < T; b++) block.data[2][b] = block.data[0][b] ^ block.data[1][b];
  write_block(block, host.env.axi.memory, host.env.rng);
  return block;
}

// Reads of the block as (segment, beat offset, beats), in issue order
std::vector<std::vector<uint64_t>> block_reads(Env& env, const Block& block, size_t from) {
  std::vector<std::vector<uint64_t>> out;
  for (size_t i = from; i < env.axi.reads.size(); i++) {
    const ReadLog& read = env.axi.reads[i];
    if (read.addr < block.base || read.addr >= block.base + block.bytes()) continue;
    uint64_t offset = read.addr - block.base;
    out.push_back({offset / block.stride, (offset % block.stride) / 16, read.beats});
  }
  return out;
}

}  // namespace

// Peeling decode with trailers, every received segment read by many checks
TB_TEST(xeng_trailer_once) {
  (void)args;
  bring_up(host);
  Blocks blocks;
  static pen::Code code = make_code(SHAPE_IRA, 128, 64, 211);
  host.load_profile(0, code, 0, 0);
  host.wait_all();
  Block& block = blocks.add(host, code, 1024, 1040, true, peelable_erasures(code, 24, env.rng));
  Job& job = decode(host, 0, block);
  expect_outcome(job, pen::OUT_COMPLETE);
  host.wait_all();
  check_trailer_reads(env, job, block);
}

// Two attempts after a CRC failure: at most one trailer read an attempt
TB_TEST(xeng_trailer_retry) {
  (void)args;
  bring_up(host);
  Blocks blocks;
  static pen::Code code = make_code(SHAPE_IRA, 128, 64, 212);
  host.load_profile(0, code, 0, 0);
  host.wait_all();
  std::vector<uint8_t> erased = peelable_erasures(code, 16, env.rng);
  Block& block = blocks.add(host, code, 1024, 1040, true, erased);

  // a received segment that the decode reads, by the model
  pen::Model probe = host.model;
  Job shadow;
  shadow.pred = probe.predict(host.coding(pen::OP_DECODE, 0, block, 200), host.next_seq, env.axi.memory);
  corrupt(env, block, read_received(shadow, block, env.rng));
  pen::Descriptor desc = host.coding(pen::OP_DECODE, 0, block, 200);
  desc.retry_limit = 2;
  Job& job = host.post(desc, true, &block);
  checker().check(!job.pred.crc_failed.empty(), "test setup: model sees no CRC failure");
  host.wait_all();
  checker().check(job.record.attempts == 2, "expected two attempts, the record has " +
                                                std::to_string(job.record.attempts));
  check_trailer_reads(env, job, block);
}

// The first trailer job after reset takes as long as the same job run later
TB_TEST(xeng_first_after_reset) {
  (void)args;
  bring_up(host);
  Blocks blocks;
  static pen::Code code = make_code(SHAPE_IRA, 64, 32, 213);
  host.load_profile(0, code, 0, 0);
  host.wait_all();
  std::vector<uint8_t> erased = peelable_erasures(code, 8, env.rng);
  Block& first = blocks.add(host, code, 256, 272, true, erased);
  Job& early = decode(host, 0, first);
  expect_outcome(early, pen::OUT_COMPLETE);
  host.wait_all();
  uint64_t early_cycles = early.record.cycles;

  // well past any clear of the CRC state
  env.run(20000);
  Block& second = blocks.add(host, code, 256, 272, true, erased);
  Job& late = decode(host, 0, second);
  expect_outcome(late, pen::OUT_COMPLETE);
  host.wait_all();
  uint64_t late_cycles = late.record.cycles;

  // ordinary variation is the read jitter of a few reads in series
  uint64_t slack = 4 * env.axi.config.read_jitter + 200;
  checker().note("job cycles " + std::to_string(early_cycles) + " after reset, " + std::to_string(late_cycles) +
                 " later, allowed difference " + std::to_string(slack));
  checker().check(early_cycles <= late_cycles + slack, "the first trailer job after reset ran longer");
}


// One-beat last stripes. In RS (3, 2) with T = 272 and segment 0 erased, the
// reads are segment 1 stripe 0, segment 2 stripe 0, then the two last stripes
// of one payload beat and the trailer, so segment 2's last stripe continues a
// CRC left two jobs and two beats before. The same with a failing trailer on
// segment 2, with parity restored, and a binary code at T = 272 and 528.
TB_TEST(xeng_short_last_stripe) {
  (void)args;
  bring_up(host);
  Blocks blocks;
  const pen::Code& rs = case_code("rs_3_2_sys");
  host.load_profile(0, rs, 0, 0);
  host.load_profile(1, small_ldpc(), 1024, 1024);
  host.wait_all();

  const std::vector<std::vector<uint64_t>> order{{1, 0, 16}, {2, 0, 16}, {1, 16, 2}, {2, 16, 2}};
  for (int round = 0; round < 3; round++) {
    size_t from = env.axi.reads.size();
    Block& block = add_rs_3_2(blocks, host, rs, 272, {1, 0, 0});
    if (round == 1) corrupt(env, block, 2);
    Job& job = decode(host, 0, block);
    expect_outcome(job, round == 1 ? pen::OUT_CRC_ERROR : pen::OUT_COMPLETE);
    host.wait_all();
    std::vector<std::vector<uint64_t>> reads = block_reads(env, block, from);
    if (reads.size() > order.size()) reads.resize(order.size());
    checker().check(reads == order, "test setup: round " + std::to_string(round) +
                                        " did not read the stripes in RS order with one-beat last stripes");
  }

  Block& restored = add_rs_3_2(blocks, host, rs, 528, {0, 0, 1});
  expect_outcome(decode(host, 0, restored, true), pen::OUT_COMPLETE);
  Block& encoded = add_rs_3_2(blocks, host, rs, 272, parity_erased(rs));
  expect_outcome(encode(host, 0, encoded), pen::OUT_COMPLETE);
  for (uint32_t T : {272u, 528u}) {
    Block& binary = blocks.add(host, small_ldpc(), T, T + 16, true, peelable_erasures(small_ldpc(), 8, env.rng));
    expect_outcome(decode(host, 1, binary), pen::OUT_COMPLETE);
  }
  host.wait_all();
}

// ============================================================================
// Stripe-state word flipped between reads of one stripe
// ============================================================================

// A pilot DECODE finds the received segment whose stripe 0 is read most
// often. The same erasures are decoded again on a fresh block, and one bit
// of that segment's stripe-state word is flipped once its first stripe 0
// read is issued, which is after the claim of stripe 0 wrote the word. The
// later reads of stripe 0 do not claim it. The flip is counted once in
// STAT_CE_XENG and STAT_ECC_CE, however many reads follow.
TB_TEST(xeng_claim_flip_once) {
  (void)args;
  Checker& c = checker();
  bring_up(host);
  Blocks blocks;
  static pen::Code code = make_code(SHAPE_IRA, 128, 64, 213);
  host.load_profile(0, code, 0, 0);
  host.wait_all();
  std::vector<uint8_t> erased = peelable_erasures(code, 24, env.rng);

  auto stripe_reads = [&env](const Block& block, uint32_t v, uint64_t after) {
    pen::Range stripe{block.segment(v), std::min<uint64_t>(block.T, pen::STRIPE_BYTES)};
    uint32_t count = 0;
    for (const ReadLog& read : env.axi.reads)
      count += read.cycle > after && stripe.overlaps({read.addr, read.beats * 16ull});
    return count;
  };

  Block& pilot = blocks.add(host, code, 1024, 1040, true, erased);
  uint64_t start = env.cycle;
  expect_outcome(decode(host, 0, pilot), pen::OUT_COMPLETE);
  host.wait_all();
  uint32_t victim = 0, most = 0;
  for (uint32_t v = 0; v < code.n; v++) {
    if (erased[v]) continue;
    uint32_t count = stripe_reads(pilot, v, start);
    if (count > most) {
      most = count;
      victim = v;
    }
  }
  if (most < 3) throw TestAbort("test setup: no segment has its stripe 0 read three times");

  env.apb_write(R_STAT_ECC_CE, 0);
  env.apb_write(stat_ecc_ce(3), 0);
  Flipper flipper(env);
  WordFlip& flip = flipper.add(find_ram({"xeng", "u_claim"}), static_cast<int>(victim), 1, env.rng);
  Block& block = blocks.add(host, code, 1024, 1040, true, erased);
  auto cursor = std::make_shared<ReadCursor>(env);
  pen::Range stripe{block.segment(victim), pen::STRIPE_BYTES};
  flip.start = [cursor, stripe] { return cursor->seen(stripe); };
  std::vector<uint8_t> before = block_image(env, block);
  Job& job = decode(host, 0, block);
  expect_outcome(job, pen::OUT_COMPLETE);
  host.wait_all();
  env.run(16);

  uint64_t flipped = 0;
  for (const ReadLog& read : env.axi.reads)
    if (read.cycle >= job.post_cycle && stripe.overlaps({read.addr, read.beats * 16ull})) {
      flipped = read.cycle;
      break;
    }
  uint32_t later = stripe_reads(block, victim, flipped);
  c.check(flip.applied == 1, "test setup: the flip was applied " + std::to_string(flip.applied) + " times");
  c.check(later >= 2, "test setup: stripe 0 of segment " + std::to_string(victim) + " read " + std::to_string(later) +
                          " times after the flip");
  uint32_t source = env.apb_read(stat_ecc_ce(3));
  uint32_t total = env.apb_read(R_STAT_ECC_CE);
  c.note("segment " + std::to_string(victim) + ": stripe 0 read " + std::to_string(most) + " times in the pilot, " +
         std::to_string(later) + " after the flip; STAT_CE_XENG " + std::to_string(source) + ", STAT_ECC_CE " +
         std::to_string(total));
  c.check(source == 1, "one flipped stripe-state bit counted " + std::to_string(source) + " times in STAT_CE_XENG");
  c.check(total == 1, "STAT_ECC_CE is " + std::to_string(total) + " after one flipped bit");
  c.check(env.apb_read(R_STAT_ECC_UE) == 0, "STAT_ECC_UE counted a single-bit flip");
  check_recovered_set(env, job, block, before);
}

}  // namespace tb
