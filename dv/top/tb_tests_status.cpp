// ============================================================================
// tb_tests_status.cpp : JOB_STATUS of the running coding job
// ============================================================================

#include <algorithm>
#include <map>

#include "tb_ctl.h"
#include "tb_tests.h"

namespace tb {

namespace {

// ============================================================================
// Register fields and phase codes
// ============================================================================

constexpr uint32_t JOB_VALID      = 1u << 31;
constexpr uint32_t JOB_RESERVED   = 0x7F000000u;

enum Phase : uint32_t {
  P_NONE         = 0x0,
  P_STRUCTURE    = 0x1,
  P_INVERSION    = 0x2,
  P_SCRATCH      = 0x3,
  P_DATA         = 0x4,
  P_LOCATION     = 0x5,
  P_MARK         = 0x6,
  P_COMMIT       = 0x7,
  P_BITMAP_CHECK = 0x8,
  P_BITMAP       = 0x9,
  P_RECORD       = 0xA
};

const char* phase_name(uint32_t phase) {
  static const char* const names[] = {"NONE",     "STRUCTURE", "INVERSION",    "SCRATCH", "DATA",  "LOCATION",
                                      "MARK",     "COMMIT",    "BITMAP_CHECK", "BITMAP",  "RECORD"};
  return phase <= P_RECORD ? names[phase] : "unused";
}

struct Sample {
  uint64_t cycle;
  uint32_t value;
  bool     valid() const { return (value & JOB_VALID) != 0; }
  uint16_t seq() const { return static_cast<uint16_t>(value & 0xFFFF); }
  uint32_t phase() const { return (value >> 16) & 0xF; }
  uint32_t attempt() const { return (value >> 20) & 0xF; }
};

// ============================================================================
// Memory requests with their cycles
// ============================================================================

struct Request {
  uint64_t cycle;
  bool     write;
  uint64_t addr;
  uint32_t beats;
};

// Logs every address handshake and passes the transfer on to the host
class RequestLog : public WriteJudge {
 public:
  RequestLog(Env& env, Host& host) : env_(env), host_(host) { env_.axi.judge = this; }
  ~RequestLog() override { env_.axi.judge = &host_; }

  std::vector<Request> requests;

  void on_ar(uint64_t addr, uint32_t beats, const uint8_t* data) override {
    requests.push_back({env_.cycle, false, addr, beats});
    host_.on_ar(addr, beats, data);
  }
  void on_aw(uint64_t addr, uint32_t beats) override {
    requests.push_back({env_.cycle, true, addr, beats});
    host_.on_aw(addr, beats);
  }
  void on_write(uint64_t addr, const uint8_t* data, uint16_t strobes) override {
    host_.on_write(addr, data, strobes);
  }
  void on_b(uint64_t addr, uint32_t beats, uint8_t resp) override { host_.on_b(addr, beats, resp); }

