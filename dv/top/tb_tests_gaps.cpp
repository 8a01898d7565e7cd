// ============================================================================
// tb_tests_gaps.cpp : halts between phases, commit errors, parity-only RS CHECK
// ============================================================================

#include <algorithm>
#include <memory>
#include <string>
#include <vector>

#include "pen_ram_flip.h"
#include "tb_ctl.h"

namespace tb {

namespace {

// ============================================================================
// Ring error held until a chosen point
// ============================================================================

constexpr uint32_t PEEL_SOURCE = 2;

const pen::Code& halt_code() {
  static pen::Code code = make_code(SHAPE_IRA, 64, 32, 401);
  return code;
}

// The next record write gets SLVERR, and its response is held until the
// test lets it go
struct HeldRecord {
  uint32_t   entry = 0;
  size_t     rule = 0;
  pen::Range range;
};

HeldRecord hold_next_record(Env& env, Host& host) {
  HeldRecord held;
  held.entry = host.records_seen % host.cq_entries();
  held.range = {host.cq_base + static_cast<uint64_t>(held.entry) * pen::RECORD_BYTES, 16};
  ErrorRule rule;
  rule.write = true;
  rule.range = held.range;
  rule.count = 1;
  env.axi.errors.push_back(rule);
  held.rule = env.axi.errors.size() - 1;
  env.axi.b_hold = held.range;
  return held;
}

// An ABORT of a sequence number never fetched completes when it is
// dispatched, so its record is the one held while the next job runs
Job& post_stray_abort(Host& host) {
  pen::Descriptor abort;
  abort.opcode = pen::OP_ABORT;
  abort.tag = 0x5A5A;
  abort.target_seq = static_cast<uint16_t>(host.next_seq + 1000);
  Job& job = host.post(abort, false);
  expect_outcome(job, pen::OUT_NOT_FOUND);
  return job;
}

uint32_t erasure_reads(const Env& env, const Job& job) {
  uint32_t count = 0;
  for (const ReadLog& read : env.axi.reads)
    count += read.cycle >= job.post_cycle && read.addr == job.desc.erasure_addr;
  return count;
}

// The held response returns with SLVERR. The engine halts, the jobs in
// progress end without a record, and nothing is outstanding afterwards
void release_halt(Env& env, Host& host, const HeldRecord& held, const std::vector<Job*>& lost) {
  Checker& c = checker();
  c.check((env.apb_read(R_STATUS) & STATUS_RING_ERROR) == 0, "STATUS.RING_ERROR set while the response was held");
  for (Job* job : lost) job->discarded = true;
  env.axi.b_hold = {};
  wait_until(env, host, [&] {
    uint32_t status = env.apb_read(R_STATUS);
    return (status & STATUS_RING_ERROR) && !(status & STATUS_BUSY);
  }, 400000, "the halt and the end of the jobs in progress");
  c.check(env.axi.errors[held.rule].injected == 1, "the record write error was not injected");
  c.check((env.apb_read(R_IRQ_STATUS) & IRQ_RING_ERROR) != 0, "IRQ_STATUS.RING_ERROR not set");
  c.check((env.apb_read(R_CQ_HEAD) & 0xFFF) == held.entry, "CQ_HEAD moved past the failed record");
  c.check(env.apb_read(R_JOB_STATUS) == 0, "JOB_STATUS shows a job after the jobs in progress ended");
  for (const Job* job : lost)
    c.check(!job->done, "job " + std::to_string(job->seq) + " in progress at the ring error wrote a record");
}

// Recovery of the interface specification, section 8
void recover(Env& env, Host& host, const HeldRecord& held) {
  Checker& c = checker();
  host.enable(false);
  wait_until(env, host, [&] { return (env.apb_read(R_STATUS) & STATUS_IDLE) != 0; }, 400000, "idle");
  host.enable(true);
  env.apb_write(R_IRQ_STATUS, IRQ_RING_ERROR);
  c.check((env.apb_read(R_STATUS) & STATUS_RING_ERROR) == 0, "RING_ERROR not cleared by disable and enable");
  host.forget_entry(held.entry);
  env.axi.errors.clear();
}

// A job after recovery completes and takes the next sequence number
void fresh_job(Env& env, Host& host, Blocks& blocks, uint16_t last) {
  Block& block = blocks.add(host, halt_code(), 16, 16, false, peelable_erasures(halt_code(), 8, env.rng));
  std::vector<uint8_t> before = block_image(env, block);
  Job& job = decode(host, 0, block);
  expect_outcome(job, pen::OUT_COMPLETE);
  host.wait_all();
  check_recovered_set(env, job, block, before);
  checker().check(job.seq == static_cast<uint16_t>(last + 1),
                  "job after recovery has sequence " + std::to_string(job.seq) + ", expected " +
                      std::to_string(last + 1));
}

void bring_up_halt(Host& host) {
  bring_up(host);
  host.load_profile(0, halt_code(), 0, 0);
  host.wait_all();
}

}  // namespace

// ============================================================================
// Halt at the end of a structure phase
// ============================================================================

// The erasure bitmap read is slowed by 400 cycles, so the halt reaches the
// binary DECODE while its structure phase waits for the bitmap
TB_TEST(halt_structure_end) {
  (void)args;
  bring_up_halt(host);
  Blocks blocks;
  const pen::Code& code = halt_code();
  Block& block = blocks.add(host, code, 16, 16, false, peelable_erasures(code, 8, env.rng));

  HeldRecord held = hold_next_record(env, host);
  Job& abort = post_stray_abort(host);
  Job& job = decode(host, 0, block, false, -1, false);
  pen::Range bitmap{job.desc.erasure_addr, 16};
  env.axi.slow_reads.push_back({bitmap, 400});
  ReadCursor meta(env);
  host.ring_doorbell();
  wait_until(env, host, [&] { return meta.seen(bitmap) && write_outstanding(env, held.range); }, 400000,
             "the erasure bitmap read and the held record write");
  checker().check(host.segment_reads(block) == 0, "test setup: the job read its block before the release");
  checker().check(read_job_status(env).shows(job, PHASE_STRUCTURE, 0),
                  "test setup: JOB_STATUS does not show the structure phase at the release");
  release_halt(env, host, held, {&abort, &job});
  checker().note("the halted job made " + std::to_string(host.segment_reads(block)) + " segment reads");
  env.axi.slow_reads.clear();
  recover(env, host, held);
  fresh_job(env, host, blocks, job.seq);
}

// ============================================================================
// Halt in the scratch check
// ============================================================================

namespace {

// One trial of the scratch check search, timed from the doorbell
struct Trial {
  int64_t  release = 0;     // -1: at the first segment read
  uint64_t bitmap_at = 0;   // erasure bitmap read
  uint64_t first_read = 0;  // first segment read, 0 for none
};

// Every trial starts from reset with the same block and descriptors. The
// memory has no jitter, returns reads in order and takes every transfer at
// once, and APB accesses have no gaps, so the trials repeat cycle for
// cycle up to the release.
class ScratchSearch {
 public:
  ScratchSearch(Env& env, Host& host) : env_(env), host_(host) {
    env_.apb_gaps = false;
    env_.axi.config.read_latency = 40;
    env_.axi.config.reorder = false;
    bring_up_halt(host_);
    block_ = &blocks_.add(host_, halt_code(), 16, 16, false, peelable_erasures(halt_code(), 8, env_.rng));
    desc_ = host_.coding(pen::OP_DECODE, 0, *block_, 40);
  }

