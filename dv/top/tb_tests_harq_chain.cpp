// ============================================================================
// tb_tests_harq_chain.cpp : KEEP and RESUME chains at the top level
// ============================================================================

#include <algorithm>
#include <string>

#include "tb_harq.h"
#include "tb_tests.h"

namespace tb {

namespace {

bool any_source(const pen::Code& code, const std::vector<uint32_t>& list) {
  return std::any_of(list.begin(), list.end(), [&](uint32_t v) { return v < code.k; });
}

void expect_kind(const Job& job, uint8_t kind) {
  checker().check(job.pred.state.kept && job.pred.state.image.kind == kind,
                  "test setup: job " + std::to_string(job.seq) + " keeps no image of kind " + std::to_string(kind) +
                      ": " + job.pred.record.to_string());
}

// RS codeword: parity from the model's recovery matrix of the parity positions
Block& rs_codeword(Blocks& blocks, Host& host, const pen::Code& code, uint32_t T, uint32_t stride, bool trailers,
                   const std::vector<uint8_t>& erased) {
  blocks.list.emplace_back();
  Block& block = blocks.list.back();
  block.code = &code;
  block.T = T;
  block.stride = stride;
  block.trailers = trailers;
  block.erased = erased;
  block.base = host.alloc.take(static_cast<uint64_t>(code.n) * stride + 4096);
  block.data.assign(code.n, std::vector<uint8_t>(T, 0));
  for (uint32_t v = 0; v < code.k; v++)
    for (auto& byte : block.data[v]) byte = static_cast<uint8_t>(host.env.rng.next());
  std::vector<uint8_t> parity(code.n, 0);
  std::fill(parity.begin() + code.k, parity.end(), 1);
  pen::RsStructure enc = pen::rs_structure(code, parity);
  if (!enc.determined) throw TestAbort("test setup: RS parity not determined");
  for (size_t e = 0; e < enc.erased.size(); e++)
    for (size_t r = 0; r < enc.received.size(); r++)
      for (uint32_t b = 0; b < T; b++)
        block.data[enc.erased[e]][b] ^= pen::gf_mul(enc.recovery[e][r], block.data[enc.received[r]][b]);
  write_block(block, host.env.axi.memory, host.env.rng);
  return block;
}

std::string list_text(const std::vector<uint32_t>& list) {
  std::string text;
  for (uint32_t v : list) text += " " + std::to_string(v);
  return text.empty() ? " none" : text;
}

// ============================================================================
// PARTIAL DECODE and a completing RESUME
// ============================================================================

void resume_complete(Env& env, Host& host, bool trailers) {
  noisy_memory(env);
  bring_up(host);
  const pen::Code& code = small_ira();
  host.load_profile(0, code, 0, 0);
  host.wait_all();
  KeepPattern pattern = keep_pattern(
      code, env.rng, 0.5,
      [&](const KeepPattern& p) { return any_source(code, p.open) && p.open.size() >= 4; },
      "with open sources");
  Blocks blocks;
  Block& block = blocks.add(host, code, trailers ? 64 : 128, trailers ? 96 : 128, trailers, pattern.erased);
  HarqMonitor monitor(host);
  HarqChain chain(host, monitor, block);

  Job& first = chain.start(0, wide_slots(code));
  expect_outcome(first, pen::OUT_PARTIAL);
  expect_kind(first, pen::STATE_ELIM);
  std::vector<uint32_t> arrivals =
      completing(code, first.pred.state.image.invalid, parity_first(code, first.pred.state.image), false);
  checker().note("arrivals" + list_text(arrivals));
  Job& last = chain.resume(arrivals);
  expect_outcome(last, pen::OUT_COMPLETE);
  checker().check(last.pred.record.new_pivots > 0 && last.pred.record.newly_determined > 0,
                  "test setup: the RESUME adds no pivot");
  chain.check_end();
  check_harq_counters(env, host);
}

}  // namespace

TB_TEST(harq_resume_complete) {
  (void)args;
  resume_complete(env, host, false);
}

TB_TEST(harq_resume_complete_trailers) {
  (void)args;
  resume_complete(env, host, true);
}

// ============================================================================
// Chain over two state areas, with other blocks in between
// ============================================================================

TB_TEST(harq_chain_two_areas) {
  (void)args;
  noisy_memory(env);
  bring_up(host);
  Checker& c = checker();
  const pen::Code& code = small_ira();
  const pen::Code& other_code = small_ldpc();
  host.load_profile(0, code, 0, 0);
  host.load_profile(1, other_code, code.edge_words(), code.ptr_words());
  host.wait_all();
  KeepPattern pattern = keep_pattern(
      code, env.rng, 0.55,
      [&](const KeepPattern& p) {
        pen::StateImage image;
        image.open.assign(code.n, 0);
        for (uint32_t v : p.open) image.open[v] = 1;
        return completing(code, kept_invalid(code, p, true), parity_first(code, image), true).size() >= 5;
      },
      "that needs five arrivals");
  Blocks blocks;
  Block& block = blocks.add(host, code, 96, 112, true, pattern.erased);
  HarqMonitor monitor(host);
  HarqChain chain(host, monitor, block);
  Job& first = chain.start(0, wide_slots(code), true);
  expect_kind(first, pen::STATE_ELIM);

  // One arrival a RESUME until the block is complete, a DECODE of another block after each
  std::vector<uint64_t> inputs;
  for (int step = 0; step < 8; step++) {
    std::vector<uint32_t> order = parity_first(code, chain.image());
    if (order.empty()) break;
    Job& job = chain.resume({order.front()});
    inputs.push_back(job.desc.state_in);
    Block& other = blocks.add(host, other_code, 64, 80, step % 2, peelable_erasures(other_code, 5, env.rng));
    expect_outcome(decode(host, 1, other), pen::OUT_COMPLETE);
    host.wait_all();
    if (job.pred.record.outcome == pen::OUT_COMPLETE) break;
  }
  c.check(inputs.size() >= 3, "test setup: the chain has fewer than three RESUMEs");
  for (size_t i = 1; i < inputs.size(); i++)
    c.check(inputs[i] != inputs[i - 1], "RESUME " + std::to_string(i) + " read the state area of the one before");
  c.check(!chain.steps.empty() && chain.steps.back()->record.outcome == pen::OUT_COMPLETE,
          "the chain did not complete the block");
  chain.check_end();
  check_harq_counters(env, host);
}

// ============================================================================
// Classes of arrivals
// ============================================================================

TB_TEST(harq_arrival_classes) {
  (void)args;
  noisy_memory(env);
  bring_up(host);
  Checker& c = checker();
  static pen::Code code = make_code(SHAPE_TRIANGULAR, 96, 48, 301);
  host.load_profile(0, code, 0, 0);
  host.wait_all();

  // Open sources, open parity, a free inactive variable and a determined parity segment
  KeepPattern pattern = keep_pattern(
      code, env.rng, 0.5,
      [&](const KeepPattern& p) {
        bool free = std::any_of(p.open.begin(), p.open.end(), [&](uint32_t v) { return p.free_inactive(v); });
        bool parity = std::any_of(p.open.begin(), p.open.end(), [&](uint32_t v) { return v >= code.k; });
        bool closed = false, written = false;
        for (uint32_t v = 0; v < code.n; v++) {
          bool determined = p.erased[v] && p.structure.ml_state[v] == pen::VS_DETERMINED;
          closed |= determined && v >= code.k;
          written |= determined && v < code.k;
        }
        return free && parity && closed && written && any_source(code, p.open);
      },
      "with a free inactive variable, open sources and parity, and determined segments");
  Blocks blocks;
  Block& block = blocks.add(host, code, 64, 80, false, pattern.erased);
  HarqMonitor monitor(host);
  HarqChain chain(host, monitor, block);
  Job& first = chain.start(0, wide_slots(code));
  expect_kind(first, pen::STATE_ELIM);
  const uint32_t received = static_cast<uint32_t>(std::find(block.erased.begin(), block.erased.end(), 0) -
                                                  block.erased.begin());
  uint32_t written = code.n, closed = code.n, free = code.n;
  for (uint32_t v = 0; v < code.n; v++) {
    bool determined = block.erased[v] && pattern.structure.ml_state[v] == pen::VS_DETERMINED;
    if (determined && v < code.k && written == code.n) written = v;
    if (determined && v >= code.k && closed == code.n) closed = v;
    if (pattern.free_inactive(v) && free == code.n) free = v;
  }

  // A free inactive variable, with a determined parity segment and a received one
  Job& r1 = chain.resume({free, closed, received});
  const pen::StatePrediction& s1 = r1.pred.state;
  c.check(std::count(s1.used.begin(), s1.used.end(), closed) == 1 &&
              std::count(s1.ignored.begin(), s1.ignored.end(), received) == 1 && s1.pivots.size() == 1,
          "test setup: R1 does not use the free and the determined arrival and ignore the received one");

  // An open source, with a segment the DECODE wrote
  std::vector<uint32_t> sources, parity;
  for (uint32_t v = 0; v < code.n; v++)
    if (chain.image().open[v]) (v < code.k ? sources : parity).push_back(v);
  if (!sources.empty()) {
    Job& r2 = chain.resume({sources.front(), written});
    c.check(std::count(r2.pred.state.ignored.begin(), r2.pred.state.ignored.end(), written) == 1,
            "test setup: R2 does not ignore the written segment");
  }

  // An open parity segment
  parity.clear();
  for (uint32_t v = code.k; v < code.n; v++)
    if (chain.image().open[v]) parity.push_back(v);
  if (!parity.empty()) chain.resume({parity.front()});
  c.check(chain.steps.size() >= 3, "test setup: a RESUME of the chain failed");
  chain.check_end();
  check_harq_counters(env, host);
}

// ============================================================================
// RESUMEs that add nothing
// ============================================================================

TB_TEST(harq_resume_nothing) {
  (void)args;
  bring_up(host);
  Checker& c = checker();
  const pen::Code& code = small_ira();
  host.load_profile(0, code, 0, 0);
  host.wait_all();
  KeepPattern pattern = keep_pattern(
      code, env.rng, 0.5, [&](const KeepPattern& p) { return p.open.size() >= 3 && any_source(code, p.open); },
      "with open segments");
  Blocks blocks;
  Block& block = blocks.add(host, code, 32, 48, true, pattern.erased);
  HarqMonitor monitor(host);
  HarqChain chain(host, monitor, block);
  chain.start(0, wide_slots(code));

  // No arrivals, then only segments that already have a value
  Job& empty = chain.resume({});
  std::vector<uint32_t> valid;
  for (uint32_t v = 0; v < code.n && valid.size() < 3; v++)
    if (!chain.image().invalid[v]) valid.push_back(v);
  Job& useless = chain.resume(valid);
  for (const Job* job : {&empty, &useless}) {
    const pen::Record& r = job->pred.record;
    c.check(r.new_pivots == 0 && r.newly_determined == 0 && r.arrivals_used == 0 && job->pred.written.empty() &&
                job->pred.state.kept,
            "test setup: job " + std::to_string(job->seq) + " is predicted to add something: " + r.to_string());
  }

  // Then the arrivals that complete it
  std::vector<uint32_t> arrivals =
      completing(code, chain.image().invalid, parity_first(code, chain.image()), false);
  expect_outcome(chain.resume(arrivals), pen::OUT_COMPLETE);
  chain.check_end();
  check_harq_counters(env, host);
}

// ============================================================================
// Last RESUME without KEEP and with another IRQ flag
// ============================================================================

TB_TEST(harq_last_no_keep) {
  (void)args;
  noisy_memory(env);
  bring_up(host);
  Checker& c = checker();
  const pen::Code& code = small_ira();
  host.load_profile(0, code, 0, 0);
  host.wait_all();
  KeepPattern pattern = keep_pattern(
      code, env.rng, 0.5, [&](const KeepPattern& p) { return p.open.size() >= 4 && any_source(code, p.open); },
      "with open segments");
  Blocks blocks;
  Block& block = blocks.add(host, code, 64, 96, true, pattern.erased);
  HarqMonitor monitor(host);
  HarqChain chain(host, monitor, block);
  chain.start(0, wide_slots(code));
  std::vector<uint32_t> order = parity_first(code, chain.image());
  chain.resume({order.front()});

  // The last RESUME: no KEEP, no IRQ, another retry limit
  std::vector<uint32_t> arrivals = completing(code, chain.image().invalid, parity_first(code, chain.image()), false);
  env.apb_write(R_IRQ_STATUS, IRQ_DONE);
  uint64_t spare = chain.other();
  std::vector<uint8_t> spare_before(pen::STATE_AREA_BYTES);
  env.axi.memory.read_block(spare, spare_before.data(), spare_before.size());
  Job& last = chain.resume(arrivals, false, [](pen::Descriptor& desc) {
    desc.irq = false;
    desc.retry_limit = 3;
  });
  expect_outcome(last, pen::OUT_COMPLETE);
  c.check(!last.pred.state.keep, "test setup: the last RESUME keeps its state");
  c.check(last.record.outcome != pen::OUT_BAD_STATE, "the last RESUME without KEEP ended BAD_STATE");
  c.check((env.apb_read(R_IRQ_STATUS) & IRQ_DONE) == 0, "IRQ_STATUS.DONE set by a RESUME without IRQ");
  std::vector<uint8_t> spare_after(pen::STATE_AREA_BYTES);
  env.axi.memory.read_block(spare, spare_after.data(), spare_after.size());
  c.check(spare_after == spare_before, "a RESUME without KEEP wrote its state-out area");
  chain.check_end();
  check_harq_counters(env, host);
}

// ============================================================================
// ERASURES chain after CAP_ERASURES
// ============================================================================

TB_TEST(harq_erasures_chain) {
  (void)args;
  bring_up(host);
  Checker& c = checker();
  const pen::Code& code = case_code("ira_4400_200");
  host.load_profile(0, code, 0, 0);
  host.wait_all(4000000);

  // Every source and most parity erased, above 4,096
  std::vector<uint8_t> erased(code.n, 0);
  uint32_t count = 0;
  for (uint32_t v = 0; v < code.n && count < 4150; v++)
    if (v < code.k || env.rng.below(32)) {
      erased[v] = 1;
      count++;
    }
  Blocks blocks;
  Block& block = blocks.add(host, code, 16, 16, false, erased);
  HarqMonitor monitor(host);
  HarqChain chain(host, monitor, block);
  Job& first = chain.start(0, wide_slots(code), true);
  c.check(first.pred.record.cap_erasures, "test setup: the DECODE does not exceed 4,096 erasures");
  expect_kind(first, pen::STATE_ERASURES);

  // Arrivals that bring the erased set below the capacity
  std::vector<uint32_t> arrivals;
  for (uint32_t v = code.n; v-- > 0 && arrivals.size() < 120;)
    if (chain.image().invalid[v]) arrivals.push_back(v);
  Job& r1 = chain.resume(arrivals);
  c.check(!r1.pred.record.cap_erasures && r1.pred.record.arrivals_used == arrivals.size(),
          "test setup: the RESUME stays above 4,096 erasures: " + r1.pred.record.to_string());
  c.note("RESUME of an ERASURES image: " + std::to_string(r1.record.cycles) + " cycles");
  if (chain.head == &r1) {
    std::vector<uint32_t> open = members(chain.image().open);
    if (!open.empty()) chain.resume({open.back()}, false);
  }
  chain.check_end();
  check_harq_counters(env, host);
}

// ============================================================================
// RS chain
// ============================================================================

TB_TEST(harq_rs_chain) {
  (void)args;
  noisy_memory(env);
  bring_up(host);
  Checker& c = checker();
  const pen::Code& code = case_code("rs_255_223_root");
  host.load_profile(0, code, 0, 0);
  host.wait_all();

  // 40 erased of 32 parity: nothing determined until eight arrive
  std::vector<uint8_t> erased(code.n, 0);
  for (uint32_t placed = 0; placed < 40;) {
    uint32_t v = env.rng.below(code.n);
    if (!erased[v]) {
      erased[v] = 1;
      placed++;
    }
  }
  Blocks blocks;
  Block& block = rs_codeword(blocks, host, code, 64, 80, true, erased);
  HarqMonitor monitor(host);
  HarqChain chain(host, monitor, block);
  Job& first = chain.start(0, 64, true);
  expect_outcome(first, pen::OUT_PARTIAL);
  expect_kind(first, pen::STATE_ERASURES);
  std::vector<uint32_t> invalid = members(chain.image().invalid);
  Job& r1 = chain.resume({invalid.begin(), invalid.begin() + 4});
  expect_outcome(r1, pen::OUT_PARTIAL);
  invalid = members(chain.image().invalid);
  Job& r2 = chain.resume({invalid.begin(), invalid.begin() + 4});
  expect_outcome(r2, pen::OUT_COMPLETE);
  c.note("RS (255, 223) cycles: DECODE " + std::to_string(first.record.cycles) + ", RESUME " +
         std::to_string(r1.record.cycles) + " and " + std::to_string(r2.record.cycles));
  chain.check_end();
  check_harq_counters(env, host);
}

}  // namespace tb
