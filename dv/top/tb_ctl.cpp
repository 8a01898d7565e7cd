// ============================================================================
// tb_ctl.cpp : phase triggers, word flips and stopped-job expectations
// ============================================================================

#include "tb_ctl.h"

#include <algorithm>
#include <cctype>

#include "pen_ram_flip.h"

namespace tb {

// ============================================================================
// Port-visible events
// ============================================================================

bool ReadCursor::seen(const pen::Range& range) {
  const std::vector<ReadLog>& reads = env_.axi.reads;
  for (; next_ < reads.size() && !found_; next_++)
    if (range.overlaps({reads[next_].addr, reads[next_].beats * 16ull})) found_ = true;
  return found_;
}

bool write_outstanding(const Env& env, const pen::Range& range) {
  for (const OutstandingWrite& write : env.axi.outstanding_writes())
    if (range.overlaps({write.addr, write.beats * 16ull})) return true;
  return false;
}

pen::Range block_range(const Block& block) { return {block.base, block.bytes()}; }

pen::Range segment_range(const Block& block, uint32_t v) {
  return {block.segment(v), block.T + (block.trailers ? 16u : 0u)};
}

uint32_t reads_after(const Env& env, const pen::Range& range, uint64_t cycle) {
  uint32_t count = 0;
  for (const ReadLog& read : env.axi.reads)
    if (read.cycle > cycle && range.overlaps({read.addr, read.beats * 16ull})) count++;
  return count;
}

// ============================================================================
// Running job
// ============================================================================

JobStatus read_job_status(Env& env) {
  JobStatus status;
  uint32_t word = env.apb_read(R_JOB_STATUS);
  status.cycle = env.cycle - 1;
  status.valid = (word >> 31) & 1;
  status.seq = static_cast<uint16_t>(word & 0xFFFF);
  status.phase = (word >> 16) & 0xF;
  status.attempt = (word >> 20) & 0xF;
  if (!status.valid && word)
    checker().fail("JOB_STATUS reads " + hex(word) + " with VALID clear");
  if (status.phase > PHASE_STATE_SAVE || (status.valid && status.phase == PHASE_NONE))
    checker().fail("JOB_STATUS reads " + hex(word) + ", whose PHASE is no phase of a shown job");
  return status;
}

const char* job_phase_name(uint32_t phase) {
  static const char* const names[] = {"NONE", "STRUCTURE", "INVERSION", "SCRATCH", "DATA", "LOCATION",
                                      "MARK", "COMMIT", "BITMAP_CHECK", "BITMAP", "RECORD",
                                      "STATE_CLEAR", "STATE_LOAD", "STATE_SAVE"};
  return phase <= PHASE_STATE_SAVE ? names[phase] : "unused";
}

JobStatus wait_phase(Env& env, Host& host, const Job& job, uint32_t phase, uint32_t attempt, uint64_t max_cycles) {
  uint64_t limit = env.cycle + max_cycles;
  for (;;) {
    JobStatus status = read_job_status(env);
    if (status.shows(job, phase, attempt)) return status;
    host.service();
    if (job.done)
      throw TestAbort("test setup: job " + std::to_string(job.seq) + " completed before JOB_STATUS showed it in " +
                      job_phase_name(phase) + " of attempt " + std::to_string(attempt));
    if (env.cycle > limit)
      throw TestAbort(std::string("timed out waiting for JOB_STATUS to show ") + job_phase_name(phase) +
                      " of job " + std::to_string(job.seq));
  }
}

JobStatus wait_phase_change(Env& env, Host& host, const Job& job, const JobStatus& from, uint64_t max_cycles) {
  uint64_t limit = env.cycle + max_cycles;
  for (;;) {
    JobStatus status = read_job_status(env);
    if (!status.shows(job, from.phase, from.attempt)) return status;
    host.service();
    if (env.cycle > limit)
      throw TestAbort(std::string("timed out waiting for job ") + std::to_string(job.seq) + " to leave " +
                      job_phase_name(from.phase));
  }
}

// ============================================================================
// Word flips
// ============================================================================

Flipper::Flipper(Env& env) : env_(env) {
  env_.axi.on_cycle = [this](uint64_t) { step(); };
}

Flipper::~Flipper() { env_.axi.on_cycle = nullptr; }

WordFlip& Flipper::add(int array, int word, int bits, Rng& rng) {
  WordFlip flip;
  flip.array = array;
  flip.word = word;
  int width = pen_ram_width(array);
  if (word < 0 || word >= pen_ram_depth(array))
    throw TestAbort("test setup: word " + std::to_string(word) + " outside " + pen_ram_name(array));
  int first = static_cast<int>(rng.below(static_cast<uint32_t>(width)));
  flip.bits.push_back(first);
  if (bits == 2) flip.bits.push_back((first + 1 + static_cast<int>(rng.below(static_cast<uint32_t>(width - 1)))) % width);
  flips_.push_back(flip);
  return flips_.back();
}

void Flipper::snapshot(WordFlip& flip) {
  int width = pen_ram_width(flip.array);
  flip.stored.assign(static_cast<size_t>(width), 0);
  for (int bit = 0; bit < width; bit++)
    flip.stored[static_cast<size_t>(bit)] = static_cast<uint8_t>(pen_ram_peek(flip.array, flip.word, bit));
}

void Flipper::apply(WordFlip& flip) {
  for (int bit : flip.bits) pen_ram_flip(flip.array, flip.word, bit);
  flip.applied++;
  if (flip.sticky) snapshot(flip);
}

void Flipper::step() {
  for (WordFlip& flip : flips_) {
    if (flip.done) continue;
    if (!flip.active) {
      if (!flip.start || flip.start()) {
        flip.active = true;
        apply(flip);
        if (!flip.sticky) flip.done = true;
      }
      continue;
    }

    // a write since the last flip shows as a change of the stored word
    std::vector<uint8_t> before = flip.stored;
    snapshot(flip);
    if (flip.stored != before) apply(flip);
    if (flip.stop && flip.stop()) flip.done = true;
  }
}

void Flipper::cancel() {
  for (WordFlip& flip : flips_) flip.done = true;
}

int find_ram(const std::vector<std::string>& fragments) {
  auto lower = [](std::string text) {
    for (char& ch : text) ch = static_cast<char>(std::tolower(static_cast<unsigned char>(ch)));
    return text;
  };
  for (int i = 0; i < pen_ram_count(); i++) {
    std::string name = lower(pen_ram_name(i));
    bool all = true;
    for (const std::string& fragment : fragments) all &= name.find(fragment) != std::string::npos;
    if (all) return i;
  }
  std::string wanted, names;
  for (const std::string& fragment : fragments) wanted += " " + fragment;
  for (int i = 0; i < pen_ram_count(); i++)
    names += std::string(" ") + pen_ram_name(i) + "[" + std::to_string(pen_ram_depth(i)) + "x" +
             std::to_string(pen_ram_width(i)) + "]";
  throw TestAbort("no RAM matches" + wanted + " among:" + names);
}

// ============================================================================
// Stopped jobs
// ============================================================================

void expect_stopped(Job& job, uint8_t outcome) {
  job.pred.record_stopped.outcome = outcome;
  job.expect = job.pred.record_stopped;
  job.pred.record.outcome = outcome;
  job.pred.bitmap = job.pred.bitmap_stopped;
  job.pred.writes_required = false;
  job.ignore |= pen::F_TIMING;
}

void expect_stopped_unknown(Job& job, uint8_t outcome) {
  expect_stopped(job, outcome);
  uint32_t k = job.block ? job.block->code->k : 0;
  std::fill(job.pred.bitmap.begin(), job.pred.bitmap.end(), 0);
  for (uint32_t v = 0; v < k; v++) job.pred.bitmap[v / 8] |= static_cast<uint8_t>(1u << (v % 8));
  job.expect.unrecovered = static_cast<uint16_t>(k);
}

void expect_stopped_check(Env& env, Job& job, uint8_t outcome) {
  expect_stopped(job, outcome);
  job.check_bitmap = false;
  job.ignore |= pen::F_UNRECOVERED;
  job.any_value.push_back({job.pred.bitmap_addr, job.pred.bitmap.size()});
  std::function<void(Job&)> before = job.on_done;
  job.on_done = [&env, before](Job& done) {
    if (before) before(done);
    if (!done.block || !done.pred.has_bitmap) return;
    const Block& block = *done.block;
    std::vector<uint32_t> free = done.pred.check.located;
    free.insert(free.end(), done.pred.crc_failed.begin(), done.pred.crc_failed.end());
    std::vector<uint8_t> bitmap(done.pred.bitmap.size());
    env.axi.memory.read_block(done.pred.bitmap_addr, bitmap.data(), bitmap.size());
    uint32_t set = 0;
    bool exact = true;
    for (uint32_t v = 0; v < bitmap.size() * 8; v++) {
      bool listed = bitmap[v / 8] >> (v % 8) & 1;
      set += listed;
      bool want = v < block.code->k && block.erased[v];
      bool either = v < block.code->k && std::find(free.begin(), free.end(), v) != free.end();
      exact &= listed == want || either;
    }
    std::string who = "job " + std::to_string(done.seq);
    checker().check(exact, who + ": the stopped CHECK job's bitmap lists other than its erased sources and the "
                                 "sources the model locates or sees fail");
    checker().check(done.record.unrecovered == set, who + ": unrecovered " + std::to_string(done.record.unrecovered) +
                                                        " differs from the " + std::to_string(set) +
                                                        " bits of the bitmap");
  };
}

std::vector<uint32_t> column_pointers(const pen::Code& code) {
  std::vector<uint32_t> pointers(1, 0);
  for (const auto& list : code.cols) pointers.push_back(pointers.back() + static_cast<uint32_t>(list.size()));
  return pointers;
}

std::vector<uint32_t> row_pointers(const pen::Code& code) {
  std::vector<uint32_t> pointers(1, 0);
  for (const auto& list : code.rows) pointers.push_back(pointers.back() + static_cast<uint32_t>(list.size()));
  return pointers;
}

Block& rs_block(Host& host, Blocks& blocks, const pen::Code& code, uint32_t T, uint32_t stride, bool trailers,
                const std::vector<uint8_t>& erased) {
  blocks.list.emplace_back();
  Block& block = blocks.list.back();
  block.code = &code;
  block.T = T;
  block.stride = stride;
  block.trailers = trailers;
  block.base = host.alloc.take(static_cast<uint64_t>(code.n) * stride + 4096);
  std::vector<uint8_t> parity(code.n, 0);
  for (uint32_t j = code.k; j < code.n; j++) parity[j] = 1;
  pen::RsStructure enc = pen::rs_structure(code, parity);
  if (!enc.determined) throw TestAbort("test setup: RS parity not determined");
  block.data.assign(code.n, std::vector<uint8_t>(T, 0));
  for (uint32_t v = 0; v < code.k; v++)
    for (auto& byte : block.data[v]) byte = static_cast<uint8_t>(host.env.rng.next());
  for (size_t e = 0; e < enc.erased.size(); e++)
    for (size_t r = 0; r < enc.received.size(); r++)
      for (uint32_t b = 0; b < T; b++)
        block.data[enc.erased[e]][b] ^= pen::gf_mul(enc.recovery[e][r], block.data[enc.received[r]][b]);
  block.erased = erased;
  write_block(block, host.env.axi.memory, host.env.rng);
  return block;
}

std::vector<uint8_t> random_count(uint32_t n, uint32_t count, Rng& rng) {
  std::vector<uint8_t> erased(n, 0);
  for (uint32_t placed = 0; placed < count && placed < n;) {
    uint32_t v = rng.below(n);
    if (!erased[v]) erased[v] = 1, placed++;
  }
  return erased;
}

void check_full_read_depth(Env& env, Host& host, Blocks& blocks, uint32_t slot, const pen::Code& code) {
  Block& block = blocks.add(host, code, 1024, 1024, false, peelable_erasures(code, code.n / 5, env.rng));
  env.axi.max_reads_seen = 0;
  Job& job = decode(host, slot, block);
  expect_outcome(job, pen::OUT_COMPLETE);
  host.wait_all();
  checker().check(env.axi.max_reads_seen == 16, "the next job reached " + std::to_string(env.axi.max_reads_seen) +
                                                    " reads in flight, not 16");
}

}  // namespace tb