  Trial run(int64_t release, bool full);
  uint32_t trials() const { return trials_; }

 private:
  Env&            env_;
  Host&           host_;
  Blocks          blocks_;
  Block*          block_ = nullptr;
  pen::Descriptor desc_;
  uint32_t        trials_ = 0;
};

Trial ScratchSearch::run(int64_t release, bool full) {
  Checker& c = checker();
  trials_++;
  env_.reset(8);
  host_.after_reset();
  env_.axi.errors.clear();
  bring_up_halt(host_);
  write_block(*block_, env_.axi.memory, env_.rng);

  HeldRecord held = hold_next_record(env_, host_);
  Job& abort = post_stray_abort(host_);
  Job& job = host_.post(desc_, false, block_);
  expect_outcome(job, pen::OUT_COMPLETE);
  host_.ring_doorbell();
  const uint64_t doorbell = env_.cycle;
  const pen::Range segments = block_range(*block_);
  if (release >= 0) {
    env_.run(static_cast<uint64_t>(release));
  } else {
    ReadCursor data(env_);
    wait_until(env_, host_, [&] { return data.seen(segments); }, 100000, "the first segment read");
  }

  Trial trial;
  trial.release = static_cast<int64_t>(env_.cycle - doorbell);
  c.check(write_outstanding(env_, held.range), "test setup: the held record write is not outstanding at the release");
  release_halt(env_, host_, held, {&abort, &job});
  for (const ReadLog& read : env_.axi.reads) {
    if (read.cycle < doorbell) continue;
    if (read.addr == desc_.erasure_addr && !trial.bitmap_at) trial.bitmap_at = read.cycle - doorbell;
    if (!trial.first_read && segments.overlaps({read.addr, read.beats * 16ull})) trial.first_read = read.cycle - doorbell;
  }
  c.note("release " + std::to_string(trial.release) + " cycles after the doorbell: erasure bitmap read at " +
         std::to_string(trial.bitmap_at) +
         (trial.first_read ? ", first segment read at " + std::to_string(trial.first_read) : ", no segment read"));
  if (full) {
    recover(env_, host_, held);
    fresh_job(env_, host_, blocks_, job.seq);
  }
  return trial;
}

}  // namespace

// The scratch check lies between the structure phase and the first request
// of the data phase, and lasts one cycle. A search over the release cycle
// finds the last release after which the job makes no segment read. Its
// halt arrives in the scratch check, and that of one cycle earlier at the
// end of the structure phase. Both are run again with recovery and a fresh
// job.
TB_TEST(halt_scratch_check) {
  (void)args;
  Checker& c = checker();
  ScratchSearch search(env, host);
  Trial first = search.run(-1, false);
  if (!first.first_read || !first.bitmap_at) throw TestAbort("test setup: the reference trial read no segment");

  int64_t reading = first.release;
  int64_t quiet = reading;
  for (int64_t step = 64;; step *= 2) {
    quiet = std::max<int64_t>(reading - step, static_cast<int64_t>(first.bitmap_at));
    Trial trial = search.run(quiet, false);
    c.check(trial.bitmap_at == first.bitmap_at, "test setup: the trials do not repeat (erasure bitmap read at " +
                                                    std::to_string(trial.bitmap_at) + " and " +
                                                    std::to_string(first.bitmap_at) + ")");
    if (!trial.first_read) break;
    if (quiet == static_cast<int64_t>(first.bitmap_at))
      throw TestAbort("test setup: every release after the erasure bitmap read let the job read its block");
    reading = quiet;
  }
  while (reading - quiet > 1) {
    int64_t middle = (quiet + reading) / 2;
    Trial trial = search.run(middle, false);
    c.check(trial.bitmap_at == first.bitmap_at, "test setup: the trials do not repeat");
    if (trial.first_read) {
      c.check(trial.first_read == first.first_read, "test setup: the first segment read moved from " +
                                                        std::to_string(first.first_read) + " to " +
                                                        std::to_string(trial.first_read));
      reading = middle;
    } else {
      quiet = middle;
    }
  }
  c.note("last release without a segment read: " + std::to_string(quiet) + " cycles after the doorbell, first read at " +
         std::to_string(first.first_read));

  Trial structure = search.run(quiet - 1, true);
  Trial scratch = search.run(quiet, true);
  c.check(!structure.first_read && !scratch.first_read,
          "a release at or before the last one without a segment read let the job read its block");
  c.note(std::to_string(search.trials()) + " trials");
}

// ============================================================================
// Halt in the failed-segment marking
// ============================================================================

// A received segment fails its CRC at retry limit 0, so a last structure
// phase marks it erased. That phase reads the erasure bitmap a second time,
// slowed by 400 cycles, and the halt reaches the job while it waits.
TB_TEST(halt_mark) {
  (void)args;
  bring_up_halt(host);
  Blocks blocks;
  const pen::Code& code = halt_code();
  Block& block = blocks.add(host, code, 16, 32, true, peelable_erasures(code, 8, env.rng));
  pen::Descriptor desc = host.coding(pen::OP_DECODE, 0, block, 40);
  desc.retry_limit = 0;
  pen::Model probe = host.model;
  pen::Prediction plan = probe.predict(desc, host.next_seq, env.axi.memory);
  uint32_t victim = code.n;
  for (uint32_t v = 0; v < code.n && victim == code.n; v++)
    for (const pen::Range& range : plan.data_reads)
      if (!block.erased[v] && range.overlaps({block.segment(v), block.T})) victim = v;
  if (victim == code.n) throw TestAbort("test setup: the model reads no received segment");
  uint64_t at = block.segment(victim) + block.T;
  env.axi.memory.write(at, static_cast<uint8_t>(env.axi.memory.read(at) ^ 0x5A));
  std::vector<uint8_t> before = block_image(env, block);

  HeldRecord held = hold_next_record(env, host);
  Job& abort = post_stray_abort(host);
  Job& job = host.post(desc, false, &block);
  expect_outcome(job, pen::OUT_CRC_ERROR);
  env.axi.slow_reads.push_back({{desc.erasure_addr, 16}, 400});
  host.ring_doorbell();
  wait_until(env, host, [&] { return erasure_reads(env, job) >= 2 && write_outstanding(env, held.range); }, 400000,
             "the erasure bitmap read of the marking phase");
  checker().check(read_job_status(env).shows(job, PHASE_MARK, 0),
                  "test setup: JOB_STATUS does not show the marking phase at the release");
  release_halt(env, host, held, {&abort, &job});
  Checker& c = checker();
  c.check(erasure_reads(env, job) == 2, "the halted job read its erasure bitmap " +
                                            std::to_string(erasure_reads(env, job)) + " times");
  c.check(block_image(env, block) == before, "the halted job changed its block");
  env.axi.slow_reads.clear();
  recover(env, host, held);
  fresh_job(env, host, blocks, job.seq);
}

// ============================================================================
// Errors at the end of a commit
// ============================================================================

// SLVERR on the commit write of one segment, with TRAILERS and with CHECK.
// The commit runs to its end and the job completes with BUS_ERROR, listing
// every erased source.
TB_TEST(commit_bus_error) {
  (void)args;
  bring_up_halt(host);
  Blocks blocks;
  Checker& c = checker();
  const pen::Code& code = halt_code();
  for (int check = 0; check < 2; check++) {
    Block& block = blocks.add(host, code, 64, check ? 64 : 80, !check, peelable_erasures(code, 8, env.rng));
    pen::Descriptor desc = host.coding(pen::OP_DECODE, 0, block, 40);
    desc.check = check != 0;
    desc.retry_limit = 1;
    pen::Model probe = host.model;
    pen::Prediction plan = probe.predict(desc, host.next_seq, env.axi.memory);
    if (plan.written.empty()) throw TestAbort("test setup: the model writes no segment");
    uint32_t victim = plan.written[env.rng.below(static_cast<uint32_t>(plan.written.size()))];
    ErrorRule rule;
    rule.write = true;
    rule.range = {block.segment(victim), block.T};
    env.axi.errors.push_back(rule);
    host.faults.write_errors = {rule.range};
    std::vector<uint8_t> before = block_image(env, block);
    Job& job = host.post(desc, true, &block);
    host.faults = {};
    expect_outcome(job, pen::OUT_BUS_ERROR);
    host.wait_all();
    c.check(env.axi.errors.back().injected > 0, "the commit write of segment " + std::to_string(victim) +
                                                    " never got its error response");
    std::vector<uint8_t> after = block_image(env, block);
    size_t offset = static_cast<size_t>(victim) * block.stride;
    c.check(std::equal(after.begin() + offset, after.begin() + offset + block.T, before.begin() + offset),
            "segment " + std::to_string(victim) + " was written although its write had an error response");
    env.axi.errors.clear();
  }
  env.run(16);
  c.check(env.apb_read(stat_outcome(pen::OUT_BUS_ERROR)) == 2, "STAT_OUT_BUS_ERROR does not count both jobs");
  fresh_job(env, host, blocks, static_cast<uint16_t>(host.next_seq - 1));
}

// The second half of a 40-entry record is made uncorrectable once the
// commit has read scratch for the first time. The data phase of a peeling
// DECODE with fewer than 64 record entries reads no scratch, and the commit
// walks the record in order a few entries ahead of its copies, so it meets
// these words and the data phase does not.
TB_TEST(commit_ecc_error) {
  (void)args;
  bring_up(host);
  static pen::Code code = make_code(SHAPE_IRA, 128, 64, 402);
  host.load_profile(0, code, 0, 0);
  host.wait_all();
  Blocks blocks;
  Checker& c = checker();
  Block& block = blocks.add(host, code, 16, 32, true, peelable_erasures(code, 40, env.rng));
  pen::BinaryStructure s = pen::binary_structure(code, block.erased);
  uint32_t entries = static_cast<uint32_t>(s.record_checks.size());
  if (entries < 32) throw TestAbort("test setup: the record holds " + std::to_string(entries) + " entries");

  Job& job = decode(host, 0, block, false, -1, false);
  expect_outcome(job, pen::OUT_COMPLETE);
  Flipper flipper(env);
  int array = find_ram({"peel", "queue"});
  auto commit = std::make_shared<ReadCursor>(env);
  pen::Range scratch = job.pred.scratch;
  std::vector<WordFlip*> flips;
  for (uint32_t entry = entries / 2; entry < entries; entry++) {
    WordFlip& flip = flipper.add(array, static_cast<int>(entry), 2, env.rng);
    flip.sticky = true;
    flip.start = [commit, scratch] { return commit->seen(scratch); };
    flip.stop = [&job] { return job.done; };
    flips.push_back(&flip);
  }
  c.note("flipping two bits in words " + std::to_string(entries / 2) + " to " + std::to_string(entries - 1) +
         " of " + pen_ram_name(array));
  uint32_t ue_before = env.apb_read(stat_ecc_ue(PEEL_SOURCE));
  host.ring_doorbell();
  expect_stopped(job, pen::OUT_ECC_ERROR);
  host.wait_all();
  env.run(16);

  uint32_t applied = 0;
  for (const WordFlip* flip : flips) applied += flip->applied;
  c.check(applied > 0, "test setup: no record word was flipped");
  c.check(env.apb_read(stat_ecc_ue(PEEL_SOURCE)) > ue_before, "STAT_UE_PEEL did not count the record word");
  c.check((env.apb_read(R_IRQ_STATUS) & IRQ_ECC_UE) != 0, "IRQ_STATUS.ECC_UNCORRECTED not set");
  flipper.cancel();

  Block& next = blocks.add(host, code, 16, 32, true, peelable_erasures(code, 10, env.rng));
  std::vector<uint8_t> before = block_image(env, next);
  Job& after = decode(host, 0, next);
  expect_outcome(after, pen::OUT_COMPLETE);
  host.wait_all();
  check_recovered_set(env, after, next, before);
}

// ============================================================================
// RS CHECK DECODE that lost only parity
// ============================================================================

// With every parity segment lost and no RESTORE_PARITY, no residual check
// remains, so the CHECK job runs as a parity-only DECODE without CHECK: no
// data phase, no scratch slot and no read of the block. With two parities
// lost residual checks remain, and the data phase needs a slot for each.
TB_TEST(rscheck_parity_no_scratch) {
  (void)args;
  bring_up(host);
  const char* tables[] = {"rs_15_11_sys", "rs_15_11_root"};
  for (uint32_t slot = 0; slot < 2; slot++) host.load_profile(slot, case_code(tables[slot]), slot * 4096, 0);
  host.wait_all();
  Blocks blocks;
  Checker& c = checker();
  struct Case {
    Job*                 job;
    Block*               block;
    std::vector<uint8_t> before;
  };
  std::vector<Case> cases;

  for (uint32_t slot = 0; slot < 2; slot++) {
    const pen::Code& code = case_code(tables[slot]);
    for (int variant = 0; variant < 3; variant++) {
      bool trailers = variant == 1;
      std::vector<uint8_t> erased = parity_erased(code);
      if (variant == 2)
        for (uint32_t v = code.k + 2; v < code.n; v++) erased[v] = 0;
      Block& block = rs_block(host, blocks, code, 32, trailers ? 48 : 32, trailers, erased);
      pen::Descriptor desc = host.coding(pen::OP_DECODE, slot, block, 0);
      desc.check = true;
      desc.retry_limit = 1;
      Job& job = host.post(desc, false, &block);
      std::string who = "test setup: job " + std::to_string(job.seq) + " on " + tables[slot];
      if (variant < 2) {
        expect_outcome(job, pen::OUT_COMPLETE);
        c.check(job.expect.residual == 0 && job.expect.recovered == 0 && job.expect.restored == 0 &&
                    job.expect.attempts == 1,
                who + ": the model gives residual " + std::to_string(job.expect.residual) + ", recovered " +
                    std::to_string(job.expect.recovered) + ", attempts " + std::to_string(job.expect.attempts));
      } else {
        expect_outcome(job, pen::OUT_SCRATCH_TOO_SMALL);
        c.check(job.expect.residual == code.m - 2,
                who + ": the model gives residual " + std::to_string(job.expect.residual));
      }
      cases.push_back({&job, &block, block_image(env, block)});
    }
  }
  host.ring_doorbell();
  host.wait_all();

  for (const Case& item : cases) {
    std::string who = "job " + std::to_string(item.job->seq);
    c.check(host.segment_reads(*item.block) == 0, who + " read its block");
    c.check(block_image(env, *item.block) == item.before, who + " changed its block");
    check_recovered_set(env, *item.job, *item.block, item.before);
  }
}

}  // namespace tb
