// ============================================================================
// tb_tests_random_keep.cpp : random stream with KEEP and RESUME chains
// ============================================================================

#include <algorithm>
#include <deque>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "tb_ctl.h"
#include "tb_harq.h"

namespace tb {

namespace {

// ============================================================================
// Stream
// ============================================================================

const std::vector<pen::Code>& keep_codes() {
  static const std::vector<pen::Code> codes = {make_code(SHAPE_IRA, 128, 64, 311),
                                               make_code(SHAPE_TRIANGULAR, 96, 48, 312)};
  return codes;
}

// Each slot owns a quarter of both pools
constexpr uint32_t SLOT_EDGES    = 16384;
constexpr uint32_t SLOT_POINTERS = 8192;

// Memory before a RESUME, taken when it is posted or when the job before it
// in its chain has its record
struct Snapshot {
  ResumeSnapshot memory;
  bool           taken = false;
};

struct Chain {
  Block*            block = nullptr;
  uint64_t          area[2] = {};
  uint32_t          live = 0;        // area holding the image to resume
  std::vector<Job*> jobs;
  bool              ended = false;   // last job without KEEP, or no image kept
  uint32_t          resumes = 0;
};

class KeepMix {
 public:
  KeepMix(Env& env, Host& host, uint32_t steps)
      : env_(env), host_(host), rng_(env.rng.next()), monitor_(host), steps_(steps) {}

  void run();

 private:
  Env&                       env_;
  Host&                      host_;
  Rng                        rng_;
  HarqMonitor                monitor_;
  uint32_t                   steps_;
  Blocks                     blocks_;
  std::deque<Chain>          chains_;
  std::deque<Snapshot>       snapshots_;
  std::map<const Job*, Snapshot*> pending_;
  const pen::Code*           slot_code_[4] = {};

  // Drawn events, checked at the end of the stream
  uint32_t chains_started_ = 0;
  uint32_t resumes_ = 0;
  uint32_t rs_resumes_ = 0;
  uint32_t pivot_resumes_ = 0;
  uint32_t pipelined_ = 0;
  uint32_t unkept_ends_ = 0;
  uint32_t ordinary_ = 0;
  uint32_t crc_faults_ = 0;

