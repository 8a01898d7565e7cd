// ============================================================================
// tb_tests_harq_review.cpp : review cases of KEEP and RESUME
// ============================================================================

#include <algorithm>
#include <deque>
#include <string>

#include "tb_ctl.h"
#include "tb_harq.h"
#include "tb_tests.h"

namespace tb {

namespace {

void corrupt_trailer(pen::SparseMemory& mem, const Block& block, uint32_t v) {
  uint64_t at = block.segment(v) + block.T;
  mem.write(at, static_cast<uint8_t>(mem.read(at) ^ 0x3C));
}

void restore_trailer(pen::SparseMemory& mem, const Block& block, uint32_t v) {
  uint64_t at = block.segment(v) + block.T;
  mem.write(at, static_cast<uint8_t>(mem.read(at) ^ 0x3C));
}

pen::Prediction probe(Host& host, const pen::Descriptor& desc) {
  pen::Model copy = host.model;
  return copy.predict(desc, host.next_seq, host.env.axi.memory);
}

// An open arrival that determines some other open segment by itself
uint32_t determining_arrival(Host& host, HarqChain& chain, const pen::Code& code) {
  for (uint32_t u : parity_first(code, chain.image())) {
    pen::Prediction p = probe(host, chain.next({u}));
    if (p.record.newly_determined > 0 && (p.record.outcome == pen::OUT_COMPLETE || p.record.outcome == pen::OUT_PARTIAL))
      return u;
  }
  throw TestAbort("test setup: no single arrival determines another open segment");
}

Job& post_abort(Host& host, const Job& target) {
  pen::Descriptor abort;
  abort.opcode = pen::OP_ABORT;
  abort.tag = 0xAB05;
  abort.target_seq = target.seq;
  return host.post(abort, true);
}

std::vector<uint8_t> all_sources(uint32_t k) {
  std::vector<uint8_t> bitmap(pen::bitmap_bytes(k), 0);
  for (uint32_t i = 0; i < k; i++) bitmap[i / 8] |= static_cast<uint8_t>(1u << (i % 8));
  return bitmap;
}

}  // namespace

// ============================================================================
// HQ1: retry after a failing arrival, and the same RESUME posted again
// ============================================================================

TB_TEST(harq_crc_retry) {
  (void)args;
  env.axi.config.write_latency = 30;
  env.axi.config.write_jitter = 200;
  bring_up(host);
  Checker& c = checker();
  const pen::Code& code = small_ira();
  host.load_profile(0, code, 0, 0);
  host.wait_all();
  KeepPattern pattern = open_pattern(code, env.rng);
  Blocks blocks;
  Block& block = blocks.add(host, code, 64, 96, true, pattern.erased);
  HarqMonitor monitor(host);
  HarqChain chain(host, monitor, block);
  chain.start(0, wide_slots(code));

  // u2 determines v alone, u1 fails its trailer in attempt 0
  uint32_t u2 = determining_arrival(host, chain, code);
  uint32_t u1 = code.n;
  for (uint32_t v : parity_first(code, chain.image()))
    if (v != u2) u1 = std::min(u1, v);
  if (u1 == code.n) throw TestAbort("test setup: a single open segment");
  pen::Descriptor desc = chain.next({u1, u2});
  desc.retry_limit = 1;
  corrupt_trailer(env.axi.memory, block, u1);
  Job& retried = chain.post(desc);
  c.check(retried.pred.record.attempts == 2 && retried.pred.record.crc_failures == 1 &&
              retried.pred.record.newly_determined > 0,
          "test setup: the model predicts no retry: " + retried.pred.record.to_string());
  host.wait_all();
  chain.settle(retried);

  // At the retry limit: CRC_ERROR, then the same RESUME again with the trailer mended
  std::vector<uint32_t> order = parity_first(code, chain.image());
  if (order.size() >= 2) {
    pen::Descriptor limit = chain.next({order[0], order[1]});
    limit.retry_limit = 0;
    corrupt_trailer(env.axi.memory, block, order[0]);
    Job& failed = chain.post(limit);
    expect_outcome(failed, pen::OUT_CRC_ERROR);
    host.wait_all();
    chain.settle(failed);
    restore_trailer(env.axi.memory, block, order[0]);
    Job& again = chain.post(limit);
    host.wait_all();
    chain.settle(again);
    c.check(again.pred.record.outcome <= pen::OUT_PARTIAL, "test setup: the RESUME posted again fails");
  }
  chain.check_end();
  check_harq_counters(env, host);
}

// ============================================================================
// ABORT of a RESUME, and the same RESUME posted again
// ============================================================================

namespace {

enum AbortPoint { AT_RESTORE, AT_DATA, AT_SAVE };

void abort_resume(Env& env, Host& host, AbortPoint point) {
  bring_up(host);
  Checker& c = checker();
  const pen::Code& code = small_ira();
  host.load_profile(0, code, 0, 0);
  host.wait_all();
  KeepPattern pattern = open_pattern(code, env.rng);
  Blocks blocks;
  Block& block = blocks.add(host, code, 256, 272, true, pattern.erased);
  HarqMonitor monitor(host);
  HarqChain chain(host, monitor, block);
  chain.start(0, wide_slots(code));
  std::vector<uint32_t> arrivals =
      completing(code, chain.image().invalid, parity_first(code, chain.image()), false);
  pen::Descriptor desc = chain.next(arrivals);
  pen::Range state_in{desc.state_in, pen::STATE_AREA_BYTES};
  pen::Range header_out{desc.state_out, pen::STATE_HDR_BYTES};
  pen::Range segments = block_range(block);
  if (point == AT_RESTORE) env.axi.slow_reads.push_back({state_in, 3000});
  if (point == AT_DATA) env.axi.slow_reads.push_back({segments, 2000});
  if (point == AT_SAVE) env.axi.b_hold = header_out;

  // Run to the point, then post the ABORT
  ReadCursor reads(env);
  Job& job = chain.post(desc);
  c.check(job.pred.record.new_pivots > 0, "test setup: the RESUME has no data phase");
  switch (point) {
    case AT_RESTORE:
      wait_until(env, host, [&] { return reads.seen(state_in); }, 200000, "the state-in read");
      break;
    case AT_DATA:
      wait_until(env, host, [&] { return reads.seen(segments); }, 400000, "the first arrival read");
      break;
    case AT_SAVE:
      wait_until(env, host, [&] { return write_outstanding(env, header_out); }, 300000, "the image header write");
      break;
  }
  c.check(!job.done, "test setup: the RESUME completed before the ABORT");
  Job& abort = post_abort(host, job);
  if (point == AT_SAVE) {
    abort.expect = abort.pred.record_not_found;
    uint32_t head = (abort.seq + 1) % (1u << host.sq_log2);
    wait_until(env, host, [&] { return (env.apb_read(R_SQ_HEAD) & 0xFFF) == head; }, 100000, "the ABORT fetch");
    env.axi.b_hold = {};
  } else {
    stop_expected(job, pen::OUT_ABORTED);
    if (point == AT_RESTORE) {
      job.pred.bitmap = all_sources(code.k);
      job.expect.unrecovered = static_cast<uint16_t>(code.k);
    }
    expect_outcome(abort, pen::OUT_COMPLETE);
  }
  host.wait_all();
  env.axi.slow_reads.clear();
  chain.settle(job);

  // The same RESUME again: it completes unless the aborted one already replaced state-in
  Job& again = chain.post(desc);
  expect_outcome(again, point == AT_SAVE ? pen::OUT_BAD_STATE : pen::OUT_COMPLETE);
  host.wait_all();
  chain.settle(again);
  if (point == AT_SAVE) chain.resume({});
  chain.check_end();
  check_harq_counters(env, host);
}

}  // namespace

TB_TEST(harq_abort_restore) {
  (void)args;
  abort_resume(env, host, AT_RESTORE);
}

TB_TEST(harq_abort_data) {
  (void)args;
  abort_resume(env, host, AT_DATA);
}

TB_TEST(harq_abort_save) {
  (void)args;
  abort_resume(env, host, AT_SAVE);
}

// ============================================================================
// HQ2: R2 fails, R3 queued behind it resumes from the older image
// ============================================================================

TB_TEST(harq_r2_r3) {
  (void)args;
  noisy_memory(env);
  bring_up(host);
  Checker& c = checker();
  const pen::Code& code = small_ira();
  host.load_profile(0, code, 0, 0);
  host.wait_all();
  KeepPattern pattern = open_pattern(code, env.rng);
  Blocks blocks;
  Block& block = blocks.add(host, code, 64, 80, false, pattern.erased);
  HarqMonitor monitor(host);
  HarqChain chain(host, monitor, block);
  Job& decode_job = chain.start(0, wide_slots(code));
  uint64_t area_a = chain.live;
  Job& r1 = chain.resume({parity_first(code, chain.image()).front()});
  uint64_t area_b = chain.live;
  c.check(area_b != area_a, "test setup: R1 kept no image in the other area");

  // R2 (B to A) has too few slots for its new pivot, R3 (A to B) follows at once
  pen::Descriptor r2_desc = chain.next({parity_first(code, chain.image()).front()});
  r2_desc.scratch_slots = static_cast<uint16_t>(1 + 2 * chain.image().erased);
  pen::Descriptor r3_desc = resume_descriptor(host, r1, block, {}, area_a, area_b, true);
  Job& r2 = chain.post(r2_desc, false);
  Job& r3 = chain.post(r3_desc, true);
  expect_outcome(r2, pen::OUT_SCRATCH_TOO_SMALL);
  expect_outcome(r3, pen::OUT_BAD_STATE);
  c.check(r3.pred.state.bad_state_cause == 5, "test setup: R3 fails for another cause than its generation");
  host.wait_all();
  chain.settle(r2);
  chain.settle(r3);
  c.check(decode_job.pred.state.image.generation == 1 && r1.pred.state.image.generation == 2,
          "test setup: generations of the DECODE and R1");

  // B is still the live image
  std::vector<uint32_t> arrivals = completing(code, chain.image().invalid, parity_first(code, chain.image()), false);
  expect_outcome(chain.resume(arrivals), pen::OUT_COMPLETE);
  chain.check_end();
  check_harq_counters(env, host);
}

// ============================================================================
// Reset between the image header and the generation word
// ============================================================================

TB_TEST(harq_reset_header_word) {
  (void)args;
  bring_up(host);
  Checker& c = checker();
  const pen::Code& code = small_ira();
  host.load_profile(0, code, 0, 0);
  host.wait_all();
  KeepPattern pattern = open_pattern(code, env.rng);
  Blocks blocks;
  Block& block = blocks.add(host, code, 64, 80, true, pattern.erased);
  std::deque<Job> store;
  HarqMonitor monitor(host);
  HarqChain chain(host, monitor, block);
  pen::Descriptor desc;
  {
    HarqMonitor before_monitor(host);
    HarqChain before(host, before_monitor, block);
    before.start(0, wide_slots(code));
    uint32_t old_generation = before.image().generation;
    desc = before.next({parity_first(code, before.image()).front()});

    // The header response is held, so the generation word cannot follow
    pen::Range header_out{desc.state_out, pen::STATE_HDR_BYTES};
    env.axi.b_hold = header_out;
    Job& job = before.post(desc);
    wait_until(env, host, [&] { return write_outstanding(env, header_out); }, 300000, "the image header write");
    env.run(200);
    uint8_t word[16];
    env.axi.memory.read_block(desc.scratch_base, word, sizeof word);
    c.check(word[0] == old_generation && !job.done, "test setup: the generation word was written before the reset");
    env.reset(3 + env.rng.below(4));
    env.axi.b_hold = {};
    chain.adopt(before, store);
    host.after_reset();
  }

  // First access after the reset
  env.apb_first_cycle = true;
  bool error = true;
  uint32_t id = env.apb_read(R_ID, &error);
  c.check(id == 0x50454E46 && !error, "ID read in the first cycle after reset gave " + hex(id));
  c.check(env.apb_read(R_JOB_STATUS) == 0, "JOB_STATUS not zero after reset");

  // The same image again: state-out fails its generation, state-in resumes
  env.axi.memory.write_block(host.sq_base, std::vector<uint8_t>(64 * 64, 0));
  bring_up(host, 6, 6, 0x300000);
  host.load_profile(0, code, 0, 0);
  host.wait_all();
  pen::Descriptor stale = desc;
  stale.state_in = desc.state_out;
  stale.state_out = desc.state_in;
  Job& bad = chain.post(stale);
  expect_outcome(bad, pen::OUT_BAD_STATE);
  host.wait_all();
  chain.settle(bad);
  Job& good = chain.post(desc);
  c.check(good.pred.record.outcome <= pen::OUT_PARTIAL, "test setup: the RESUME from state-in fails");
  host.wait_all();
  chain.settle(good);
  chain.check_end();
  check_harq_counters(env, host);
}

// ============================================================================
// HQ4: a kept partial value changed in memory
// ============================================================================

TB_TEST(harq_q_flip) {
  (void)args;
  bring_up(host);
  Checker& c = checker();
  const pen::Code& code = small_ira();
  host.load_profile(0, code, 0, 0);
  host.wait_all();
  KeepPattern pattern = keep_pattern(
      code, env.rng, 0.5,
      [&](const KeepPattern& p) {
        return std::count_if(p.open.begin(), p.open.end(), [&](uint32_t v) {
                 return v < code.k && std::find(p.inactive.begin(), p.inactive.end(), v) == p.inactive.end();
               }) >= 2 && p.open.size() >= 4;
      },
      "with open sources that are not inactive");
  Blocks blocks;
  Block& block = blocks.add(host, code, 64, 96, true, pattern.erased);
  HarqMonitor monitor(host);
  HarqChain chain(host, monitor, block);
  Job& first = chain.start(0, wide_slots(code));

  // A source the RESUME determines without its arrival, whose partial value is not zero
  std::vector<uint32_t> arrivals = completing(code, chain.image().invalid, parity_first(code, chain.image()), false);
  pen::Descriptor desc = chain.next(arrivals);
  pen::Prediction plan = probe(host, desc);
  uint32_t victim = code.n;
  for (uint32_t v : plan.written)
    if (v < code.k && std::find(arrivals.begin(), arrivals.end(), v) == arrivals.end() &&
        std::find(pattern.inactive.begin(), pattern.inactive.end(), v) == pattern.inactive.end() &&
        chain.image().open[v]) {
      victim = v;
      break;
    }
  if (victim == code.n) throw TestAbort("test setup: no open source is determined through its partial value");

  // Flip one bit in both work slots of its ordinal, so whichever holds q_v is hit
  const std::vector<uint32_t>& numbering = first.pred.state.numbering;
  auto at = std::find(numbering.begin(), numbering.end(), victim);
  if (at == numbering.end()) throw TestAbort("test setup: the victim has no ordinal");
  const uint64_t ordinal = static_cast<uint64_t>(at - numbering.begin());
  const uint64_t erased = chain.image().erased;
  const uint32_t byte = 5, bit = 3;
  for (uint64_t work : {ordinal, erased + ordinal}) {
    uint64_t addr = desc.scratch_base + (work + 1) * desc.stride + byte;
    env.axi.memory.write(addr, static_cast<uint8_t>(env.axi.memory.read(addr) ^ (1u << bit)));
  }
  std::vector<uint8_t> wrong = block.data[victim];
  wrong[byte] ^= static_cast<uint8_t>(1u << bit);
  c.note("segment " + std::to_string(victim) + " of ordinal " + std::to_string(ordinal) +
         " is expected with bit " + std::to_string(8 * byte + bit) + " flipped and a valid trailer");

  Job& job = chain.post(desc);
  job.any_value.push_back(segment_range(block, victim));
  job.check_writes = false;
  host.wait_all();
  chain.settle(job, {{victim, wrong}});
  check_harq_counters(env, host);
}

}  // namespace tb
