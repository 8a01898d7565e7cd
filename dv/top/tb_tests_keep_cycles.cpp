// ============================================================================
// tb_tests_keep_cycles.cpp : cycles of RESUME chains against a DECODE
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "tb_ctl.h"
#include "tb_harq.h"

namespace tb {

namespace {

constexpr double   TEAM_ERASURE = 0.47;
constexpr uint32_t TEAM_T       = 1024;
constexpr uint32_t TEAM_STRIDE  = 1040;
constexpr uint32_t ARRIVALS     = 8;

// Erasure pattern of the team code near 0.47 that ends PARTIAL within both
// capacity limits, and eight of its open parity segments. It depends on the
// seed alone, so the RESUME and the DECODE of the union use the same one.
struct TeamPattern {
  std::vector<uint8_t>  erased;
  std::vector<uint32_t> arrivals;
  uint32_t              open = 0;
};

TeamPattern team_pattern(const pen::Code& code, uint64_t seed) {
  for (uint32_t index = 0; index < 200; index++) {
    Rng rng(pattern_seed(seed, 7, index));
    TeamPattern pattern;
    pattern.erased = random_erasures(code.n, TEAM_ERASURE, rng);
    pen::BinaryStructure s = pen::binary_structure(code, pattern.erased);
    if (s.cap_erasures || s.cap_inact) continue;
    std::vector<uint32_t> parity;
    for (uint32_t v = 0; v < code.n; v++) {
      bool open = pattern.erased[v] && s.ml_state[v] != pen::VS_DETERMINED;
      pattern.open += open;
      if (open && v >= code.k) parity.push_back(v);
    }
    bool partial = false;
    for (uint32_t v = 0; v < code.k; v++) partial |= pattern.erased[v] && s.ml_state[v] != pen::VS_DETERMINED;
    if (!partial || parity.size() < ARRIVALS) continue;
    for (uint32_t i = 0; i < ARRIVALS; i++) {
      uint32_t at = rng.below(static_cast<uint32_t>(parity.size()));
      pattern.arrivals.push_back(parity[at]);
      parity.erase(parity.begin() + at);
    }
    std::sort(pattern.arrivals.begin(), pattern.arrivals.end());
    return pattern;
  }
  throw TestAbort("test setup: no PARTIAL pattern within capacity near erasure probability 0.47");
}

// A figure counts only for a job that ended as the model predicts
bool valid(const Job& job) {
  return job.done && job.record.outcome == job.expect.outcome && checker().failures() == 0;
}

void measure(const char* name, const Job& job, const std::string& extra) {
  std::printf("MEASURE %-24s cycles=%llu %s%s (make top-harq-cycles)\n", name,
              static_cast<unsigned long long>(job.record.cycles), extra.c_str(),
              valid(job) ? "" : " INVALID, job did not end as the model predicts");
}

void bring_up_measure(Env& env, Host& host, const pen::Code& code) {
  env.axi.config.write_latency = 150;
  bring_up(host);
  host.load_profile(0, code, 0, 0);
  host.wait_all();
}

}  // namespace

// DECODE with KEEP of the team code near 0.47, then a RESUME without KEEP
// with eight open parity segments arrived
TB_TEST(harq_cycles_team) {
  Checker& c = checker();
  const pen::Code& code = case_code("ira_2048_1024");
  bring_up_measure(env, host, code);
  TeamPattern pattern = team_pattern(code, args.seed);
  Blocks blocks;
  Block& block = blocks.add(host, code, TEAM_T, TEAM_STRIDE, true, pattern.erased);
  uint32_t erased = static_cast<uint32_t>(std::count(pattern.erased.begin(), pattern.erased.end(), 1));
  uint16_t slots = static_cast<uint16_t>(1 + 2 * erased + 2 * pen::INACT_MAX + 8);
  uint64_t area_a = state_area(host);
  uint64_t area_b = state_area(host);
  HarqMonitor monitor(host);

  Job& decode = host.post(keep_descriptor(host, 0, block, slots, area_a), false, &block);
  const pen::StateImage& image = decode.pred.state.image;
  c.check(decode.expect.outcome == pen::OUT_PARTIAL && decode.pred.state.kept && image.kind == pen::STATE_ELIM &&
              image.open_count == pattern.open,
          "test setup: the model keeps an ELIM image of " + std::to_string(pattern.open) + " open segments: " +
              decode.pred.record.to_string());
  for (uint32_t v : pattern.arrivals)
    c.check(image.open[v] != 0, "test setup: arrival " + std::to_string(v) + " is not open in the model's image");
  monitor.watch(decode);
  host.ring_doorbell();
  host.wait_all(40000000);
  check_state(env, decode);

  Job& resume = host.post(resume_descriptor(host, decode, block, pattern.arrivals, area_a, area_b, false), false, &block);
  monitor.watch(resume);
  ResumeSnapshot before = snapshot(env, resume, block);
  host.ring_doorbell();
  host.wait_all(40000000);
  check_resume_writes(env, resume, block, before);
  check_chain(env, block, {&decode, &resume});

  uint64_t beats = image.bytes() / pen::BEAT_BYTES;
  measure("harq_team_decode_keep", decode,
          "erased=" + std::to_string(erased) + " inactivations=" + std::to_string(decode.record.inactivations) +
              " rank=" + std::to_string(decode.record.rank) + " open=" + std::to_string(image.open_count) +
              " image_beats=" + std::to_string(beats));
  measure("harq_team_resume", resume,
          "arrivals=" + std::to_string(pattern.arrivals.size()) + " new_pivots=" +
              std::to_string(resume.record.new_pivots) + " newly_determined=" +
              std::to_string(resume.record.newly_determined) + " recovered=" + std::to_string(resume.record.recovered));
}

// DECODE without KEEP of the same block with the eight arrivals received
TB_TEST(harq_cycles_union) {
  const pen::Code& code = case_code("ira_2048_1024");
  bring_up_measure(env, host, code);
  TeamPattern pattern = team_pattern(code, args.seed);
  std::vector<uint8_t> erased = pattern.erased;
  for (uint32_t v : pattern.arrivals) erased[v] = 0;
  Blocks blocks;
  Block& block = blocks.add(host, code, TEAM_T, TEAM_STRIDE, true, erased);
  std::vector<uint8_t> before = block_image(env, block);
  Job& job = decode(host, 0, block, false, static_cast<int>(std::count(erased.begin(), erased.end(), 1) + 130));
  host.wait_all(40000000);
  check_recovered_set(env, job, block, before);
  measure("harq_team_union_decode", job,
          "erased=" + std::to_string(std::count(erased.begin(), erased.end(), 1)) + " recovered=" +
              std::to_string(job.record.recovered));
}

// RS (255, 223) with 34 erased 1 KiB segments keeps an ERASURES image, and
// a RESUME with two of them arrived decodes the other 32 as a DECODE would
TB_TEST(harq_cycles_rs) {
  (void)args;
  Checker& c = checker();
  const pen::Code& code = case_code("rs_255_223_sys");
  bring_up_measure(env, host, code);
  Blocks blocks;
  Block& block = rs_block(host, blocks, code, 1024, 1024, false, random_count(code.n, 34, env.rng));
  uint64_t area_a = state_area(host);
  uint64_t area_b = state_area(host);
  HarqMonitor monitor(host);

  Job& decode = host.post(keep_descriptor(host, 0, block, 40, area_a, true), false, &block);
  c.check(decode.expect.outcome == pen::OUT_PARTIAL && decode.pred.state.kept &&
              decode.pred.state.image.kind == pen::STATE_ERASURES && decode.pred.state.image.open_count == 34,
          "test setup: the model keeps all 34 segments open: " + decode.pred.record.to_string());
  monitor.watch(decode);
  host.ring_doorbell();
  host.wait_all(4000000);
  check_state(env, decode);

  std::vector<uint32_t> invalid;
  for (uint32_t v = 0; v < code.n; v++)
    if (decode.pred.state.image.invalid[v]) invalid.push_back(v);
  std::vector<uint32_t> arrivals = {invalid[0], invalid[17]};
  Job& resume = host.post(resume_descriptor(host, decode, block, arrivals, area_a, area_b, true), false, &block);
  c.check(resume.expect.outcome == pen::OUT_COMPLETE, "test setup: the model completes the RESUME: " +
                                                          resume.pred.record.to_string());
  monitor.watch(resume);
  ResumeSnapshot before = snapshot(env, resume, block);
  host.ring_doorbell();
  host.wait_all(4000000);
  check_state(env, resume);
  check_resume_writes(env, resume, block, before);
  check_chain(env, block, {&decode, &resume});

  measure("harq_rs_decode_keep", decode, "erased=34 image_beats=" +
                                             std::to_string(decode.pred.state.image.bytes() / pen::BEAT_BYTES));
  measure("harq_rs_resume", resume, "arrivals=2 erased=32 restored=" + std::to_string(resume.record.restored) +
                                        " image_beats=" +
                                        std::to_string(resume.pred.state.image.bytes() / pen::BEAT_BYTES));
}

}  // namespace tb