  Block&   make_block(const pen::Code& code, const std::vector<uint8_t>& erased, bool chain);
  std::vector<uint8_t> chain_erasures(const pen::Code& code);
  void     throttle(size_t limit);
  Chain*   pick_chain();
  void     start_chain(uint32_t slot);
  Job&     post_resume(Chain& chain, const std::vector<uint32_t>& arrivals, bool keep, int32_t corrupt = -1);
  void     resume(Chain& chain);
  void     ordinary();
};

Block& KeepMix::make_block(const pen::Code& code, const std::vector<uint8_t>& erased, bool chain) {
  static const uint32_t chain_sizes[] = {32, 64, 128, 256};
  static const uint32_t other_sizes[] = {16, 32, 64, 128, 256, 512};
  uint32_t T = chain ? chain_sizes[rng_.below(4)] : other_sizes[rng_.below(6)];
  bool trailers = rng_.chance(0.5);
  uint32_t stride = T + (trailers ? 16 : 0) + 16 * rng_.below(3);
  if (code.kind == pen::KIND_RS) return rs_block(host_, blocks_, code, T, stride, trailers, erased);
  return blocks_.add(host_, code, T, stride, trailers, erased);
}

// Binary blocks near the decoding threshold keep open segments, RS blocks
// beyond n - k keep all of them, and some RS blocks are whole at once
std::vector<uint8_t> KeepMix::chain_erasures(const pen::Code& code) {
  if (code.kind == pen::KIND_RS) {
    uint32_t m = code.n - code.k;
    uint32_t count = rng_.chance(0.2) ? rng_.below(m + 1) : m + 1 + rng_.below(4);
    return random_count(code.n, count, rng_);
  }
  return random_erasures(code.n, 0.42 + rng_.below(15) / 100.0, rng_);
}

void KeepMix::throttle(size_t limit) {
  while (host_.jobs.size() - host_.records_seen >= limit) {
    env_.tick();
    host_.service();
  }
}

Chain* KeepMix::pick_chain() {
  std::vector<Chain*> live;
  for (Chain& chain : chains_)
    if (!chain.ended) live.push_back(&chain);
  return live.empty() ? nullptr : live[rng_.below(static_cast<uint32_t>(live.size()))];
}

// ============================================================================
// Jobs
// ============================================================================

void KeepMix::start_chain(uint32_t slot) {
  const pen::Code& code = *slot_code_[slot];
  Block& block = make_block(code, chain_erasures(code), true);
  chains_.emplace_back();
  Chain& chain = chains_.back();
  chain.block = &block;
  chain.area[0] = state_area(host_);
  chain.area[1] = state_area(host_);

  // Slots for every partial value of the chain and its new pivots
  uint16_t slots = static_cast<uint16_t>(std::min<uint32_t>(1 + 2 * code.n + 2 * pen::INACT_MAX + 4, 0xFFFF));
  pen::Descriptor desc = keep_descriptor(host_, slot, block, slots, chain.area[0], rng_.chance(0.3));
  desc.retry_limit = static_cast<uint8_t>(rng_.below(3));
  desc.irq = rng_.chance(0.5);
  Job& job = host_.post(desc, false, &block);
  job.on_done = [this](Job& done) { check_state(env_, done); };
  monitor_.watch(job);
  host_.ring_doorbell();
  chain.jobs.push_back(&job);
  chain.ended = !job.pred.state.kept;
  chains_started_++;
}

// Arrivals from the last image: open segments mostly, at times one that is
// invalid and not open, or one that already has its value
void KeepMix::resume(Chain& chain) {
  Job& prev = *chain.jobs.back();
  const pen::StateImage& image = prev.pred.state.image;
  const pen::Code& code = *chain.block->code;
  std::vector<uint32_t> open, closed, valid;
  for (uint32_t v = 0; v < code.n; v++) {
    if (image.open[v])
      open.push_back(v);
    else if (image.invalid[v])
      closed.push_back(v);
    else
      valid.push_back(v);
  }
  std::vector<uint32_t> arrivals;
  uint32_t count = open.empty() || rng_.chance(0.1) ? 0 : 1 + rng_.below(std::min<uint32_t>(6, open.size()));
  for (uint32_t i = 0; i < count; i++) {
    uint32_t at = rng_.below(static_cast<uint32_t>(open.size()));
    arrivals.push_back(open[at]);
    open.erase(open.begin() + at);
  }

  // An open arrival may come with a payload that fails its trailer. It stays
  // open, so the block keeps no wrong value that a later check reads.
  int32_t corrupt = -1;
  if (count && chain.block->trailers && rng_.chance(0.15)) corrupt = static_cast<int32_t>(arrivals[rng_.below(count)]);
  if (!closed.empty() && rng_.chance(0.3)) arrivals.push_back(closed[rng_.below(static_cast<uint32_t>(closed.size()))]);
  if (!valid.empty() && rng_.chance(0.2)) arrivals.push_back(valid[rng_.below(static_cast<uint32_t>(valid.size()))]);
  std::sort(arrivals.begin(), arrivals.end());

  bool keep = chain.resumes < 4 && rng_.chance(0.8) && (open.size() || rng_.chance(0.3));
  if (!prev.done && rng_.chance(0.5))
    wait_until(env_, host_, [&prev] { return prev.done; }, 2000000, "the record of the chain's last job");
  Job& job = post_resume(chain, arrivals, keep, corrupt);
  rs_resumes_ += code.kind == pen::KIND_RS;
  pivot_resumes_ += job.pred.record.new_pivots != 0;
}

// A RESUME behind a running job of its chain is predicted from the image
// that job will write, and its memory is taken when that job's record is
// read, before the RESUME can be dispatched
Job& KeepMix::post_resume(Chain& chain, const std::vector<uint32_t>& arrivals, bool keep, int32_t corrupt) {
  Job& prev = *chain.jobs.back();
  uint32_t in = chain.live;
  pen::Descriptor desc = resume_descriptor(host_, prev, *chain.block, arrivals, chain.area[in], chain.area[1 - in], keep);
  uint64_t flipped = 0;
  if (corrupt >= 0) {
    flipped = chain.block->segment(static_cast<uint32_t>(corrupt)) + rng_.below(chain.block->T);
    env_.axi.memory.write(flipped, static_cast<uint8_t>(env_.axi.memory.read(flipped) ^ 0x5A));
  }
  desc.retry_limit = static_cast<uint8_t>(rng_.below(3));
  desc.irq = rng_.chance(0.5);
  bool pipelined = !prev.done;
  Job& job = host_.post(desc, false, chain.block);
  const Block* block = chain.block;

  // A flipped arrival that the RESUME never reads would be taken as received
  // with a wrong value, so it is put right again
  if (corrupt >= 0) {
    const std::vector<uint32_t>& failed = job.pred.crc_failed;
    if (std::find(failed.begin(), failed.end(), static_cast<uint32_t>(corrupt)) == failed.end())
      env_.axi.memory.write(flipped, static_cast<uint8_t>(env_.axi.memory.read(flipped) ^ 0x5A));
    else
      crc_faults_++;
  }

  // Arrivals written while earlier RESUMEs of the chain run are the
  // software's, and not writes of those jobs
  for (const Job* earlier : chain.jobs) {
    auto pending = pending_.find(earlier);
    if (pending == pending_.end() || !pending->second->taken) continue;
    std::vector<uint8_t>& bytes = pending->second->memory.block;
    for (uint32_t v : arrivals)
      env_.axi.memory.read_block(block->segment(v), bytes.data() + static_cast<size_t>(v) * block->stride,
                                 block->stride);
  }

  snapshots_.emplace_back();
  Snapshot* before = &snapshots_.back();
  pending_[&job] = before;
  if (pipelined) {
    std::function<void(Job&)> earlier = prev.on_done;
    prev.on_done = [this, earlier, before, &job, block](Job& done) {
      if (earlier) earlier(done);
      before->memory = snapshot(env_, job, *block);
      before->taken = true;
    };
    pipelined_++;
  } else {
    before->memory = snapshot(env_, job, *block);
    before->taken = true;
  }
  job.on_done = [this, before, block](Job& done) {
    check_state(env_, done);
    check_resume_writes(env_, done, *block, before->memory);
    pending_.erase(&done);
  };
  monitor_.watch(job);
  host_.ring_doorbell();

  checker().note("job " + std::to_string(job.seq) + ": RESUME of the chain of block " + hex(chain.block->base) +
                 " after job " + std::to_string(prev.seq) + (pipelined ? ", posted while it runs" : ""));
  chain.jobs.push_back(&job);
  chain.resumes++;
  chain.live = 1 - in;
  chain.ended = !keep || !job.pred.state.kept;
  unkept_ends_ += !keep;
  resumes_++;
  return job;
}

// A DECODE or ENCODE on a block of its own, on any slot
void KeepMix::ordinary() {
  uint32_t slot = rng_.below(4);
  const pen::Code& code = *slot_code_[slot];
  bool encode = rng_.chance(0.25);
  std::vector<uint8_t> erased;
  if (encode)
    erased = parity_erased(code);
  else if (code.kind == pen::KIND_RS)
    erased = random_count(code.n, rng_.below(code.n - code.k + 3), rng_);
  else
    erased = random_erasures(code.n, rng_.below(45) / 100.0, rng_);
  Block& block = make_block(code, erased, false);
  uint32_t count = static_cast<uint32_t>(std::count(erased.begin(), erased.end(), 1));
  pen::Descriptor desc = host_.coding(encode ? pen::OP_ENCODE : pen::OP_DECODE, slot, block,
                                      static_cast<uint16_t>(count + 130), !encode && rng_.chance(0.3));
  desc.retry_limit = static_cast<uint8_t>(rng_.below(3));
  desc.irq = rng_.chance(0.5);
  host_.post(desc, true, &block);
  ordinary_++;
}

void KeepMix::run() {
  noisy_memory(env_);
  env_.axi.config.write_jitter = 120;
  bring_up(host_, 6, 6);
  const std::vector<pen::Code>& codes = keep_codes();
  slot_code_[0] = &codes[0];
  slot_code_[1] = &codes[1];
  slot_code_[2] = &case_code("rs_15_11_sys");
  slot_code_[3] = &case_code("rs_40_8_root");
  for (uint32_t slot = 0; slot < 4; slot++)
    host_.load_profile(slot, *slot_code_[slot], slot * SLOT_EDGES, slot * SLOT_POINTERS);

  for (uint32_t step = 0; step < steps_; step++) {
    throttle(5);
    uint32_t live = 0;
    for (const Chain& chain : chains_) live += !chain.ended;
    uint32_t pick = rng_.below(100);
    Chain* chain = pick_chain();
    if (live < 2 && (pick < 30 || !chain)) {
      // the first two chains take one binary and one RS slot
      uint32_t slot = chains_started_ == 0 ? rng_.below(2) : chains_started_ == 1 ? 2 + rng_.below(2) : rng_.below(4);
      start_chain(slot);
    } else if (chain && pick < 75) {
      resume(*chain);
    } else {
      ordinary();
    }
  }

  // Chains left open end with a RESUME without KEEP
  for (Chain& chain : chains_) {
    if (chain.ended) continue;
    throttle(5);
    post_resume(chain, {}, false);
  }
  host_.wait_all(4000000);
  env_.run(16);

  // Every chain against a decode of everything received
  Checker& c = checker();
  for (const Chain& chain : chains_) {
    std::vector<const Job*> jobs(chain.jobs.begin(), chain.jobs.end());
    check_chain(env_, *chain.block, jobs);
  }
  check_harq_counters(env_, host_);

  // Counters against the records
  uint32_t failed = 0, recovered = 0, unrecovered = 0;
  uint32_t outcomes[16] = {};
  for (const Job& job : host_.jobs) {
    failed += job.record.outcome != pen::OUT_COMPLETE && job.record.outcome != pen::OUT_PARTIAL;
    recovered += job.record.recovered + job.record.restored;
    unrecovered += job.record.unrecovered;
    outcomes[job.record.outcome & 15]++;
  }
  c.check(env_.apb_read(R_STAT_JOBS) == host_.records_seen, "STAT_JOBS differs from the records seen");
  c.check(env_.apb_read(R_STAT_FAILED) == failed, "STAT_FAILED differs from the records");
  c.check(env_.apb_read(R_STAT_RECOVERED) == recovered, "STAT_RECOVERED differs from the records");
  c.check(env_.apb_read(R_STAT_UNRECOV) == unrecovered, "STAT_UNRECOV differs from the records");
  std::string tally;
  for (uint8_t outcome = 0; outcome <= pen::OUT_BAD_STATE; outcome++)
    if (outcomes[outcome]) tally += std::string(" ") + pen::outcome_name(outcome) + "=" + std::to_string(outcomes[outcome]);
  c.note(std::to_string(host_.jobs.size()) + " jobs:" + tally);
  c.note("chains " + std::to_string(chains_started_) + ", RESUMEs " + std::to_string(resumes_) + " (RS " +
         std::to_string(rs_resumes_) + ", with new pivots " + std::to_string(pivot_resumes_) + ", behind a running job " +
         std::to_string(pipelined_) + ", ending without KEEP " + std::to_string(unkept_ends_) + ", with an arrival failing its CRC " +
         std::to_string(crc_faults_) + "), other jobs " + std::to_string(ordinary_));

  // The stream must have drawn what it stands for
  c.check(rs_resumes_ > 0, "the stream drew no RESUME of an RS chain");
  c.check(pivot_resumes_ > 0, "the stream drew no RESUME that adds a pivot");
  c.check(pipelined_ > 0, "the stream drew no RESUME behind a running job of its chain");
  c.check(unkept_ends_ > 0, "the stream drew no chain ending without KEEP");
  c.check(ordinary_ > 0, "the stream drew no job outside the chains");
}

}  // namespace

// +jobs=N sets the steps of the stream
TB_TEST(random_mix_harq) {
  KeepMix mix(env, host, static_cast<uint32_t>(args.get("jobs", 28)));
  mix.run();
}

}  // namespace tb
