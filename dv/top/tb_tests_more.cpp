// ============================================================================
// tb_tests_more.cpp : errors, resets, aborts, SRAM flips and targets
// ============================================================================

#include <algorithm>
#include <cctype>
#include <cstdio>

#include "tb_tests.h"

#if __has_include("pen_ram_flip.h")
#include "pen_ram_flip.h"
#define TB_HAVE_RAM_FLIP 1
#endif

namespace tb {

// Received segment of the block that the job reads, chosen from the model
uint32_t read_received(const Job& job, const Block& block, Rng& rng) {
  std::vector<uint32_t> candidates;
  for (uint32_t v = 0; v < block.code->n; v++) {
    if (block.erased[v]) continue;
    pen::Range payload{block.segment(v), block.T};
    for (const pen::Range& range : job.pred.data_reads)
      if (range.overlaps(payload)) {
        candidates.push_back(v);
        break;
      }
  }
  if (candidates.empty()) throw TestAbort("test setup: the model reads no received segment");
  return candidates[rng.below(static_cast<uint32_t>(candidates.size()))];
}

namespace {

void corrupt_trailer(pen::SparseMemory& mem, const Block& block, uint32_t v) {
  uint64_t at = block.segment(v) + block.T;
  mem.write(at, static_cast<uint8_t>(mem.read(at) ^ 0x5A));
}

}  // namespace

void stop_expected(Job& job, uint8_t outcome) {
  job.pred.record_stopped.outcome = outcome;
  job.expect = job.pred.record_stopped;
  job.pred.record.outcome = outcome;
  job.pred.bitmap = job.pred.bitmap_stopped;
  job.pred.writes_required = false;
  job.ignore |= pen::F_TIMING;
}

// ============================================================================
// Bus errors
// ============================================================================

TB_TEST(desc_read_error) {
  (void)args;
  noisy_memory(env);
  bring_up(host);
  Blocks blocks;
  host.load_profile(0, small_ldpc(), 0, 0);
  host.wait_all();
  Block& block = blocks.add(host, small_ldpc(), 64, 64, false, peelable_erasures(small_ldpc(), 5, env.rng));
  ErrorRule rule;
  rule.range = {host.sq_base + static_cast<uint64_t>(host.sq_tail) * pen::DESC_BYTES, pen::DESC_BYTES};
  rule.count = 1;
  env.axi.errors.push_back(rule);
  Job& bad = decode(host, 0, block);
  bad.expect = host.model.predict_fetch_error(bad.seq).record;
  bad.pred.has_bitmap = false;
  host.wait_all();
  env.run(16);
  checker().check(env.axi.errors[0].injected == 1, "descriptor read error not injected");
  Block& next = blocks.add(host, small_ldpc(), 64, 64, false, peelable_erasures(small_ldpc(), 5, env.rng));
  expect_outcome(decode(host, 0, next), pen::OUT_COMPLETE);
  host.wait_all();
  checker().check(env.apb_read(R_STAT_BUS_ERR) >= 1, "STAT_BUS_ERR did not count the error");
}

TB_TEST(record_write_error) {
  (void)args;
  bring_up(host);
  Checker& c = checker();
  Blocks blocks;
  host.load_profile(0, small_ldpc(), 0, 0);
  host.wait_all();
  uint32_t entry = host.records_seen % host.cq_entries();
  ErrorRule rule;
  rule.write = true;
  rule.range = {host.cq_base + entry * pen::RECORD_BYTES, 16};
  rule.count = 1;
  env.axi.errors.push_back(rule);
  Block& block = blocks.add(host, small_ldpc(), 32, 32, false, peelable_erasures(small_ldpc(), 4, env.rng));
  Job& lost = decode(host, 0, block);
  wait_until(env, host, [&] { return env.axi.errors[0].injected == 1; }, 400000, "the record write error");
  env.run(500);
  lost.discarded = true;
  uint32_t status = env.apb_read(R_STATUS);
  c.check(status & STATUS_RING_ERROR, "STATUS.RING_ERROR not set after a record write error");
  c.check(env.apb_read(R_IRQ_STATUS) & IRQ_RING_ERROR, "IRQ_STATUS.RING_ERROR not set");
  c.check(env.dut->o_irq == 1, "interrupt not raised for the ring error");
  c.check((env.apb_read(R_CQ_HEAD) & 0xFFF) == entry, "CQ_HEAD moved past the failed record");

  // recovery: disable, wait for idle, enable
  host.enable(false);
  wait_until(env, host, [&] { return (env.apb_read(R_STATUS) & STATUS_IDLE) != 0; }, 100000, "idle");
  host.enable(true);
  env.apb_write(R_IRQ_STATUS, IRQ_RING_ERROR);
  c.check((env.apb_read(R_STATUS) & STATUS_RING_ERROR) == 0, "RING_ERROR not cleared by disable and enable");
  host.forget_entry(entry);
  Block& next = blocks.add(host, small_ldpc(), 32, 32, false, peelable_erasures(small_ldpc(), 4, env.rng));
  Job& after = decode(host, 0, next);
  expect_outcome(after, pen::OUT_COMPLETE);
  host.wait_all();
  c.check(after.seq == lost.seq + 1, "sequence numbers not consecutive across the ring error");
}

TB_TEST(data_read_error) {
  (void)args;
  noisy_memory(env);
  bring_up(host);
  Blocks blocks;
  static pen::Code code = make_code(SHAPE_IRA, 96, 48, 91);
  host.load_profile(0, code, 0, 0);
  for (int trailers = 0; trailers < 2; trailers++) {
    Block& block = blocks.add(host, code, 256, 288, trailers, peelable_erasures(code, 12, env.rng));
    // probe the model for the segments read, then post with the fault
    pen::Model probe = host.model;
    pen::Prediction plan = probe.predict(host.coding(pen::OP_DECODE, 0, block, 200), host.next_seq, env.axi.memory);
    Job shadow;
    shadow.pred = plan;
    uint32_t victim = read_received(shadow, block, env.rng);
    pen::Range range{block.segment(victim) + block.T - 16, 16};
    ErrorRule rule;
    rule.range = range;
    rule.resp = trailers ? 3 : 2;
    env.axi.errors.push_back(rule);
    host.faults.read_errors = {range};
    expect_outcome(decode(host, 0, block), pen::OUT_BUS_ERROR);
    host.faults = {};
    host.wait_all();
    env.axi.errors.clear();
  }
}

TB_TEST(slverr_stripe3) {
  (void)args;
  bring_up(host);
  Blocks blocks;
  static pen::Code code = make_code(SHAPE_IRA, 64, 32, 92);
  host.load_profile(0, code, 0, 0);
  Block& block = blocks.add(host, code, 1024, 1024, false, peelable_erasures(code, 10, env.rng));
  pen::Model probe = host.model;
  Job shadow;
  shadow.pred = probe.predict(host.coding(pen::OP_DECODE, 0, block, 200), host.next_seq, env.axi.memory);
  uint32_t victim = read_received(shadow, block, env.rng);
  pen::Range range{block.segment(victim) + 3 * 256, 256};
  ErrorRule rule;
  rule.range = range;
  env.axi.errors.push_back(rule);
  host.faults.read_errors = {range};
  Job& job = decode(host, 0, block);
  expect_outcome(job, pen::OUT_BUS_ERROR);
  checker().check(job.expect.recovered == 0 && job.expect.unrecovered > 0,
                  "test setup: model does not list the erased source segments");
  host.wait_all();
}

// Silent corruption of one read must be caught by the write checks
TB_TEST(judge_selfcheck) {
  (void)args;
  bring_up(host);
  Blocks blocks;
  static pen::Code code = make_code(SHAPE_IRA, 64, 32, 96);
  host.load_profile(0, code, 0, 0);
  Block& block = blocks.add(host, code, 64, 64, false, peelable_erasures(code, 8, env.rng));
  pen::Model probe = host.model;
  Job shadow;
  shadow.pred = probe.predict(host.coding(pen::OP_DECODE, 0, block, 200, true), host.next_seq, env.axi.memory);
  uint32_t victim = read_received(shadow, block, env.rng);
  ErrorRule rule;
  rule.range = {block.segment(victim), block.T};
  rule.corrupt = true;
  env.axi.errors.push_back(rule);
  checker().capture(true);
  decode(host, 0, block, true);
  host.wait_all();
  checker().capture(false);
  checker().check(env.axi.errors[0].injected >= 1, "corruption not injected");
  checker().check(checker().captured() > 0, "a corrupted read went unnoticed by the write checks");
}

// ============================================================================
// CRC failures and the address fence
// ============================================================================

TB_TEST(crc_last_read) {
  (void)args;
  bring_up(host);
  Blocks blocks;
  static pen::Code code = make_code(SHAPE_IRA, 64, 32, 93);
  host.load_profile(0, code, 0, 0);
  std::vector<uint8_t> erased = peelable_erasures(code, 8, env.rng);
  Block& clean = blocks.add(host, code, 512, 528, true, erased);
  decode(host, 0, clean);
  host.wait_all();

  // the received segment whose trailer was read last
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

  Block& bad = blocks.add(host, code, 512, 528, true, erased);
  corrupt_trailer(env.axi.memory, bad, static_cast<uint32_t>(victim));
  pen::Descriptor desc = host.coding(pen::OP_DECODE, 0, bad, 200);
  desc.retry_limit = 1;
  Job& job = host.post(desc, true, &bad);
  checker().check(!job.pred.crc_failed.empty(), "test setup: model sees no CRC failure");
  checker().note("segment " + std::to_string(victim) + " fails its CRC, predicted " +
                 pen::outcome_name(job.expect.outcome));
  Block& bad2 = blocks.add(host, code, 512, 528, true, erased);
  corrupt_trailer(env.axi.memory, bad2, static_cast<uint32_t>(victim));
  pen::Descriptor no_retry = host.coding(pen::OP_DECODE, 0, bad2, 200);
  expect_outcome(host.post(no_retry, true, &bad2), pen::OUT_CRC_ERROR);
  host.wait_all();
}

TB_TEST(crc_retry_jitter) {
  (void)args;
  env.axi.config.write_latency = 30;
  env.axi.config.write_jitter = 300;
  env.axi.config.read_jitter = 60;
  bring_up(host);
  Blocks blocks;
  static pen::Code code = make_code(SHAPE_TRIANGULAR, 48, 24, 94);
  host.load_profile(0, code, 0, 0);
  for (int round = 0; round < 3; round++) {
    Block& block = blocks.add(host, code, 64, 80, true, peelable_erasures(code, 6, env.rng));
    pen::Model probe = host.model;
    Job shadow;
    shadow.pred = probe.predict(host.coding(pen::OP_DECODE, 0, block, 200), host.next_seq, env.axi.memory);
    corrupt_trailer(env.axi.memory, block, read_received(shadow, block, env.rng));
    pen::Descriptor desc = host.coding(pen::OP_DECODE, 0, block, 200);
    desc.retry_limit = 3;
    Job& job = host.post(desc, true, &block);
    checker().check(job.expect.attempts >= 2, "test setup: model predicts no retry");
    host.wait_all();
  }
}

TB_TEST(commit_fence) {
  (void)args;
  env.axi.config.write_latency = 600;
  bring_up(host);
  Blocks blocks;
  static pen::Code code = make_code(SHAPE_IRA, 32, 16, 95);
  host.load_profile(0, code, 0, 0);
  std::vector<uint8_t> erased(code.n, 0);
  erased[3] = 1;
  Block& block = blocks.add(host, code, 256, 272, true, erased);
  expect_outcome(decode(host, 0, block), pen::OUT_COMPLETE);
  host.wait_all();
}

TB_TEST(cq_cross_4k) {
  (void)args;
  bring_up(host, 8, 7, 0x10);
  Blocks blocks;
  host.load_profile(0, small_ldpc(), 0, 0);
  Block& block = blocks.add(host, small_ldpc(), 16, 16, false, std::vector<uint8_t>(64, 0));
  for (int i = 0; i < 140; i++) {
    decode(host, 0, block, false, 4);
    while (host.jobs.size() - host.records_seen >= 60) {
      env.tick();
      host.service();
    }
  }
  host.wait_all();
}

// Both rings cross a 4 GiB boundary, where the ring offset carries into
// the upper base bits of every descriptor and record address
TB_TEST(ring_base_carry) {
  (void)args;
  noisy_memory(env);
  host.configure(0x12FFFFF800ull, 6, 0x34FFFFFC00ull, 6);
  host.enable(true);
  Blocks blocks;
  host.load_profile(0, small_ldpc(), 0, 0);
  Block& block = blocks.add(host, small_ldpc(), 16, 16, false, std::vector<uint8_t>(64, 0));
  for (int i = 0; i < 150; i++) {
    decode(host, 0, block, false, 4);
    while (host.jobs.size() - host.records_seen >= 40) {
      env.tick();
      host.service();
    }
  }
  host.wait_all();
  checker().check(host.records_seen == 151, "record count " + std::to_string(host.records_seen));
}

// ============================================================================
// Reset in traffic and aborts
// ============================================================================

TB_TEST(reset_mid_decode) {
  (void)args;
  noisy_memory(env);
  bring_up(host);
  Blocks blocks;
  static pen::Code code = make_code(SHAPE_IRA, 200, 100, 101);
  host.load_profile(0, code, 0, 0);
  Block& block = blocks.add(host, code, 1024, 1040, true, peelable_erasures(code, 40, env.rng));
  decode(host, 0, block);
  wait_until(env, host, [&] { return env.axi.reads_outstanding() >= 8 && env.axi.writes_outstanding() >= 1; },
             1000000, "data traffic");
  env.reset(3 + env.rng.below(5));
  host.after_reset();

  env.apb_first_cycle = true;
  Checker& c = checker();
  c.check(env.apb_read(R_ID) == 0x50454E46, "ID wrong in the first cycle after reset");
  c.check(env.apb_read(R_STATUS) == 0x2, "STATUS not at its reset value after reset");
  c.check(env.apb_read(R_CQ_HEAD) == 0x10000, "CQ_HEAD not at its reset value after reset");
  env.axi.memory.write_block(host.sq_base, std::vector<uint8_t>(64 * 64, 0));
  bring_up(host, 6, 6, 0x300000);
  host.load_profile(0, code, 0, 0);
  Block& fresh = blocks.add(host, code, 1024, 1040, true, peelable_erasures(code, 40, env.rng));
  Job& job = decode(host, 0, fresh);
  expect_outcome(job, pen::OUT_COMPLETE);
  host.wait_all();
  c.check(job.seq == 1, "sequence numbers did not restart at 0 after reset");
}

TB_TEST(abort_queued) {
  (void)args;
  bring_up(host);
  Blocks blocks;
  static pen::Code code = make_code(SHAPE_IRA, 200, 100, 102);
  host.load_profile(0, code, 0, 0);
  Block& first = blocks.add(host, code, 1024, 1024, false, peelable_erasures(code, 30, env.rng));
  Block& second = blocks.add(host, code, 256, 256, false, peelable_erasures(code, 10, env.rng));
  decode(host, 0, first, false, -1, false);
  Job& target = decode(host, 0, second, false, -1, false);
  pen::Descriptor abort;
  abort.opcode = pen::OP_ABORT;
  abort.tag = 0xAB01;
  abort.target_seq = target.seq;
  Job& job = host.post(abort, true);
  target.expect = target.pred.record_aborted_queued;
  target.pred.has_bitmap = false;
  target.pred.writes_required = false;
  expect_outcome(job, pen::OUT_COMPLETE);
  host.wait_all();
  checker().check(host.segment_reads(second) == 0, "the aborted queued job read its block");
}

TB_TEST(abort_done) {
  (void)args;
  bring_up(host);
  Blocks blocks;
  host.load_profile(0, small_ldpc(), 0, 0);
  Block& block = blocks.add(host, small_ldpc(), 32, 32, false, peelable_erasures(small_ldpc(), 4, env.rng));
  Job& target = decode(host, 0, block);
  host.wait_all();
  pen::Descriptor abort;
  abort.opcode = pen::OP_ABORT;
  abort.target_seq = target.seq;
  Job& job = host.post(abort, true);
  job.expect = job.pred.record_not_found;
  pen::Descriptor never;
  never.opcode = pen::OP_ABORT;
  never.target_seq = 999;
  Job& missing = host.post(never, true);
  missing.expect = missing.pred.found_possible ? missing.pred.record_not_found : missing.pred.record;
  checker().check(missing.expect.outcome == pen::OUT_NOT_FOUND, "test setup: model finds sequence 999");
  host.wait_all();
}

TB_TEST(abort_running) {
  (void)args;
  bring_up(host);
  Blocks blocks;
  static pen::Code code = make_code(SHAPE_IRA, 200, 100, 103);
  host.load_profile(0, code, 0, 0);
  Block& block = blocks.add(host, code, 4096, 4112, true, peelable_erasures(code, 50, env.rng));
  Job& target = decode(host, 0, block);
  wait_until(env, host, [&] { return env.axi.reads_outstanding() == 16; }, 2000000, "16 reads in flight");
  checker().note("16 reads in flight at cycle " + std::to_string(env.cycle));
  pen::Descriptor abort;
  abort.opcode = pen::OP_ABORT;
  abort.target_seq = target.seq;
  Job& job = host.post(abort, true);
  stop_expected(target, pen::OUT_ABORTED);
  expect_outcome(job, pen::OUT_COMPLETE);
  host.wait_all();
  checker().note("target record at cycle " + std::to_string(target.done_cycle) + ", abort record at cycle " +
                 std::to_string(job.done_cycle));
  for (const ReadLog& read : env.axi.reads)
    if (read.addr >= host.sq_base && read.addr < host.sq_base + (64ull << host.sq_log2) && read.cycle > job.post_cycle) {
      checker().note("ABORT descriptor read issued at cycle " + std::to_string(read.cycle));
      break;
    }
}

// Every segment erased: the structure phase determines nothing, so the job
// reads no segment and goes straight to its bitmap
TB_TEST(nothing_determined) {
  (void)args;
  bring_up(host);
  Blocks blocks;
  static pen::Code code = make_code(SHAPE_IRA, 64, 32, 109);
  host.load_profile(0, code, 0, 0);
  Block& block = blocks.add(host, code, 256, 256, false, std::vector<uint8_t>(code.n, 1));
  Job& job = decode(host, 0, block);
  checker().check(job.expect.recovered == 0 && job.expect.unrecovered == code.k,
                  "test setup: the model determines a segment");
  host.wait_all();
  checker().check(host.segment_reads(block) == 0, "segments read although nothing was determined");
}

// Abort posted in the data phase with every read ID taken, then a job that
// needs all 16 again, so a leaked ID or reorder-buffer region shows as a stall
TB_TEST(abort_data_16) {
  (void)args;
  bring_up(host);
  Checker& c = checker();
  Blocks blocks;
  static pen::Code code = make_code(SHAPE_IRA, 200, 100, 104);
  host.load_profile(0, code, 0, 0);
  host.wait_all();

  // the CRC state clear pass after reset holds trailer reads, so let it end
  Block& warm = blocks.add(host, code, 256, 272, true, peelable_erasures(code, 10, env.rng));
  expect_outcome(decode(host, 0, warm), pen::OUT_COMPLETE);
  host.wait_all();
  env.run(17000);

  Block& block = blocks.add(host, code, 1024, 1040, true, peelable_erasures(code, 50, env.rng));
  Job& target = decode(host, 0, block);
  wait_until(env, host, [&] { return env.axi.reads_outstanding() == 16; }, 2000000, "16 reads in flight");
  size_t reads_before = env.axi.reads.size();
  pen::Descriptor abort;
  abort.opcode = pen::OP_ABORT;
  abort.target_seq = target.seq;
  Job& job = host.post(abort, true);
  stop_expected(target, pen::OUT_ABORTED);
  expect_outcome(job, pen::OUT_COMPLETE);

  uint64_t ring_end = host.sq_base + (64ull << host.sq_log2);
  uint32_t in_flight = 0;
  bool fetched = false;
  wait_until(env, host, [&] {
    for (size_t i = reads_before; i < env.axi.reads.size() && !fetched; i++)
      if (env.axi.reads[i].addr >= host.sq_base && env.axi.reads[i].addr < ring_end) {
        fetched = true;
        in_flight = env.axi.reads_outstanding();
      }
    return fetched;
  }, 200000, "the ABORT descriptor read");
  // The ABORT's own descriptor read takes one of the 16 IDs, so the test asks
  // only that data reads are still out when the ABORT is fetched.
  c.note("reads in flight when the ABORT descriptor was read: " + std::to_string(in_flight));
  c.check(in_flight >= 2, "test setup: the data reads drained before the ABORT was read");
  host.wait_all();
  c.check(target.done && target.record.outcome == pen::OUT_ABORTED, "target did not end ABORTED");

  Block& next = blocks.add(host, code, 1024, 1040, true, peelable_erasures(code, 50, env.rng));
  Job& after = decode(host, 0, next);
  expect_outcome(after, pen::OUT_COMPLETE);
  size_t next_reads = env.axi.reads.size();
  wait_until(env, host, [&] { return env.axi.reads_outstanding() == 16 && env.axi.reads.size() > next_reads; },
             2000000, "16 reads in flight after the abort");
  host.wait_all();
}

// Abort in the structure phase: the erasure set counts as unknown, so every
// source bit is listed
TB_TEST(abort_structure_team) {
  (void)args;
  bring_up(host);
  Checker& c = checker();
  Blocks blocks;
  const pen::Code& code = case_code("ira_2048_1024");
  host.load_profile(0, code, 0, 0);
  host.wait_all();
  Block& block = blocks.add(host, code, 16, 32, true, random_erasures(code.n, 0.40, env.rng));
  Job& target = decode(host, 0, block);
  wait_until(env, host, [&] {
    for (const ReadLog& read : env.axi.reads)
      if (read.addr == target.desc.erasure_addr) return true;
    return false;
  }, 200000, "the erasure bitmap read");
  pen::Descriptor abort;
  abort.opcode = pen::OP_ABORT;
  abort.target_seq = target.seq;
  Job& job = host.post(abort, true);
  stop_expected(target, pen::OUT_ABORTED);
  std::fill(target.pred.bitmap.begin(), target.pred.bitmap.end(), 0);
  for (uint32_t v = 0; v < code.k; v++) target.pred.bitmap[v / 8] |= static_cast<uint8_t>(1u << (v % 8));
  target.expect.unrecovered = static_cast<uint16_t>(code.k);
  expect_outcome(job, pen::OUT_COMPLETE);
  host.wait_all();
  c.check(host.segment_reads(block) == 0, "the job stopped in its structure phase read segments");
}

// Abort of a profile load while its body is being read
TB_TEST(abort_load_body) {
  (void)args;
  noisy_memory(env);
  bring_up(host);
  Checker& c = checker();
  Blocks blocks;
  const pen::Code& code = case_code("ira_2048_1024");
  Job& load = host.load_profile(1, code, 0, 0);
  uint64_t body = load.desc.image_addr + 32;
  wait_until(env, host, [&] {
    for (const ReadLog& read : env.axi.reads)
      if (read.addr == body) return true;
    return false;
  }, 200000, "the profile body read");
  pen::Descriptor abort;
  abort.opcode = pen::OP_ABORT;
  abort.target_seq = load.seq;
  Job& job = host.post(abort, true);
  host.model.apply_abort(load.seq);
  load.expect = load.pred.record_stopped;
  expect_outcome(job, pen::OUT_COMPLETE);

  // the slot stays invalid, and a decode on it is refused
  static pen::Code small = make_code(SHAPE_IRA, 64, 32, 105);
  Block& block = blocks.add(host, small, 64, 64, false, peelable_erasures(small, 6, env.rng));
  expect_outcome(decode(host, 1, block), pen::OUT_PROFILE_INVALID);
  host.wait_all();
  c.check(load.done && load.record.outcome == pen::OUT_ABORTED, "load did not end ABORTED");
  c.check(((env.apb_read(R_STATUS) >> 5) & 1) == 0, "slot 1 valid after an aborted load");

  // a new load of the same slot and a decode with every read ID in use
  host.load_profile(1, small, 0, 0);
  host.wait_all();
  Block& wide = blocks.add(host, small, 4096, 4096, false, peelable_erasures(small, 8, env.rng));
  Job& after = decode(host, 1, wide);
  expect_outcome(after, pen::OUT_COMPLETE);
  wait_until(env, host, [&] { return env.axi.reads_outstanding() == 16; }, 2000000,
             "16 reads in flight after the aborted load");
  host.wait_all();
}

// ============================================================================
// SRAM bit flips
// ============================================================================

#ifdef TB_HAVE_RAM_FLIP
namespace {

std::string lower(std::string text) {
  for (char& ch : text) ch = static_cast<char>(std::tolower(static_cast<unsigned char>(ch)));
  return text;
}

}  // namespace

std::vector<int> arrays_of(const std::string& unit) {
  std::vector<int> found;
  for (int i = 0; i < pen_ram_count(); i++)
    if (lower(pen_ram_name(i)).find(unit) != std::string::npos) found.push_back(i);
  if (found.empty()) {
    std::string names;
    for (int i = 0; i < pen_ram_count(); i++) names += std::string(" ") + pen_ram_name(i);
    throw TestAbort("no RAM of " + unit + " among:" + names);
  }
  return found;
}

void flip_all(const std::vector<int>& arrays, int words, int bits, Rng& rng) {
  for (int array : arrays) {
    int depth = std::min(words, pen_ram_depth(array));
    int width = pen_ram_width(array);
    for (int word = 0; word < depth; word++) {
      int first = static_cast<int>(rng.below(static_cast<uint32_t>(width)));
      pen_ram_flip(array, word, first);
      if (bits == 2) pen_ram_flip(array, word, (first + 1 + static_cast<int>(rng.below(static_cast<uint32_t>(width - 1)))) % width);
    }
  }
}

namespace {

// Flips every word of a unit's RAMs once the job's data phase has started
void flip_during_data(Env& env, Host& host, const Block& block, const std::string& unit, int bits) {
  std::vector<int> arrays = arrays_of(unit);
  wait_until(env, host, [&] { return host.segment_reads(block) > 0; }, 2000000, "the data phase");
  env.run(40);
  flip_all(arrays, 1 << 16, bits, env.rng);
}

void ecc_case(Env& env, Host& host, const std::string& unit, int bits) {
  bring_up(host);
  Blocks blocks;
  static pen::Code code = make_code(SHAPE_IRA, 128, 64, 111);
  host.load_profile(0, code, 0, 0);
  host.wait_all();
  Block& block = blocks.add(host, code, 2048, 2064, true, peelable_erasures(code, 20, env.rng));
  if (unit == "codemem") {
    flip_all(arrays_of(unit), static_cast<int>(code.edges() + code.n + code.m + 2), bits, env.rng);
  }
  Job& job = decode(host, 0, block);
  if (unit == "codemem" && bits == 2) host.model.invalidate_slot(0, false);
  if (bits == 2) stop_expected(job, pen::OUT_ECC_ERROR);
  if (bits == 2 && unit != "xeng") {
    // The structure phase fails, so the erased set is unknown and every bit is set
    std::fill(job.pred.bitmap.begin(), job.pred.bitmap.end(), 0);
    for (uint32_t v = 0; v < code.k; v++) job.pred.bitmap[v / 8] |= static_cast<uint8_t>(1u << (v % 8));
    job.expect.unrecovered = static_cast<uint16_t>(code.k);
  }
  if (unit != "codemem") flip_during_data(env, host, block, unit, bits);
  host.wait_all();
  env.run(16);
  Checker& c = checker();
  uint32_t irq = env.apb_read(R_IRQ_STATUS);
  if (bits == 1) {
    c.check(env.apb_read(R_STAT_ECC_CE) > 0, "STAT_ECC_CE did not count the corrected words");
    c.check(irq & IRQ_ECC_CE, "IRQ_STATUS.ECC_CORRECTED not set");
  } else {
    c.check(env.apb_read(R_STAT_ECC_UE) > 0, "STAT_ECC_UE did not count the uncorrectable word");
    c.check(irq & IRQ_ECC_UE, "IRQ_STATUS.ECC_UNCORRECTED not set");
    if (unit == "codemem")
      c.check(((env.apb_read(R_STATUS) >> 4) & 1) == 0, "profile slot still valid after an uncorrectable word");
  }
}

}  // namespace

// ============================================================================
// Scrubber
// ============================================================================

namespace {

struct ProfileRams {
  int col;
  int row;
  int ptr;
};

ProfileRams profile_rams() {
  ProfileRams rams{pen_ram_find("u_codemem.u_col_ram"), pen_ram_find("u_codemem.u_row_ram"),
                   pen_ram_find("u_codemem.u_ptr_ram")};
  if (rams.col < 0 || rams.row < 0 || rams.ptr < 0) throw TestAbort("profile RAMs not found");
  return rams;
}

std::vector<int> stored_word(int array, int word) {
  std::vector<int> bits(static_cast<size_t>(pen_ram_width(array)));
  for (int bit = 0; bit < pen_ram_width(array); bit++) bits[static_cast<size_t>(bit)] = pen_ram_peek(array, word, bit);
  return bits;
}

void flip_word(int array, int word, int bits, Rng& rng) {
  int width = pen_ram_width(array);
  int first = static_cast<int>(rng.below(static_cast<uint32_t>(width)));
  pen_ram_flip(array, word, first);
  if (bits == 2) pen_ram_flip(array, word, (first + 1 + static_cast<int>(rng.below(static_cast<uint32_t>(width - 1)))) % width);
}

// Words of a binary profile at edge offset 0 and pointer offset 0
std::vector<std::pair<int, int>> profile_words(const ProfileRams& rams, const pen::Code& code) {
  std::vector<std::pair<int, int>> words;
  for (uint32_t e = 0; e < code.edges(); e++) {
    words.push_back({rams.col, static_cast<int>(e)});
    words.push_back({rams.row, static_cast<int>(e)});
  }
  for (uint32_t p = 0; p < code.n + code.m + 2; p++) words.push_back({rams.ptr, static_cast<int>(p)});
  return words;
}

}  // namespace

// Single-bit flips in every word of a valid slot are corrected in the RAM
TB_TEST(scrub_single) {
  (void)args;
  bring_up(host);
  Checker& c = checker();
  Blocks blocks;
  static pen::Code code = make_code(SHAPE_IRA, 64, 32, 106);
  host.load_profile(0, code, 0, 0);
  host.wait_all();
  env.apb_write(R_STAT_ECC_CE, 0);

  ProfileRams rams = profile_rams();
  std::vector<std::pair<int, int>> words = profile_words(rams, code);
  std::vector<std::vector<int>> clean;
  for (const auto& word : words) clean.push_back(stored_word(word.first, word.second));
  for (const auto& word : words) flip_word(word.first, word.second, 1, env.rng);

  env.apb_write(R_SCRUB_INTERVAL, 3);
  env.run(static_cast<uint64_t>(words.size()) * 8 + 2000);
  env.apb_write(R_SCRUB_INTERVAL, 0);

  size_t fixed = 0;
  for (size_t i = 0; i < words.size(); i++) fixed += stored_word(words[i].first, words[i].second) == clean[i];
  c.note(std::to_string(fixed) + " of " + std::to_string(words.size()) + " flipped words restored");
  c.check(fixed == words.size(), "the scrubber left flipped profile words uncorrected");
  c.check(env.apb_read(R_STAT_ECC_CE) == words.size(), "STAT_ECC_CE does not count each corrected word once");
  c.check(env.apb_read(R_STAT_ECC_UE) == 0, "uncorrectable words reported by the scrubber");
  c.check(env.apb_read(R_IRQ_STATUS) & IRQ_ECC_CE, "IRQ_STATUS.ECC_CORRECTED not set");

  // the slot stays valid and a decode on it sees no further event
  Block& block = blocks.add(host, code, 64, 64, false, peelable_erasures(code, 8, env.rng));
  expect_outcome(decode(host, 0, block), pen::OUT_COMPLETE);
  host.wait_all();
  c.check(env.apb_read(R_STAT_ECC_CE) == words.size(), "corrected words seen again after the scrub");
}

// Unwritten words, words outside every slot and a slot being loaded are
// never scrubbed, although their power-up content is random
TB_TEST(scrub_unwritten) {
  (void)args;
  bring_up(host);
  Checker& c = checker();
  Blocks blocks;
  env.apb_write(R_SCRUB_INTERVAL, 1);
  static pen::Code small = make_code(SHAPE_IRA, 64, 32, 107);
  const pen::Code& big = case_code("ira_2048_1024");
  host.load_profile(0, small, 0, 0);
  host.wait_all();

  ProfileRams rams = profile_rams();
  uint32_t edge_end = small.edges();
  uint32_t ptr_end = small.n + small.m + 2;
  for (uint32_t i = 0; i < 64; i++) {
    flip_word(rams.col, static_cast<int>(edge_end + i), 2, env.rng);
    flip_word(rams.row, static_cast<int>(edge_end + i), 2, env.rng);
    flip_word(rams.ptr, static_cast<int>(ptr_end + i), 2, env.rng);
  }
  env.run(20000);

  // a large load while the scrubber walks the other slot
  Job& load = host.load_profile(1, big, edge_end + 1024, ptr_end + 1024);
  expect_outcome(load, pen::OUT_COMPLETE);
  host.wait_all();
  env.run(20000);
  env.apb_write(R_SCRUB_INTERVAL, 0);

  c.check(env.apb_read(R_STAT_ECC_UE) == 0, "the scrubber read a word outside the valid slots");
  c.check(env.apb_read(R_STAT_ECC_CE) == 0, "corrected words where none were flipped");
  c.check(((env.apb_read(R_STATUS) >> 4) & 3) == 3, "a slot was invalidated by the scrubber");
  Block& block = blocks.add(host, small, 64, 64, false, peelable_erasures(small, 8, env.rng));
  expect_outcome(decode(host, 0, block), pen::OUT_COMPLETE);
  Block& wide = blocks.add(host, big, 16, 32, true, peelable_erasures(big, 200, env.rng));
  expect_outcome(decode(host, 1, wide), pen::OUT_COMPLETE);
  host.wait_all();
}

// A double-bit flip found by the scrubber fails the running job on the slot,
// and the slot's ranges stay reserved until that job has completed
TB_TEST(scrub_double) {
  (void)args;
  bring_up(host);
  Checker& c = checker();
  Blocks blocks;
  static pen::Code code = make_code(SHAPE_IRA, 200, 100, 108);
  host.load_profile(0, code, 0, 0);
  host.wait_all();
  env.apb_write(R_SCRUB_INTERVAL, 1);

  Block& block = blocks.add(host, code, 4096, 4112, true, peelable_erasures(code, 50, env.rng));
  Job& job = decode(host, 0, block);
  wait_until(env, host, [&] { return host.segment_reads(block) > 0 && env.axi.writes_outstanding() >= 1; },
             2000000, "data phase writes");

  // Write responses are held, so the job is still running when the load is
  // checked. The column pool is not read in the data phase, so only the
  // scrubber can find the flip.
  env.axi.config.b_valid = 0.0;
  ProfileRams rams = profile_rams();
  flip_word(rams.col, static_cast<int>(env.rng.below(code.edges())), 2, env.rng);
  wait_until(env, host, [&] { return ((env.apb_read(R_STATUS) >> 4) & 1) == 0; }, 200000,
             "the slot to be invalidated");
  stop_expected(job, pen::OUT_ECC_ERROR);
  host.model.invalidate_slot(0, true);

  Job& conflict = host.load_profile(1, code, 0, 0);
  expect_outcome(conflict, pen::OUT_POOL_CONFLICT);
  uint64_t image = conflict.desc.image_addr;
  wait_until(env, host, [&] {
    for (const ReadLog& read : env.axi.reads)
      if (read.addr == image) return true;
    return false;
  }, 200000, "the load header read");
  env.run(2000);
  c.check(!job.done, "test setup: the failed job completed before the load was checked");
  env.axi.config.b_valid = 1.0;
  host.wait_all();
  c.check(job.done && job.record.outcome == pen::OUT_ECC_ERROR, "running job not failed with ECC_ERROR");
  c.check(env.apb_read(R_STAT_ECC_UE) >= 1, "STAT_ECC_UE did not count the uncorrectable word");
  c.check(env.apb_read(R_IRQ_STATUS) & IRQ_ECC_UE, "IRQ_STATUS.ECC_UNCORRECTED not set");

  // released once the job has completed
  host.model.release_slot(0);
  env.apb_write(R_SCRUB_INTERVAL, 0);
  host.load_profile(1, code, 0, 0);
  Block& after = blocks.add(host, code, 256, 256, false, peelable_erasures(code, 20, env.rng));
  expect_outcome(decode(host, 1, after), pen::OUT_COMPLETE);
  Block& refused = blocks.add(host, code, 256, 256, false, peelable_erasures(code, 20, env.rng));
  expect_outcome(decode(host, 0, refused), pen::OUT_PROFILE_INVALID);
  host.wait_all();
}

TB_TEST(ecc_single_profile) { (void)args; ecc_case(env, host, "codemem", 1); }
TB_TEST(ecc_double_profile) { (void)args; ecc_case(env, host, "codemem", 2); }
TB_TEST(ecc_single_peel) { (void)args; ecc_case(env, host, "peel", 1); }
TB_TEST(ecc_double_peel) { (void)args; ecc_case(env, host, "peel", 2); }
TB_TEST(ecc_single_xeng) { (void)args; ecc_case(env, host, "xeng", 1); }
TB_TEST(ecc_double_xeng) { (void)args; ecc_case(env, host, "xeng", 2); }
#else
TB_TEST(ecc_single_profile) {
  (void)env, (void)host, (void)args;
  checker().fail("dv/models/pen_ram_flip.h is absent, SRAM flips cannot be injected");
}
#endif

// ============================================================================
// Acceptance measurements
// ============================================================================

namespace {

// A figure counts only for a job that completed as the model predicts
void measure(const char* name, const Job& job, uint64_t target) {
  uint64_t cycles = job.record.cycles;
  bool valid = job.done && job.record.outcome == pen::OUT_COMPLETE && checker().failures() == 0;
  std::printf("MEASURE %-16s cycles=%llu target=%llu %s (make top-cycles)\n", name,
              static_cast<unsigned long long>(cycles), static_cast<unsigned long long>(target),
              !valid ? "INVALID, job did not complete correctly" : cycles < target ? "met" : "MISSED");
  checker().check(valid && cycles < target, std::string(name) + " misses its target");
}

}  // namespace

// +permille=N decodes at erasure probability N/1000 instead of the target's 0.40
TB_TEST(accept_decode) {
  env.axi.config.write_latency = 150;
  bring_up(host);
  Blocks blocks;
  const pen::Code& code = case_code("ira_2048_1024");
  host.load_profile(0, code, 0, 0);
  host.wait_all();
  long permille = args.get("permille", 400);
  Block& block = blocks.add(host, code, 1024, 1040, true, random_erasures(code.n, permille / 1000.0, env.rng));
  Job& job = decode(host, 0, block);
  host.wait_all(4000000);
  measure(permille == 400 ? "ira_decode" : ("ira_decode_" + std::to_string(permille)).c_str(), job, 800000);

  // phases as seen at the ports: erasure bitmap read, first segment read
  uint64_t bitmap_read = 0, first_data = 0;
  for (const ReadLog& read : env.axi.reads) {
    if (read.addr == job.desc.erasure_addr && !bitmap_read) bitmap_read = read.cycle;
    if (read.addr >= block.base && read.addr < block.base + block.bytes() && !first_data) first_data = read.cycle;
  }
  std::printf("MEASURE %-16s structure=%llu data=%llu (bitmap read to first segment read, to record)\n",
              "ira_decode_phase", static_cast<unsigned long long>(first_data - bitmap_read),
              static_cast<unsigned long long>(job.done_cycle - first_data));
}

TB_TEST(accept_encode) {
  (void)args;
  env.axi.config.write_latency = 150;
  bring_up(host);
  Blocks blocks;
  const pen::Code& code = case_code("ira_2048_1024");
  host.load_profile(0, code, 0, 0);
  host.wait_all();
  Block& block = blocks.add(host, code, 1024, 1040, true, parity_erased(code));
  Job& job = encode(host, 0, block);
  host.wait_all(4000000);
  measure("ira_encode", job, 500000);
}

// +pattern_first=N makes the run a shard of patterns N to N + patterns - 1.
// A shard prints a SHARD line instead of MEASURE, and the sum of the shards
// is checked against the target by dv/top/sum_shards.py.
TB_TEST(accept_recovery) {
  bring_up(host);
  const pen::Code& code = case_code("ira_2048_1024");
  host.load_profile(0, code, 0, 0);
  host.wait_all();
  bool shard = args.plusargs.count("pattern_first") != 0;
  uint32_t first = static_cast<uint32_t>(args.get("pattern_first", 0));
  uint32_t patterns = static_cast<uint32_t>(args.get("patterns", 1000));
  uint32_t complete = 0, seen = 0, inactivated = 0, inactivations = 0;
  Alloc start = host.alloc;
  for (uint32_t i = first; i < first + patterns; i++) {
    host.alloc = start;
    env.rng = Rng(pattern_seed(args.seed, 0, i));
    Blocks blocks;
    Block& block = blocks.add(host, code, 16, 32, true, random_erasures(code.n, 0.44, env.rng));
    Job& job = decode(host, 0, block);
    host.wait_all(4000000);
    print_pattern("ira_recovery", i, block, job);
    complete += job.done && job.record.outcome == pen::OUT_COMPLETE;
    inactivated += job.record.inactivations != 0;
    inactivations += job.record.inactivations;
    seen++;
    host.jobs.clear();
  }

  if (shard) {
    std::printf("SHARD %s first=%u patterns=%u recovered=%u inactivated=%u inactivations=%u\n", "ira_recovery",
                first, seen, complete, inactivated, inactivations);
    return;
  }
  double rate = seen ? static_cast<double>(complete) / seen : 0.0;
  // A run of fewer patterns than the target's is a sample, not the figure
  bool sample = patterns < 1000;
  std::printf("%s %-16s recovered=%u/%u rate=%.4f inactivated=%u inactivations=%u target=0.99 %s (make %s)\n",
              sample ? "SAMPLE " : "MEASURE", "ira_recovery", complete, seen, rate, inactivated, inactivations,
              rate >= 0.99 ? "met" : "MISSED", sample ? "test-top" : "top-cycles");
  checker().check(rate >= 0.99, "whole-block recovery below 99% at erasure probability 0.44");
}

TB_TEST(accept_rs) {
  (void)args;
  bring_up(host);
  const pen::Code& code = case_code("rs_255_223_sys");
  host.load_profile(0, code, 0, 0);
  host.wait_all();

  // systematic codeword, parity from the model's recovery matrix, checked against H
  Block block;
  block.code = &code;
  block.T = 1024;
  block.stride = 1024;
  block.base = host.alloc.take(255ull * 1024);
  std::vector<uint8_t> parity(255, 0);
  for (uint32_t j = 223; j < 255; j++) parity[j] = 1;
  pen::RsStructure enc = pen::rs_structure(code, parity);
  if (!enc.determined) throw TestAbort("test setup: RS parity not determined");
  block.data.assign(255, std::vector<uint8_t>(1024, 0));
  for (uint32_t v = 0; v < 223; v++)
    for (auto& byte : block.data[v]) byte = static_cast<uint8_t>(env.rng.next());
  for (size_t e = 0; e < enc.erased.size(); e++)
    for (size_t r = 0; r < enc.received.size(); r++)
      for (uint32_t b = 0; b < 1024; b++)
        block.data[enc.erased[e]][b] ^= pen::gf_mul(enc.recovery[e][r], block.data[enc.received[r]][b]);
  for (uint32_t i = 0; i < 32; i++)
    for (uint32_t b = 0; b < 1024; b += 97) {
      uint8_t sum = 0;
      for (uint32_t j = 0; j < 255; j++) sum ^= pen::gf_mul(code.h[i][j], block.data[j][b]);
      if (sum) throw TestAbort("test setup: RS codeword fails its parity check");
    }
  block.erased.assign(255, 0);
  for (uint32_t placed = 0; placed < 32;) {
    uint32_t v = env.rng.below(255);
    if (!block.erased[v]) block.erased[v] = 1, placed++;
  }
  write_block(block, env.axi.memory, env.rng);
  Job& job = decode(host, 0, block, true);
  expect_outcome(job, pen::OUT_COMPLETE);
  host.wait_all(4000000);
  check_rs_reads(env, job, block);
  measure("rs_decode", job, 150000);

  // phases as seen at the ports: erasure bitmap read, first segment read
  uint64_t bitmap_read = 0, first_data = 0;
  for (const ReadLog& read : env.axi.reads) {
    if (read.addr == job.desc.erasure_addr && !bitmap_read) bitmap_read = read.cycle;
    if (read.addr >= block.base && read.addr < block.base + 255ull * 1024 && !first_data) first_data = read.cycle;
  }
  std::printf("MEASURE %-16s structure=%llu data=%llu (bitmap read to first segment read, to record)\n",
              "rs_decode_phase", static_cast<unsigned long long>(first_data - bitmap_read),
              static_cast<unsigned long long>(job.done_cycle - first_data));
}

}  // namespace tb
