// ============================================================================
// tb_tests_stats.cpp : statistics counters after a known job sequence
// ============================================================================

#include <string>

#include "tb_tests.h"

#if __has_include("pen_ram_flip.h")
#include "pen_ram_flip.h"
#define TB_HAVE_RAM_FLIP 1
#endif

namespace tb {

namespace {

// SEC-DED sources in counter order
const char* const ECC_SOURCE_NAMES[ECC_SOURCES] = {"AXI",   "CODEMEM", "PEEL", "XENG",
                                                   "INACT", "GFINV",   "SCRUB"};
constexpr uint32_t ECC_CODEMEM = 1;
constexpr uint32_t ECC_XENG    = 3;

// Counters implied by the records of every job since reset
struct Tally {
  uint32_t jobs = 0;
  uint32_t failed = 0;
  uint32_t recovered = 0;
  uint32_t unrecovered = 0;
  uint32_t crc_failures = 0;
  uint32_t source = 0;
  uint32_t restored = 0;
  uint32_t retries = 0;
  uint32_t located = 0;
  uint32_t outcome[STAT_OUTCOMES] = {};
};

// A field the host does not compare is taken from the record, every other
// one from the model's prediction, which the record was checked against.
uint32_t field(const Job& job, uint32_t flag, uint32_t expected, uint32_t recorded) {
  return (job.ignore & flag) ? recorded : expected;
}

Tally tally(const Host& host) {
  Tally sum;
  for (const Job& job : host.jobs) {
    if (job.discarded) continue;
    const pen::Record& want = job.expect;
    const pen::Record& got = job.record;
    uint32_t outcome = field(job, pen::F_OUTCOME, want.outcome, got.outcome);
    uint32_t attempts = field(job, pen::F_ATTEMPTS, want.attempts, got.attempts);
    uint32_t recovered = field(job, pen::F_RECOVERED, want.recovered, got.recovered);
    uint32_t restored = field(job, pen::F_RESTORED, want.restored, got.restored);
    sum.jobs++;
    sum.failed += (outcome != pen::OUT_COMPLETE && outcome != pen::OUT_PARTIAL) ? 1 : 0;
    if (outcome < STAT_OUTCOMES) sum.outcome[outcome]++;
    sum.recovered += recovered + restored;
    sum.source += recovered;
    sum.restored += restored;
    sum.unrecovered += field(job, pen::F_UNRECOVERED, want.unrecovered, got.unrecovered);
    sum.crc_failures += field(job, pen::F_CRC_FAILURES, want.crc_failures, got.crc_failures);
    sum.retries += attempts > 1 ? attempts - 1 : 0;
    sum.located += field(job, pen::F_LOCATED, want.located, got.located);
  }
  return sum;
}

void expect_counter(Env& env, const std::string& name, uint32_t offset, uint32_t expected) {
  uint32_t value = env.apb_read(offset);
  checker().check(value == expected, name + " is " + std::to_string(value) + ", expected " +
                                         std::to_string(expected));
}

void check_job_counters(Env& env, const Host& host) {
  static const char* const OUTCOME_NAMES[STAT_OUTCOMES] = {
      "COMPLETE", "PARTIAL",         "CRC_ERROR",         "BUS_ERROR",     "ECC_ERROR", "ABORTED",
      "BAD_DESC", "PROFILE_INVALID", "SCRATCH_TOO_SMALL", "POOL_CONFLICT", "NOT_FOUND",
      "ERRORS_DETECTED", "BAD_STATE"};
  Tally sum = tally(host);
  expect_counter(env, "STAT_JOBS", R_STAT_JOBS, sum.jobs);
  expect_counter(env, "STAT_FAILED", R_STAT_FAILED, sum.failed);
  expect_counter(env, "STAT_RECOVERED", R_STAT_RECOVERED, sum.recovered);
  expect_counter(env, "STAT_UNRECOV", R_STAT_UNRECOV, sum.unrecovered);
  expect_counter(env, "STAT_CRC_FAIL", R_STAT_CRC_FAIL, sum.crc_failures);
  expect_counter(env, "STAT_RECOV_SRC", R_STAT_RECOV_SRC, sum.source);
  expect_counter(env, "STAT_RESTORED", R_STAT_RESTORED, sum.restored);
  expect_counter(env, "STAT_RETRIES", R_STAT_RETRIES, sum.retries);
  expect_counter(env, "STAT_LOCATED", R_STAT_LOCATED, sum.located);
  for (uint32_t code = 0; code < STAT_OUTCOMES; code++) {
    expect_counter(env, std::string("STAT_OUT_") + OUTCOME_NAMES[code], stat_outcome(code),
                   sum.outcome[code]);
  }
}

// Sum over the sources equals the total, and only the given sources count
void check_ecc_sources(Env& env, uint32_t total_offset, bool corrected, uint32_t allowed_mask) {
  uint32_t total = env.apb_read(total_offset);
  uint32_t sum = 0;
  for (uint32_t source = 0; source < ECC_SOURCES; source++) {
    uint32_t offset = corrected ? stat_ecc_ce(source) : stat_ecc_ue(source);
    uint32_t value = env.apb_read(offset);
    sum += value;
    std::string name = std::string(corrected ? "STAT_CE_" : "STAT_UE_") + ECC_SOURCE_NAMES[source];
    if (!((allowed_mask >> source) & 1))
      checker().check(value == 0, name + " is " + std::to_string(value) + " with no flip in its RAMs");
    else
      checker().check(value > 0, name + " did not count the flipped words");
  }
  checker().check(sum == total, std::string(corrected ? "corrected" : "uncorrectable") +
                                    " counters of the sources sum to " + std::to_string(sum) +
                                    ", the total is " + std::to_string(total));
}

}  // namespace

// ============================================================================
// Every counter after one job of each outcome
// ============================================================================

TB_TEST(stats_counters) {
  (void)args;
  bring_up(host);
  Blocks blocks;
  Checker& c = checker();
  static pen::Code code = make_code(SHAPE_IRA, 128, 64, 121);

  // counters start at zero
  for (const RegInfo& reg : register_table()) {
    if (reg.access != ACC_WC) continue;
    uint32_t value = env.apb_read(reg.offset);
    c.check(value == 0, std::string(reg.name) + " is " + std::to_string(value) + " after reset");
  }

  // load, then a decode that also restores parity
  host.load_profile(0, code, 0, 0);
  host.wait_all();
  std::vector<uint8_t> erased = peelable_erasures(code, 16, env.rng);
  Block& restore = blocks.add(host, code, 64, 80, true, erased);
  Job& restored = decode(host, 0, restore, true);
  c.check(restored.expect.recovered > 0 && restored.expect.restored > 0,
          "test setup: model restores no parity or recovers no source segment");
  host.wait_all();

  // CRC failure with a retry, then one without
  for (int retry = 1; retry >= 0; retry--) {
    Block& block = blocks.add(host, code, 64, 80, true, peelable_erasures(code, 8, env.rng));
    pen::Model probe = host.model;
    Job shadow;
    shadow.pred = probe.predict(host.coding(pen::OP_DECODE, 0, block, 200), host.next_seq,
                                env.axi.memory);
    uint32_t victim = read_received(shadow, block, env.rng);
    uint64_t at = block.segment(victim) + block.T;
    env.axi.memory.write(at, static_cast<uint8_t>(env.axi.memory.read(at) ^ 0x5A));
    pen::Descriptor desc = host.coding(pen::OP_DECODE, 0, block, 200);
    desc.retry_limit = static_cast<uint8_t>(retry ? 3 : 0);
    Job& job = host.post(desc, true, &block);
    if (retry) {
      c.check(job.expect.attempts >= 2, "test setup: model predicts no retry");
    } else {
      expect_outcome(job, pen::OUT_CRC_ERROR);
    }
    host.wait_all();
  }

  // bus error on a data read
  {
    Block& block = blocks.add(host, code, 256, 256, false, peelable_erasures(code, 8, env.rng));
    pen::Model probe = host.model;
    Job shadow;
    shadow.pred = probe.predict(host.coding(pen::OP_DECODE, 0, block, 200), host.next_seq,
                                env.axi.memory);
    uint32_t victim = read_received(shadow, block, env.rng);
    pen::Range range{block.segment(victim) + block.T - 16, 16};
    ErrorRule rule;
    rule.range = range;
    env.axi.errors.push_back(rule);
    host.faults.read_errors = {range};
    expect_outcome(decode(host, 0, block), pen::OUT_BUS_ERROR);
    host.faults = {};
    host.wait_all();
    env.run(16);
    uint32_t injected = env.axi.errors[0].injected;
    env.axi.errors.clear();
    c.check(injected >= 1, "read error not injected");
    expect_counter(env, "STAT_BUS_ERR", R_STAT_BUS_ERR, injected);
  }

  // descriptor and profile failures
  Block& small = blocks.add(host, code, 32, 32, false, peelable_erasures(code, 4, env.rng));
  pen::Descriptor bad = host.coding(pen::OP_DECODE, 0, small, 40);
  bad.opcode = 6;
  expect_outcome(host.post(bad, true, &small), pen::OUT_BAD_DESCRIPTOR);
  expect_outcome(decode(host, 3, small), pen::OUT_PROFILE_INVALID);
  expect_outcome(decode(host, 0, small, false, 1), pen::OUT_SCRATCH_TOO_SMALL);
  expect_outcome(host.load_profile(1, code, 0, 0), pen::OUT_POOL_CONFLICT);
  host.wait_all();

  // ABORT of a queued job, and of one that is long gone
  {
    Block& first = blocks.add(host, code, 1024, 1024, false, peelable_erasures(code, 20, env.rng));
    Block& second = blocks.add(host, code, 256, 256, false, peelable_erasures(code, 8, env.rng));
    decode(host, 0, first, false, -1, false);
    Job& target = decode(host, 0, second, false, -1, false);
    pen::Descriptor abort;
    abort.opcode = pen::OP_ABORT;
    abort.target_seq = target.seq;
    Job& found = host.post(abort, true);
    target.expect = target.pred.record_aborted_queued;
    target.pred.has_bitmap = false;
    target.pred.writes_required = false;
    expect_outcome(found, pen::OUT_COMPLETE);
    host.wait_all();
    pen::Descriptor late;
    late.opcode = pen::OP_ABORT;
    late.target_seq = restored.seq;
    Job& missing = host.post(late, true);
    missing.expect = missing.pred.record_not_found;
    host.wait_all();
  }
  env.run(16);
  check_job_counters(env, host);
  c.check(env.apb_read(R_STAT_ECC_CE) == 0 && env.apb_read(R_STAT_ECC_UE) == 0,
          "SEC-DED counters moved with no flipped bit");

#ifdef TB_HAVE_RAM_FLIP
  // corrected words in the profile memory
  flip_all(arrays_of("codemem"), static_cast<int>(code.edges() + code.n + code.m + 2), 1, env.rng);
  Block& clean = blocks.add(host, code, 64, 80, false, peelable_erasures(code, 8, env.rng));
  expect_outcome(decode(host, 0, clean), pen::OUT_COMPLETE);
  host.wait_all();
  env.run(16);
  check_ecc_sources(env, R_STAT_ECC_CE, true, 1u << ECC_CODEMEM);
  check_ecc_sources(env, R_STAT_ECC_UE, false, 0);

  // an uncorrectable word in the symbol engine
  Block& hit = blocks.add(host, code, 2048, 2064, true, peelable_erasures(code, 20, env.rng));
  Job& failing = decode(host, 0, hit);
  stop_expected(failing, pen::OUT_ECC_ERROR);
  std::vector<int> arrays = arrays_of("xeng");
  wait_until(env, host, [&] { return host.segment_reads(hit) > 0; }, 2000000, "the data phase");
  env.run(40);
  flip_all(arrays, 1 << 16, 2, env.rng);
  host.wait_all();
  env.run(16);
  check_ecc_sources(env, R_STAT_ECC_UE, false, 1u << ECC_XENG);
  check_job_counters(env, host);
#else
  c.fail("dv/models/pen_ram_flip.h is absent, so the SEC-DED source counters cannot be exercised");
#endif

  // a write clears one counter and leaves its neighbours
  uint32_t before = env.apb_read(R_STAT_RETRIES);
  c.check(!env.apb_write(stat_outcome(pen::OUT_COMPLETE), 0), "STAT_OUT_COMPLETE write refused");
  expect_counter(env, "STAT_OUT_COMPLETE after its clear", stat_outcome(pen::OUT_COMPLETE), 0);
  expect_counter(env, "STAT_RETRIES beside a cleared counter", R_STAT_RETRIES, before);
}

}  // namespace tb