 private:
  Env&  env_;
  Host& host_;
};

// ============================================================================
// Polling
// ============================================================================

struct Polls {
  std::vector<Sample> status;
  std::vector<Sample> cq_head;
};

// Reads JOB_STATUS and CQ_HEAD in turn until every job has its record. The
// value read belongs to the cycle of the access phase, the last clock of
// the access.
void poll_all(Env& env, Host& host, Polls& polls, uint64_t max_cycles) {
  uint64_t limit = env.cycle + max_cycles;
  while (!host.all_done()) {
    if (env.cycle > limit) throw TestAbort("timed out polling JOB_STATUS");
    uint32_t value = env.apb_read(R_JOB_STATUS);
    polls.status.push_back({env.cycle - 1, value});
    host.service();
    value = env.apb_read(R_CQ_HEAD);
    polls.cq_head.push_back({env.cycle - 1, value});
    host.service();
  }
  uint32_t value = env.apb_read(R_JOB_STATUS);
  polls.status.push_back({env.cycle - 1, value});
}

// ============================================================================
// Expectations of one job from its descriptor and the model
// ============================================================================

bool shown(const Job& job) {
  if (job.desc.opcode != pen::OP_DECODE && job.desc.opcode != pen::OP_ENCODE) return false;
  uint8_t outcome = job.expect.outcome;
  return outcome != pen::OUT_BAD_DESCRIPTOR && outcome != pen::OUT_PROFILE_INVALID;
}

bool failed(const Job& job) {
  return job.expect.outcome != pen::OUT_COMPLETE && job.expect.outcome != pen::OUT_PARTIAL;
}

// Phases the job may pass through
bool phase_allowed(const Job& job, uint32_t phase) {
  bool rs = job.block && job.block->code->kind == pen::KIND_RS;
  switch (phase) {
    case P_STRUCTURE:
    case P_SCRATCH:
    case P_DATA:
    case P_BITMAP:
    case P_RECORD:
      return true;
    case P_INVERSION:
      return rs;
    case P_LOCATION:
      return job.desc.check;
    case P_MARK:
      return job.expect.outcome == pen::OUT_CRC_ERROR;
    case P_COMMIT:
      return (job.desc.trailers || job.desc.check) && !failed(job);
    case P_BITMAP_CHECK:
      return !failed(job);
    default:
      return false;
  }
}

// Kind of a memory request of the job, by address
enum RequestKind { RQ_NONE, RQ_ERASURE_READ, RQ_BLOCK_READ, RQ_BLOCK_WRITE, RQ_SCRATCH_READ, RQ_SCRATCH_WRITE,
                   RQ_BITMAP_WRITE };

RequestKind request_kind(const Job& job, const Request& request) {
  pen::Range range{request.addr, request.beats * 16ull};
  const pen::Prediction& pred = job.pred;
  if (!request.write && job.desc.opcode == pen::OP_DECODE &&
      range.overlaps({job.desc.erasure_addr, (job.block->code->n + 127) / 128 * 16ull}))
    return RQ_ERASURE_READ;
  if (pred.scratch.size && range.overlaps(pred.scratch)) return request.write ? RQ_SCRATCH_WRITE : RQ_SCRATCH_READ;
  if (range.overlaps(block_range(*job.block))) return request.write ? RQ_BLOCK_WRITE : RQ_BLOCK_READ;
  if (request.write && range.overlaps({job.desc.unrec_addr, (job.block->code->k + 127) / 128 * 16ull}))
    return RQ_BITMAP_WRITE;
  return RQ_NONE;
}

// The table of the interface specification, section 3.4
bool request_in_phase(RequestKind kind, uint32_t phase) {
  switch (kind) {
    case RQ_ERASURE_READ: return phase == P_STRUCTURE || phase == P_MARK;
    case RQ_BLOCK_READ: return phase == P_DATA;
    case RQ_SCRATCH_WRITE: return phase == P_DATA;
    case RQ_SCRATCH_READ:
    case RQ_BLOCK_WRITE: return phase == P_DATA || phase == P_COMMIT;
    case RQ_BITMAP_WRITE: return phase == P_BITMAP;
    default: return true;
  }
}

const char* kind_name(RequestKind kind) {
  static const char* const names[] = {"other", "erasure bitmap read", "segment read", "segment write",
                                      "scratch read", "scratch write", "bitmap write"};
  return names[kind];
}

// ============================================================================
// Checks of a polled run
// ============================================================================

struct Seen {
  std::vector<Sample> samples;
  std::map<uint32_t, uint32_t> phases;   // phase, samples
};

// first_seq is the sequence number of the first record in the ring
void check_polls(Host& host, const Polls& polls, const RequestLog& log, uint16_t first_seq,
                 const std::vector<uint32_t>& required_phases_of_all, const std::map<uint16_t, std::vector<uint32_t>>& required) {
  Checker& c = checker();
  std::map<uint16_t, Job*> by_seq;
  for (Job& job : host.jobs) by_seq[job.seq] = &job;

  // fields of every sample
  std::map<uint16_t, Seen> seen;
  int reported = 0;
  for (const Sample& sample : polls.status) {
    if (!sample.valid()) {
      if (sample.value != 0 && reported++ < 4) c.fail("JOB_STATUS reads " + hex(sample.value) + " with VALID clear");
      continue;
    }
    if ((sample.value & JOB_RESERVED) && reported++ < 4) c.fail("JOB_STATUS sets reserved bits: " + hex(sample.value));
    auto it = by_seq.find(sample.seq());
    if (it == by_seq.end() || !shown(*it->second)) {
      if (reported++ < 4) c.fail("JOB_STATUS shows sequence number " + std::to_string(sample.seq()) +
                                 ", which is no running coding job");
      continue;
    }
    seen[sample.seq()].samples.push_back(sample);
    seen[sample.seq()].phases[sample.phase()]++;
  }

  for (Job& job : host.jobs) {
    if (!shown(job)) continue;
    std::string who = "job " + std::to_string(job.seq) + " (" + pen::outcome_name(job.record.outcome) + ")";
    auto it = seen.find(job.seq);
    if (!c.check(it != seen.end(), who + " was never shown in JOB_STATUS")) continue;
    const std::vector<Sample>& samples = it->second.samples;

    // phase order within an attempt, attempts one at a time
    uint32_t most_attempt = 0;
    for (size_t i = 0; i < samples.size(); i++) {
      const Sample& now = samples[i];
      most_attempt = std::max(most_attempt, now.attempt());
      if (!phase_allowed(job, now.phase()))
        c.fail(who + " shows phase " + phase_name(now.phase()) + " at cycle " + std::to_string(now.cycle));
      if (i == 0) continue;
      const Sample& before = samples[i - 1];
      if (now.attempt() == before.attempt()) {
        if (now.phase() < before.phase())
          c.fail(who + " went from " + phase_name(before.phase()) + " back to " + phase_name(now.phase()) +
                 " in attempt " + std::to_string(now.attempt()) + " at cycle " + std::to_string(now.cycle));
      } else if (now.attempt() != before.attempt() + 1 || before.phase() > P_LOCATION ||
                 now.phase() > P_LOCATION) {
        c.fail(who + " went from attempt " + std::to_string(before.attempt()) + " in " +
               phase_name(before.phase()) + " to attempt " + std::to_string(now.attempt()) + " in " +
               phase_name(now.phase()) + " at cycle " + std::to_string(now.cycle));
      }
    }
    c.check(samples.front().attempt() == 0,
            who + " first shown in attempt " + std::to_string(samples.front().attempt()));
    c.check(samples.back().phase() == P_RECORD,
            who + " last shown in " + std::string(phase_name(samples.back().phase())) + ", not RECORD");
    c.check(samples.back().attempt() + 1u == job.record.attempts,
            who + " shows attempt " + std::to_string(samples.back().attempt()) + " in RECORD, record has " +
                std::to_string(job.record.attempts) + " attempts");
    c.check(most_attempt + 1u == job.expect.attempts,
            who + " showed attempts up to " + std::to_string(most_attempt) + ", model runs " +
                std::to_string(job.expect.attempts));

    // phases every job of the run shows, and those the test chose the job for
    std::vector<uint32_t> want = required_phases_of_all;
    if (!job.pred.data_reads.empty()) want.push_back(P_DATA);
    auto chosen = required.find(job.seq);
    if (chosen != required.end()) want.insert(want.end(), chosen->second.begin(), chosen->second.end());
    for (uint32_t phase : want)
      c.check(it->second.phases.count(phase) != 0, who + " never showed phase " + phase_name(phase));

    // VALID against CQ_HEAD: the record is visible exactly when the job
    // leaves the register
    uint64_t last_valid = samples.back().cycle;
    uint64_t first_gone = UINT64_MAX;
    for (const Sample& sample : polls.status)
      if (sample.cycle > last_valid && (!sample.valid() || sample.seq() != job.seq)) {
        first_gone = sample.cycle;
        break;
      }
    uint32_t record_index = static_cast<uint16_t>(job.seq - first_seq);
    for (const Sample& head : polls.cq_head) {
      uint32_t index = head.value & 0xFFF;
      if (head.cycle < last_valid && index > record_index) {
        c.fail(who + " still shown at cycle " + std::to_string(last_valid) + " after CQ_HEAD passed its record at " +
               std::to_string(head.cycle));
        break;
      }
      if (head.cycle > first_gone && index <= record_index) {
        c.fail(who + " gone from JOB_STATUS at cycle " + std::to_string(first_gone) +
               " while CQ_HEAD had not passed its record at " + std::to_string(head.cycle));
        break;
      }
    }

    // requests of the job between two samples lie in a phase between theirs
    uint32_t misplaced = 0;
    uint32_t judged = 0;
    for (const Request& request : log.requests) {
      RequestKind kind = request_kind(job, request);
      if (kind == RQ_NONE) continue;
      auto after = std::upper_bound(polls.status.begin(), polls.status.end(), request.cycle,
                                    [](uint64_t cycle, const Sample& s) { return cycle < s.cycle; });
      if (after == polls.status.begin() || after == polls.status.end()) continue;
      const Sample& before = *(after - 1);
      if (before.cycle == request.cycle) continue;
      uint32_t low = before.valid() && before.seq() == job.seq ? before.phase() : P_STRUCTURE;
      uint32_t high = after->valid() && after->seq() == job.seq ? after->phase() : P_RECORD;
      bool before_job = !(before.valid() && before.seq() == job.seq);
      bool after_job = !(after->valid() && after->seq() == job.seq);
      if (before_job && after_job) {
        if (misplaced++ < 4)
          c.fail(who + ": " + kind_name(kind) + " at cycle " + std::to_string(request.cycle) +
                 " while JOB_STATUS did not show the job");
        continue;
      }
      if (!before_job && !after_job && before.attempt() != after->attempt()) continue;
      judged++;
      bool fits = false;
      for (uint32_t phase = low; phase <= high; phase++) fits |= request_in_phase(kind, phase);
      if (!fits && misplaced++ < 4)
        c.fail(who + ": " + kind_name(kind) + " at cycle " + std::to_string(request.cycle) + " between " +
               phase_name(before.phase()) + " and " + phase_name(after->phase()));
    }
    c.check(judged > 0, who + ": no request of the job was placed between two polls");
  }
}

// ============================================================================
// Setup
// ============================================================================

void corrupt_trailer_of(Env& env, const Block& block, uint32_t v) {
  uint64_t at = block.segment(v) + block.T;
  env.axi.memory.write(at, static_cast<uint8_t>(env.axi.memory.read(at) ^ 0x5A));
}

// A received segment that the job's data phase reads, from a prediction
uint32_t segment_read(Host& host, const pen::Descriptor& desc, const Block& block) {
  pen::Model probe = host.model;
  Job shadow;
  shadow.pred = probe.predict(desc, host.next_seq, host.env.axi.memory);
  return read_received(shadow, block, host.env.rng);
}

}  // namespace

// ============================================================================
// Tests
// ============================================================================

// Jobs of every kind, polled from dispatch to record
TB_TEST(status_phases) {
  (void)args;
  Checker& c = checker();
  bring_up(host);
  Blocks blocks;
  RequestLog log(env, host);
  static pen::Code code = make_code(SHAPE_IRA, 64, 32, 701);
  const pen::Code& rs = case_code("rs_15_11_sys");
  std::map<uint16_t, std::vector<uint32_t>> required;

  c.check(env.apb_read(R_JOB_STATUS) == 0, "JOB_STATUS not zero before any job");
  host.load_profile(0, code, 0, 0);
  host.load_profile(1, rs, 16384, 0);
  host.wait_all();
  c.check(env.apb_read(R_JOB_STATUS) == 0, "JOB_STATUS not zero after two loads");
  uint16_t first_seq = 0;

  // plain decode and encode
  Block& plain = blocks.add(host, code, 512, 512, false, peelable_erasures(code, 10, env.rng));
  expect_outcome(decode(host, 0, plain, false, -1, false), pen::OUT_COMPLETE);
  Block& parity = blocks.add(host, code, 256, 256, false, parity_erased(code));
  expect_outcome(encode(host, 0, parity, false), pen::OUT_COMPLETE);

  // a CRC failure and a second attempt that commits
  Block& retry = blocks.add(host, code, 512, 528, true, peelable_erasures(code, 8, env.rng));
  pen::Descriptor retry_desc = host.coding(pen::OP_DECODE, 0, retry, 200);
  retry_desc.retry_limit = 2;
  corrupt_trailer_of(env, retry, segment_read(host, retry_desc, retry));
  Job& retried = host.post(retry_desc, false, &retry);
  c.check(retried.expect.attempts == 2 && retried.expect.outcome == pen::OUT_COMPLETE,
          "test setup: the model runs " + std::to_string(retried.expect.attempts) + " attempts, ending " +
              pen::outcome_name(retried.expect.outcome));
  required[retried.seq] = {P_COMMIT};

  // a CRC failure at the retry limit marks the failed segment
  Block& limit = blocks.add(host, code, 512, 528, true, peelable_erasures(code, 8, env.rng));
  pen::Descriptor limit_desc = host.coding(pen::OP_DECODE, 0, limit, 200);
  corrupt_trailer_of(env, limit, segment_read(host, limit_desc, limit));
  Job& marked = host.post(limit_desc, false, &limit);
  expect_outcome(marked, pen::OUT_CRC_ERROR);
  required[marked.seq] = {P_MARK};

  // jobs that are never shown: a load, a bad descriptor, an invalid slot
  host.load_profile(2, small_ldpc(), 30000, 20000, false);
  Block& bad = blocks.add(host, code, 256, 256, false, parity_erased(code));
  pen::Descriptor bad_desc = host.coding(pen::OP_ENCODE, 0, bad, 200);
  bad_desc.check = true;
  expect_outcome(host.post(bad_desc, false, &bad), pen::OUT_BAD_DESCRIPTOR);
  Block& nowhere = blocks.add(host, code, 256, 256, false, peelable_erasures(code, 4, env.rng));
  expect_outcome(decode(host, 3, nowhere, false, -1, false), pen::OUT_PROFILE_INVALID);

  // too little scratch fails after the structure phase
  Block& small = blocks.add(host, code, 256, 256, false, peelable_erasures(code, 10, env.rng));
  expect_outcome(decode(host, 0, small, false, 2, false), pen::OUT_SCRATCH_TOO_SMALL);

  // RS with an inversion
  Block& rs_data = rs_block(host, blocks, rs, 256, 256, false, random_count(rs.n, 3, env.rng));
  expect_outcome(decode(host, 1, rs_data, false, -1, false), pen::OUT_COMPLETE);

  // a CHECK decode that locates one segment and decodes again
  Block& located = blocks.add(host, code, 256, 256, false, peelable_erasures(code, 6, env.rng));
  pen::ResidualInfo info = pen::residual_info(code, located.erased);
  std::vector<uint32_t> candidates;
  for (uint32_t v = 0; v < code.n; v++)
    if (info.read[v] && info.locatable[v]) candidates.push_back(v);
  if (candidates.empty()) throw TestAbort("test setup: no locatable segment");
  pen::SegmentError error;
  error.segment = candidates[env.rng.below(static_cast<uint32_t>(candidates.size()))];
  error.offset = 0;
  error.pattern = {0xA5, 0x3C};
  pen::Descriptor check_desc = host.coding(pen::OP_DECODE, 0, located, 200);
  check_desc.check = true;
  check_desc.retry_limit = 2;
  host.inject(check_desc, {error});
  Job& checked = host.post(check_desc, false, &located);
  c.check(checked.expect.located == 1 && checked.expect.attempts == 2,
          "test setup: the model locates " + std::to_string(checked.expect.located) + " segments in " +
              std::to_string(checked.expect.attempts) + " attempts");

  // last, a decode after the CHECK job
  Block& tail = blocks.add(host, code, 512, 512, false, peelable_erasures(code, 12, env.rng));
  expect_outcome(decode(host, 0, tail, false, -1, false), pen::OUT_COMPLETE);

  host.ring_doorbell();
  Polls polls;
  poll_all(env, host, polls, 4000000);
  check_polls(host, polls, log, first_seq, {P_STRUCTURE, P_BITMAP, P_RECORD}, required);
  c.check(polls.status.back().value == 0, "JOB_STATUS reads " + hex(polls.status.back().value) +
                                              " once every record is written");
  c.note("JOB_STATUS polled " + std::to_string(polls.status.size()) + " times, " +
         std::to_string(log.requests.size()) + " requests placed");
}

// An ABORT while the job is shown in DATA, then a reset with the next job in
// DATA. The register follows the stop and reads zero after the reset.
TB_TEST(status_abort_reset) {
  (void)args;
  Checker& c = checker();
  bring_up(host);
  Blocks blocks;
  static pen::Code code = make_code(SHAPE_IRA, 64, 32, 702);
  host.load_profile(0, code, 0, 0);
  host.wait_all();

  auto wait_phase = [&](uint16_t seq, uint32_t phase, const std::string& what) {
    Sample sample{0, 0};
    wait_until(env, host, [&] {
      uint32_t value = env.apb_read(R_JOB_STATUS);
      sample = {env.cycle - 1, value};
      return sample.valid() && sample.seq() == seq && sample.phase() == phase;
    }, 400000, what);
    return sample;
  };

  // stop in DATA: BITMAP then RECORD follow, in the same attempt
  Block& target_block = blocks.add(host, code, 4096, 4096, false, peelable_erasures(code, 12, env.rng));
  Job& target = decode(host, 0, target_block);
  wait_phase(target.seq, P_DATA, "the target in DATA");
  pen::Descriptor abort;
  abort.opcode = pen::OP_ABORT;
  abort.target_seq = target.seq;
  Job& aborter = host.post(abort, true);
  expect_outcome(aborter, pen::OUT_COMPLETE);
  stop_expected(target, pen::OUT_ABORTED);
  std::vector<Sample> after;
  wait_until(env, host, [&] {
    uint32_t value = env.apb_read(R_JOB_STATUS);
    after.push_back({env.cycle - 1, value});
    return host.all_done();
  }, 400000, "the aborted job's record");
  std::vector<uint32_t> order;
  for (const Sample& s : after) {
    if (!s.valid()) continue;
    c.check(s.seq() == target.seq, "JOB_STATUS shows job " + std::to_string(s.seq()) + " during the abort");
    c.check(s.attempt() == 0, "attempt changed during the abort");
    if (order.empty() || order.back() != s.phase()) order.push_back(s.phase());
  }
  c.check(std::find(order.begin(), order.end(), P_BITMAP) != order.end() &&
              std::find(order.begin(), order.end(), P_BITMAP_CHECK) == order.end() &&
              std::find(order.begin(), order.end(), P_COMMIT) == order.end() && !order.empty() &&
              order.back() == P_RECORD,
          "phases after the ABORT are not DATA, BITMAP, RECORD");
  c.check(target.record.outcome == pen::OUT_ABORTED, "the target did not end ABORTED");
  c.check(env.apb_read(R_JOB_STATUS) == 0, "JOB_STATUS not zero after the aborted job's record");

  // reset in DATA, then a read in the first cycle after it
  Block& second = blocks.add(host, code, 4096, 4096, false, peelable_erasures(code, 12, env.rng));
  Job& cut = decode(host, 0, second);
  wait_phase(cut.seq, P_DATA, "the second job in DATA");
  env.reset(3 + env.rng.below(5));
  host.after_reset();
  env.apb_first_cycle = true;
  uint32_t first = env.apb_read(R_JOB_STATUS);
  c.check(first == 0, "JOB_STATUS reads " + hex(first) + " in the first cycle after reset");

  // sequence numbers restart, and the next job is shown from attempt 0
  env.axi.memory.write_block(host.sq_base, std::vector<uint8_t>(64 * 64, 0));
  bring_up(host, 6, 6, 0x300000);
  host.load_profile(0, code, 0, 0);
  Block& third = blocks.add(host, code, 512, 512, false, peelable_erasures(code, 12, env.rng));
  Job& next = decode(host, 0, third);
  Sample shown_next = wait_phase(next.seq, P_STRUCTURE, "the job after reset in STRUCTURE");
  c.check(next.seq == 1 && shown_next.attempt() == 0,
          "job after reset shown as " + hex(shown_next.value));
  host.wait_all();
}

}  // namespace tb
