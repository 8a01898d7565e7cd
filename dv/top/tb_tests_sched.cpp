// ============================================================================
// tb_tests_sched.cpp : bitmap passes and parity-only decodes
// ============================================================================

#include <algorithm>
#include <map>
#include <memory>

#include "tb_ctl.h"

namespace tb {

namespace {

// ============================================================================
// Bitmap beat writes
// ============================================================================

// Counts the beats written into each unrecovered bitmap and passes every
// write on to the host, which judges its value
class BitmapCounter : public WriteJudge {
 public:
  explicit BitmapCounter(Env& env) : env_(env), next_(env.axi.judge) { env_.axi.judge = this; }
  ~BitmapCounter() override { env_.axi.judge = next_; }

  void watch(const Job& job) {
    uint64_t bytes = pen::bitmap_bytes(job.block->code->k);
    ranges_.push_back({job.desc.unrec_addr, (bytes + 15) / 16 * 16});
  }

  void on_ar(uint64_t addr, uint32_t beats, const uint8_t* data) override { next_->on_ar(addr, beats, data); }
  void on_aw(uint64_t addr, uint32_t beats) override { next_->on_aw(addr, beats); }
  void on_write(uint64_t addr, const uint8_t* data, uint16_t strobes) override {
    for (const pen::Range& range : ranges_)
      if (range.contains(addr)) writes_[addr & ~15ull]++;
    next_->on_write(addr, data, strobes);
  }
  void on_b(uint64_t addr, uint32_t beats, uint8_t resp) override { next_->on_b(addr, beats, resp); }

  // Every beat of the job's bitmap written exactly once
  void check_once(const Job& job) const {
    uint64_t beats = (pen::bitmap_bytes(job.block->code->k) + 15) / 16;
    for (uint64_t beat = 0; beat < beats; beat++) {
      uint64_t addr = job.desc.unrec_addr + beat * 16;
      auto it = writes_.find(addr);
      uint32_t count = it == writes_.end() ? 0 : it->second;
      checker().check(count == 1, "job " + std::to_string(job.seq) + ": bitmap beat " + std::to_string(beat) +
                                      " written " + std::to_string(count) + " times");
    }
  }

