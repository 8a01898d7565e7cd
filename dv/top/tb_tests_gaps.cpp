// ============================================================================
// tb_tests_gaps.cpp : halts between phases, commit errors, parity-only RS CHECK
// ============================================================================

#include <algorithm>
#include <map>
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

// The engine halts, the jobs in progress end without a record, and nothing
// is outstanding afterwards
void await_halt(Env& env, Host& host, const HeldRecord& held, const std::vector<Job*>& lost) {
  Checker& c = checker();
  for (Job* job : lost) job->discarded = true;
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

// The held response returns with SLVERR
void release_halt(Env& env, Host& host, const HeldRecord& held, const std::vector<Job*>& lost) {
  checker().check((env.apb_read(R_STATUS) & STATUS_RING_ERROR) == 0, "STATUS.RING_ERROR set while the response was held");
  env.axi.b_hold = {};
  await_halt(env, host, held, lost);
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

// Requests of the job under test, as they are issued
class RequestLog : public WriteJudge {
 public:
  struct Entry {
    uint64_t cycle;
    bool     write;
    uint64_t addr;
    uint32_t beats;
  };

  RequestLog(Env& env, Host& host) : env_(env), host_(host) { host_.monitors.push_back(this); }
  ~RequestLog() override {
    auto& list = host_.monitors;
    list.erase(std::remove(list.begin(), list.end(), this), list.end());
  }

  void on_ar(uint64_t addr, uint32_t beats, const uint8_t* data) override {
    (void)data;
    entries.push_back({env_.cycle, false, addr, beats});
  }
  void on_aw(uint64_t addr, uint32_t beats) override { entries.push_back({env_.cycle, true, addr, beats}); }
  void on_write(uint64_t addr, const uint8_t* data, uint16_t strobes) override { (void)addr, (void)data, (void)strobes; }
  void on_b(uint64_t addr, uint32_t beats, uint8_t resp) override { (void)addr, (void)beats, (void)resp; }

  std::vector<Entry> entries;

 private:
  Env&  env_;
  Host& host_;
};

// Trials of one binary DECODE, each from reset with the same block and
// descriptors. The memory has no jitter, returns reads in order and takes
// every transfer at once, and APB accesses have no gaps, so the trials
// repeat cycle for cycle up to the release of the held record response.
// Cycles are counted from the doorbell, and a register read is placed by
// the cycle of its access phase.
class ScratchTrials {
 public:
  ScratchTrials(Env& env, Host& host) : env_(env), host_(host), log_(env, host) {
    env_.apb_gaps = false;
    env_.axi.config.read_latency = 40;
    env_.axi.config.reorder = false;
    bring_up_halt(host_);
    block_ = &blocks_.add(host_, halt_code(), 16, 16, false, peelable_erasures(halt_code(), 8, env_.rng));
    desc_ = host_.coding(pen::OP_DECODE, 0, *block_, 40);
  }

  void start();
  uint64_t now() const { return env_.cycle - doorbell_; }
  void run_to(uint64_t at);
  uint32_t read_at(uint64_t at, uint32_t reg);
  JobStatus status_at(uint64_t at);
  void release();
  void check_bitmap_read();
  uint64_t first_data_request() const;
  std::vector<RequestLog::Entry> job_requests(uint64_t from) const;

  Env&            env_;
  Host&           host_;
  Blocks          blocks_;
  Block*          block_ = nullptr;
  pen::Descriptor desc_;
  RequestLog      log_;
  HeldRecord      held_;
  Job*            abort_ = nullptr;
  Job*            job_ = nullptr;
  uint64_t        doorbell_ = 0;
  uint64_t        bitmap_at_ = 0;   // of the first trial
  size_t          log_from_ = 0;
  uint32_t        count_ = 0;
};

void ScratchTrials::start() {
  count_++;
  env_.axi.b_hold = {};
  env_.reset(8);
  host_.after_reset();
  env_.axi.errors.clear();
  bring_up_halt(host_);
  write_block(*block_, env_.axi.memory, env_.rng);
  held_ = hold_next_record(env_, host_);
  abort_ = &post_stray_abort(host_);
  job_ = &host_.post(desc_, false, block_);
  expect_outcome(*job_, pen::OUT_COMPLETE);
  log_from_ = log_.entries.size();
  host_.ring_doorbell();
  doorbell_ = env_.cycle;
}

void ScratchTrials::run_to(uint64_t at) {
  if (now() > at) throw TestAbort("test setup: trial is past cycle " + std::to_string(at));
  env_.run(at - now());
}

uint32_t ScratchTrials::read_at(uint64_t at, uint32_t reg) {
  run_to(at - 1);
  return env_.apb_read(reg);
}

JobStatus ScratchTrials::status_at(uint64_t at) {
  run_to(at - 1);
  JobStatus status = read_job_status(env_);
  status.cycle -= doorbell_;
  return status;
}

// The held response is let go in this cycle and returns with SLVERR
void ScratchTrials::release() {
  if (!write_outstanding(env_, held_.range))
    throw TestAbort("test setup: the held record write is not outstanding at the release");
  env_.axi.b_hold = {};
}

// The erasure bitmap read falls on the same cycle in every trial
void ScratchTrials::check_bitmap_read() {
  uint64_t at = 0;
  for (size_t i = log_from_; i < log_.entries.size() && !at; i++)
    if (!log_.entries[i].write && log_.entries[i].addr == desc_.erasure_addr) at = log_.entries[i].cycle - doorbell_;
  if (!at) throw TestAbort("test setup: trial " + std::to_string(count_) + " read no erasure bitmap");
  if (!bitmap_at_) bitmap_at_ = at;
  if (at != bitmap_at_)
    throw TestAbort("test setup: the trials do not repeat (erasure bitmap read at " + std::to_string(at) + " and " +
                    std::to_string(bitmap_at_) + ")");
}

// Requests of the job's data phase and later phases: the block, the scratch
// area and the unrecovered bitmap
std::vector<RequestLog::Entry> ScratchTrials::job_requests(uint64_t from) const {
  pen::Range block = block_range(*block_);
  pen::Range scratch{desc_.scratch_base, uint64_t(desc_.scratch_slots) * desc_.stride};
  pen::Range unrec{desc_.unrec_addr, pen::bitmap_bytes(halt_code().k)};
  std::vector<RequestLog::Entry> found;
  for (size_t i = log_from_; i < log_.entries.size(); i++) {
    const RequestLog::Entry& e = log_.entries[i];
    pen::Range range{e.addr, e.beats * 16ull};
    if (e.cycle - doorbell_ < from) continue;
    if (range.overlaps(block) || range.overlaps(scratch) || (e.write && range.overlaps(unrec))) found.push_back(e);
  }
  return found;
}

uint64_t ScratchTrials::first_data_request() const {
  std::vector<RequestLog::Entry> found = job_requests(0);
  return found.empty() ? 0 : found.front().cycle - doorbell_;
}

}  // namespace

// JOB_STATUS is read at every cycle of two trials that never halt, one
// cycle apart, to find the one cycle S of the scratch check. Two more
// trials release the held record response early and read STATUS at every
// cycle to find the delay from the release to the first cycle in which
// RING_ERROR reads as set. Released so that the halt takes effect in S,
// the job must issue no request of its data phase, show RECORD until it
// is discarded, and write nothing. Releases one cycle earlier and later
// put the halt in the structure phase and in the data phase, which the job
// finishes.
TB_TEST(halt_scratch_check) {
  (void)args;
  Checker& c = checker();
  ScratchTrials trials(env, host);
  const uint64_t LIMIT = 20000;

  // Phase of every cycle, up to the data phase
  std::map<uint64_t, JobStatus> phases;
  uint64_t first_data = 0;
  for (uint64_t offset = 0; offset < 2; offset++) {
    trials.start();
    uint64_t at = 2 + offset;
    for (;; at += 2) {
      JobStatus status = trials.status_at(at);
      phases[at] = status;
      if (status.valid && status.seq == trials.job_->seq && status.phase >= PHASE_DATA) break;
      if (at > LIMIT) throw TestAbort("test setup: JOB_STATUS never showed the data phase");
    }
    wait_until(env, host, [&] { return trials.first_data_request() != 0; }, LIMIT, "the first data-phase request");
    trials.check_bitmap_read();
    uint64_t first = trials.first_data_request();
    if (first_data && first != first_data)
      throw TestAbort("test setup: the first data-phase request moved from " + std::to_string(first_data) + " to " +
                      std::to_string(first));
    first_data = first;
  }
  std::vector<uint64_t> scratch;
  for (const auto& entry : phases)
    if (entry.second.shows(*trials.job_, PHASE_SCRATCH, 0)) scratch.push_back(entry.first);
  if (scratch.empty()) {
    c.fail("JOB_STATUS never showed SCRATCH between the structure and the data phase");
    return;
  }
  const uint64_t S = scratch.front();
  c.check(scratch.size() == 1, "JOB_STATUS showed SCRATCH for " + std::to_string(scratch.size()) + " cycles");
  c.check(phases.count(S - 1) && phases[S - 1].shows(*trials.job_, PHASE_STRUCTURE, 0),
          "the cycle before SCRATCH shows " + std::string(job_phase_name(phases[S - 1].phase)));
  c.check(phases.count(S + 1) && phases[S + 1].shows(*trials.job_, PHASE_DATA, 0),
          "the cycle after SCRATCH shows " + std::string(job_phase_name(phases[S + 1].phase)));
  c.check(first_data > S, "a data-phase request at " + std::to_string(first_data) + " before SCRATCH at " +
                              std::to_string(S));
  c.note("SCRATCH at " + std::to_string(S) + " cycles after the doorbell, first data-phase request at " +
         std::to_string(first_data));

  // Delay from the release to RING_ERROR, from a release in the structure phase
  const uint64_t early = std::max<uint64_t>(trials.bitmap_at_ + 1, S > 40 ? S - 40 : 1);
  uint64_t seen = 0;
  for (uint64_t offset = 0; offset < 2; offset++) {
    trials.start();
    trials.run_to(early);
    trials.release();
    for (uint64_t at = early + 1 + offset;; at += 2) {
      if (trials.read_at(at, R_STATUS) & STATUS_RING_ERROR) {
        seen = seen ? std::min(seen, at) : at;
        break;
      }
      if (at > early + 2000) throw TestAbort("test setup: RING_ERROR not set after the release");
    }
    trials.check_bitmap_read();
  }
  const uint64_t delay = seen - early;
  if (delay < 2) throw TestAbort("test setup: RING_ERROR follows the release within a cycle, so no read can precede it");
  if (delay > S) throw TestAbort("test setup: the halt takes longer than the job takes to reach SCRATCH");
  c.note("RING_ERROR first reads as set " + std::to_string(delay) + " cycles after the release");

  // Halts in S - 1, S and S + 1, each placed by one register read
  struct Placement {
    int64_t     shift;
    uint64_t    read;
    uint32_t    reg;
    const char* what;
  };
  const Placement placements[] = {
      {0, S - 1, R_STATUS, "RING_ERROR clear in the cycle before SCRATCH"},
      {0, S, R_STATUS, "RING_ERROR set in the SCRATCH cycle"},
      {0, S, R_JOB_STATUS, "SCRATCH shown in the cycle of the halt"},
      {-1, S - 2, R_STATUS, "RING_ERROR clear before a halt in the structure phase"},
      {1, S, R_STATUS, "RING_ERROR clear in the SCRATCH cycle before a halt in the data phase"},
  };
  for (const Placement& place : placements) {
    trials.start();
    uint64_t release = S - delay + place.shift;
    trials.run_to(release);
    trials.release();
    uint32_t value = trials.read_at(place.read, place.reg);
    bool ok = false;
    if (place.reg == R_JOB_STATUS) {
      ok = (value >> 31) && (value & 0xFFFF) == trials.job_->seq && ((value >> 16) & 0xF) == PHASE_SCRATCH;
    } else {
      bool set = (value & STATUS_RING_ERROR) != 0;
      ok = place.shift == 0 && place.read == S ? set : !set;
    }
    c.check(ok, std::string(place.what) + ": read " + hex(value) + " at " + std::to_string(place.read));

    // After the halt the job shows the phase it finishes, then RECORD until
    // it is discarded. SCRATCH lasts its one cycle only.
    const uint32_t halted = place.shift < 0 ? PHASE_STRUCTURE : place.shift == 0 ? PHASE_SCRATCH : PHASE_DATA;
    bool discarded = false, recorded = false;
    for (uint64_t at = place.read + 2; at < place.read + LIMIT; at += 2) {
      JobStatus status = trials.status_at(at);
      if (!status.valid) {
        discarded = true;
        break;
      }
      recorded |= status.phase == PHASE_RECORD;
      bool finishing = halted != PHASE_SCRATCH && !recorded && status.phase == halted;
      if (!c.check(status.seq == trials.job_->seq && (finishing || status.phase == PHASE_RECORD),
                   "job halted in " + std::string(job_phase_name(halted)) + " shows " +
                       job_phase_name(status.phase) + " at " + std::to_string(at)))
        break;
    }
    c.check(discarded, "the halted job was not discarded within " + std::to_string(LIMIT) + " cycles");
    await_halt(env, host, trials.held_, {trials.abort_, trials.job_});
    trials.check_bitmap_read();

    // Data-phase requests: none for a halt in the structure phase or the
    // scratch check, every read the model makes for one in the data phase
    std::vector<RequestLog::Entry> requests = trials.job_requests(0);
    if (place.shift <= 0) {
      c.check(requests.empty(), "job halted in " + std::string(place.shift ? "the structure phase" : "SCRATCH") +
                                    " issued " + std::to_string(requests.size()) + " data-phase requests, the first " +
                                    (requests.empty() ? std::string() : hex(requests.front().addr)) + " at " +
                                    (requests.empty() ? std::string() : std::to_string(requests.front().cycle - trials.doorbell_)));
    } else {
      uint32_t missing = 0;
      for (const pen::Range& range : trials.job_->pred.data_reads) {
        bool read = false;
        for (const RequestLog::Entry& e : requests)
          read |= !e.write && pen::Range{e.addr, e.beats * 16ull}.overlaps(range);
        missing += !read;
      }
      c.check(missing == 0, "job halted in DATA left " + std::to_string(missing) + " of the model's " +
                                std::to_string(trials.job_->pred.data_reads.size()) + " data reads unissued");
      for (const RequestLog::Entry& e : requests)
        c.check(!(e.write && pen::Range{e.addr, e.beats * 16ull}.overlaps(
                                 {trials.desc_.unrec_addr, pen::bitmap_bytes(halt_code().k)})),
                "job halted in DATA wrote its unrecovered bitmap");
      c.note("job halted in DATA issued " + std::to_string(requests.size()) + " data-phase requests");
    }
  }

  // Recovery after the halt in the scratch check
  trials.start();
  trials.run_to(S - delay);
  trials.release();
  await_halt(env, host, trials.held_, {trials.abort_, trials.job_});
  c.check(trials.job_requests(0).empty(), "job halted in SCRATCH issued a data-phase request");
  recover(env, host, trials.held_);
  fresh_job(env, host, trials.blocks_, trials.job_->seq);
  c.note(std::to_string(trials.count_) + " trials");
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
