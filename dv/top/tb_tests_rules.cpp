// ============================================================================
// tb_tests_rules.cpp : jobs without a data phase, CRC state timing
// ============================================================================

#include <algorithm>
#include <cstdio>

#include "tb_ctl.h"

namespace tb {

namespace {

// ============================================================================
// Codes and checks
// ============================================================================

// (64, 32) IRA code whose parity columns 32 to 39 are rewritten as the
// circulant I + S + S^3 on checks 0 to 7. Erasing those eight parities
// leaves every check with three erased members, so the structure phase has
// to inactivate, and the circulant is invertible, so all eight are determined.
const pen::Code& stalling_code() {
  static pen::Code code = [] {
    pen::Code built = make_code(SHAPE_IRA, 64, 32, 141);
    for (uint32_t j = 0; j < 8; j++)
      built.cols[built.k + j] = {static_cast<uint16_t>(j), static_cast<uint16_t>((j + 7) % 8),
                                 static_cast<uint16_t>((j + 5) % 8)};
    for (auto& list : built.cols) std::sort(list.begin(), list.end());
    built.build_rows();
    return built;
  }();
  return code;
}

// Codeword of any code with an invertible parity part, by Gauss-Jordan
// elimination over the parity columns
Block& solved_block(Host& host, Blocks& blocks, const pen::Code& code, uint32_t T, uint32_t stride, bool trailers,
                    const std::vector<uint8_t>& erased) {
  blocks.list.emplace_back();
  Block& block = blocks.list.back();
  block.code = &code;
  block.T = T;
  block.stride = stride;
  block.trailers = trailers;
  block.erased = erased;
  block.base = host.alloc.take(static_cast<uint64_t>(code.n) * stride + 4096);
  block.data.assign(code.n, std::vector<uint8_t>(T, 0));
  for (uint32_t v = 0; v < code.k; v++)
    for (auto& byte : block.data[v]) byte = static_cast<uint8_t>(host.env.rng.next());

  uint32_t m = code.m;
  std::vector<std::vector<uint8_t>> matrix(m, std::vector<uint8_t>(m, 0));
  std::vector<std::vector<uint8_t>> rhs(m, std::vector<uint8_t>(T, 0));
  for (uint32_t c = 0; c < m; c++)
    for (uint16_t u : code.rows[c]) {
      if (u >= code.k) {
        matrix[c][u - code.k] = 1;
        continue;
      }
      for (uint32_t b = 0; b < T; b++) rhs[c][b] ^= block.data[u][b];
    }
  for (uint32_t j = 0; j < m; j++) {
    uint32_t pivot = j;
    while (pivot < m && !matrix[pivot][j]) pivot++;
    if (pivot == m) throw TestAbort("test setup: the parity part of the code is singular");
    std::swap(matrix[pivot], matrix[j]);
    std::swap(rhs[pivot], rhs[j]);
    for (uint32_t r = 0; r < m; r++) {
      if (r == j || !matrix[r][j]) continue;
      for (uint32_t x = 0; x < m; x++) matrix[r][x] ^= matrix[j][x];
      for (uint32_t b = 0; b < T; b++) rhs[r][b] ^= rhs[j][b];
    }
  }
  for (uint32_t j = 0; j < m; j++) block.data[code.k + j] = rhs[j];

  for (uint32_t c = 0; c < m; c++) {
    std::vector<uint8_t> sum(T, 0);
    for (uint16_t u : code.rows[c])
      for (uint32_t b = 0; b < T; b++) sum[b] ^= block.data[u][b];
    if (std::any_of(sum.begin(), sum.end(), [](uint8_t x) { return x != 0; }))
      throw TestAbort("test setup: the solved block is no codeword");
  }
  block.codeword = true;
  write_block(block, host.env.axi.memory, host.env.rng);
  return block;
}

std::vector<uint8_t> listed(uint32_t n, uint32_t first, uint32_t last, uint32_t step) {
  std::vector<uint8_t> erased(n, 0);
  for (uint32_t v = first; v < last; v += step) erased[v] = 1;
  return erased;
}

void corrupt_received_trailer(Env& env, const Block& block) {
  for (uint32_t v = 0; v < block.code->n; v++) {
    if (block.erased[v]) continue;
    uint64_t at = block.segment(v) + block.T;
    env.axi.memory.write(at, static_cast<uint8_t>(env.axi.memory.read(at) ^ 0x5A));
    return;
  }
}

struct Planned {
  std::string          name;
  Job*                 job;
  const Block*         block;
  std::vector<uint8_t> before;
  uint8_t              outcome;
  uint32_t             inactivations;
  uint32_t             rank;
};

// Record fields, bitmap, no block read and no block write
void check_no_data_phase(Env& env, Host& host, const Planned& plan) {
  Checker& c = checker();
  const Job& job = *plan.job;
  const Block& block = *plan.block;
  const pen::Record& r = job.record;
  std::string who = plan.name + " (job " + std::to_string(job.seq) + ")";

  uint32_t erased_sources = 0;
  for (uint32_t v = 0; v < block.code->k; v++) erased_sources += block.erased[v];
  uint32_t unrecovered = plan.outcome == pen::OUT_COMPLETE ? 0 : erased_sources;
  c.check(r.outcome == plan.outcome, who + ": outcome " + pen::outcome_name(r.outcome) + ", expected " +
                                         pen::outcome_name(plan.outcome));
  c.check(r.recovered == 0 && r.restored == 0, who + ": record counts written segments");
  c.check(r.unrecovered == unrecovered, who + ": unrecovered " + std::to_string(r.unrecovered) + ", expected " +
                                            std::to_string(unrecovered));
  c.check(r.crc_failures == 0 && r.attempts == 1, who + ": " + std::to_string(r.attempts) + " attempts and " +
                                                      std::to_string(r.crc_failures) + " CRC failures");
  c.check(r.inactivations == plan.inactivations && r.rank == plan.rank,
          who + ": inactivations " + std::to_string(r.inactivations) + " and rank " + std::to_string(r.rank) +
              ", structure phase gives " + std::to_string(plan.inactivations) + " and " + std::to_string(plan.rank));

  std::vector<uint8_t> bitmap(pen::bitmap_bytes(block.code->k));
  env.axi.memory.read_block(job.desc.unrec_addr, bitmap.data(), bitmap.size());
  std::vector<uint8_t> want(bitmap.size(), 0);
  if (plan.outcome != pen::OUT_COMPLETE)
    for (uint32_t v = 0; v < block.code->k; v++)
      if (block.erased[v]) want[v / 8] |= static_cast<uint8_t>(1u << (v % 8));
  c.check(bitmap == want, who + ": unrecovered bitmap is not as the rule gives it");

  c.check(host.segment_reads(block) == 0, who + ": " + std::to_string(host.segment_reads(block)) +
                                              " reads of the block, payload or trailer");
  c.check(block_image(env, block) == plan.before, who + ": the block was written");
}

}  // namespace

// ============================================================================
// Parity-only DECODE without RESTORE_PARITY
// ============================================================================

// Only parity segments are erased and RESTORE_PARITY is clear, so the job
// has nothing to write: no data phase, no scratch slot, no segment or trailer
// read, COMPLETE with a zero bitmap. With trailers a received segment carries
// a bad CRC, which only a read could find. A binary case that needs
// inactivation shows the structure phase counts in the record. The same
// erasures with RESTORE_PARITY must read the block and restore the parity.
TB_TEST(parity_only_decode) {
  (void)args;
  noisy_memory(env);
  bring_up(host);
  Blocks blocks;
  const pen::Code& stall = stalling_code();
  const pen::Code& ira = small_ira();
  const pen::Code& rs = case_code("rs_15_11_sys");
  host.load_profile(0, stall, 0, 0);
  host.load_profile(1, ira, 4000, 2000);
  host.load_profile(2, rs, 8000, 0);

  struct Shape {
    const char*          name;
    uint32_t             slot;
    const pen::Code*     code;
    std::vector<uint8_t> erased;
  };
  std::vector<Shape> shapes = {
      {"binary_inactivating", 0, &stall, listed(stall.n, stall.k, stall.k + 8, 1)},
      {"binary_peeling", 1, &ira, listed(ira.n, ira.k, ira.n, 3)},
      {"rs_all_parity", 2, &rs, listed(rs.n, rs.k, rs.n, 1)},
      {"rs_two_parity", 2, &rs, listed(rs.n, rs.k + 1, rs.n, 2)},
  };

  pen::BinaryStructure stalled = pen::binary_structure(stall, shapes[0].erased);
  if (stalled.inactivations == 0 || stalled.ml_rank != 8)
    throw TestAbort("test setup: the circulant parity pattern needs no inactivation or is not of full rank");

  std::vector<Planned> plans;
  struct Contrast {
    Job*     job;
    Block*   block;
    uint32_t parity;
  };
  std::vector<Contrast> contrasts;
  for (const Shape& shape : shapes) {
    const pen::Code& code = *shape.code;
    uint32_t inactivations = 0, rank = 0;
    if (code.kind == pen::KIND_BINARY) {
      pen::BinaryStructure s = pen::binary_structure(code, shape.erased);
      inactivations = s.inactivations;
      rank = s.rank;
    }
    for (bool trailers : {false, true}) {
      uint32_t T = 64 + 16 * env.rng.below(4);
      uint32_t stride = T + (trailers ? 16 : 0);
      Block& block = code.kind == pen::KIND_RS ? rs_block(host, blocks, code, T, stride, trailers, shape.erased)
                                               : solved_block(host, blocks, code, T, stride, trailers, shape.erased);
      if (trailers) corrupt_received_trailer(env, block);
      std::vector<uint8_t> before = block_image(env, block);
      Job& job = decode(host, shape.slot, block, false, 0);
      expect_outcome(job, pen::OUT_COMPLETE);
      plans.push_back({std::string(shape.name) + (trailers ? "_trailers" : ""), &job, &block, before,
                       pen::OUT_COMPLETE, inactivations, rank});

      // the same erasures with RESTORE_PARITY do read and write the block
      Block& restore = code.kind == pen::KIND_RS ? rs_block(host, blocks, code, T, stride, trailers, shape.erased)
                                                 : solved_block(host, blocks, code, T, stride, trailers, shape.erased);
      Job& full = decode(host, shape.slot, restore, true);
      expect_outcome(full, pen::OUT_COMPLETE);
      uint32_t parity = static_cast<uint32_t>(std::count(shape.erased.begin(), shape.erased.end(), 1));
      contrasts.push_back({&full, &restore, parity});
    }
    host.wait_all();
  }

  Checker& c = checker();
  for (const Planned& plan : plans) check_no_data_phase(env, host, plan);
  for (const Contrast& contrast : contrasts) {
    c.check(contrast.job->record.restored == contrast.parity,
            "job " + std::to_string(contrast.job->seq) + " with RESTORE_PARITY restored " +
                std::to_string(contrast.job->record.restored) + " of " + std::to_string(contrast.parity));
    c.check(host.segment_reads(*contrast.block) > 0,
            "job " + std::to_string(contrast.job->seq) + " with RESTORE_PARITY read nothing of its block");
  }
}

// ============================================================================
// DECODE that determines nothing
// ============================================================================

// Every segment of a binary block erased, and n - k + 1 RS erasures with
// sources among them: the structure phase determines nothing, so the job
// needs no scratch and reads nothing, and ends PARTIAL listing every erased
// source. With trailers a received RS segment carries a bad CRC.
TB_TEST(undetermined_decode) {
  (void)args;
  noisy_memory(env);
  bring_up(host);
  Blocks blocks;
  const pen::Code& ira = small_ira();
  const pen::Code& rs = case_code("rs_15_11_sys");
  host.load_profile(0, ira, 0, 0);
  host.load_profile(1, rs, 4000, 0);

  std::vector<Planned> plans;
  for (bool trailers : {false, true}) {
    std::vector<uint8_t> all(ira.n, 1);
    pen::BinaryStructure s = pen::binary_structure(ira, all);
    Block& binary = blocks.add(host, ira, 128, trailers ? 144 : 128, trailers, all);
    std::vector<uint8_t> before = block_image(env, binary);
    Job& job = decode(host, 0, binary, env.rng.chance(0.5), 0);
    expect_outcome(job, pen::OUT_PARTIAL);
    plans.push_back({std::string("binary_all_erased") + (trailers ? "_trailers" : ""), &job, &binary, before,
                     pen::OUT_PARTIAL, s.inactivations, s.rank});

    std::vector<uint8_t> over(rs.n, 0);
    over[env.rng.below(rs.k)] = 1;
    for (uint32_t placed = 1; placed < rs.n - rs.k + 1;) {
      uint32_t v = env.rng.below(rs.n);
      if (!over[v]) over[v] = 1, placed++;
    }
    Block& block = rs_block(host, blocks, rs, 272, trailers ? 288 : 272, trailers, over);
    if (trailers) corrupt_received_trailer(env, block);
    std::vector<uint8_t> rs_before = block_image(env, block);
    Job& rs_job = decode(host, 1, block, env.rng.chance(0.5), 0);
    expect_outcome(rs_job, pen::OUT_PARTIAL);
    plans.push_back({std::string("rs_beyond_parity") + (trailers ? "_trailers" : ""), &rs_job, &block, rs_before,
                     pen::OUT_PARTIAL, 0, 0});
  }
  host.wait_all();
  for (const Planned& plan : plans) check_no_data_phase(env, host, plan);
}

// ============================================================================
// Job time across the CRC state epoch wrap and after reset
// ============================================================================

namespace {

struct Timed {
  uint32_t phase;       // data phase since reset, from 1
  bool     after_reset;
  uint64_t cycles;      // erasure bitmap read to the record seen
  uint32_t record_cycles;
};

// Identical trailer DECODEs of a (32, 16) code with 16-byte segments, each
// one data phase, four in flight
void run_timed(Env& env, Host& host, const Block& block, uint32_t count, uint32_t first_phase,
               std::vector<Timed>& timed) {
  std::deque<Job*> posted;
  for (uint32_t i = 0; i < count; i++) {
    while (!posted.empty() && posted.front()->done) posted.pop_front();
    while (posted.size() >= 4) {
      env.tick();
      host.service();
      while (!posted.empty() && posted.front()->done) posted.pop_front();
    }
    Job& job = decode(host, 0, block);
    expect_outcome(job, pen::OUT_COMPLETE);
    if (job.pred.data_reads.empty() || job.pred.record.attempts != 1)
      throw TestAbort("test setup: the timed job has no single data phase");
    uint32_t phase = first_phase + i;
    job.on_done = [&env, &timed, phase, first_phase](Job& done) {
      uint64_t start = 0;
      pen::Range bitmap{done.desc.erasure_addr, 16};
      for (auto it = env.axi.reads.rbegin(); it != env.axi.reads.rend() && it->cycle >= done.post_cycle; ++it)
        if (bitmap.overlaps({it->addr, it->beats * 16ull})) start = it->cycle;
      if (!start) checker().fail("job " + std::to_string(done.seq) + ": no erasure bitmap read seen");
      timed.push_back({phase, phase == first_phase, done.done_cycle - start, done.record.cycles});
    };
    posted.push_back(&job);
  }
  host.wait_all();
}

}  // namespace

// The CRC state of a segment carries the epoch of the attempt that wrote it,
// and old words are cleared in the background. No job may wait for that, so
// the first trailer job after each reset and every job of a long stream (past
// the 255th data phase, where an 8-bit epoch would wrap) must take as long as
// the same job elsewhere. Every job is held to the median of
// the reference jobs (all but the first after each reset) plus a margin of
// twice their spread, taken between the 10th and 90th percentiles so that a
// job delayed by a wrap does not widen it, and at least 16 cycles.
TB_TEST(crc_epoch_wrap) {
  uint32_t phases = static_cast<uint32_t>(args.get("phases", 270));
  env.axi.config.read_latency = 40;
  env.axi.config.write_latency = 20;
  bring_up(host);
  Blocks blocks;
  static pen::Code code = make_code(SHAPE_IRA, 32, 16, 151);
  Block& block = blocks.add(host, code, 16, 32, true, peelable_erasures(code, 2, env.rng));

  // the load and the first job go out together, right after reset
  std::vector<Timed> timed;
  host.load_profile(0, code, 0, 0, false);
  run_timed(env, host, block, phases, 1, timed);

  // reset, then again a trailer job first
  env.reset(2 + env.rng.below(6));
  host.after_reset();
  env.apb_first_cycle = true;
  checker().check(env.apb_read(R_ID) == 0x50454E46, "ID wrong in the first cycle after reset");
  env.axi.memory.write_block(host.sq_base, std::vector<uint8_t>(64 * 64, 0));
  bring_up(host, 6, 6, 0x300000);
  host.load_profile(0, code, 0, 0, false);
  run_timed(env, host, block, 8, 1, timed);

  // reference spread and margin
  std::vector<uint64_t> reference;
  for (const Timed& t : timed)
    if (!t.after_reset) reference.push_back(t.cycles);
  if (reference.size() < 100) throw TestAbort("too few reference jobs");
  std::sort(reference.begin(), reference.end());
  uint64_t low = reference[reference.size() / 10];
  uint64_t median = reference[reference.size() / 2];
  uint64_t high = reference[reference.size() * 9 / 10];
  uint64_t margin = std::max<uint64_t>(2 * (high - low), 16);
  std::printf("MEASURE crc_epoch_reference jobs=%zu p10=%llu median=%llu p90=%llu max=%llu margin=%llu\n",
              reference.size(), static_cast<unsigned long long>(low), static_cast<unsigned long long>(median),
              static_cast<unsigned long long>(high), static_cast<unsigned long long>(reference.back()),
              static_cast<unsigned long long>(margin));

  // the slow jobs are printed apart, because earlier failures may fill the log
  Checker& c = checker();
  uint32_t run = 0;
  for (const Timed& t : timed) {
    run += t.after_reset;
    bool slow = t.cycles > median + margin;
    std::printf("MEASURE crc_epoch run=%u phase=%u cycles=%llu record_cycles=%u%s\n", run, t.phase,
                static_cast<unsigned long long>(t.cycles), t.record_cycles, slow ? " over the margin" : "");
    if (slow)
      c.fail("data phase " + std::to_string(t.phase) + " of run " + std::to_string(run) + (t.after_reset ? " (first after reset)" : "") +
             " took " + std::to_string(t.cycles) + " cycles, more than " + std::to_string(margin) +
             " above the median " + std::to_string(median));
  }
}

}  // namespace tb