 private:
  Env&                         env_;
  WriteJudge*                  next_;
  std::vector<pen::Range>      ranges_;
  std::map<uint64_t, uint32_t> writes_;
};

// ============================================================================
// Parity-only decodes
// ============================================================================

struct ParityRun {
  Job*                 job = nullptr;
  const Block*         block = nullptr;
  std::vector<uint8_t> before;
  uint32_t             inactivations = 0;
  uint32_t             rank = 0;
};

std::vector<uint8_t> parity_subset(const pen::Code& code, double p, Rng& rng) {
  std::vector<uint8_t> erased(code.n, 0);
  for (uint32_t v = code.k; v < code.n; v++) erased[v] = rng.below(1000) < p * 1000;
  erased[code.k + rng.below(code.n - code.k)] = 1;
  return erased;
}

// The record and bitmap of a DECODE without RESTORE_PARITY that lost only
// parity, and no read of the block or the scratch area
void check_parity_only(Env& env, const ParityRun& run) {
  Checker& c = checker();
  const Job& job = *run.job;
  const pen::Record& r = job.record;
  std::string who = "job " + std::to_string(job.seq);
  c.check(job.done, who + ": no record");
  c.check(r.outcome == pen::OUT_COMPLETE,
          who + ": outcome " + std::string(pen::outcome_name(r.outcome)) + ", parity-only DECODE is COMPLETE");
  c.check(r.recovered == 0 && r.restored == 0 && r.unrecovered == 0 && r.crc_failures == 0 && r.attempts == 1,
          who + ": counts of a parity-only DECODE are not all 0 with 1 attempt: " + r.to_string());
  c.check(r.inactivations == run.inactivations && r.rank == run.rank,
          who + ": inactivations " + std::to_string(r.inactivations) + " and rank " + std::to_string(r.rank) +
              ", structure phase gives " + std::to_string(run.inactivations) + " and " + std::to_string(run.rank));

  std::vector<uint8_t> bitmap(pen::bitmap_bytes(run.block->code->k));
  env.axi.memory.read_block(job.desc.unrec_addr, bitmap.data(), bitmap.size());
  c.check(std::all_of(bitmap.begin(), bitmap.end(), [](uint8_t b) { return b == 0; }),
          who + ": unrecovered bitmap has a bit set");

  uint32_t block_reads = reads_after(env, block_range(*run.block), job.post_cycle);
  uint64_t scratch_bytes = static_cast<uint64_t>(job.desc.scratch_slots) * job.desc.stride;
  uint32_t scratch_reads = reads_after(env, {job.desc.scratch_base, scratch_bytes}, job.post_cycle);
  c.check(block_reads == 0, who + ": " + std::to_string(block_reads) + " reads of segment payload or trailers");
  c.check(scratch_reads == 0, who + ": " + std::to_string(scratch_reads) + " reads of the scratch area");

  std::vector<uint8_t> after = block_image(env, *run.block);
  c.check(after == run.before, who + ": the block changed");
}

// One job at a time, so that the reads after its post are its own
ParityRun run_parity_only(Env& env, Host& host, BitmapCounter& counter, uint32_t slot, const Block& block,
                          int slots) {
  ParityRun run;
  run.block = &block;
  run.before = block_image(env, block);
  if (block.code->kind == pen::KIND_BINARY) {
    pen::BinaryStructure s = pen::binary_structure(*block.code, block.erased);
    run.inactivations = s.inactivations;
    run.rank = s.rank;
  }
  run.job = &decode(host, slot, block, false, slots);
  counter.watch(*run.job);
  expect_outcome(*run.job, pen::OUT_COMPLETE);
  host.wait_all();
  check_parity_only(env, run);
  counter.check_once(*run.job);
  return run;
}

}  // namespace

// Binary codes, with and without trailers, with no scratch slot and with
// enough for a data phase. One pattern needs inactivation, so the record
// carries the structure phase's inactivations and rank.
TB_TEST(sched_parity_only) {
  (void)args;
  noisy_memory(env);
  bring_up(host);
  Blocks blocks;
  BitmapCounter counter(env);
  const pen::Code& ira = small_ira();
  const pen::Code& ldpc = case_code("ldpc_reg_64");
  host.load_profile(0, ira, 0, 0);
  host.load_profile(1, ldpc, 4000, 2000);

  std::vector<uint8_t> stalled;
  for (int attempt = 0; attempt < 2000 && stalled.empty(); attempt++) {
    std::vector<uint8_t> erased = parity_subset(ldpc, 0.7, env.rng);
    pen::BinaryStructure s = pen::binary_structure(ldpc, erased);
    if (s.inactivations > 0 && !s.cap_inact && !s.cap_erasures) stalled = erased;
  }
  if (stalled.empty()) throw TestAbort("test setup: no parity-only pattern with inactivation found");

  for (bool trailers : {false, true}) {
    std::vector<uint8_t> erased = parity_subset(ira, 0.4, env.rng);
    uint32_t stride = trailers ? 144 : 128;
    Block& block = blocks.add(host, ira, 128, stride, trailers, erased);
    run_parity_only(env, host, counter, 0, block, 0);
    run_parity_only(env, host, counter, 0, block, 200);
    Block& hard = blocks.add(host, ldpc, 64, trailers ? 96 : 64, trailers, stalled);
    run_parity_only(env, host, counter, 1, hard, 0);

    // The same loss with RESTORE_PARITY has a data phase and needs scratch
    pen::BinaryStructure s = pen::binary_structure(ira, erased);
    Job& none = decode(host, 0, block, true, 0);
    expect_outcome(none, pen::OUT_SCRATCH_TOO_SMALL);
    host.wait_all();
    Job& restore = decode(host, 0, block, true, static_cast<int>(s.erased_count + s.rank));
    expect_outcome(restore, pen::OUT_COMPLETE);
    host.wait_all();
    checker().check(restore.record.restored > 0, "RESTORE_PARITY restored no parity segment");
  }
}

// RS profile: parity-only DECODE reads nothing and skips the inversion
TB_TEST(sched_parity_only_rs) {
  (void)args;
  noisy_memory(env);
  bring_up(host);
  Blocks blocks;
  BitmapCounter counter(env);
  const pen::Code& rs = case_code("rs_40_8_sys");
  host.load_profile(0, rs, 0, 0);
  uint32_t r = rs.n - rs.k;
  for (bool trailers : {false, true}) {
    for (uint32_t count : {1u, r}) {
      std::vector<uint8_t> erased(rs.n, 0);
      std::vector<uint8_t> pick = random_count(r, count, env.rng);
      for (uint32_t j = 0; j < r; j++) erased[rs.k + j] = pick[j];
      Block& block = rs_block(host, blocks, rs, 256, trailers ? 272 : 256, trailers, erased);
      run_parity_only(env, host, counter, 0, block, 0);
    }
  }
}

// ============================================================================
// Bitmap check pass
// ============================================================================

// A two-beat bitmap whose second beat holds a source whose variable state
// word becomes uncorrectable after the data phase. The check pass must fail
// the job before the first beat goes out, so each beat is written once and
// only with the bits of the failed job.
TB_TEST(sched_bitmap_check) {
  (void)args;
  bring_up(host);
  Blocks blocks;
  BitmapCounter counter(env);
  Flipper flipper(env);
  static pen::Code code = make_code(SHAPE_IRA, 512, 256, 151);
  host.load_profile(0, code, 0, 0);

  std::vector<uint8_t> erased;
  uint32_t victim = 0;
  for (int attempt = 0; attempt < 50 && erased.empty(); attempt++) {
    std::vector<uint8_t> candidate = peelable_erasures(code, 60, env.rng);
    bool low = false;
    for (uint32_t v = 0; v < 128; v++) low |= candidate[v] != 0;
    for (victim = 128; victim < code.k && !candidate[victim]; victim++) {
    }
    if (low && victim < code.k) erased = candidate;
  }
  if (erased.empty()) throw TestAbort("test setup: no pattern with erased sources in both bitmap beats");

  Block& block = blocks.add(host, code, 256, 256, false, erased);
  Job& job = decode(host, 0, block, false, -1, false);
  counter.watch(job);
  checker().check(job.pred.record.recovered > 0, "test setup: the model recovers no source segment");
  checker().note("victim word " + std::to_string(victim));

  // once every segment the job writes has had its write issued
  int array = find_ram({"peel", "u_var"});
  WordFlip& flip = flipper.add(array, static_cast<int>(victim), 2, env.rng);
  auto pending = std::make_shared<std::vector<uint32_t>>(job.pred.written);
  const Block* target = &block;
  flip.start = [&env, pending, target] {
    for (const OutstandingWrite& write : env.axi.outstanding_writes())
      pending->erase(std::remove_if(pending->begin(), pending->end(),
                                    [&](uint32_t v) {
                                      return segment_range(*target, v).overlaps({write.addr, write.beats * 16ull});
                                    }),
                     pending->end());
    return pending->empty();
  };
  expect_stopped(job, pen::OUT_ECC_ERROR);
  host.ring_doorbell();
  host.wait_all();
  env.run(16);

  checker().check(flip.applied > 0, "test setup: the flip was never applied");
  checker().check(env.apb_read(R_STAT_ECC_UE) > 0, "STAT_ECC_UE did not count the uncorrectable word");
  counter.check_once(job);
}

// ============================================================================
// Error flags across jobs
// ============================================================================

// An uncorrectable recovery matrix word fails an RS data phase. The jobs
// after it, binary ones and an RS one without a data phase, must not see
// that error again.
TB_TEST(sched_rs_error_then_binary) {
  (void)args;
  bring_up(host);
  Blocks blocks;
  Flipper flipper(env);
  const pen::Code& rs = case_code("rs_40_8_sys");
  const pen::Code& ira = small_ira();
  host.load_profile(0, rs, 0, 0);
  host.load_profile(1, ira, 4000, 2000);

  std::vector<uint8_t> erased = random_count(rs.n, 5, env.rng);
  erased[env.rng.below(rs.k)] = 1;
  Block& block = rs_block(host, blocks, rs, 256, 256, false, erased);
  pen::RsStructure r = pen::rs_structure(rs, erased);
  int word = -1;
  for (size_t t = 0; t < r.received.size() && word < 0; t++)
    for (const auto& row : r.recovery)
      if (row[t] != 0) word = static_cast<int>(8 * r.received[t]);
  if (word < 0) throw TestAbort("test setup: the recovery matrix is zero");

  Job& failing = decode(host, 0, block, false, -1, false);
  WordFlip& flip = flipper.add(find_ram({"gfinv"}), word, 2, env.rng);
  flip.sticky = true;
  flip.stop = [&failing] { return failing.done; };
  expect_stopped(failing, pen::OUT_ECC_ERROR);
  host.ring_doorbell();
  host.wait_all();
  checker().check(flip.applied > 0, "test setup: the flip was never applied");

  Block& next = blocks.add(host, ira, 128, 128, false, peelable_erasures(ira, 8, env.rng));
  expect_outcome(decode(host, 1, next), pen::OUT_COMPLETE);
  std::vector<uint8_t> parity(rs.n, 0);
  parity[rs.k] = 1;
  Block& quiet = rs_block(host, blocks, rs, 256, 256, false, parity);
  expect_outcome(decode(host, 0, quiet), pen::OUT_COMPLETE);
  host.wait_all();
}

}  // namespace tb
