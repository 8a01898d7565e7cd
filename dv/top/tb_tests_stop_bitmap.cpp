// ============================================================================
// tb_tests_stop_bitmap.cpp : bitmaps of jobs stopped after a CRC failure
// ============================================================================

#include <algorithm>

#include "tb_ctl.h"
#include "tb_harq.h"

#if __has_include("pen_ram_flip.h")
#include "pen_ram_flip.h"
#define TB_HAVE_RAM_FLIP 1
#endif

namespace tb {

namespace {

enum StopKind { STOP_SLVERR, STOP_ABORT, STOP_SCRUB };

constexpr uint32_t STOP_T      = 256;
constexpr uint32_t STOP_STRIDE = 272;
constexpr uint32_t SLOW_EXTRA  = 3000;

const char* stop_name(StopKind kind) {
  switch (kind) {
    case STOP_SLVERR: return "SLVERR";
    case STOP_ABORT:  return "ABORT";
    default:          return "lost slot";
  }
}

uint8_t stop_outcome(StopKind kind) {
  switch (kind) {
    case STOP_SLVERR: return pen::OUT_BUS_ERROR;
    case STOP_ABORT:  return pen::OUT_ABORTED;
    default:          return pen::OUT_ECC_ERROR;
  }
}

// One source and three parity segments erased, every one determined
std::vector<uint8_t> source_and_parity(const pen::Code& code, bool rs, Rng& rng) {
  for (int tries = 0; tries < 200; tries++) {
    std::vector<uint8_t> erased(code.n, 0);
    erased[rng.below(code.k)] = 1;
    for (uint32_t added = 0; added < 3;) {
      uint32_t p = code.k + rng.below(code.n - code.k);
      if (!erased[p]) {
        erased[p] = 1;
        added++;
      }
    }
    if (rs) return erased;
    pen::BinaryStructure s = pen::binary_structure(code, erased);
    bool all = true;
    for (uint32_t v = 0; v < code.n; v++) all &= !erased[v] || s.ml_state[v] == pen::VS_DETERMINED;
    if (all) return erased;
  }
  throw TestAbort("test setup: no decodable pattern of one source and three parity segments");
}

std::vector<uint32_t> block_bursts(const Env& env, const Block& block, uint64_t from) {
  std::vector<uint32_t> bursts;
  for (uint32_t i = 0; i < env.axi.reads.size(); i++) {
    const ReadLog& read = env.axi.reads[i];
    if (read.cycle >= from && block_range(block).overlaps({read.addr, read.beats * 16ull})) bursts.push_back(i);
  }
  return bursts;
}

// Received sources whose trailer bursts have later bursts of the block, in
// the order read
std::vector<uint32_t> early_sources(const Env& env, const Block& block, uint64_t from) {
  std::vector<uint32_t> bursts = block_bursts(env, block, from);
  std::vector<uint32_t> candidates;
  for (size_t i = 0; i + 2 < bursts.size(); i++) {
    const ReadLog& read = env.axi.reads[bursts[i]];
    for (uint32_t v = 0; v < block.code->k; v++) {
      uint64_t trailer = block.segment(v) + block.T;
      bool in_burst = trailer >= read.addr && trailer < read.addr + read.beats * 16ull;
      if (!block.erased[v] && in_burst) candidates.push_back(v);
    }
  }
  if (candidates.empty()) throw TestAbort("test setup: no source trailer read ahead of other block reads");
  return candidates;
}

void corrupt_payload(pen::SparseMemory& mem, const Block& block, uint32_t v) {
  uint64_t at = block.segment(v) + 5;
  mem.write(at, static_cast<uint8_t>(mem.read(at) ^ 0x5A));
}

// Every block read issued from now on, except those of the segment, fails
// or is slowed
void after_trailer(Env& env, const Block& block, uint32_t v, StopKind kind) {
  pen::Range before{block.base, block.segment(v) - block.base};
  pen::Range after{block.segment(v) + block.stride, block.bytes() - (v + 1) * static_cast<uint64_t>(block.stride)};
  for (const pen::Range& range : {before, after}) {
    if (!range.size) continue;
    if (kind == STOP_SLVERR) {
      ErrorRule rule;
      rule.range = range;
      env.axi.errors.push_back(rule);
    } else {
      env.axi.slow_reads.push_back({range, SLOW_EXTRA});
    }
  }
}

// Runs to the read of the failing trailer, then stops the job in its data
// phase once that trailer has come back
void stop_in_data(Env& env, Host& host, Job& job, const Block& block, uint32_t v, StopKind kind,
                  uint32_t attempt = 0) {
  Checker& c = checker();
  ReadCursor cursor(env);
  pen::Range trailer{block.segment(v) + block.T, 16};
  wait_until(env, host, [&] { return cursor.seen(trailer); }, 400000, "the trailer read of the failing segment");

  // A read error is given to the bursts issued once the trailer is back
  if (kind == STOP_SLVERR) {
    env.run(env.axi.config.read_latency + 40);
    after_trailer(env, block, v, kind);
    return;
  }
  after_trailer(env, block, v, kind);
  env.run(env.axi.config.read_latency + 300);
  JobStatus status = read_job_status(env);
  c.check(status.shows(job, PHASE_DATA, attempt),
          std::string("test setup: the job is not in DATA at the stop, phase ") + job_phase_name(status.phase));
  if (kind == STOP_ABORT) {
    pen::Descriptor abort;
    abort.opcode = pen::OP_ABORT;
    abort.target_seq = job.seq;
    Job& stopper = host.post(abort, true);
    expect_outcome(stopper, pen::OUT_COMPLETE);
    return;
  }

#ifdef TB_HAVE_RAM_FLIP
  int col = pen_ram_find("u_codemem.u_col_ram");
  if (col < 0) throw TestAbort("column RAM not found");
  pen_ram_flip(col, 0, 1);
  pen_ram_flip(col, 0, 4);
  wait_until(env, host, [&] { return ((env.apb_read(R_STATUS) >> 4) & 1) == 0; }, 200000,
             "the slot to be invalidated");
  host.model.invalidate_slot(0, true);
#else
  throw TestAbort("the build has no RAM flip registry");
#endif
}

// The stopped job's bitmap and unrecovered count, given to the judge of its
// bitmap writes and record
void expect_listed(Job& job, const std::vector<uint8_t>& listed) {
  uint32_t k = job.block->code->k;
  job.pred.bitmap.assign(pen::bitmap_bytes(k), 0);
  uint16_t count = 0;
  for (uint32_t v = 0; v < k; v++)
    if (listed[v]) {
      job.pred.bitmap[v / 8] |= static_cast<uint8_t>(1u << (v % 8));
      count++;
    }
  job.expect.unrecovered = count;
}

void finish_stop(Env& env, StopKind kind) {
  uint32_t injected = 0;
  for (const ErrorRule& rule : env.axi.errors) injected += rule.injected;
  if (kind == STOP_SLVERR && !injected) throw TestAbort("test setup: no read error was injected");
  env.axi.errors.clear();
  env.axi.slow_reads.clear();
}

void expect_sources(Env& env, const Job& job, const std::vector<uint8_t>& listed) {
  Checker& c = checker();
  uint32_t k = job.block->code->k;
  std::vector<uint8_t> got(pen::bitmap_bytes(k));
  env.axi.memory.read_block(job.desc.unrec_addr, got.data(), got.size());
  std::vector<uint8_t> want(got.size(), 0);
  uint32_t count = 0;
  std::string names;
  for (uint32_t v = 0; v < k; v++)
    if (listed[v]) {
      want[v / 8] |= static_cast<uint8_t>(1u << (v % 8));
      count++;
      names += " " + std::to_string(v);
    }
  std::string have;
  for (uint32_t v = 0; v < k; v++)
    if (got[v / 8] >> (v % 8) & 1) have += " " + std::to_string(v);
  std::string who = "job " + std::to_string(job.seq);
  c.check(got == want, who + ": bitmap lists" + have + ", expected" + names);
  c.check(job.record.unrecovered == count, who + ": unrecovered " + std::to_string(job.record.unrecovered) +
                                               ", expected " + std::to_string(count));
}

// DECODE with TRAILERS and RESTORE_PARITY, a received source with a bad
// payload, and a stop after its trailer has been compared. With a retry a
// second source is corrupted once attempt 1 has started, and the stop
// follows its failure in that attempt.
void decode_case(Env& env, Host& host, StopKind kind, bool rs, bool check, bool retry) {
  bring_up(host);
  Checker& c = checker();
  Blocks blocks;
  static pen::Code binary = make_code(SHAPE_IRA, 48, 24, 131);
  const pen::Code& code = rs ? case_code("rs_64_56_sys") : binary;
  host.load_profile(0, code, 0, 0);
  host.wait_all();
  std::vector<uint8_t> erased = source_and_parity(code, rs, env.rng);
  auto add = [&](const std::vector<uint8_t>& pattern) -> Block& {
    return rs ? rs_block(host, blocks, code, STOP_T, STOP_STRIDE, true, pattern)
              : blocks.add(host, code, STOP_T, STOP_STRIDE, true, pattern);
  };
  auto post = [&](const Block& block, uint8_t limit) -> Job& {
    pen::Descriptor desc = host.coding(pen::OP_DECODE, 0, block, 140, true);
    desc.check = check;
    desc.retry_limit = limit;
    return host.post(desc, true, &block);
  };

  // Clean runs for the read order of attempt 0, and of attempt 1 with the
  // failed source erased
  Block& clean = add(erased);
  uint64_t start = env.cycle;
  expect_outcome(post(clean, 0), pen::OUT_COMPLETE);
  host.wait_all();
  uint32_t bad_source = early_sources(env, clean, start).front();
  uint32_t late_source = bad_source;
  if (retry) {
    std::vector<uint8_t> second = erased;
    second[bad_source] = 1;
    Block& again = add(second);
    start = env.cycle;
    post(again, 0);
    host.wait_all();
    late_source = early_sources(env, again, start).front();
  }

  Block& bad = add(erased);
  corrupt_payload(env.axi.memory, bad, bad_source);
  if (kind == STOP_SCRUB) env.apb_write(R_SCRUB_INTERVAL, 1);
  Job& job = post(bad, retry ? 1 : 0);
  c.check(job.pred.record.crc_failures == 1, "test setup: the model sees no CRC failure");
  uint32_t failures = 1;
  if (retry) {
    wait_phase(env, host, job, PHASE_STRUCTURE, 1, 400000);
    corrupt_payload(env.axi.memory, bad, late_source);
    failures = 2;
  }
  stop_in_data(env, host, job, bad, retry ? late_source : bad_source, kind, retry ? 1 : 0);
  std::vector<uint8_t> listed(code.k, 0);
  for (uint32_t v = 0; v < code.k; v++) listed[v] = erased[v];
  listed[bad_source] = 1;
  if (retry) listed[late_source] = 1;
  stop_expected(job, stop_outcome(kind));
  expect_listed(job, listed);
  host.wait_all();
  finish_stop(env, kind);
  env.apb_write(R_SCRUB_INTERVAL, 0);

  c.note(std::string(rs ? "RS" : "binary") + (check ? " CHECK" : "") + " DECODE, source " +
         std::to_string(bad_source) + (retry ? " then " + std::to_string(late_source) : "") + " fails, " +
         stop_name(kind) + ": " + job.record.to_string());
  if (job.record.crc_failures != failures)
    throw TestAbort("test setup: " + std::to_string(job.record.crc_failures) + " CRC failures counted before the stop");
  expect_sources(env, job, listed);
}

// RESUME whose arrivals include a source that fails its CRC, stopped after
// that trailer has been compared. A binary chain keeps an ELIM image, and an
// RS chain that lost more than n - k segments an ERASURES image.
void resume_case(Env& env, Host& host, StopKind kind, bool rs) {
  bring_up(host);
  Checker& c = checker();
  const pen::Code& code = rs ? case_code("rs_64_56_sys") : small_ira();
  host.load_profile(0, code, 0, 0);
  host.wait_all();
  std::vector<uint8_t> erased;
  if (rs) {
    erased.assign(code.n, 0);
    for (uint32_t placed = 0; placed < code.n - code.k + 3;) {
      uint32_t v = env.rng.below(code.n);
      if (!erased[v]) {
        erased[v] = 1;
        placed++;
      }
    }
    erased[env.rng.below(code.k / 2)] = 1;
  } else {
    erased = open_pattern(code, env.rng).erased;
  }
  Blocks blocks;
  Block& block = rs ? rs_block(host, blocks, code, STOP_T, STOP_STRIDE, true, erased)
                    : blocks.add(host, code, STOP_T, STOP_STRIDE, true, erased);
  HarqMonitor monitor(host);
  HarqChain chain(host, monitor, block);
  chain.start(0, rs ? 80 : wide_slots(code));

  // The lowest source of the open set arrives and fails
  std::vector<uint32_t> arrivals = parity_first(code, chain.image());
  uint32_t bad_source = code.n;
  for (uint32_t v : arrivals)
    if (v < code.k) bad_source = std::min(bad_source, v);
  if (bad_source == code.n || arrivals.size() < 3) throw TestAbort("test setup: too few open segments");
  if (rs) {
    std::vector<uint32_t> picked;
    for (uint32_t v : arrivals)
      if (v != bad_source && picked.size() < 3) picked.push_back(v);
    picked.push_back(bad_source);
    arrivals = picked;
  }
  pen::Descriptor desc = chain.next(arrivals);
  desc.retry_limit = 0;
  corrupt_payload(env.axi.memory, block, bad_source);
  Job& job = chain.post(desc);
  c.check(job.pred.record.crc_failures == 1, "test setup: the model sees no CRC failure");
  stop_in_data(env, host, job, block, bad_source, kind);
  std::vector<uint8_t> listed(code.k, 0);
  const std::vector<uint8_t>& invalid = chain.image().invalid;
  for (uint32_t v = 0; v < code.k; v++) listed[v] = invalid[v];
  for (uint32_t v : arrivals)
    if (v < code.k) listed[v] = 0;
  listed[bad_source] = 1;
  stop_expected(job, stop_outcome(kind));
  expect_listed(job, listed);
  host.wait_all();
  finish_stop(env, kind);
  chain.settle(job);

  c.note(std::string(rs ? "RS" : "binary") + " RESUME, source " + std::to_string(bad_source) + " fails, " +
         stop_name(kind) + ": " + job.record.to_string());
  if (job.record.crc_failures != 1)
    throw TestAbort("test setup: " + std::to_string(job.record.crc_failures) + " CRC failures counted before the stop");
  expect_sources(env, job, listed);
}

}  // namespace

// ============================================================================
// Stops after a CRC failure in the data phase
// ============================================================================

TB_TEST(stop_bitmap_slverr) {
  decode_case(env, host, STOP_SLVERR, args.get("rs", 0) != 0, args.get("check", 0) != 0,
              args.get("retry", 0) != 0);
}

TB_TEST(stop_bitmap_abort) {
  decode_case(env, host, STOP_ABORT, args.get("rs", 0) != 0, args.get("check", 0) != 0,
              args.get("retry", 0) != 0);
}

TB_TEST(stop_bitmap_scrub) {
  decode_case(env, host, STOP_SCRUB, args.get("rs", 0) != 0, args.get("check", 0) != 0,
              args.get("retry", 0) != 0);
}

TB_TEST(stop_bitmap_resume) {
  resume_case(env, host, args.get("abort", 0) ? STOP_ABORT : STOP_SLVERR, args.get("rs", 0) != 0);
}

}  // namespace tb
