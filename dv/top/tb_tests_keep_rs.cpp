// ============================================================================
// tb_tests_keep_rs.cpp : RS state images and their determined sets
// ============================================================================

#include <algorithm>
#include <string>
#include <vector>

#include "tb_ctl.h"
#include "tb_harq.h"

namespace tb {

namespace {

constexpr uint32_t RS_SLOT = 2;

// Systematic table [A | I] over GF(2^8) with A drawn without zeros
pen::Code systematic_table(uint32_t n, uint32_t k, Rng& rng) {
  pen::Code code;
  code.kind = pen::KIND_RS;
  code.n = n;
  code.k = k;
  code.m = n - k;
  code.h.assign(code.m, std::vector<uint8_t>(n, 0));
  for (uint32_t i = 0; i < code.m; i++) {
    for (uint32_t j = 0; j < k; j++) code.h[i][j] = static_cast<uint8_t>(1 + rng.below(255));
    code.h[i][k + i] = 1;
  }
  return code;
}

// Rows 0 and 1 made singular on source columns a and b. With n - k = 2 the
// two columns are then dependent, so erasing both determines neither.
const pen::Code& singular_code() {
  static pen::Code code = [] {
    Rng rng(0x5EED);
    pen::Code c = systematic_table(16, 14, rng);
    uint8_t ratio = pen::gf_mul(c.h[1][3], pen::gf_inv(c.h[0][3]));
    c.h[1][9] = pen::gf_mul(c.h[0][9], ratio);
    return c;
  }();
  return code;
}

// Column 9 a multiple of column 3 on all four rows of a (20, 16) table
const pen::Code& dependent_code() {
  static pen::Code code = [] {
    Rng rng(0xDE9);
    pen::Code c = systematic_table(20, 16, rng);
    for (uint32_t i = 0; i < c.m; i++) c.h[i][9] = pen::gf_mul(c.h[i][3], 0x1D);
    return c;
  }();
  return code;
}

std::string listing(const std::vector<uint32_t>& list) {
  std::string text = "{";
  for (uint32_t v : list) text += (text.size() > 1 ? " " : "") + std::to_string(v);
  return text + "}";
}

// Runs a posted RESUME to its record with the write checks around it
void run_resume(Env& env, Host& host, HarqMonitor& monitor, Job& job, const Block& block) {
  monitor.watch(job);
  ResumeSnapshot before = snapshot(env, job, block);
  host.ring_doorbell();
  host.wait_all(2000000);
  check_state(env, job);
  check_resume_writes(env, job, block, before);
}

}  // namespace

// A DECODE with KEEP erases source columns 3 and 9, whose 2x2 minor is
// singular on a table with n - k = 2. The inversion finds no pivot for the
// second column, so nothing is written and the image lists both as open and
// invalid. A RESUME brings back segment 9 and must write segment 3. An image
// that marks the pair determined by its count (2 <= n - k) holds an empty
// open set and an empty invalid set, and the RESUME then writes nothing.
TB_TEST(rs_keep_singular_minor) {
  (void)args;
  Checker& c = checker();
  noisy_memory(env);
  bring_up(host);
  const pen::Code& code = singular_code();

  // The minor is singular and each column alone is not zero, by the model's
  // own GF(2^8) arithmetic
  uint8_t det = pen::gf_mul(code.h[0][3], code.h[1][9]) ^ pen::gf_mul(code.h[0][9], code.h[1][3]);
  std::vector<uint8_t> pair(code.n, 0), single(code.n, 0);
  pair[3] = pair[9] = 1;
  single[3] = 1;
  if (det != 0 || pen::rs_structure(code, pair).determined || !pen::rs_structure(code, single).determined)
    throw TestAbort("test setup: the table does not have the singular pair it is built for");

  host.load_profile(RS_SLOT, code, 512, 0);
  host.wait_all();
  Blocks blocks;
  Block& block = rs_block(host, blocks, code, 512, 544, true, pair);
  uint64_t area_a = state_area(host);
  uint64_t area_b = state_area(host);
  HarqMonitor monitor(host);

  // DECODE with KEEP: PARTIAL, no data read, both segments open and invalid
  std::vector<uint8_t> before = block_image(env, block);
  Job& decode = host.post(keep_descriptor(host, RS_SLOT, block, 8, area_a), false, &block);
  const pen::StatePrediction& kept = decode.pred.state;
  c.check(decode.expect.outcome == pen::OUT_PARTIAL && decode.pred.written.empty() && decode.pred.data_reads.empty() &&
              kept.kept && kept.image.kind == pen::STATE_ERASURES && members(kept.image.open) == members(pair) &&
              members(kept.image.invalid) == members(pair),
          "test setup: the model keeps both segments open and invalid: " + decode.pred.record.to_string() + ", open " +
              listing(members(kept.image.open)));
  monitor.watch(decode);
  host.ring_doorbell();
  host.wait_all(2000000);
  check_state(env, decode);
  check_recovered_set(env, decode, block, before);
  c.check(host.segment_reads(block) == 0, "the DECODE of a dependent pair read " +
                                              std::to_string(host.segment_reads(block)) + " segment beats");

  // RESUME with KEEP from the DECODE's image, segment 9 arrived
  Job& first = host.post(resume_descriptor(host, decode, block, {9}, area_a, area_b, true), false, &block);
  const pen::Prediction& plan = first.pred;
  c.check(plan.record.outcome == pen::OUT_COMPLETE && plan.written == std::vector<uint32_t>{3} &&
              plan.record.recovered == 1 && plan.record.arrivals_used == 1 && plan.state.kept &&
              plan.state.image.open_count == 0 && plan.state.image.invalid_count == 0,
          "test setup: the model's RESUME writes segment 3 and leaves nothing open: " + plan.record.to_string());
  run_resume(env, host, monitor, first, block);

  // Last RESUME of the chain, without KEEP and with nothing left to arrive
  Job& last = host.post(resume_descriptor(host, first, block, {}, area_b, area_a, false), false, &block);
  c.check(last.expect.outcome == pen::OUT_COMPLETE && last.pred.written.empty() && !last.pred.state.keep,
          "test setup: the last RESUME has nothing to do: " + last.pred.record.to_string());
  run_resume(env, host, monitor, last, block);

  check_chain(env, block, {&decode, &first, &last});
  env.run(16);
  check_harq_counters(env, host);
}

// Three erased sources on a (20, 16) table whose columns 3 and 9 are
// dependent: the inversion finds a pivot for columns 3 and 5 but none for 9,
// so the job writes none of them and keeps all three open. A RESUME with
// segment 9 arrived writes 3 and 5.
TB_TEST(rs_keep_dependent_columns) {
  (void)args;
  Checker& c = checker();
  noisy_memory(env);
  bring_up(host);
  const pen::Code& code = dependent_code();
  std::vector<uint8_t> three(code.n, 0), two(code.n, 0);
  three[3] = three[5] = three[9] = 1;
  two[3] = two[5] = 1;
  if (pen::rs_structure(code, three).determined || !pen::rs_structure(code, two).determined)
    throw TestAbort("test setup: the table does not have the dependent columns it is built for");

  host.load_profile(RS_SLOT, code, 512, 0);
  host.wait_all();
  Blocks blocks;
  Block& block = rs_block(host, blocks, code, 256, 256, false, three);
  uint64_t area_a = state_area(host);
  uint64_t area_b = state_area(host);
  HarqMonitor monitor(host);

  std::vector<uint8_t> before = block_image(env, block);
  Job& decode = host.post(keep_descriptor(host, RS_SLOT, block, 8, area_a, true), false, &block);
  const pen::StateImage& image = decode.pred.state.image;
  c.check(decode.expect.outcome == pen::OUT_PARTIAL && decode.pred.written.empty() &&
              members(image.open) == std::vector<uint32_t>{3, 5, 9} && members(image.invalid) == members(image.open),
          "test setup: the model writes none of the three and keeps them open: " + decode.pred.record.to_string());
  monitor.watch(decode);
  host.ring_doorbell();
  host.wait_all(2000000);
  check_state(env, decode);
  check_recovered_set(env, decode, block, before);

  Job& resume = host.post(resume_descriptor(host, decode, block, {9}, area_a, area_b, true), false, &block);
  c.check(resume.expect.outcome == pen::OUT_COMPLETE && resume.pred.written == std::vector<uint32_t>{3, 5} &&
              resume.pred.state.image.open_count == 0,
          "test setup: the model's RESUME writes 3 and 5: " + resume.pred.record.to_string());
  run_resume(env, host, monitor, resume, block);
  check_chain(env, block, {&decode, &resume});
  env.run(16);
  check_harq_counters(env, host);
}

// DECODEs with KEEP on the table of rs_keep_singular_minor that run no
// inversion (nothing erased, or parity lost without RESTORE_PARITY) keep X
// open and invalid. With RESTORE_PARITY the lost parity is inverted and
// written, and the image is empty. A RESUME from the image of lost parity
// without RESTORE_PARITY then decodes that parity as a DECODE of X would.
TB_TEST(rs_keep_no_inversion) {
  (void)args;
  Checker& c = checker();
  noisy_memory(env);
  bring_up(host);
  const pen::Code& code = singular_code();
  host.load_profile(RS_SLOT, code, 512, 0);
  host.wait_all();
  Blocks blocks;
  HarqMonitor monitor(host);

  struct Case {
    const char*           name;
    std::vector<uint32_t> erased;
    bool                  restore;
  };
  const Case cases[] = {
      {"nothing erased", {}, false},
      {"parity lost", {14, 15}, false},
      {"parity lost with RESTORE_PARITY", {14, 15}, true},
      {"one parity lost", {15}, false},
  };
  std::vector<Job*> decodes;
  std::vector<Block*> used;
  for (const Case& test : cases) {
    std::vector<uint8_t> erased(code.n, 0);
    for (uint32_t v : test.erased) erased[v] = 1;
    Block& block = rs_block(host, blocks, code, 256, 272, false, erased);
    std::vector<uint8_t> before = block_image(env, block);
    Job& job = host.post(keep_descriptor(host, RS_SLOT, block, 4, state_area(host), test.restore), false, &block);
    const pen::StateImage& image = job.pred.state.image;
    std::vector<uint32_t> open = test.restore ? std::vector<uint32_t>{} : test.erased;
    c.check(job.expect.outcome == pen::OUT_COMPLETE && job.pred.state.kept && members(image.open) == open &&
                members(image.invalid) == open,
            std::string("test setup: ") + test.name + ": the model keeps open " + listing(members(image.open)) +
                ", invalid " + listing(members(image.invalid)) + ", " + job.pred.record.to_string());
    monitor.watch(job);
    host.ring_doorbell();
    host.wait_all(2000000);
    check_state(env, job);
    check_recovered_set(env, job, block, before);
    decodes.push_back(&job);
    used.push_back(&block);
  }

  // RESUME of the lost parity with nothing arrived: X stays {14, 15}
  Job& decode = *decodes[1];
  Block& block = *used[1];
  uint64_t out = state_area(host);
  Job& resume = host.post(resume_descriptor(host, decode, block, {}, decode.desc.state_out, out, true), false, &block);
  c.check(resume.expect.outcome == pen::OUT_COMPLETE && resume.pred.written.empty() &&
              members(resume.pred.state.image.open) == std::vector<uint32_t>{14, 15},
          "test setup: the RESUME of lost parity writes nothing and keeps it open: " + resume.pred.record.to_string());
  run_resume(env, host, monitor, resume, block);
  check_chain(env, block, {&decode, &resume});
  env.run(16);
  check_harq_counters(env, host);
}

}  // namespace tb
