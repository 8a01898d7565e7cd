// ============================================================================
// tb_tests_check.cpp : errors-and-erasures decoding at the top level
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <memory>

#include "pen_ram_flip.h"
#include "tb_ctl.h"

namespace tb {

namespace {

// ============================================================================
// Codes, patterns and errors
// ============================================================================

const pen::Code& peel_code() {
  static pen::Code code = make_code(SHAPE_IRA, 128, 64, 301);
  return code;
}

const pen::Code& dense_code() {
  static pen::Code code = make_code(SHAPE_TRIANGULAR, 200, 100, 302);
  return code;
}

uint32_t erased_count(const std::vector<uint8_t>& erased) {
  return static_cast<uint32_t>(std::count(erased.begin(), erased.end(), 1));
}

std::vector<uint8_t> find_erasures(const pen::Code& code, double p, Rng& rng,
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

bool all_determined(const std::vector<uint8_t>& erased, const pen::BinaryStructure& s) {
  for (uint32_t v = 0; v < erased.size(); v++)
    if (erased[v] && s.state[v] != pen::VS_DETERMINED) return false;
  return true;
}

// Full rank with at least one inactivation
std::vector<uint8_t> inact_erasures(const pen::Code& code, Rng& rng) {
  return find_erasures(code, 0.42, rng, [](const std::vector<uint8_t>& erased, const pen::BinaryStructure& s) {
    return s.inactivations > 0 && !s.cap_inact && !s.cap_erasures && all_determined(erased, s);
  }, "with inactivation and full rank");
}

// Rank below the inactivations, with determined and open sources
std::vector<uint8_t> deficient_erasures(const pen::Code& code, Rng& rng) {
  return find_erasures(code, 0.55, rng, [&code](const std::vector<uint8_t>& erased, const pen::BinaryStructure& s) {
    if (!s.inactivations || s.cap_inact || s.cap_erasures || s.rank >= s.inactivations) return false;
    uint32_t determined = 0, open = 0;
    for (uint32_t v = 0; v < code.k; v++)
      if (erased[v]) (s.state[v] == pen::VS_DETERMINED ? determined : open)++;
    return determined > 0 && open > 0;
  }, "that is rank deficient");
}

// Received segment that the data phase reads and that wants holds for
uint32_t pick_segment(const pen::ResidualInfo& info, Rng& rng, const std::function<bool(uint32_t)>& wants,
                      const std::string& what) {
  std::vector<uint32_t> candidates;
  for (uint32_t v = 0; v < info.read.size(); v++)
    if (info.read[v] && wants(v)) candidates.push_back(v);
  if (candidates.empty()) throw TestAbort("test setup: no received segment " + what);
  return candidates[rng.below(static_cast<uint32_t>(candidates.size()))];
}

uint32_t pick_locatable(const pen::Code& code, const pen::ResidualInfo& info, Rng& rng, bool source) {
  return pick_segment(info, rng, [&](uint32_t v) { return info.locatable[v] && (v < code.k) == source; },
                      source ? "source that one error would locate" : "parity that one error would locate");
}

// Every byte of the pattern changes its byte
std::vector<uint8_t> random_pattern(uint32_t bytes, Rng& rng) {
  std::vector<uint8_t> pattern(bytes);
  for (uint8_t& byte : pattern) byte = static_cast<uint8_t>(1 + rng.below(255));
  return pattern;
}

pen::SegmentError error_at(uint32_t segment, uint32_t offset, const std::vector<uint8_t>& pattern,
                           bool recompute_trailer = true) {
  pen::SegmentError error;
  error.segment = segment;
  error.offset = offset;
  error.pattern = pattern;
  error.recompute_trailer = recompute_trailer;
  return error;
}

// An error of 1 to 32 bytes inside one stripe of the payload
pen::SegmentError stripe_error(uint32_t segment, uint32_t T, uint32_t stripe, Rng& rng) {
  uint32_t first = stripe * pen::STRIPE_BYTES;
  uint32_t span = std::min<uint32_t>(pen::STRIPE_BYTES, T - first);
  uint32_t bytes = 1 + rng.below(std::min<uint32_t>(32, span));
  uint32_t offset = first + rng.below(span - bytes + 1);
  return error_at(segment, offset, random_pattern(bytes, rng));
}

// ============================================================================
// Jobs and expectations
// ============================================================================

struct Tracked {
  Job*                 job;
  const Block*         block;
  std::vector<uint8_t> before;
};

Job& check_decode(Host& host, uint32_t slot, const Block& block, const std::vector<pen::SegmentError>& errors,
                  uint8_t retry_limit, bool restore = false, bool doorbell = true) {
  pen::Descriptor desc =
      host.coding(pen::OP_DECODE, slot, block, static_cast<uint16_t>(erased_count(block.erased) + 130), restore);
  desc.check = true;
  desc.retry_limit = retry_limit;
  host.inject(desc, errors);
  return host.post(desc, doorbell, &block);
}

Tracked track(Env& env, Job& job, const Block& block) { return {&job, &block, block_image(env, block)}; }

// Model's prediction against what the test sets out to exercise
void expect_check(const Job& job, uint8_t outcome, int located, int last_located = -1) {
  Checker& c = checker();
  const pen::CheckPrediction& check = job.pred.check;
  std::string who = "test setup: job " + std::to_string(job.seq);
  if (!c.check(check.enabled, who + " is no CHECK decode to the model")) return;
  c.check(check.exact, who + ": the model's prediction holds bounds only (" + check.why + ")");
  c.check(job.expect.outcome == outcome, who + ": model predicts " + pen::outcome_name(job.expect.outcome) +
                                             ", test intends " + pen::outcome_name(outcome));
  c.check(job.expect.located == located, who + ": model locates " + std::to_string(job.expect.located) +
                                             " segments, test intends " + std::to_string(located));
  if (last_located >= 0)
    c.check(job.expect.last_located == last_located,
            who + ": model locates segment " + std::to_string(job.expect.last_located) + " last, test intends " +
                std::to_string(last_located));
}

// Written segments and the bitmap after every record
void check_tracked(Env& env, const std::vector<Tracked>& tracked) {
  for (const Tracked& t : tracked) {
    if (!t.job->bounds_only) {
      check_recovered_set(env, *t.job, *t.block, t.before);
      continue;
    }

    // bounds only: segments the job may not write are unchanged
    const Block& block = *t.block;
    const std::vector<uint32_t>& may = t.job->pred.check.may_write;
    uint32_t span = block.T + (block.trailers ? 16 : 0);
    std::vector<uint8_t> got(span);
    for (uint32_t v = 0; v < block.code->n; v++) {
      if (std::find(may.begin(), may.end(), v) != may.end()) continue;
      env.axi.memory.read_block(block.segment(v), got.data(), span);
      if (!std::equal(got.begin(), got.end(), t.before.begin() + static_cast<size_t>(v) * block.stride)) {
        checker().fail("job " + std::to_string(t.job->seq) + ": segment " + std::to_string(v) +
                       " changed although no location lets the job write it");
        break;
      }
    }
  }
}

void run_tracked(Env& env, Host& host, const std::vector<Tracked>& tracked, uint64_t cycles = 8000000) {
  host.wait_all(cycles);
  check_tracked(env, tracked);
}

// Every received segment the job reads had its trailer beat read
void check_trailers_read(Env& env, const Job& job, const Block& block) {
  uint32_t missing = 0;
  for (uint32_t v = 0; v < block.code->n; v++) {
    if (block.erased[v]) continue;
    pen::Range payload{block.segment(v), block.T};
    bool read = false;
    for (const pen::Range& range : job.pred.data_reads) read |= range.overlaps(payload);
    if (!read) continue;
    pen::Range trailer{block.segment(v) + block.T, 16};
    bool seen = false;
    for (const ReadLog& log : env.axi.reads)
      seen |= log.cycle >= job.post_cycle && trailer.overlaps({log.addr, log.beats * 16ull});
    if (!seen && missing++ < 4)
      checker().fail("job " + std::to_string(job.seq) + " never read the trailer of received segment " +
                     std::to_string(v));
  }
}

// ============================================================================
// Location of the team code
// ============================================================================

// A located parity segment of the team code in stripe 0 of four, so the
// first attempt ends after one stripe and location runs over 2,048 segments,
// about 18,000 cycles. JOB_STATUS shows when it has begun.
struct LocationCase {
  Blocks blocks;
  Block* block = nullptr;
  uint32_t segment = 0;
};

// Location works on labels whatever the segment size, so the jobs that
// place a halt, abort, reset or flip in it use short segments
constexpr uint32_t LOCATION_T = 64;

Job& location_job(Env& env, Host& host, LocationCase& setup) {
  const pen::Code& code = case_code("ira_2048_1024");
  setup.block = &setup.blocks.add(host, code, LOCATION_T, LOCATION_T, false, peelable_erasures(code, 200, env.rng));
  pen::ResidualInfo info = pen::residual_info(code, setup.block->erased);
  setup.segment = pick_locatable(code, info, env.rng, false);
  Job& job = check_decode(host, 0, *setup.block, {stripe_error(setup.segment, LOCATION_T, 0, env.rng)}, 2);
  expect_check(job, pen::OUT_COMPLETE, 1, static_cast<int>(setup.segment));
  return job;
}

void bring_up_team(Host& host) {
  bring_up(host);
  host.load_profile(0, case_code("ira_2048_1024"), 0, 0);
  host.wait_all();
}

}  // namespace

// ============================================================================
// One wrong segment
// ============================================================================

namespace {

// A wrong source without trailers, a wrong parity with its trailer made
// valid, and the same parity restored
void one_error_cases(Env& env, Host& host, const pen::Code& code, const std::vector<uint8_t>& erased, uint8_t outcome,
                     const std::function<bool(uint32_t)>& wants = nullptr) {
  Blocks blocks;
  std::vector<Tracked> tracked;
  pen::ResidualInfo info = pen::residual_info(code, erased);
  for (int variant = 0; variant < 3; variant++) {
    bool source = variant == 0;
    bool trailers = variant != 0;
    // T = 272 keeps a second stripe, of one beat
    Block& block = blocks.add(host, code, 272, trailers ? 288 : 272, trailers, erased);
    uint32_t segment = pick_segment(info, env.rng, [&](uint32_t v) {
      return info.locatable[v] && (v < code.k) == source && (!wants || wants(v));
    }, source ? "source for a located error" : "parity for a located error");
    Job& job = check_decode(host, 0, block, {stripe_error(segment, 272, env.rng.below(2), env.rng)}, 2, variant == 2);
    expect_check(job, outcome, 1, static_cast<int>(segment));
    checker().check(job.expect.attempts == 2, "test setup: model runs " + std::to_string(job.expect.attempts) +
                                                  " attempts, test intends 2");
    tracked.push_back(track(env, job, block));
  }
  run_tracked(env, host, tracked);
}

}  // namespace

TB_TEST(check_one_peel) {
  (void)args;
  noisy_memory(env);
  bring_up(host);
  host.load_profile(0, peel_code(), 0, 0);
  one_error_cases(env, host, peel_code(), peelable_erasures(peel_code(), 20, env.rng), pen::OUT_COMPLETE);
}

TB_TEST(check_one_inact) {
  (void)args;
  noisy_memory(env);
  bring_up(host);
  host.load_profile(0, dense_code(), 0, 0);
  std::vector<uint8_t> erased = inact_erasures(dense_code(), env.rng);
  one_error_cases(env, host, dense_code(), erased, pen::OUT_COMPLETE);
}

// The error sits in a segment that only residual checks with erased
// variables see
TB_TEST(check_one_deficient) {
  (void)args;
  noisy_memory(env);
  bring_up(host);
  const pen::Code& code = dense_code();
  host.load_profile(0, code, 0, 0);
  std::vector<uint8_t> erased;
  pen::ResidualInfo info;
  std::function<bool(uint32_t)> leftover_only;
  for (int tries = 0; tries < 200; tries++) {
    erased = deficient_erasures(code, env.rng);
    info = pen::residual_info(code, erased);
    leftover_only = [&code, &erased, &info](uint32_t v) {
      if (info.columns[v].empty()) return false;
      for (uint32_t row : info.columns[v]) {
        bool touched = false;
        for (uint16_t u : code.rows[info.rows[row].check]) touched |= erased[u] != 0;
        if (!touched) return false;
      }
      return true;
    };
    bool source = false, parity = false;
    for (uint32_t v = 0; v < code.n; v++)
      if (info.read[v] && info.locatable[v] && leftover_only(v)) (v < code.k ? source : parity) = true;
    if (source && parity) break;
  }
  one_error_cases(env, host, code, erased, pen::OUT_PARTIAL, leftover_only);
}

// Every residual check that sees the wrong segment also holds an erased
// segment that the block does not determine. A rule that tests only checks
// whose variables are all determined would see nothing of the error.
TB_TEST(check_deficient_open) {
  (void)args;
  noisy_memory(env);
  bring_up(host);
  const pen::Code& code = dense_code();
  host.load_profile(0, code, 0, 0);
  std::vector<uint8_t> erased;
  pen::ResidualInfo info;
  pen::BinaryStructure s;
  std::vector<uint32_t> candidates;
  for (int tries = 0; tries < 1000 && candidates.empty(); tries++) {
    erased = deficient_erasures(code, env.rng);
    s = pen::binary_structure(code, erased);
    info = pen::residual_info(code, erased);
    for (uint32_t v = 0; v < code.n; v++) {
      if (!info.read[v] || !info.locatable[v]) continue;
      bool open_only = true;
      for (uint32_t row : info.columns[v]) {
        bool open = false;
        for (uint16_t u : code.rows[info.rows[row].check]) open |= erased[u] && s.state[u] != pen::VS_DETERMINED;
        open_only &= open;
      }
      if (open_only) candidates.push_back(v);
    }
  }
  if (candidates.empty()) throw TestAbort("test setup: no segment seen only by checks with undetermined variables");

  Blocks blocks;
  std::vector<Tracked> tracked;
  for (int trailers = 0; trailers < 2; trailers++) {
    uint32_t segment = candidates[env.rng.below(static_cast<uint32_t>(candidates.size()))];
    Block& block = blocks.add(host, code, 272, trailers ? 288 : 272, trailers, erased);
    Job& job = check_decode(host, 0, block, {stripe_error(segment, 272, env.rng.below(2), env.rng)}, 2);
    checker().note("job " + std::to_string(job.seq) + ": segment " + std::to_string(segment) + " wrong, seen by " +
                   std::to_string(info.columns[segment].size()) + " residual checks, rank " + std::to_string(s.rank) +
                   " of " + std::to_string(s.inactivations) + " inactivations");
    expect_check(job, pen::OUT_PARTIAL, 1, static_cast<int>(segment));
    tracked.push_back(track(env, job, block));
  }
  run_tracked(env, host, tracked);
}

// ============================================================================
// Review cases
// ============================================================================

// Sources 0, 1 and 2 erased: a leftover row reduced to zero alone sees an
// error in source 3, which four segments share, so nothing is located
TB_TEST(check_ee1) {
  (void)args;
  bring_up(host);
  const pen::Code& code = case_code("ee1_32_16");
  host.load_profile(0, code, 0, 0);
  Blocks blocks;
  std::vector<uint8_t> erased(code.n, 0);
  erased[0] = erased[1] = erased[2] = 1;
  pen::BinaryStructure s = pen::binary_structure(code, erased);
  checker().check(s.inactivations == 1 && s.rank == 0, "test setup: model gives " + std::to_string(s.inactivations) +
                                                           " inactivations and rank " + std::to_string(s.rank));
  pen::ResidualInfo info = pen::residual_info(code, erased);
  checker().check(info.detectable[3] && !info.locatable[3], "test setup: source 3 is not seen and shared");

  std::vector<Tracked> tracked;
  for (uint8_t limit : {0, 2}) {
    Block& block = blocks.add(host, code, 256, 256, false, erased);
    Job& job = check_decode(host, 0, block, {stripe_error(3, 256, 0, env.rng)}, limit);
    expect_check(job, pen::OUT_ERRORS_DETECTED, 0);
    tracked.push_back(track(env, job, block));
  }

  // a source of the other checks is located
  Block& block = blocks.add(host, code, 256, 272, true, erased);
  Job& job = check_decode(host, 0, block, {stripe_error(5, 256, 0, env.rng)}, 2);
  expect_check(job, pen::OUT_PARTIAL, 1, 5);
  tracked.push_back(track(env, job, block));
  run_tracked(env, host, tracked);
}

// Source 0 inactive: parities 19 and 20 have the same column of H', so an
// error in either is detected and neither is located
TB_TEST(check_ee2) {
  (void)args;
  bring_up(host);
  const pen::Code& code = case_code("ee2_32_16");
  host.load_profile(0, code, 0, 0);
  Blocks blocks;
  std::vector<uint8_t> erased(code.n, 0);
  erased[0] = erased[1] = erased[2] = 1;
  pen::BinaryStructure s = pen::binary_structure(code, erased);
  checker().check(s.inactivations == 1 && s.rank == 1, "test setup: model gives " + std::to_string(s.inactivations) +
                                                           " inactivations and rank " + std::to_string(s.rank));
  pen::ResidualInfo info = pen::residual_info(code, erased);
  checker().check(info.twin[19] == 20 && info.twin[16] == 17,
                  "test setup: parity 19 and 20, and parity 16 and 17, do not share their columns of H'");

  std::vector<Tracked> tracked;
  for (uint32_t segment : {19u, 20u, 16u}) {
    Block& block = blocks.add(host, code, 256, 256, false, erased);
    Job& job = check_decode(host, 0, block, {stripe_error(segment, 256, 0, env.rng)}, 3);
    expect_check(job, pen::OUT_ERRORS_DETECTED, 0);
    tracked.push_back(track(env, job, block));
  }
  Block& block = blocks.add(host, code, 256, 272, true, erased);
  Job& job = check_decode(host, 0, block, {stripe_error(5, 256, 0, env.rng)}, 2);
  expect_check(job, pen::OUT_COMPLETE, 1, 5);
  tracked.push_back(track(env, job, block));
  run_tracked(env, host, tracked);
}

// ============================================================================
// Where the error lies
// ============================================================================

TB_TEST(check_one_stripe) {
  (void)args;
  noisy_memory(env);
  bring_up(host);
  const pen::Code& code = peel_code();
  host.load_profile(0, code, 0, 0);
  Blocks blocks;
  std::vector<uint8_t> erased = peelable_erasures(code, 16, env.rng);
  pen::ResidualInfo info = pen::residual_info(code, erased);
  Block& block = blocks.add(host, code, 1024, 1024, false, erased);
  uint32_t segment = pick_locatable(code, info, env.rng, true);
  Job& job = check_decode(host, 0, block, {stripe_error(segment, 1024, 2, env.rng)}, 1);
  expect_check(job, pen::OUT_COMPLETE, 1, static_cast<int>(segment));
  checker().check(!job.pred.check.attempts.empty() && job.pred.check.attempts[0].failing_stripe == 2,
                  "test setup: the model's first attempt does not fail in stripe 2");
  run_tracked(env, host, {track(env, job, block)});
}

TB_TEST(check_one_byte) {
  (void)args;
  noisy_memory(env);
  bring_up(host);
  const pen::Code& code = peel_code();
  host.load_profile(0, code, 0, 0);
  Blocks blocks;
  std::vector<Tracked> tracked;
  for (int trailers = 0; trailers < 2; trailers++) {
    std::vector<uint8_t> erased = peelable_erasures(code, 16, env.rng);
    pen::ResidualInfo info = pen::residual_info(code, erased);
    Block& block = blocks.add(host, code, 64, trailers ? 80 : 64, trailers, erased);
    uint32_t segment = pick_locatable(code, info, env.rng, trailers == 0);
    Job& job = check_decode(host, 0, block, {error_at(segment, env.rng.below(64), random_pattern(1, env.rng))}, 1);
    expect_check(job, pen::OUT_COMPLETE, 1, static_cast<int>(segment));
    tracked.push_back(track(env, job, block));
  }
  run_tracked(env, host, tracked);
}

// T = 272: the last stripe holds one beat
TB_TEST(check_short_last_stripe) {
  (void)args;
  noisy_memory(env);
  bring_up(host);
  const pen::Code& code = peel_code();
  host.load_profile(0, code, 0, 0);
  Blocks blocks;
  std::vector<Tracked> tracked;
  for (int trailers = 0; trailers < 2; trailers++) {
    std::vector<uint8_t> erased = peelable_erasures(code, 16, env.rng);
    pen::ResidualInfo info = pen::residual_info(code, erased);
    Block& block = blocks.add(host, code, 272, trailers ? 288 : 272, trailers, erased);
    uint32_t segment = pick_locatable(code, info, env.rng, trailers == 0);
    Job& job = check_decode(host, 0, block, {stripe_error(segment, 272, 1, env.rng)}, 1);
    expect_check(job, pen::OUT_COMPLETE, 1, static_cast<int>(segment));
    checker().check(!job.pred.check.attempts.empty() && job.pred.check.attempts[0].failing_stripe == 1,
                    "test setup: the model's first attempt does not fail in the last stripe");
    tracked.push_back(track(env, job, block));
  }
  run_tracked(env, host, tracked);
}

// ============================================================================
// Two wrong segments
// ============================================================================

namespace {

struct TwoErrors {
  std::vector<uint8_t> erased;
  uint32_t first = 0;
  uint32_t second = 0;
};

TwoErrors two_locatable(const pen::Code& code, Rng& rng) {
  TwoErrors setup;
  setup.erased = peelable_erasures(code, 16, rng);
  pen::ResidualInfo info = pen::residual_info(code, setup.erased);
  setup.first = pick_segment(info, rng, [&](uint32_t v) { return info.locatable[v] != 0; }, "for a first error");
  setup.second = pick_segment(info, rng, [&](uint32_t v) { return info.locatable[v] && v != setup.first; },
                              "for a second error");
  return setup;
}

}  // namespace

// Identical error bytes at the same offsets: the failing set is the XOR of
// the two columns whatever the engine's pivots
TB_TEST(check_two_same) {
  (void)args;
  noisy_memory(env);
  bring_up(host);
  const pen::Code& code = peel_code();
  host.load_profile(0, code, 0, 0);
  Blocks blocks;
  std::vector<Tracked> tracked;
  for (int round = 0; round < 3; round++) {
    TwoErrors setup = two_locatable(code, env.rng);
    Block& block = blocks.add(host, code, 64, 64, false, setup.erased);
    pen::SegmentError error = stripe_error(setup.first, 64, 0, env.rng);
    pen::SegmentError twin = error;
    twin.segment = setup.second;
    Job& job = check_decode(host, 0, block, {error, twin}, 3);
    checker().check(job.pred.check.exact, "test setup: model gives bounds only for identical errors (" +
                                              job.pred.check.why + ")");
    tracked.push_back(track(env, job, block));
  }
  run_tracked(env, host, tracked);
}

// Retry limit 0: the failing check ends the job before any location
TB_TEST(check_two_limit0) {
  (void)args;
  noisy_memory(env);
  bring_up(host);
  const pen::Code& code = peel_code();
  host.load_profile(0, code, 0, 0);
  Blocks blocks;
  TwoErrors setup = two_locatable(code, env.rng);
  Block& block = blocks.add(host, code, 512, 528, true, setup.erased);
  Job& job = check_decode(host, 0, block, {stripe_error(setup.first, 512, 0, env.rng),
                                           stripe_error(setup.second, 512, 0, env.rng)}, 0);
  expect_check(job, pen::OUT_ERRORS_DETECTED, 0);
  run_tracked(env, host, {track(env, job, block)});
}

// Different values in one stripe: the failing checks depend on the engine's
// pivots, so only the model's bounds are held
TB_TEST(check_two_mixed) {
  (void)args;
  noisy_memory(env);
  bring_up(host);
  const pen::Code& code = dense_code();
  host.load_profile(0, code, 0, 0);
  Blocks blocks;
  std::vector<Tracked> tracked;
  for (int round = 0; round < 4; round++) {
    std::vector<uint8_t> erased = round < 2 ? peelable_erasures(code, 30, env.rng) : inact_erasures(code, env.rng);
    pen::ResidualInfo info = pen::residual_info(code, erased);
    uint32_t first = pick_segment(info, env.rng, [&](uint32_t v) { return info.detectable[v] != 0; }, "seen");
    uint32_t second = pick_segment(info, env.rng, [&](uint32_t v) { return info.detectable[v] && v != first; }, "seen");
    Block& block = blocks.add(host, code, 64, 80, round % 2 == 1, erased);
    Job& job = check_decode(host, 0, block, {stripe_error(first, 64, 0, env.rng), stripe_error(second, 64, 0, env.rng)},
                            static_cast<uint8_t>(1 + round));
    tracked.push_back(track(env, job, block));
  }
  run_tracked(env, host, tracked);
}

// Errors in different stripes are located one at a time
TB_TEST(check_two_stripes) {
  (void)args;
  noisy_memory(env);
  bring_up(host);
  const pen::Code& code = peel_code();
  host.load_profile(0, code, 0, 0);
  Blocks blocks;
  TwoErrors setup = two_locatable(code, env.rng);
  std::vector<uint8_t> after = setup.erased;
  after[setup.first] = 1;
  if (!pen::residual_info(code, after).locatable[setup.second])
    throw TestAbort("test setup: the second error is not located once the first is erased");
  // stripe 2 holds one beat
  Block& block = blocks.add(host, code, 528, 528, false, setup.erased);
  Job& job = check_decode(host, 0, block, {stripe_error(setup.first, 528, 0, env.rng),
                                           stripe_error(setup.second, 528, 2, env.rng)}, 2);
  expect_check(job, pen::OUT_COMPLETE, 2, static_cast<int>(setup.second));
  run_tracked(env, host, {track(env, job, block)});
}

// ============================================================================
// Beside a CRC failure, and at the retry limit
// ============================================================================

// Segment 9 fails its CRC and segment 7 is wrong with a valid trailer, both
// in stripe 0 of two. Every trailer is compared before location, so 9 is
// erased first and 7 is then located.
TB_TEST(check_ee4) {
  (void)args;
  bring_up(host);
  const pen::Code& code = peel_code();
  host.load_profile(0, code, 0, 0);
  Blocks blocks;
  std::vector<uint8_t> erased;
  for (int tries = 0;; tries++) {
    if (tries == 400) throw TestAbort("test setup: no pattern that reads 7 and 9 and locates 7 once 9 is erased");
    erased = peelable_erasures(code, 16, env.rng);
    if (erased[7] || erased[9]) continue;
    pen::ResidualInfo first = pen::residual_info(code, erased);
    std::vector<uint8_t> later = erased;
    later[9] = 1;
    pen::ResidualInfo second = pen::residual_info(code, later);
    if (first.read[7] && first.read[9] && second.locatable[7]) break;
  }

  std::vector<Tracked> tracked;
  for (uint8_t limit : {2, 0}) {
    Block& block = blocks.add(host, code, 512, 528, true, erased);
    pen::SegmentError detected = stripe_error(9, 512, 0, env.rng);
    detected.recompute_trailer = false;
    Job& job = check_decode(host, 0, block, {detected, stripe_error(7, 512, 0, env.rng)}, limit);
    if (limit) {
      expect_check(job, pen::OUT_COMPLETE, 1, 7);
      checker().check(job.expect.crc_failures == 1 && job.expect.attempts == 3,
                      "test setup: model gives " + std::to_string(job.expect.crc_failures) + " CRC failures in " +
                          std::to_string(job.expect.attempts) + " attempts, test intends 1 in 3");
    } else {
      expect_check(job, pen::OUT_CRC_ERROR, 0);
    }
    tracked.push_back(track(env, job, block));
    host.wait_all();
    check_trailers_read(env, job, block);
  }
  check_tracked(env, tracked);
}

// Without trailers the attempt stops after the failing stripe. pen_sched
// may finish the stripe it is issuing when the failure is seen, which is
// at most the next one, because it runs less than one stripe's program
// ahead of the engine. No stripe after that may be read.
TB_TEST(check_early_end_reads) {
  (void)args;
  noisy_memory(env);
  bring_up(host);
  const pen::Code& code = peel_code();
  host.load_profile(0, code, 0, 0);
  Blocks blocks;
  Checker& c = checker();
  for (uint32_t failing : {0u, 5u, 14u}) {
    std::vector<uint8_t> erased = peelable_erasures(code, 16, env.rng);
    pen::ResidualInfo info = pen::residual_info(code, erased);
    Block& block = blocks.add(host, code, 4096, 4096, false, erased);
    uint32_t segment = pick_locatable(code, info, env.rng, failing != 5);
    Job& job = check_decode(host, 0, block, {stripe_error(segment, 4096, failing, env.rng)}, 0);
    expect_check(job, pen::OUT_ERRORS_DETECTED, 0);
    c.check(!job.pred.check.attempts.empty() &&
                job.pred.check.attempts[0].failing_stripe == static_cast<int32_t>(failing),
            "test setup: the model's attempt does not fail in stripe " + std::to_string(failing));
    std::vector<uint8_t> before = block_image(env, block);
    host.wait_all();
    check_recovered_set(env, job, block, before);

    uint32_t late = 0;
    for (const ReadLog& log : env.axi.reads) {
      if (log.cycle < job.post_cycle || log.cycle > job.done_cycle) continue;
      for (uint32_t b = 0; b < log.beats; b++) {
        uint64_t at = log.addr + 16ull * b;
        if (at < block.base || at >= block.base + block.bytes()) continue;
        late += ((at - block.base) % block.stride) / pen::STRIPE_BYTES > failing + 1;
      }
    }
    c.check(late == 0, "job " + std::to_string(job.seq) + " failing in stripe " + std::to_string(failing) + " read " +
                           std::to_string(late) + " beats of later stripes than the next one");
  }
}

// A located error at retry limit 0 ends the job without location
TB_TEST(check_located_limit0) {
  (void)args;
  noisy_memory(env);
  bring_up(host);
  const pen::Code& code = peel_code();
  host.load_profile(0, code, 0, 0);
  Blocks blocks;
  std::vector<uint8_t> erased = peelable_erasures(code, 16, env.rng);
  pen::ResidualInfo info = pen::residual_info(code, erased);
  Block& block = blocks.add(host, code, 256, 256, false, erased);
  Job& job = check_decode(host, 0, block, {stripe_error(pick_locatable(code, info, env.rng, true), 256, 0, env.rng)}, 0);
  expect_check(job, pen::OUT_ERRORS_DETECTED, 0);
  checker().check(job.expect.attempts == 1, "test setup: model runs more than one attempt at retry limit 0");
  run_tracked(env, host, {track(env, job, block)});
}

// ============================================================================
// Jobs that have a data phase only because of CHECK
// ============================================================================

// No erasures: every check is residual and every segment is read
TB_TEST(check_no_erasures) {
  (void)args;
  noisy_memory(env);
  bring_up(host);
  const pen::Code& code = peel_code();
  host.load_profile(0, code, 0, 0);
  Blocks blocks;
  std::vector<uint8_t> none(code.n, 0);
  pen::ResidualInfo info = pen::residual_info(code, none);
  checker().check(info.count == code.m, "test setup: model gives " + std::to_string(info.count) +
                                            " residual checks with no erasures");
  std::vector<Tracked> tracked;

  Block& clean = blocks.add(host, code, 64, 80, true, none);
  Job& job = check_decode(host, 0, clean, {}, 2);
  expect_check(job, pen::OUT_COMPLETE, 0);
  checker().check(job.expect.residual == code.m, "test setup: model's residual count is not m");
  tracked.push_back(track(env, job, clean));
  host.wait_all();
  for (uint32_t v = 0; v < code.n; v++)
    checker().check(reads_after(env, segment_range(clean, v), job.post_cycle) > 0,
                    "segment " + std::to_string(v) + " was not read by a CHECK job without erasures");

  for (int parity = 0; parity < 2; parity++) {
    Block& block = blocks.add(host, code, 64, 64, false, none);
    uint32_t segment = pick_locatable(code, info, env.rng, parity == 0);
    Job& located = check_decode(host, 0, block, {stripe_error(segment, 64, 0, env.rng)}, 1);
    expect_check(located, pen::OUT_COMPLETE, 1, static_cast<int>(segment));
    tracked.push_back(track(env, located, block));
  }
  run_tracked(env, host, tracked);
}

// Parity lost without RESTORE_PARITY: the data phase still runs
TB_TEST(check_parity_only) {
  (void)args;
  noisy_memory(env);
  bring_up(host);
  const pen::Code& code = peel_code();
  host.load_profile(0, code, 0, 0);
  Blocks blocks;
  std::vector<uint8_t> erased(code.n, 0);
  for (uint32_t count = 0; count < 12;) {
    uint32_t v = code.k + env.rng.below(code.m);
    if (!erased[v]) erased[v] = 1, count++;
  }
  pen::ResidualInfo info = pen::residual_info(code, erased);
  std::vector<Tracked> tracked;
  for (int trailers = 0; trailers < 2; trailers++) {
    Block& block = blocks.add(host, code, 256, trailers ? 272 : 256, trailers, erased);
    uint32_t segment = pick_locatable(code, info, env.rng, true);
    Job& job = check_decode(host, 0, block, {stripe_error(segment, 256, 0, env.rng)}, 1);
    expect_check(job, pen::OUT_COMPLETE, 1, static_cast<int>(segment));
    checker().check(job.expect.recovered == 1, "test setup: the located source is not the one segment written");
    tracked.push_back(track(env, job, block));
  }
  run_tracked(env, host, tracked);
}

// Nothing is determined, yet residual checks remain and locate the error
TB_TEST(check_nothing_determined) {
  (void)args;
  bring_up(host);
  const pen::Code& code = peel_code();
  host.load_profile(0, code, 0, 0);
  Blocks blocks;
  std::vector<uint8_t> erased;
  pen::ResidualInfo info;
  for (int tries = 0;; tries++) {
    if (tries == 50) throw TestAbort("test setup: no pattern that determines nothing and leaves a located error");
    erased = find_erasures(code, 0.6, env.rng, [](const std::vector<uint8_t>& flags, const pen::BinaryStructure& s) {
      for (uint32_t v = 0; v < flags.size(); v++)
        if (flags[v] && s.state[v] == pen::VS_DETERMINED) return false;
      return s.ml_rank < s.erased_count;
    }, "that determines nothing");
    info = pen::residual_info(code, erased);
    bool any = false;
    for (uint32_t v = 0; v < code.n; v++) any |= info.read[v] && info.locatable[v];
    if (info.count > 0 && any) break;
  }
  Block& block = blocks.add(host, code, 256, 272, true, erased);
  uint32_t segment = pick_segment(info, env.rng, [&](uint32_t v) { return info.locatable[v] != 0; }, "located");
  Job& job = check_decode(host, 0, block, {stripe_error(segment, 256, 0, env.rng)}, 1);
  expect_check(job, pen::OUT_PARTIAL, 1, static_cast<int>(segment));
  run_tracked(env, host, {track(env, job, block)});
}

// ============================================================================
// Errors that CHECK cannot see
// ============================================================================

// Every parity erased and restored leaves no residual check, so a wrong
// source is decoded into the parity. Then a pattern with residual checks in
// which the wrong segment still has a zero column.
TB_TEST(check_unseen) {
  (void)args;
  bring_up(host);
  const pen::Code& code = peel_code();
  host.load_profile(0, code, 0, 0);
  Blocks blocks;
  Checker& c = checker();
  std::vector<Tracked> tracked;

  std::vector<uint8_t> parity = parity_erased(code);
  pen::ResidualInfo none = pen::residual_info(code, parity);
  c.check(none.count == 0, "test setup: erasing every parity leaves " + std::to_string(none.count) + " residual checks");
  Block& block = blocks.add(host, code, 256, 272, true, parity);
  uint32_t segment = pick_segment(none, env.rng, [&](uint32_t v) { return v < code.k; }, "source");
  Job& job = check_decode(host, 0, block, {stripe_error(segment, 256, 0, env.rng)}, 2, true);
  expect_check(job, pen::OUT_COMPLETE, 0);
  c.check(!job.wrong_allowed.empty(), "test setup: the model writes no wrong parity from the unseen error");
  tracked.push_back(track(env, job, block));

  std::vector<uint8_t> erased;
  pen::ResidualInfo info;
  for (int tries = 0;; tries++) {
    if (tries == 400) throw TestAbort("test setup: no pattern with a read segment that no residual check sees");
    erased = find_erasures(code, 0.45, env.rng, [](const std::vector<uint8_t>& flags, const pen::BinaryStructure& s) {
      return all_determined(flags, s) && !s.cap_inact && s.ml_rank < 64;
    }, "of full rank");
    info = pen::residual_info(code, erased);
    bool any = false;
    for (uint32_t v = 0; v < code.n; v++) any |= info.read[v] && !info.detectable[v];
    if (info.count > 0 && any) break;
  }
  Block& other = blocks.add(host, code, 256, 256, false, erased);
  uint32_t unseen = pick_segment(info, env.rng, [&](uint32_t v) { return !info.detectable[v]; }, "unseen");
  Job& second = check_decode(host, 0, other, {stripe_error(unseen, 256, 0, env.rng)}, 2);
  expect_check(second, pen::OUT_COMPLETE, 0);
  c.check(!second.wrong_allowed.empty(), "test setup: the model writes nothing wrong from the unseen error");
  tracked.push_back(track(env, second, other));
  run_tracked(env, host, tracked);
}

// ============================================================================
// Capacity flags
// ============================================================================

TB_TEST(check_cap_inact) {
  (void)args;
  bring_up(host);
  const pen::Code& code = case_code("inact_cap_448_256");
  host.load_profile(0, code, 0, 0);
  Blocks blocks;
  std::vector<uint8_t> erased(code.n, 0);
  for (uint32_t v = 0; v < 137; v++) erased[v] = 1;
  for (uint32_t v = 240; v < 248; v++) erased[v] = 1;
  pen::ResidualInfo info = pen::residual_info(code, erased);
  checker().check(info.capacity, "test setup: the model does not apply the capacity rule to 129 inactivations");
  std::vector<Tracked> tracked;
  Block& block = blocks.add(host, code, 32, 48, true, erased);
  uint32_t segment = pick_segment(info, env.rng, [&](uint32_t v) { return info.locatable[v] != 0; }, "located");
  Job& job = check_decode(host, 0, block, {stripe_error(segment, 32, 0, env.rng)}, 2);
  expect_check(job, pen::OUT_PARTIAL, 1, static_cast<int>(segment));
  checker().check(job.expect.cap_inact, "test setup: the model gives no CAP_INACT");
  tracked.push_back(track(env, job, block));
  run_tracked(env, host, tracked, 40000000);
}

TB_TEST(check_cap_erasures) {
  (void)args;
  bring_up(host);
  const pen::Code& code = case_code("ira_4400_200");
  host.load_profile(0, code, 0, 0);
  Blocks blocks;
  std::vector<uint8_t> erased(code.n, 0);
  for (uint32_t v = 0; v < code.k; v++) erased[v] = v % 5 == 0;
  for (uint32_t v = code.k; v < code.n; v++) erased[v] = v % 100 != 0;
  pen::ResidualInfo info = pen::residual_info(code, erased);
  checker().check(info.capacity, "test setup: the model does not apply the capacity rule beyond 4,096 erasures");
  Block& block = blocks.add(host, code, 16, 32, true, erased);
  uint32_t segment = pick_segment(info, env.rng, [&](uint32_t v) { return info.locatable[v] != 0; }, "located");
  Job& job = check_decode(host, 0, block, {error_at(segment, env.rng.below(16), random_pattern(1, env.rng))}, 2, true);
  expect_check(job, pen::OUT_PARTIAL, 1, static_cast<int>(segment));
  checker().check(job.expect.cap_erasures, "test setup: the model gives no CAP_ERASURES");
  run_tracked(env, host, {track(env, job, block)}, 80000000);
}

// ============================================================================
// Descriptor rules
// ============================================================================

TB_TEST(check_bad_descriptor) {
  (void)args;
  bring_up(host);
  Blocks blocks;
  const pen::Code& code = peel_code();
  const pen::Code& rs = case_code("rs_15_11_sys");
  host.load_profile(0, code, 0, 0);
  host.load_profile(1, rs, 16384, 0);
  host.wait_all();
  Checker& c = checker();

  Block& block = blocks.add(host, code, 256, 256, false, parity_erased(code));
  pen::Descriptor desc = host.coding(pen::OP_ENCODE, 0, block, 200);
  desc.check = true;
  Job& encode_job = host.post(desc, true, &block);
  expect_outcome(encode_job, pen::OUT_BAD_DESCRIPTOR);

  // a DECODE with CHECK on an RS slot runs, and writes its bitmap
  Block& rs_block_data = rs_block(host, blocks, rs, 256, 256, false, random_count(rs.n, 2, env.rng));
  pen::Descriptor rs_desc = host.coding(pen::OP_DECODE, 1, rs_block_data, 8);
  rs_desc.check = true;
  Job& rs_job = host.post(rs_desc, true, &rs_block_data);
  expect_outcome(rs_job, pen::OUT_COMPLETE);
  c.check(rs_job.pred.has_bitmap, "test setup: the model writes no bitmap for a CHECK decode of an RS slot");
  std::vector<uint8_t> rs_before = block_image(env, rs_block_data);

  // a job after both still runs
  Block& next = blocks.add(host, code, 256, 256, false, peelable_erasures(code, 10, env.rng));
  expect_check(check_decode(host, 0, next, {}, 1), pen::OUT_COMPLETE, 0);
  host.wait_all();
  c.check(host.segment_reads(block) == 0, "the ENCODE with CHECK read its block");
  c.check(host.segment_reads(rs_block_data) > 0, "the RS DECODE with CHECK did not read its block");
  check_recovered_set(env, rs_job, rs_block_data, rs_before);
}

// ============================================================================
// ABORT and reset in CHECK phases
// ============================================================================

// No erasures: the whole data phase is the residual check sums
TB_TEST(check_abort_check_pass) {
  (void)args;
  bring_up(host);
  Blocks blocks;
  static pen::Code code = make_code(SHAPE_IRA, 200, 100, 303);
  host.load_profile(0, code, 0, 0);
  host.wait_all();
  Block& block = blocks.add(host, code, 4096, 4112, true, std::vector<uint8_t>(code.n, 0));
  Job& target = check_decode(host, 0, block, {}, 1);
  expect_check(target, pen::OUT_COMPLETE, 0);
  std::vector<uint8_t> before = block_image(env, block);
  wait_until(env, host, [&] { return env.axi.reads_outstanding() == 16; }, 2000000, "16 reads in flight");
  pen::Descriptor abort;
  abort.opcode = pen::OP_ABORT;
  abort.target_seq = target.seq;
  expect_outcome(host.post(abort, true), pen::OUT_COMPLETE);
  stop_expected(target, pen::OUT_ABORTED);
  host.wait_all();
  checker().check(block_image(env, block) == before, "the aborted CHECK job changed its block");

  Block& next = blocks.add(host, code, 256, 256, false, peelable_erasures(code, 20, env.rng));
  pen::ResidualInfo info = pen::residual_info(code, next.erased);
  uint32_t segment = pick_locatable(code, info, env.rng, true);
  Job& after = check_decode(host, 0, next, {stripe_error(segment, 256, 0, env.rng)}, 1);
  expect_check(after, pen::OUT_COMPLETE, 1, static_cast<int>(segment));
  run_tracked(env, host, {track(env, after, next)});
}

TB_TEST(check_abort_location) {
  (void)args;
  bring_up_team(host);
  LocationCase setup;
  Job& target = location_job(env, host, setup);
  std::vector<uint8_t> before = block_image(env, *setup.block);
  uint64_t quiet = wait_phase(env, host, target, PHASE_LOCATION, 0, 4000000).cycle - 1;
  pen::Descriptor abort;
  abort.opcode = pen::OP_ABORT;
  abort.target_seq = target.seq;
  expect_outcome(host.post(abort, true), pen::OUT_COMPLETE);
  stop_expected(target, pen::OUT_ABORTED);
  host.wait_all();
  Checker& c = checker();
  c.check(target.record.outcome == pen::OUT_ABORTED, "target did not end ABORTED");
  c.check(reads_after(env, block_range(*setup.block), quiet) == 0, "the aborted job read its block after location");
  c.check(block_image(env, *setup.block) == before, "the aborted CHECK job changed its block");

  // the next CHECK job locates as usual
  Job& after = location_job(env, host, setup);
  run_tracked(env, host, {track(env, after, *setup.block)});
}

TB_TEST(check_reset_location) {
  (void)args;
  bring_up_team(host);
  LocationCase setup;
  Job& target = location_job(env, host, setup);
  wait_phase(env, host, target, PHASE_LOCATION, 0, 4000000);
  env.run(env.rng.below(4000));
  Checker& c = checker();
  c.check(read_job_status(env).shows(target, PHASE_LOCATION, 0), "test setup: the job left location before the reset");
  env.reset(3 + env.rng.below(5));
  host.after_reset();

  env.apb_first_cycle = true;
  c.check(env.apb_read(R_ID) == 0x50454E46, "ID wrong in the first cycle after reset");
  c.check(env.apb_read(R_STATUS) == 0x2, "STATUS not at its reset value after reset");
  c.check(env.apb_read(R_JOB_STATUS) == 0, "JOB_STATUS not cleared by reset");
  c.check(env.apb_read(R_STAT_LOCATED) == 0, "STAT_LOCATED not cleared by reset");
  env.axi.memory.write_block(host.sq_base, std::vector<uint8_t>(64 * 64, 0));
  bring_up(host, 6, 6, 0x300000);
  host.load_profile(0, case_code("ira_2048_1024"), 0, 0);
  Job& after = location_job(env, host, setup);
  run_tracked(env, host, {track(env, after, *setup.block)});
  c.check(after.seq == 1, "sequence numbers did not restart at 0 after reset");
}

// ============================================================================
// Ring error in location and in the commit
// ============================================================================

namespace {

enum HaltPoint { HALT_LOCATION, HALT_COMMIT };

uint32_t bitmap_reads(const Env& env, const Job& job) {
  uint32_t count = 0;
  for (const ReadLog& read : env.axi.reads)
    count += read.cycle >= job.post_cycle && read.addr == job.desc.erasure_addr;
  return count;
}

// A reload of slot 1 is posted ahead of the CHECK job, and the response to
// its record write is held while the CHECK job runs. The response is let go
// with SLVERR once the job is in its location phase, or once its commit has
// started, so that the engine halts with the job in that phase. The job ends
// without a record, writes nothing after the halt, and a fresh CHECK job
// locates after recovery.
void halt_check(Env& env, Host& host, HaltPoint point) {
  Checker& c = checker();
  bring_up_team(host);
  host.load_profile(1, small_ldpc(), 40000, 20000);
  host.wait_all();

  const uint32_t entry = host.records_seen % host.cq_entries();
  const pen::Range record{host.cq_base + entry * pen::RECORD_BYTES, 16};
  ErrorRule rule;
  rule.write = true;
  rule.range = record;
  rule.count = 1;
  env.axi.errors.push_back(rule);
  env.axi.b_hold = record;

  LocationCase setup;
  Job& reload = host.load_profile(1, small_ldpc(), 40000, 20000, false);
  Job* job = nullptr;
  if (point == HALT_LOCATION) {
    job = &location_job(env, host, setup);
  } else {
    const pen::Code& code = case_code("ira_2048_1024");
    setup.block = &setup.blocks.add(host, code, LOCATION_T, LOCATION_T, false, peelable_erasures(code, 200, env.rng));
    job = &check_decode(host, 0, *setup.block, {}, 2);
    expect_check(*job, pen::OUT_COMPLETE, 0);
  }
  const Block& block = *setup.block;
  std::vector<uint8_t> before = block_image(env, block);
  wait_until(env, host, [&] { return write_outstanding(env, record) || job->done; }, 400000, "the reload's record write");

  if (point == HALT_LOCATION) {
    wait_phase(env, host, *job, PHASE_LOCATION, 0, 4000000);
  } else {
    wait_until(env, host, [&] { return write_outstanding(env, block_range(block)) || job->done; }, 4000000,
               "the commit");
  }
  c.check(!job->done, "test setup: the CHECK job completed while the record response was held");
  c.check((env.apb_read(R_STATUS) & STATUS_RING_ERROR) == 0, "STATUS.RING_ERROR set while the response was held");

  reload.discarded = true;
  job->discarded = true;
  env.axi.b_hold = {};
  env.run(500);
  c.check(env.axi.errors.back().injected == 1, "the record write error was not injected");
  c.check((env.apb_read(R_STATUS) & STATUS_RING_ERROR) != 0, "STATUS.RING_ERROR not set after a record write error");
  c.check((env.apb_read(R_IRQ_STATUS) & IRQ_RING_ERROR) != 0, "IRQ_STATUS.RING_ERROR not set");
  c.check((env.apb_read(R_CQ_HEAD) & 0xFFF) == entry, "CQ_HEAD moved past the failed record");

  // Recovery of the rules of the interface specification, section 7
  host.enable(false);
  wait_until(env, host, [&] { return (env.apb_read(R_STATUS) & STATUS_IDLE) != 0; }, 400000, "idle");
  host.enable(true);
  env.apb_write(R_IRQ_STATUS, IRQ_RING_ERROR);
  c.check((env.apb_read(R_STATUS) & STATUS_RING_ERROR) == 0, "RING_ERROR not cleared by disable and enable");
  host.forget_entry(entry);
  env.axi.errors.clear();

  c.check(!job->done, "the CHECK job in progress at the ring error wrote a record");
  c.check(bitmap_reads(env, *job) == 1, "the CHECK job started a second attempt after the ring error");
  if (point == HALT_LOCATION)
    c.check(block_image(env, block) == before, "the CHECK job halted in location changed its block");

  Job& after = location_job(env, host, setup);
  run_tracked(env, host, {track(env, after, *setup.block)});
  c.check(after.seq == job->seq + 1, "sequence numbers not consecutive across the ring error");
}

}  // namespace

TB_TEST(check_halt_location) { (void)args; halt_check(env, host, HALT_LOCATION); }
TB_TEST(check_halt_commit) { (void)args; halt_check(env, host, HALT_COMMIT); }

// ============================================================================
// Check label RAM
// ============================================================================

namespace {

// The label word of the located segment is read by every location step
// that sums into it and by the compare, so a sticky flip from the start of
// location is seen
void label_flip(Env& env, Host& host, int bits) {
  bring_up_team(host);
  Flipper flipper(env);
  int array = find_ram({"peel", "u_lram"});
  LocationCase setup;
  Job& job = location_job(env, host, setup);
  std::vector<uint8_t> before = block_image(env, *setup.block);
  checker().note(std::string("flipping ") + std::to_string(bits) + " bits in word " + std::to_string(setup.segment) +
                 " of " + pen_ram_name(array));
  WordFlip& flip = flipper.add(array, static_cast<int>(setup.segment), bits, env.rng);
  flip.sticky = true;
  flip.stop = [&job] { return job.done; };
  bool started = false;
  flip.start = [&started] { return started; };
  wait_phase(env, host, job, PHASE_LOCATION, 0, 4000000);
  started = true;
  if (bits == 2) stop_expected(job, pen::OUT_ECC_ERROR);
  host.wait_all();
  env.run(16);

  Checker& c = checker();
  c.check(flip.applied > 0, "the label word was never flipped");
  uint32_t source = 2;
  uint32_t ce = env.apb_read(stat_ecc_ce(source));
  uint32_t ue = env.apb_read(stat_ecc_ue(source));
  uint32_t irq = env.apb_read(R_IRQ_STATUS);
  if (bits == 1) {
    c.check(ce > 0 && ue == 0, "label flip: STAT_CE_PEEL " + std::to_string(ce) + ", STAT_UE_PEEL " + std::to_string(ue));
    c.check(env.apb_read(R_STAT_ECC_CE) == ce, "STAT_ECC_CE counts other sources than PEEL");
    c.check(irq & IRQ_ECC_CE, "IRQ_STATUS.ECC_CORRECTED not set by a corrected label word");
    check_recovered_set(env, job, *setup.block, before);
  } else {
    c.check(ue > 0, "label flip: STAT_UE_PEEL is 0 after an uncorrectable label word");
    c.check(env.apb_read(R_STAT_ECC_UE) == ue, "STAT_ECC_UE counts other sources than PEEL");
    c.check(irq & IRQ_ECC_UE, "IRQ_STATUS.ECC_UNCORRECTED not set by an uncorrectable label word");
    c.check(block_image(env, *setup.block) == before, "the job with an uncorrectable label word changed its block");
  }
}

}  // namespace

TB_TEST(check_flip1_label) { (void)args; label_flip(env, host, 1); }
TB_TEST(check_flip2_label) { (void)args; label_flip(env, host, 2); }

// ============================================================================
// Error response on a residual check's read
// ============================================================================

// The segment lies only in checks without erasures, so it is read for the
// residual sums alone
TB_TEST(check_slverr_residual) {
  (void)args;
  noisy_memory(env);
  bring_up(host);
  const pen::Code& code = peel_code();
  host.load_profile(0, code, 0, 0);
  Blocks blocks;
  std::vector<uint8_t> erased = peelable_erasures(code, 10, env.rng);
  pen::ResidualInfo info = pen::residual_info(code, erased);
  uint32_t segment = pick_segment(info, env.rng, [&](uint32_t v) {
    for (uint16_t c : code.cols[v])
      for (uint16_t u : code.rows[c])
        if (erased[u]) return false;
    return true;
  }, "in checks without erasures");
  Block& block = blocks.add(host, code, 1024, 1024, false, erased);
  pen::Range range{block.segment(segment) + 256, 256};
  ErrorRule rule;
  rule.range = range;
  env.axi.errors.push_back(rule);
  host.faults.read_errors = {range};
  Job& job = check_decode(host, 0, block, {}, 1);
  host.faults = {};
  expect_outcome(job, pen::OUT_BUS_ERROR);
  std::vector<uint8_t> before = block_image(env, block);
  host.wait_all();
  checker().check(env.axi.errors[0].injected > 0, "the residual read of segment " + std::to_string(segment) +
                                                     " never got its error response");
  checker().check(block_image(env, block) == before, "the CHECK job with a read error changed its block");
}

// ============================================================================
// Statistics
// ============================================================================

TB_TEST(check_stats) {
  (void)args;
  bring_up(host);
  const pen::Code& code = peel_code();
  host.load_profile(0, code, 0, 0);
  Blocks blocks;
  Checker& c = checker();
  std::vector<Tracked> tracked;
  std::vector<uint8_t> erased = peelable_erasures(code, 16, env.rng);
  pen::ResidualInfo info = pen::residual_info(code, erased);

  // located, detected at the limit, two located, clean, and without CHECK
  for (int round = 0; round < 4; round++) {
    Block& block = blocks.add(host, code, 272, 272, false, erased);
    std::vector<pen::SegmentError> errors;
    uint32_t first = pick_locatable(code, info, env.rng, true);
    if (round < 3) errors.push_back(stripe_error(first, 272, 0, env.rng));
    if (round == 2) {
      std::vector<uint8_t> after = erased;
      after[first] = 1;
      pen::ResidualInfo later = pen::residual_info(code, after);
      uint32_t second = pick_segment(later, env.rng, [&](uint32_t v) { return later.locatable[v] != 0; }, "second");
      errors.push_back(stripe_error(second, 272, 1, env.rng));
    }
    Job& job = check_decode(host, 0, block, errors, round == 1 ? 0 : 3);
    tracked.push_back(track(env, job, block));
  }
  expect_check(*tracked[0].job, pen::OUT_COMPLETE, 1);
  expect_check(*tracked[1].job, pen::OUT_ERRORS_DETECTED, 0);
  expect_check(*tracked[2].job, pen::OUT_COMPLETE, 2);
  expect_check(*tracked[3].job, pen::OUT_COMPLETE, 0);
  Block& plain = blocks.add(host, code, 64, 64, false, erased);
  expect_outcome(decode(host, 0, plain), pen::OUT_COMPLETE);
  run_tracked(env, host, tracked);
  env.run(16);

  uint32_t jobs = 0, located = 0, detected = 0, retries = 0, failed = 0;
  for (const Job& job : host.jobs) {
    jobs++;
    located += job.expect.located;
    detected += job.expect.outcome == pen::OUT_ERRORS_DETECTED;
    failed += job.expect.outcome != pen::OUT_COMPLETE && job.expect.outcome != pen::OUT_PARTIAL;
    retries += job.expect.attempts > 1 ? job.expect.attempts - 1 : 0;
  }
  struct Pair {
    const char* name;
    uint32_t    offset;
    uint32_t    want;
  };
  const Pair pairs[] = {
      {"STAT_JOBS", R_STAT_JOBS, jobs},
      {"STAT_FAILED", R_STAT_FAILED, failed},
      {"STAT_LOCATED", R_STAT_LOCATED, located},
      {"STAT_OUT_ERRORS_DETECTED", stat_outcome(pen::OUT_ERRORS_DETECTED), detected},
      {"STAT_RETRIES", R_STAT_RETRIES, retries},
  };
  for (const Pair& pair : pairs) {
    uint32_t value = env.apb_read(pair.offset);
    c.check(value == pair.want, std::string(pair.name) + " is " + std::to_string(value) + ", the records give " +
                                    std::to_string(pair.want));
  }
  c.check(located == 3 && detected == 1, "test setup: the sequence locates " + std::to_string(located) +
                                             " segments and detects " + std::to_string(detected) + " jobs");

  // any write clears both
  c.check(!env.apb_write(R_STAT_LOCATED, 0, 0x1), "STAT_LOCATED write refused");
  c.check(!env.apb_write(stat_outcome(pen::OUT_ERRORS_DETECTED), 0), "STAT_OUT_ERRORS_DETECTED write refused");
  c.check(env.apb_read(R_STAT_LOCATED) == 0, "STAT_LOCATED not cleared by a write");
  c.check(env.apb_read(stat_outcome(pen::OUT_ERRORS_DETECTED)) == 0, "STAT_OUT_ERRORS_DETECTED not cleared by a write");
  c.check(env.apb_read(R_STAT_RETRIES) == retries, "STAT_RETRIES changed by a write to STAT_LOCATED");
}

// ============================================================================
// Cycle measurements
// ============================================================================

namespace {

// Phases seen at the ports: the erasure bitmap read starts a structure
// phase, the block reads make the data phases, and a gap in the block
// reads after a failing stripe holds location and the next structure phase
void print_phases(const char* name, const Env& env, const Job& job, const Block& block) {
  std::vector<uint64_t> bitmap_reads, block_reads;
  for (const ReadLog& read : env.axi.reads) {
    if (read.cycle < job.post_cycle || read.cycle > job.done_cycle) continue;
    if (read.addr == job.desc.erasure_addr) bitmap_reads.push_back(read.cycle);
    if (read.addr < block.base + block.bytes() && block.base < read.addr + read.beats * 16ull)
      block_reads.push_back(read.cycle);
  }
  if (bitmap_reads.empty() || block_reads.empty()) {
    std::printf("MEASURE %-24s phases not seen at the ports\n", name);
    return;
  }
  uint64_t gap = 0, gap_end = 0;
  for (size_t i = 1; i < block_reads.size(); i++)
    if (block_reads[i] - block_reads[i - 1] > gap) gap = block_reads[i] - block_reads[i - 1], gap_end = block_reads[i];
  std::printf("MEASURE %-24s structure=%llu data=%llu longest_read_gap=%llu bitmap_reads=%zu (make top-check-cycles)\n",
              name, static_cast<unsigned long long>(block_reads.front() - bitmap_reads.front()),
              static_cast<unsigned long long>(job.done_cycle - block_reads.front()),
              static_cast<unsigned long long>(gap), bitmap_reads.size());
  if (job.record.attempts > 1) {
    uint64_t second_bitmap = bitmap_reads.size() > 1 ? bitmap_reads[1] : 0;
    std::printf("MEASURE %-24s first_attempt_end_to_second_bitmap_read=%llu second_structure=%llu\n", name,
                second_bitmap ? static_cast<unsigned long long>(second_bitmap - (gap_end - gap)) : 0ull,
                second_bitmap ? static_cast<unsigned long long>(gap_end - second_bitmap) : 0ull);
  }
}

void report(const char* name, const Job& job) {
  bool valid = job.done && job.record.outcome == job.expect.outcome && checker().failures() == 0;
  std::printf("MEASURE %-24s cycles=%llu attempts=%u located=%u residual=%u %s (make top-check-cycles)\n", name,
              static_cast<unsigned long long>(job.record.cycles), job.record.attempts, job.record.located,
              job.record.residual, valid ? "no target" : "INVALID, job did not complete as the model predicts");
  checker().check(valid, std::string(name) + " did not complete as predicted");
}

// The same block decoded without and then with CHECK
void check_cycles(Env& env, Host& host, bool erasures, bool error) {
  env.axi.config.write_latency = 150;
  bring_up_team(host);
  Blocks blocks;
  const pen::Code& code = case_code("ira_2048_1024");
  std::vector<uint8_t> erased = erasures ? random_erasures(code.n, 0.40, env.rng) : std::vector<uint8_t>(code.n, 0);
  Block& block = blocks.add(host, code, 1024, 1040, true, erased);
  Job& plain = decode(host, 0, block);
  host.wait_all(4000000);
  const char* label = !erasures ? "check_no_erasures" : error ? "check_decode_located" : "check_decode";
  if (erasures) report("check_plain_decode", plain);

  std::vector<pen::SegmentError> errors;
  if (error) {
    pen::ResidualInfo info = pen::residual_info(code, erased);
    uint32_t segment = pick_locatable(code, info, env.rng, true);
    errors.push_back(stripe_error(segment, 1024, 0, env.rng));
  }
  Block& checked = blocks.add(host, code, 1024, 1040, true, erased);
  std::copy(block.data.begin(), block.data.end(), checked.data.begin());
  write_block(checked, env.axi.memory, env.rng);
  Job& job = check_decode(host, 0, checked, errors, 2);
  expect_check(job, pen::OUT_COMPLETE, error ? 1 : 0);
  std::vector<Tracked> tracked = {track(env, job, checked)};
  run_tracked(env, host, tracked, 8000000);
  report(label, job);
  print_phases(label, env, job, checked);
}

}  // namespace

TB_TEST(check_cycles_decode) { (void)args; check_cycles(env, host, true, false); }
TB_TEST(check_cycles_located) { (void)args; check_cycles(env, host, true, true); }
TB_TEST(check_cycles_no_erasures) { (void)args; check_cycles(env, host, false, false); }

}  // namespace tb
