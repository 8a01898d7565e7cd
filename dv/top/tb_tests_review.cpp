// ============================================================================
// tb_tests_review.cpp : directed cases of record, bitmap and scratch rules
// ============================================================================

#include <algorithm>

#include "tb_ctl.h"

namespace tb {

namespace {

// ============================================================================
// Codes and checks
// ============================================================================

// A (32, 16) IRA code whose first checks are given whole. The confined
// variables are taken out of every other check, so that only the given
// checks see them when they are erased.
pen::Code head_code(uint64_t seed, const std::vector<std::vector<uint16_t>>& head,
                    const std::vector<uint16_t>& confined) {
  pen::Code code = make_code(SHAPE_IRA, 32, 16, seed);
  for (uint32_t c = 0; c < code.m; c++) {
    std::vector<uint16_t>& row = code.rows[c];
    if (c < head.size()) {
      row = head[c];
      continue;
    }
    row.erase(std::remove_if(row.begin(), row.end(),
                             [&](uint16_t v) {
                               return std::find(confined.begin(), confined.end(), v) != confined.end();
                             }),
              row.end());
  }

  // Sources left without a check join one past the head
  code.build_cols();
  for (uint32_t v = 0; v < code.k; v++) {
    if (code.cols[v].empty()) code.rows[head.size() + v % (code.m - head.size())].push_back(static_cast<uint16_t>(v));
  }
  code.build_cols();
  code.build_rows();
  return code;
}

std::vector<uint8_t> erased_set(const pen::Code& code, const std::vector<uint32_t>& list) {
  std::vector<uint8_t> erased(code.n, 0);
  for (uint32_t v : list) erased[v] = 1;
  return erased;
}

void expect_states(const pen::Code& code, const std::vector<uint8_t>& erased, uint32_t inactivations, uint32_t rank,
                   const std::vector<uint32_t>& determined) {
  pen::BinaryStructure s = pen::binary_structure(code, erased);
  bool ok = s.inactivations == inactivations && s.rank == rank;
  for (uint32_t v = 0; v < code.n; v++) {
    if (!erased[v]) continue;
    bool want = std::find(determined.begin(), determined.end(), v) != determined.end();
    ok &= (s.ml_state[v] == pen::VS_DETERMINED) == want;
  }
  if (!ok)
    throw TestAbort("test setup: model gives " + std::to_string(s.inactivations) + " inactivations and rank " +
                    std::to_string(s.rank) + ", not the intended " + std::to_string(inactivations) + " and " +
                    std::to_string(rank) + " with the intended determined set");
}

void expect_bitmap(Env& env, const Job& job, const std::vector<uint32_t>& listed) {
  uint32_t k = job.block->code->k;
  std::vector<uint8_t> got(pen::bitmap_bytes(k));
  env.axi.memory.read_block(job.desc.unrec_addr, got.data(), got.size());
  std::vector<uint8_t> want(got.size(), 0);
  for (uint32_t v : listed) want[v / 8] |= static_cast<uint8_t>(1u << (v % 8));
  checker().check(got == want, "job " + std::to_string(job.seq) + ": unrecovered bitmap is not the erased and failed sources");
}

void expect_untouched(Env& env, const Job& job, const Block& block, const std::vector<uint8_t>& before) {
  std::vector<uint8_t> after = block_image(env, block);
  uint32_t changed = 0;
  for (size_t b = 0; b < after.size(); b++) changed += after[b] != before[b];
  checker().check(changed == 0, "job " + std::to_string(job.seq) + " changed " + std::to_string(changed) +
                                    " bytes of its block");
  checker().check(job.record.recovered == 0 && job.record.restored == 0,
                  "job " + std::to_string(job.seq) + " reports written segments");
}

void expect_no_ecc(Env& env) {
  env.run(16);
  Checker& c = checker();
  c.check(env.apb_read(R_STAT_ECC_CE) == 0, "STAT_ECC_CE counted a corrected word");
  c.check(env.apb_read(R_STAT_ECC_UE) == 0, "STAT_ECC_UE counted an uncorrectable word");
  c.check((env.apb_read(R_IRQ_STATUS) & (IRQ_ECC_CE | IRQ_ECC_UE)) == 0, "IRQ_STATUS has a SEC-DED bit set");
}

Job& post_abort_of(Host& host, const Job& target) {
  pen::Descriptor abort;
  abort.opcode = pen::OP_ABORT;
  abort.tag = static_cast<uint16_t>(host.env.rng.next());
  abort.target_seq = target.seq;
  Job& job = host.post(abort, true);
  job.expect = job.pred.record_not_found;
  return job;
}

bool fetched(const Env& env, const Host& host, const Job& job) {
  uint64_t entry = host.sq_base + static_cast<uint64_t>(job.seq % (1u << host.sq_log2)) * pen::DESC_BYTES;
  for (auto it = env.axi.reads.rbegin(); it != env.axi.reads.rend() && it->cycle >= job.post_cycle; ++it)
    if (pen::Range{it->addr, it->beats * 16ull}.contains(entry)) return true;
  return false;
}

}  // namespace

// ============================================================================
// Undetermined peeled variables
// ============================================================================

// Checks {0, 1, 8} and {0, 1, 2, 9} with 0, 1 and 2 erased: 0 is inactive
// and free, 1 is peeled and undetermined, 2 is peeled with vector 0. The
// second code has {1, 2, 8} and {0, 1, 2, 9}: 0 and 1 are inactive, 2 is
// peeled with vector e1 and undetermined, and the leftover row fixes 0.
TB_TEST(review_undetermined_member) {
  (void)args;
  bring_up(host);
  Blocks blocks;
  static pen::Code later = head_code(71, {{0, 1, 8, 16}, {0, 1, 2, 9, 16, 17}}, {0, 1, 2});
  static pen::Code leftover = head_code(72, {{1, 2, 8, 16}, {0, 1, 2, 9, 16, 17}}, {0, 1, 2});
  host.load_profile(0, later, 0, 0);
  host.load_profile(1, leftover, 4000, 2000);
  std::vector<uint8_t> erased = erased_set(later, {0, 1, 2});
  expect_states(later, erased, 1, 0, {2});
  expect_states(leftover, erased, 2, 1, {0});

  struct Run {
    Job* job;
    Block* block;
    std::vector<uint8_t> before;
  };
  std::vector<Run> runs;
  for (uint32_t slot = 0; slot < 2; slot++) {
    const pen::Code& code = slot == 0 ? later : leftover;
    for (bool trailers : {false, true}) {
      Block& block = blocks.add(host, code, 256, 272, trailers, erased);
      std::vector<uint8_t> before = block_image(env, block);
      Job& job = decode(host, slot, block);
      expect_outcome(job, pen::OUT_PARTIAL);
      runs.push_back({&job, &block, before});
    }
  }
  host.wait_all();
  for (const Run& run : runs) {
    check_recovered_set(env, *run.job, *run.block, run.before);
    expect_bitmap(env, *run.job, run.job->block->code == &later ? std::vector<uint32_t>{0, 1} : std::vector<uint32_t>{1, 2});
  }
}

// ============================================================================
// Zero-cleared symbol slot after reset
// ============================================================================

// Checks {0, 16} and {0, 2, 9, 16, 17} with 0, 2 and 16 erased. Parity 16 is
// peeled from a check whose only other variable is inactive, so its slot
// starts from zero, and 2 is then determined through it. This is the first
// coding job after reset, so the symbol buffer holds its power-up contents.
TB_TEST(review_zero_clear_after_reset) {
  (void)args;
  bring_up(host);
  Blocks blocks;
  static pen::Code code = head_code(73, {{0, 16}, {0, 2, 9, 16, 17}}, {0, 2});
  host.load_profile(0, code, 0, 0);
  std::vector<uint8_t> erased = erased_set(code, {0, 2, 16});
  expect_states(code, erased, 1, 0, {2});

  Block& block = blocks.add(host, code, 512, 512, false, erased);
  std::vector<uint8_t> before = block_image(env, block);
  Job& job = decode(host, 0, block);
  expect_outcome(job, pen::OUT_PARTIAL);
  host.wait_all();
  check_recovered_set(env, job, block, before);
  expect_bitmap(env, job, {0});
  expect_no_ecc(env);
}

// ============================================================================
// Bitmaps of failed jobs
// ============================================================================

// Checks {5, 7, 16} and {3, 16, 17} with 5 and 16 erased: 16 is peeled from
// the second check, then 5 from the first, whose received source 7 is read
// in the last record entry.
TB_TEST(review_failed_bitmap) {
  (void)args;
  bring_up(host);
  Blocks blocks;
  Checker& c = checker();
  static pen::Code code = head_code(74, {{5, 7, 16}, {3, 16, 17}}, {5});
  host.load_profile(0, code, 0, 0);
  std::vector<uint8_t> erased = erased_set(code, {5, 16});
  expect_states(code, erased, 0, 0, {5, 16});

  // Clean run for the read order
  Block& clean = blocks.add(host, code, 256, 272, true, erased);
  Job& first = decode(host, 0, clean);
  expect_outcome(first, pen::OUT_COMPLETE);
  host.wait_all();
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
  if (victim != 7)
    throw TestAbort("test setup: the last trailer read of the clean run is segment " + std::to_string(victim) +
                    ", not source 7");

  // Source 7 fails its CRC with no retry left
  Block& bad = blocks.add(host, code, 256, 272, true, erased);
  uint64_t at = bad.segment(7) + bad.T;
  env.axi.memory.write(at, static_cast<uint8_t>(env.axi.memory.read(at) ^ 0x5A));
  std::vector<uint8_t> before = block_image(env, bad);
  pen::Descriptor desc = host.coding(pen::OP_DECODE, 0, bad, 40);
  desc.retry_limit = 0;
  Job& job = host.post(desc, true, &bad);
  expect_outcome(job, pen::OUT_CRC_ERROR);
  c.check(job.expect.recovered == 0 && job.expect.restored == 0 && job.expect.crc_failures == 1,
          "test setup: model counts written segments or other CRC failures");
  host.wait_all();
  expect_untouched(env, job, bad, before);
  expect_bitmap(env, job, {5, 7});

  // Too few scratch slots, erased sources on a peelable pattern
  const pen::Code& wide = small_ira();
  host.load_profile(1, wide, 4000, 2000);
  std::vector<uint8_t> pattern = peelable_erasures(wide, 10, env.rng);
  std::vector<uint32_t> sources;
  for (uint32_t v = 0; v < wide.k; v++)
    if (pattern[v]) sources.push_back(v);
  if (sources.empty()) throw TestAbort("test setup: the pattern erases no source");
  for (bool trailers : {false, true}) {
    Block& small = blocks.add(host, wide, 128, 144, trailers, pattern);
    std::vector<uint8_t> prior = block_image(env, small);
    Job& starved = decode(host, 1, small, false, 9);
    expect_outcome(starved, pen::OUT_SCRATCH_TOO_SMALL);
    host.wait_all();
    expect_untouched(env, starved, small, prior);
    expect_bitmap(env, starved, sources);
  }
}

// ============================================================================
// ABORT of a job that is writing its bitmap or record
// ============================================================================

// Write responses are held while the ABORT is fetched, so that the target
// cannot leave its bitmap phase or finish its record in the meantime.
TB_TEST(review_abort_record) {
  (void)args;
  bring_up(host);
  Blocks blocks;
  Checker& c = checker();
  const pen::Code& code = small_ira();
  host.load_profile(0, code, 0, 0);
  host.wait_all();

  for (int stage = 0; stage < 2; stage++) {
    Block& block = blocks.add(host, code, 256, 272, stage == 1, peelable_erasures(code, 12, env.rng));
    std::vector<uint8_t> before = block_image(env, block);
    Job& target = decode(host, 0, block);
    expect_outcome(target, pen::OUT_COMPLETE);
    pen::Range bitmap{target.desc.unrec_addr, pen::bitmap_bytes(code.k)};
    pen::Range ring{host.cq_base, host.cq_entries() * 32ull};
    const pen::Range& watched = stage == 0 ? bitmap : ring;
    wait_until(env, host, [&] { return write_outstanding(env, watched) || target.done; }, 2000000,
               stage == 0 ? "the unrecovered bitmap write" : "the record write");
    if (target.done) throw TestAbort("the target completed before its write was seen");

    env.axi.config.b_valid = 0.0;
    Job& abort = post_abort_of(host, target);
    wait_until(env, host, [&] { return fetched(env, host, abort); }, 20000, "the ABORT fetch");
    env.run(300);
    c.check(!target.done, "the target completed with its write responses held");
    env.axi.config.b_valid = 1.0;
    c.note(std::string(stage == 0 ? "bitmap" : "record") + " write held, ABORT read at cycle " +
           std::to_string(env.cycle - 300));

    Block& next = blocks.add(host, code, 256, 272, stage == 1, peelable_erasures(code, 12, env.rng));
    std::vector<uint8_t> next_before = block_image(env, next);
    Job& after = decode(host, 0, next);
    expect_outcome(after, pen::OUT_COMPLETE);
    host.wait_all(400000);
    check_recovered_set(env, target, block, before);
    check_recovered_set(env, after, next, next_before);
  }
}

// ============================================================================
// Parity-only erasures without RESTORE_PARITY
// ============================================================================

// A DECODE with only parity erased and no RESTORE_PARITY has nothing to
// write, so it has no data phase and needs no scratch: COMPLETE with 0 slots
// as with e + r, and no segment read.
TB_TEST(review_parity_only) {
  (void)args;
  bring_up(host);
  Blocks blocks;
  const pen::Code& code = small_ira();
  host.load_profile(0, code, 0, 0);
  std::vector<uint8_t> erased(code.n, 0);
  for (uint32_t v = code.k; v < code.n; v += 3) erased[v] = 1;
  pen::BinaryStructure s = pen::binary_structure(code, erased);
  uint32_t e = s.erased_count;
  bool determined = false;
  for (uint32_t v = code.k; v < code.n; v++) determined |= erased[v] && s.ml_state[v] == pen::VS_DETERMINED;
  if (!determined) throw TestAbort("test setup: no erased parity segment is determined");

  for (bool trailers : {false, true}) {
    Block& block = blocks.add(host, code, 128, 144, trailers, erased);
    std::vector<uint8_t> before = block_image(env, block);
    Job& none = decode(host, 0, block, false, 0);
    expect_outcome(none, pen::OUT_COMPLETE);
    Job& enough = decode(host, 0, block, false, static_cast<int>(e + s.rank));
    expect_outcome(enough, pen::OUT_COMPLETE);
    host.wait_all();
    expect_untouched(env, none, block, before);
    expect_untouched(env, enough, block, before);
    expect_bitmap(env, none, {});
    expect_bitmap(env, enough, {});
    checker().check(host.segment_reads(block) == 0, "segments read by a parity-only DECODE");
  }
}

// Every segment erased, so nothing is determined. Such a job has no data
// phase and needs no scratch, so 0 slots end PARTIAL with every source listed.
TB_TEST(review_scratch_undetermined) {
  (void)args;
  bring_up(host);
  Blocks blocks;
  const pen::Code& code = small_ira();
  host.load_profile(0, code, 0, 0);
  Block& block = blocks.add(host, code, 128, 128, false, std::vector<uint8_t>(code.n, 1));
  std::vector<uint8_t> before = block_image(env, block);
  Job& job = decode(host, 0, block, false, 0);
  expect_outcome(job, pen::OUT_PARTIAL);
  host.wait_all();
  expect_untouched(env, job, block, before);
  checker().check(host.segment_reads(block) == 0, "segments read although nothing was determined");
  std::vector<uint32_t> sources;
  for (uint32_t v = 0; v < code.k; v++) sources.push_back(v);
  expect_bitmap(env, job, sources);
}

}  // namespace tb
