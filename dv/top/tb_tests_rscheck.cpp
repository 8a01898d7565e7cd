// ============================================================================
// tb_tests_rscheck.cpp : errors-and-erasures decoding of RS profiles
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <filesystem>
#include <fstream>
#include <memory>

#include "pen_ram_flip.h"
#include "tb_ctl.h"

namespace tb {

namespace {

// ============================================================================
// Codes, erasures and errors
// ============================================================================

constexpr uint32_t GFINV_SOURCE = 5;

const pen::Code& rs_table(const std::string& shape, bool systematic) {
  return case_code("rs_" + shape + (systematic ? "_sys" : "_root"));
}

// The (40, 8) tables have the 32 checks of the (255, 223) ones, so every
// residual count is the same, at a sixth of the data phase and location
const char* const SHORT_TABLE = "40_8";

uint32_t count_of(const std::vector<uint8_t>& flags) {
  return static_cast<uint32_t>(std::count(flags.begin(), flags.end(), 1));
}

// Residual checks of an MDS table with e erased segments
uint32_t residual_of(const pen::Code& code, uint32_t e) { return e <= code.m ? code.m - e : 0; }

enum Where { ANY, SOURCE, PARITY };

// e erased segments, one source at least unless only parity is lost
std::vector<uint8_t> rs_erasures(const pen::Code& code, uint32_t e, Rng& rng, Where where = ANY) {
  std::vector<uint8_t> erased(code.n, 0);
  uint32_t lo = where == PARITY ? code.k : 0;
  uint32_t hi = where == SOURCE ? code.k : code.n;
  if (e > hi - lo) throw TestAbort("test setup: " + std::to_string(e) + " erasures do not fit");
  for (uint32_t placed = 0; placed < e;) {
    uint32_t v = lo + rng.below(hi - lo);
    if (!erased[v]) erased[v] = 1, placed++;
  }
  return erased;
}

uint32_t pick_received(const pen::Code& code, const std::vector<uint8_t>& erased, Rng& rng, Where where,
                       const std::vector<uint32_t>& avoid = {}) {
  std::vector<uint32_t> candidates;
  for (uint32_t v = 0; v < code.n; v++) {
    if (erased[v] || std::find(avoid.begin(), avoid.end(), v) != avoid.end()) continue;
    if ((where == SOURCE && v >= code.k) || (where == PARITY && v < code.k)) continue;
    candidates.push_back(v);
  }
  if (candidates.empty()) throw TestAbort("test setup: no received segment to make wrong");
  return candidates[rng.below(static_cast<uint32_t>(candidates.size()))];
}

std::vector<uint8_t> random_pattern(uint32_t bytes, Rng& rng) {
  std::vector<uint8_t> pattern(bytes);
  for (uint8_t& byte : pattern) byte = static_cast<uint8_t>(1 + rng.below(255));
  return pattern;
}

pen::SegmentError error_at(uint32_t segment, uint32_t offset, const std::vector<uint8_t>& pattern,
                           bool recompute_trailer = true) {
  pen::SegmentError error;
  error.segment = segment;
  error.offset = offset;
  error.pattern = pattern;
  error.recompute_trailer = recompute_trailer;
  return error;
}

// 1 to 32 wrong bytes inside one stripe
pen::SegmentError stripe_error(uint32_t segment, uint32_t T, uint32_t stripe, Rng& rng) {
  uint32_t first = stripe * pen::STRIPE_BYTES;
  uint32_t span = std::min<uint32_t>(pen::STRIPE_BYTES, T - first);
  uint32_t bytes = 1 + rng.below(std::min<uint32_t>(32, span));
  uint32_t offset = first + rng.below(span - bytes + 1);
  return error_at(segment, offset, random_pattern(bytes, rng));
}

// ============================================================================
// Jobs and expectations
// ============================================================================

Job& rs_check(Host& host, uint32_t slot, const Block& block, const std::vector<pen::SegmentError>& errors,
              uint8_t retry_limit, bool restore = false, int slots = -1, bool doorbell = true) {
  uint32_t e = count_of(block.erased);
  uint16_t scratch = static_cast<uint16_t>(slots < 0 ? e + 8 : slots);
  pen::Descriptor desc = host.coding(pen::OP_DECODE, slot, block, scratch, restore);
  desc.check = true;
  desc.retry_limit = retry_limit;
  host.inject(desc, errors);
  Job& job = host.post(desc, doorbell, &block);

  // the case and its record time, to place a failure among the jobs
  std::string wrong;
  for (const pen::SegmentError& error : errors)
    wrong += " " + std::to_string(error.segment) + "@" + std::to_string(error.offset) +
             (error.recompute_trailer ? "" : "(crc)");
  checker().note("job " + std::to_string(job.seq) + ": n " + std::to_string(block.code->n) + ", e " +
                 std::to_string(e) + ", T " + std::to_string(block.T) + (block.trailers ? " with trailers" : "") +
                 ", retry limit " + std::to_string(retry_limit) + (restore ? ", RESTORE_PARITY" : "") +
                 ", scratch " + std::to_string(scratch) + ", wrong" + (wrong.empty() ? " none" : wrong));
  job.on_done = [](Job& done) {
    checker().note("job " + std::to_string(done.seq) + " record " + pen::outcome_name(done.record.outcome) +
                   " at cycle " + std::to_string(done.done_cycle));
  };
  return job;
}

// What a test sets out to exercise, judged from the rules of the
// specification for an MDS table, checked against the model at post
struct Intent {
  uint8_t outcome  = pen::OUT_COMPLETE;
  int     located  = 0;
  int     last     = -1;
  int     attempts = -1;
  int     residual = -1;
};

void expect_rs(const Job& job, const Intent& want) {
  Checker& c = checker();
  const pen::CheckPrediction& check = job.pred.check;
  const pen::Record& model = job.expect;
  std::string who = "test setup: job " + std::to_string(job.seq);
  if (!c.check(check.enabled, who + " is no CHECK decode to the model")) return;
  c.check(check.exact, who + ": the model's prediction holds bounds only (" + check.why + ")");
  c.check(model.outcome == want.outcome, who + ": model predicts " + pen::outcome_name(model.outcome) +
                                             ", test intends " + pen::outcome_name(want.outcome));
  c.check(model.located == want.located, who + ": model locates " + std::to_string(model.located) +
                                             " segments, test intends " + std::to_string(want.located));
  int last = want.located ? want.last : 0;
  if (want.last >= 0 || !want.located)
    c.check(model.last_located == last, who + ": model locates segment " + std::to_string(model.last_located) +
                                            " last, test intends " + std::to_string(last));
  if (want.attempts >= 0)
    c.check(model.attempts == want.attempts, who + ": model runs " + std::to_string(model.attempts) +
                                                 " attempts, test intends " + std::to_string(want.attempts));
  if (want.residual >= 0)
    c.check(model.residual == want.residual, who + ": model gives " + std::to_string(model.residual) +
                                                 " residual checks, test intends " + std::to_string(want.residual));
}

struct Tracked {
  Job*                 job;
  const Block*         block;
  std::vector<uint8_t> before;
};

Tracked track(Env& env, Job& job, const Block& block) { return {&job, &block, block_image(env, block)}; }

// Reads: erased segments never, every received segment from its first beat
// when residual checks exist, and whole with trailers or when the job
// commits, unless a later attempt erased it
void check_check_reads(Env& env, const Job& job, const Block& block) {
  Checker& c = checker();
  const pen::Code& code = *block.code;
  std::string who = "job " + std::to_string(job.seq);
  uint32_t s = residual_of(code, count_of(block.erased));
  bool clean = job.record.outcome == pen::OUT_COMPLETE || job.record.outcome == pen::OUT_PARTIAL;
  bool ran = clean || job.record.outcome == pen::OUT_CRC_ERROR || job.record.outcome == pen::OUT_ERRORS_DETECTED;
  if (!ran || !s) return;
  bool whole = block.trailers || clean;
  uint32_t beats = block.T / 16 + (block.trailers ? 1 : 0);
  uint32_t faults = 0;
  for (uint32_t v = 0; v < code.n; v++) {
    std::vector<uint32_t> count(beats, 0);
    for (const ReadLog& read : env.axi.reads) {
      if (read.cycle < job.post_cycle || read.cycle > job.done_cycle) continue;
      for (uint32_t b = 0; b < read.beats; b++) {
        uint64_t at = read.addr + 16ull * b;
        if (at >= block.segment(v) && at < block.segment(v) + 16ull * beats) count[(at - block.segment(v)) / 16]++;
      }
    }
    bool later = std::binary_search(job.pred.erased.begin(), job.pred.erased.end(), v);
    uint32_t lowest = *std::min_element(count.begin(), count.end());
    uint32_t highest = *std::max_element(count.begin(), count.end());
    std::string why;
    if (block.erased[v] && highest)
      why = "is erased and was read";
    else if (!block.erased[v] && !count[0])
      why = "was not read, though residual checks exist";
    else if (!block.erased[v] && whole && !later && !lowest)
      why = "was not read whole";
    if (!why.empty() && faults++ < 4) c.fail(who + ": segment " + std::to_string(v) + " " + why);
  }
}

void check_tracked(Env& env, const std::vector<Tracked>& tracked) {
  for (const Tracked& t : tracked) {
    check_recovered_set(env, *t.job, *t.block, t.before);
    if (t.job->record.outcome == pen::OUT_ERRORS_DETECTED || t.job->record.outcome == pen::OUT_CRC_ERROR ||
        t.job->record.outcome == pen::OUT_SCRATCH_TOO_SMALL)
      checker().check(block_image(env, *t.block) == t.before,
                      "job " + std::to_string(t.job->seq) + " ended " + pen::outcome_name(t.job->record.outcome) +
                          " and changed its block");
  }
}

void run_tracked(Env& env, Host& host, const std::vector<Tracked>& tracked, bool reads = true,
                 uint64_t cycles = 8000000) {
  host.wait_all(cycles);
  check_tracked(env, tracked);
  if (reads)
    for (const Tracked& t : tracked) check_check_reads(env, *t.job, *t.block);
}

// ============================================================================
// Errors-and-erasures decode by reedsolo
// ============================================================================

// The received bytes of the first attempt, wrong segment included, and the
// model's codeword after its last attempt. reedsolo corrects the error
// from the erasures of the first attempt alone, so both must agree.
class ErrorDump {
 public:
  explicit ErrorDump(const TestArgs& args) {
    auto it = args.plusargs.find("dump");
    if (it == args.plusargs.end()) {
      checker().note("no +dump folder given, the located decodes are not checked by reedsolo");
      return;
    }
    std::filesystem::create_directories(it->second);
    out_.open(it->second + "/rs_cases.txt");
    if (!out_) throw TestAbort("cannot write " + it->second + "/rs_cases.txt");
  }

  void add(Env& env, const std::string& name, const Job& job, const Block& block,
           const std::vector<pen::SegmentError>& errors) {
    const pen::Code& code = *block.code;
    std::vector<uint8_t> last(code.n, 0);
    for (uint32_t v : job.pred.erased) last[v] = 1;
    pen::RsStructure s = pen::rs_structure(code, last);
    if (!s.determined) throw TestAbort("test setup: " + name + " does not determine its last erased set");

    std::vector<uint32_t> columns = {0, block.T / 2, block.T - 1};
    for (const pen::SegmentError& error : errors) columns.push_back(error.offset);
    std::vector<uint8_t> byte(code.n);
    out_ << "case " << name << " " << code.n << " " << code.k << "\nerased";
    for (uint32_t v = 0; v < code.n; v++)
      if (block.erased[v]) out_ << " " << v;
    out_ << "\nstatus complete\n";
    for (uint32_t column : columns) {
      std::vector<uint8_t> received(code.n, 0);
      for (uint32_t v = 0; v < code.n; v++)
        if (!block.erased[v]) received[v] = env.axi.memory.read(block.segment(v) + column);

      // codeword from the segments of the last attempt, which hold no error
      std::vector<uint8_t> model(code.n, 0);
      for (uint32_t v = 0; v < code.n; v++)
        if (!last[v]) model[v] = env.axi.memory.read(block.segment(v) + column);
      for (size_t t = 0; t < s.erased.size(); t++) {
        uint8_t sum = 0;
        for (size_t j = 0; j < s.received.size(); j++) sum ^= pen::gf_mul(s.recovery[t][j], model[s.received[j]]);
        model[s.erased[t]] = sum;
      }
      for (const pen::WriteChunk& chunk : job.pred.writes)
        if (chunk.kind == pen::W_PAYLOAD && chunk.bytes[column] != model[chunk.segment])
          checker().fail("job " + std::to_string(job.seq) + ": predicted segment " + std::to_string(chunk.segment) +
                         " differs from the model's recovery matrix at byte " + std::to_string(column));
      out_ << "received";
      for (uint8_t x : received) out_ << " " << unsigned(x);
      out_ << "\nmodel";
      for (uint8_t x : model) out_ << " " << unsigned(x);
      out_ << "\n";
    }
    out_ << "end\n";
    out_.flush();
  }

 private:
  std::ofstream out_;
};

void bring_up_rs(Host& host, const pen::Code& root, const pen::Code& sys) {
  bring_up(host);
  host.load_profile(0, root, 0, 0);
  host.load_profile(1, sys, 16384, 0);
  host.wait_all();
}

}  // namespace

// ============================================================================
// One wrong segment
// ============================================================================

// s = 3 and s = 32 in both table forms: located, erased and decoded again
TB_TEST(rscheck_one) {
  noisy_memory(env);
  const pen::Code& root = rs_table("255_223", false);
  const pen::Code& sys = rs_table("255_223", true);
  bring_up_rs(host, root, sys);
  ErrorDump dump(args);
  Blocks blocks;
  std::vector<Tracked> tracked;
  int round = 0;
  for (uint32_t s : {3u, 32u})
    for (int form = 0; form < 2; form++, round++) {
      const pen::Code& code = form ? sys : root;
      bool trailers = round % 2 == 1;
      uint32_t e = code.m - s;
      // T = 272 keeps a second stripe, of one beat
      Block& block = rs_block(host, blocks, code, 272, trailers ? 288 : 272, trailers, rs_erasures(code, e, env.rng));
      uint32_t segment = pick_received(code, block.erased, env.rng, round == 2 ? PARITY : SOURCE);
      std::vector<pen::SegmentError> errors = {stripe_error(segment, 272, env.rng.below(2), env.rng)};
      Job& job = rs_check(host, static_cast<uint32_t>(form), block, errors, 2, round == 2);
      expect_rs(job, {pen::OUT_COMPLETE, 1, static_cast<int>(segment), 2, static_cast<int>(s - 1)});
      dump.add(env, "rscheck_one_s" + std::to_string(s) + (form ? "_sys" : "_root"), job, block, errors);
      tracked.push_back(track(env, job, block));
    }
  run_tracked(env, host, tracked);
}

// s = 2 and s = 1 run no location and write nothing. s = 0 sees nothing,
// and the segments decoded from the wrong one are written as the model
// decodes them.
TB_TEST(rscheck_detect) {
  (void)args;
  noisy_memory(env);
  const pen::Code& root = rs_table("255_223", false);
  const pen::Code& sys = rs_table("255_223", true);
  bring_up_rs(host, root, sys);
  Blocks blocks;
  std::vector<Tracked> tracked;
  for (uint32_t s : {2u, 1u, 0u}) {
    bool systematic = s != 1;
    const pen::Code& code = systematic ? sys : root;
    bool trailers = s == 1;
    Block& block = rs_block(host, blocks, code, 32, trailers ? 48 : 32, trailers,
                            rs_erasures(code, code.m - s, env.rng));
    uint32_t segment = pick_received(code, block.erased, env.rng, SOURCE);
    Job& job = rs_check(host, systematic, block, {stripe_error(segment, 32, 0, env.rng)}, 3, s == 0);
    expect_rs(job, {s ? pen::OUT_ERRORS_DETECTED : pen::OUT_COMPLETE, 0, -1, 1, static_cast<int>(s)});
    if (!s) checker().check(!job.wrong_allowed.empty(), "test setup: the model writes nothing wrong from the unseen error");
    tracked.push_back(track(env, job, block));
  }

  // the same on a short code
  const pen::Code& small = rs_table("40_8", true);
  host.load_profile(2, small, 32768, 0);
  Block& block = rs_block(host, blocks, small, 64, 64, false, rs_erasures(small, 30, env.rng));
  uint32_t segment = pick_received(small, block.erased, env.rng, ANY);
  Job& job = rs_check(host, 2, block, {stripe_error(segment, 64, 0, env.rng)}, 1);
  expect_rs(job, {pen::OUT_ERRORS_DETECTED, 0, -1, 1, 2});
  tracked.push_back(track(env, job, block));
  run_tracked(env, host, tracked);
}

// ============================================================================
// Two wrong segments
// ============================================================================

// Both wrong at the first failing byte: with s >= 3 the syndrome matches no
// single column, so nothing is located whatever the retry limit
TB_TEST(rscheck_two_same_byte) {
  (void)args;
  noisy_memory(env);
  const pen::Code& root = rs_table(SHORT_TABLE, false);
  const pen::Code& sys = rs_table(SHORT_TABLE, true);
  bring_up_rs(host, root, sys);
  Blocks blocks;
  std::vector<Tracked> tracked;
  int round = 0;
  for (uint32_t s : {3u, 8u, 32u}) {
    const pen::Code& code = round % 2 ? sys : root;
    Block& block = rs_block(host, blocks, code, 64, 64, false, rs_erasures(code, code.m - s, env.rng));
    uint32_t first = pick_received(code, block.erased, env.rng, ANY);
    uint32_t second = pick_received(code, block.erased, env.rng, ANY, {first});
    uint32_t offset = env.rng.below(52);
    std::vector<pen::SegmentError> errors = {error_at(first, offset, random_pattern(1 + env.rng.below(12), env.rng)),
                                             error_at(second, offset, random_pattern(1 + env.rng.below(12), env.rng))};
    Job& job = rs_check(host, static_cast<uint32_t>(round % 2), block, errors, 3);
    expect_rs(job, {pen::OUT_ERRORS_DETECTED, 0, -1, 1, static_cast<int>(s)});
    tracked.push_back(track(env, job, block));
    round++;
  }
  run_tracked(env, host, tracked);
}

// e = 30 leaves s = 2. Two wrong segments at one byte are chosen so that
// their syndrome is a multiple of the column of exactly one third received
// segment. Erasing that segment would leave one residual check, which the
// two errors cancel, so a location at s = 2 would commit 31 wrong segments.
// The job must end ERRORS_DETECTED with nothing located or written.
TB_TEST(rscheck_ee3) {
  (void)args;
  noisy_memory(env);
  const pen::Code& root = rs_table("255_223", false);
  const pen::Code& sys = rs_table("255_223", true);
  bring_up_rs(host, root, sys);
  Blocks blocks;
  std::vector<Tracked> tracked;
  Checker& c = checker();
  for (int round = 0; round < 4; round++) {
    bool systematic = round % 2 == 1;
    const pen::Code& code = systematic ? sys : root;
    std::vector<uint8_t> erased = rs_erasures(code, code.m - 2, env.rng, round < 2 ? ANY : SOURCE);
    pen::ResidualInfo info = pen::rs_residual_info(code, erased);
    if (info.count != 2) throw TestAbort("test setup: model gives " + std::to_string(info.count) + " residual checks");

    // wrong pair whose syndrome matches one other column alone
    uint32_t first = 0, second = 0, third = code.n;
    uint8_t first_byte = 0, second_byte = 0;
    for (int tries = 0; tries < 200 && third == code.n; tries++) {
      first = pick_received(code, erased, env.rng, round < 2 ? ANY : SOURCE);
      second = pick_received(code, erased, env.rng, ANY, {first});
      first_byte = static_cast<uint8_t>(1 + env.rng.below(255));
      second_byte = static_cast<uint8_t>(1 + env.rng.below(255));
      std::vector<uint8_t> syndrome(info.count);
      for (uint32_t q = 0; q < info.count; q++)
        syndrome[q] = pen::gf_mul(first_byte, info.gf_rows[q][first]) ^ pen::gf_mul(second_byte, info.gf_rows[q][second]);
      uint32_t matches = 0;
      for (uint32_t v = 0; v < code.n; v++) {
        if (!info.detectable[v] || v == first || v == second) continue;
        if (pen::gf_proportional(syndrome, pen::rs_column(info, v))) matches++, third = v;
      }
      if (matches != 1) third = code.n;
    }
    if (third == code.n) throw TestAbort("test setup: no wrong pair whose syndrome matches one third column");

    uint32_t offset = env.rng.below(256);
    std::vector<uint8_t> tail = random_pattern(env.rng.below(8), env.rng);
    std::vector<uint8_t> first_pattern = {first_byte};
    std::vector<uint8_t> second_pattern = {second_byte};
    first_pattern.insert(first_pattern.end(), tail.begin(), tail.end());
    second_pattern.insert(second_pattern.end(), tail.begin(), tail.end());
    Block& block = rs_block(host, blocks, code, 512, systematic ? 528 : 512, systematic, erased);
    std::vector<pen::SegmentError> errors = {error_at(first, offset, first_pattern),
                                             error_at(second, offset, second_pattern)};
    uint8_t limit = static_cast<uint8_t>(1 + round % 3);
    Job& job = rs_check(host, static_cast<uint32_t>(systematic), block, errors, limit, round == 2);
    c.note("job " + std::to_string(job.seq) + ": segments " + std::to_string(first) + " and " +
           std::to_string(second) + " wrong at byte " + std::to_string(offset) + ", syndrome matches segment " +
           std::to_string(third));
    expect_rs(job, {pen::OUT_ERRORS_DETECTED, 0, -1, 1, 2});
    c.check(!job.pred.check.attempts.empty() && job.pred.check.attempts[0].failing_byte == static_cast<int32_t>(offset),
            "test setup: the model's first failing byte is not the byte of both errors");
    tracked.push_back(track(env, job, block));
  }
  run_tracked(env, host, tracked);
}

// The first failing byte holds one error, so that segment is located, and
// the next attempt locates the other while s stays at 3 or more
TB_TEST(rscheck_two_bytes) {
  noisy_memory(env);
  const pen::Code& root = rs_table(SHORT_TABLE, false);
  const pen::Code& sys = rs_table(SHORT_TABLE, true);
  bring_up_rs(host, root, sys);
  ErrorDump dump(args);
  Blocks blocks;
  std::vector<Tracked> tracked;
  struct Round {
    uint32_t s;
    uint8_t  limit;
    Intent   want;
  };
  // located count, attempts and outcome by s and the retry limit
  const Round rounds[] = {
      {32, 2, {pen::OUT_COMPLETE, 2, -1, 3, 30}},
      {4, 2, {pen::OUT_COMPLETE, 2, -1, 3, 2}},
      {32, 1, {pen::OUT_ERRORS_DETECTED, 1, -1, 2, 31}},
      {3, 3, {pen::OUT_ERRORS_DETECTED, 1, -1, 2, 2}},
  };
  int index = 0;
  for (const Round& round : rounds) {
    bool systematic = index % 2;
    const pen::Code& code = systematic ? sys : root;
    Block& block = rs_block(host, blocks, code, 64, 64, false, rs_erasures(code, code.m - round.s, env.rng));
    uint32_t first = pick_received(code, block.erased, env.rng, ANY);
    uint32_t second = pick_received(code, block.erased, env.rng, ANY, {first});
    uint32_t offset = env.rng.below(24);
    uint32_t later = offset + 1 + env.rng.below(24);
    std::vector<pen::SegmentError> errors = {error_at(first, offset, random_pattern(1, env.rng)),
                                             error_at(second, later, random_pattern(8, env.rng))};
    Intent want = round.want;
    want.last = static_cast<int>(want.located == 2 ? second : first);
    Job& job = rs_check(host, systematic, block, errors, round.limit);
    expect_rs(job, want);
    if (want.outcome == pen::OUT_COMPLETE)
      dump.add(env, "rscheck_two_bytes_" + std::to_string(index), job, block, errors);
    tracked.push_back(track(env, job, block));
    index++;
  }
  run_tracked(env, host, tracked);
}

// ============================================================================
// Where the error lies
// ============================================================================

// Stripe 3 of four, with and without trailers
TB_TEST(rscheck_later_stripe) {
  noisy_memory(env);
  const pen::Code& root = rs_table(SHORT_TABLE, false);
  const pen::Code& sys = rs_table(SHORT_TABLE, true);
  bring_up_rs(host, root, sys);
  ErrorDump dump(args);
  Blocks blocks;
  std::vector<Tracked> tracked;
  for (int trailers = 0; trailers < 2; trailers++) {
    const pen::Code& code = trailers ? sys : root;
    Block& block = rs_block(host, blocks, code, 1024, trailers ? 1040 : 1024, trailers, rs_erasures(code, 12, env.rng));
    uint32_t segment = pick_received(code, block.erased, env.rng, SOURCE);
    std::vector<pen::SegmentError> errors = {stripe_error(segment, 1024, 3, env.rng)};
    Job& job = rs_check(host, static_cast<uint32_t>(trailers), block, errors, 1);
    expect_rs(job, {pen::OUT_COMPLETE, 1, static_cast<int>(segment), 2, 19});
    const std::vector<pen::AttemptTrace>& attempts = job.pred.check.attempts;
    checker().check(!attempts.empty() && attempts[0].failing_stripe == 3,
                    "test setup: the model's first attempt does not fail in stripe 3");
    dump.add(env, std::string("rscheck_later_stripe_") + (trailers ? "trailers" : "plain"), job, block, errors);
    tracked.push_back(track(env, job, block));
  }
  run_tracked(env, host, tracked);
}

// A wrong parity segment is located in both cases and written only with
// RESTORE_PARITY
TB_TEST(rscheck_parity) {
  noisy_memory(env);
  const pen::Code& root = rs_table(SHORT_TABLE, false);
  const pen::Code& sys = rs_table(SHORT_TABLE, true);
  bring_up_rs(host, root, sys);
  ErrorDump dump(args);
  Blocks blocks;
  std::vector<Tracked> tracked;
  for (int round = 0; round < 4; round++) {
    bool restore = round % 2 == 1;
    bool systematic = round >= 2;
    const pen::Code& code = systematic ? sys : root;
    std::vector<uint8_t> erased = rs_erasures(code, 6, env.rng, SOURCE);
    erased[code.k + env.rng.below(code.m)] = 1;
    Block& block = rs_block(host, blocks, code, 32, 32, false, erased);
    uint32_t segment = pick_received(code, erased, env.rng, PARITY);
    std::vector<pen::SegmentError> errors = {stripe_error(segment, 32, 0, env.rng)};
    Job& job = rs_check(host, systematic, block, errors, 1, restore);
    expect_rs(job, {pen::OUT_COMPLETE, 1, static_cast<int>(segment), 2, 24});
    checker().check(job.expect.recovered == 6 && job.expect.restored == (restore ? 2 : 0),
                    "test setup: model writes " + std::to_string(job.expect.recovered) + " sources and " +
                        std::to_string(job.expect.restored) + " parities");
    dump.add(env, "rscheck_parity_" + std::to_string(round), job, block, errors);
    tracked.push_back(track(env, job, block));
  }
  run_tracked(env, host, tracked);
}

// ============================================================================
// Jobs that have a data phase only because of CHECK
// ============================================================================

// No erasures: every segment is read and every row of the table is residual
TB_TEST(rscheck_no_erasures) {
  noisy_memory(env);
  const pen::Code& root = rs_table("255_223", false);
  const pen::Code& sys = rs_table("255_223", true);
  bring_up_rs(host, root, sys);
  ErrorDump dump(args);
  Blocks blocks;
  std::vector<Tracked> tracked;
  std::vector<uint8_t> none(root.n, 0);

  Block& clean = rs_block(host, blocks, root, 32, 48, true, none);
  Job& job = rs_check(host, 0, clean, {}, 2);
  expect_rs(job, {pen::OUT_COMPLETE, 0, -1, 1, 32});
  tracked.push_back(track(env, job, clean));

  for (int parity = 0; parity < 2; parity++) {
    Block& block = rs_block(host, blocks, sys, 32, 32, false, none);
    uint32_t segment = pick_received(sys, none, env.rng, parity ? PARITY : SOURCE);
    std::vector<pen::SegmentError> errors = {stripe_error(segment, 32, 0, env.rng)};
    Job& located = rs_check(host, 1, block, errors, 1);
    expect_rs(located, {pen::OUT_COMPLETE, 1, static_cast<int>(segment), 2, 31});
    checker().check(located.expect.recovered == (parity ? 0 : 1) && located.expect.restored == 0,
                    "test setup: the located segment is not the one segment written");
    dump.add(env, "rscheck_no_erasures_" + std::to_string(parity), located, block, errors);
    tracked.push_back(track(env, located, block));
  }
  run_tracked(env, host, tracked);
}

// Parity lost without RESTORE_PARITY (EE5): the data phase runs while a
// residual check exists, and only then
TB_TEST(rscheck_parity_only) {
  noisy_memory(env);
  const pen::Code& root = rs_table(SHORT_TABLE, false);
  const pen::Code& sys = rs_table(SHORT_TABLE, true);
  bring_up_rs(host, root, sys);
  ErrorDump dump(args);
  Blocks blocks;
  std::vector<Tracked> tracked;
  Checker& c = checker();

  // clean, then a wrong source that is located and written
  for (int wrong = 0; wrong < 2; wrong++) {
    std::vector<uint8_t> erased = rs_erasures(sys, 5, env.rng, PARITY);
    Block& block = rs_block(host, blocks, sys, 32, wrong ? 32 : 48, !wrong, erased);
    std::vector<pen::SegmentError> errors;
    uint32_t segment = pick_received(sys, erased, env.rng, SOURCE);
    if (wrong) errors.push_back(stripe_error(segment, 32, 0, env.rng));
    Job& job = rs_check(host, 1, block, errors, 1);
    expect_rs(job, {pen::OUT_COMPLETE, wrong, static_cast<int>(segment), 1 + wrong, 27 - wrong});
    c.check(job.expect.recovered == static_cast<uint16_t>(wrong), "test setup: model writes " +
                                                                      std::to_string(job.expect.recovered) + " sources");
    if (wrong) dump.add(env, "rscheck_parity_only", job, block, errors);
    tracked.push_back(track(env, job, block));
  }

  // two residual checks left: detected, not located
  std::vector<uint8_t> most = rs_erasures(root, 30, env.rng, PARITY);
  Block& detected = rs_block(host, blocks, root, 32, 32, false, most);
  Job& job = rs_check(host, 0, detected, {stripe_error(pick_received(root, most, env.rng, SOURCE), 32, 0, env.rng)}, 2);
  expect_rs(job, {pen::OUT_ERRORS_DETECTED, 0, -1, 1, 2});
  tracked.push_back(track(env, job, detected));
  run_tracked(env, host, tracked);

  // Every parity lost, and one erasure more than parity: no residual check,
  // so the jobs run as without CHECK and read nothing
  std::vector<Tracked> quiet;
  std::vector<uint8_t> all = rs_erasures(sys, 32, env.rng, PARITY);
  Block& lost = rs_block(host, blocks, sys, 32, 32, false, all);
  Job& parity_job = rs_check(host, 1, lost, {}, 1);
  expect_rs(parity_job, {pen::OUT_COMPLETE, 0, -1, 1, 0});
  quiet.push_back(track(env, parity_job, lost));
  std::vector<uint8_t> over = rs_erasures(sys, 33, env.rng);
  Block& beyond = rs_block(host, blocks, sys, 32, 32, false, over);
  Job& beyond_job = rs_check(host, 1, beyond, {}, 1);
  expect_rs(beyond_job, {pen::OUT_PARTIAL, 0, -1, 1, 0});
  quiet.push_back(track(env, beyond_job, beyond));
  run_tracked(env, host, quiet);
  c.check(host.segment_reads(lost) == 0, "the CHECK job that lost every parity read its block");
  c.check(host.segment_reads(beyond) == 0, "the CHECK job with more erasures than parity read its block");
}

// ============================================================================
// Beside a CRC failure
// ============================================================================

// Segment a fails its CRC and segment b is wrong under a valid trailer,
// both in stripe 0 of two (EE4). Every trailer is compared before
// location, so a is erased first and b is located in the next attempt.
TB_TEST(rscheck_ee4) {
  noisy_memory(env);
  const pen::Code& root = rs_table(SHORT_TABLE, false);
  const pen::Code& sys = rs_table(SHORT_TABLE, true);
  bring_up_rs(host, root, sys);
  ErrorDump dump(args);
  Blocks blocks;
  std::vector<Tracked> tracked;
  Checker& c = checker();
  std::vector<uint8_t> erased = rs_erasures(sys, 10, env.rng);
  uint32_t failing = pick_received(sys, erased, env.rng, ANY);
  uint32_t wrong = pick_received(sys, erased, env.rng, SOURCE, {failing});
  for (uint8_t limit : {2, 1, 0}) {
    Block& block = rs_block(host, blocks, sys, 512, 528, true, erased);
    pen::SegmentError crc = stripe_error(failing, 512, 0, env.rng);
    crc.recompute_trailer = false;
    std::vector<pen::SegmentError> errors = {crc, stripe_error(wrong, 512, 0, env.rng)};
    Job& job = rs_check(host, 1, block, errors, limit);
    if (limit == 2) {
      expect_rs(job, {pen::OUT_COMPLETE, 1, static_cast<int>(wrong), 3, 20});
      dump.add(env, "rscheck_ee4", job, block, {errors[1]});
    } else if (limit == 1) {
      expect_rs(job, {pen::OUT_ERRORS_DETECTED, 0, -1, 2, 21});
    } else {
      expect_rs(job, {pen::OUT_CRC_ERROR, 0, -1, 1, 22});
    }
    c.check(job.expect.crc_failures == 1, "test setup: model gives " + std::to_string(job.expect.crc_failures) +
                                              " CRC failures, test intends 1");
    tracked.push_back(track(env, job, block));
  }
  run_tracked(env, host, tracked);
}

// ============================================================================
// SCRATCH_TOO_SMALL and record fields
// ============================================================================

// A CHECK job needs e slots for each attempt, a parity-only loss included
TB_TEST(rscheck_scratch_small) {
  (void)args;
  noisy_memory(env);
  const pen::Code& root = rs_table(SHORT_TABLE, false);
  const pen::Code& sys = rs_table(SHORT_TABLE, true);
  bring_up_rs(host, root, sys);
  Blocks blocks;
  std::vector<Tracked> tracked;
  Checker& c = checker();

  Block& short_block = rs_block(host, blocks, root, 32, 32, false, rs_erasures(root, 6, env.rng));
  Job& job = rs_check(host, 0, short_block, {}, 1, false, 5);
  expect_outcome(job, pen::OUT_SCRATCH_TOO_SMALL);
  tracked.push_back(track(env, job, short_block));

  // e slots, then a located segment makes the next attempt need e + 1
  Block& growing = rs_block(host, blocks, root, 32, 32, false, rs_erasures(root, 6, env.rng));
  uint32_t segment = pick_received(root, growing.erased, env.rng, SOURCE);
  Job& grown = rs_check(host, 0, growing, {stripe_error(segment, 32, 0, env.rng)}, 2, false, 6);
  expect_outcome(grown, pen::OUT_SCRATCH_TOO_SMALL);
  c.check(grown.expect.attempts == 2 && grown.expect.located == 1,
          "test setup: model runs " + std::to_string(grown.expect.attempts) + " attempts and locates " +
              std::to_string(grown.expect.located) + ", test intends 2 and 1");

  // parity only: no slots without CHECK, e slots with it
  std::vector<uint8_t> parity = rs_erasures(sys, 4, env.rng, PARITY);
  Block& plain_block = rs_block(host, blocks, sys, 32, 32, false, parity);
  expect_outcome(decode(host, 1, plain_block, false, 0), pen::OUT_COMPLETE);
  Block& check_block = rs_block(host, blocks, sys, 32, 32, false, parity);
  expect_outcome(rs_check(host, 1, check_block, {}, 1, false, 3), pen::OUT_SCRATCH_TOO_SMALL);
  Block& exact_block = rs_block(host, blocks, sys, 32, 32, false, parity);
  Job& exact = rs_check(host, 1, exact_block, {}, 1, false, 4);
  expect_rs(exact, {pen::OUT_COMPLETE, 0, -1, 1, 28});
  tracked.push_back(track(env, exact, exact_block));

  // no erasures needs no slot
  Block& none_block = rs_block(host, blocks, sys, 32, 32, false, std::vector<uint8_t>(sys.n, 0));
  Job& none = rs_check(host, 1, none_block, {}, 1, false, 0);
  expect_rs(none, {pen::OUT_COMPLETE, 0, -1, 1, 32});
  tracked.push_back(track(env, none, none_block));
  host.wait_all();
  check_tracked(env, tracked);
  c.check(host.segment_reads(short_block) == 0, "the SCRATCH_TOO_SMALL job read its block");
  c.check(host.segment_reads(check_block) == 0, "the parity-only SCRATCH_TOO_SMALL job read its block");
}

// STAT_LOCATED and the record's located, last located and residual fields
TB_TEST(rscheck_stats) {
  (void)args;
  const pen::Code& root = rs_table(SHORT_TABLE, false);
  const pen::Code& sys = rs_table(SHORT_TABLE, true);
  bring_up_rs(host, root, sys);
  Blocks blocks;
  std::vector<Tracked> tracked;
  Checker& c = checker();

  // one located, two located, detected with s = 2, clean, and without CHECK
  std::vector<uint8_t> erased = rs_erasures(root, 8, env.rng);
  std::vector<Intent> wants;
  for (int round = 0; round < 4; round++) {
    std::vector<uint8_t> pattern = round == 2 ? rs_erasures(root, 30, env.rng) : erased;
    Block& block = rs_block(host, blocks, root, 64, 64, false, pattern);
    std::vector<pen::SegmentError> errors;
    uint32_t first = pick_received(root, pattern, env.rng, SOURCE);
    uint32_t second = pick_received(root, pattern, env.rng, ANY, {first});
    if (round < 3) errors.push_back(error_at(first, 10, random_pattern(4, env.rng)));
    if (round == 1) errors.push_back(error_at(second, 40, random_pattern(4, env.rng)));
    Intent want;
    if (round == 0) want = {pen::OUT_COMPLETE, 1, static_cast<int>(first), 2, 23};
    if (round == 1) want = {pen::OUT_COMPLETE, 2, static_cast<int>(second), 3, 22};
    if (round == 2) want = {pen::OUT_ERRORS_DETECTED, 0, -1, 1, 2};
    if (round == 3) want = {pen::OUT_COMPLETE, 0, -1, 1, 24};
    Job& job = rs_check(host, 0, block, errors, 3);
    expect_rs(job, want);
    wants.push_back(want);
    tracked.push_back(track(env, job, block));
  }
  Block& plain = rs_block(host, blocks, sys, 64, 64, false, erased);
  Job& plain_job = decode(host, 1, plain);
  expect_outcome(plain_job, pen::OUT_COMPLETE);
  run_tracked(env, host, tracked);
  env.run(16);

  // record fields against the intent, which the model shares
  for (size_t i = 0; i < tracked.size(); i++) {
    const pen::Record& record = tracked[i].job->record;
    const Intent& want = wants[i];
    c.check(record.located == want.located && record.last_located == (want.located ? want.last : 0) &&
                record.residual == want.residual,
            "job " + std::to_string(tracked[i].job->seq) + ": located " + std::to_string(record.located) +
                ", last located " + std::to_string(record.last_located) + ", residual " +
                std::to_string(record.residual));
  }
  c.check(plain_job.record.located == 0 && plain_job.record.last_located == 0 && plain_job.record.residual == 0,
          "the DECODE without CHECK reports located, last located or residual");

  uint32_t jobs = 0, located = 0, detected = 0, retries = 0;
  for (const Job& job : host.jobs) {
    jobs++;
    located += job.expect.located;
    detected += job.expect.outcome == pen::OUT_ERRORS_DETECTED;
    retries += job.expect.attempts > 1 ? job.expect.attempts - 1 : 0;
  }
  c.check(located == 3 && detected == 1 && retries == 3,
          "test setup: the sequence locates " + std::to_string(located) + ", detects " + std::to_string(detected) +
              " and retries " + std::to_string(retries));
  struct Pair {
    const char* name;
    uint32_t    offset;
    uint32_t    want;
  };
  const Pair pairs[] = {
      {"STAT_JOBS", R_STAT_JOBS, jobs},
      {"STAT_FAILED", R_STAT_FAILED, detected},
      {"STAT_LOCATED", R_STAT_LOCATED, located},
      {"STAT_OUT_ERRORS_DETECTED", stat_outcome(pen::OUT_ERRORS_DETECTED), detected},
      {"STAT_RETRIES", R_STAT_RETRIES, retries},
  };
  for (const Pair& pair : pairs) {
    uint32_t value = env.apb_read(pair.offset);
    c.check(value == pair.want, std::string(pair.name) + " is " + std::to_string(value) + ", the records give " +
                                    std::to_string(pair.want));
  }
  c.check(!env.apb_write(R_STAT_LOCATED, 0), "STAT_LOCATED write refused");
  c.check(env.apb_read(R_STAT_LOCATED) == 0, "STAT_LOCATED not cleared by a write");
}

// ============================================================================
// ABORT, reset and flips during location
// ============================================================================

namespace {

// Erasure bitmap reads and the block reads between them, as the ports show
// the attempts of one job
struct Attempts {
  std::vector<uint64_t> bitmap_reads;
  uint64_t last_block_read = 0;   // before the second bitmap read
};

Attempts attempts_of(const Env& env, const Job& job, const Block& block, uint64_t until) {
  Attempts seen;
  for (const ReadLog& read : env.axi.reads) {
    if (read.cycle < job.post_cycle || read.cycle > until) continue;
    if (read.addr == job.desc.erasure_addr) seen.bitmap_reads.push_back(read.cycle);
    bool in_block = read.addr < block.base + block.bytes() && block.base < read.addr + read.beats * 16ull;
    if (in_block && seen.bitmap_reads.size() < 2) seen.last_block_read = read.cycle;
  }
  return seen;
}

// RS (255, 223) without trailers, four erasures and a wrong source in
// stripe 0 of four, so attempt 0 ends after one stripe and location reads
// 251 columns of seven words, about 1,757 cycles at the rate of the unit
// specification. JOB_STATUS shows when location has begun.
struct LocationCase {
  Blocks   blocks;
  Block*   block = nullptr;
  uint32_t segment = 0;
  pen::SegmentError error;
};

const pen::Code& location_code() { return rs_table("255_223", false); }

Job& location_job(Env& env, Host& host, LocationCase& setup, bool first) {
  const pen::Code& code = location_code();
  std::vector<uint8_t> erased = first ? rs_erasures(code, 4, env.rng) : setup.block->erased;
  Block& block = rs_block(host, setup.blocks, code, 1024, 1024, false, erased);
  if (first) {
    setup.segment = pick_received(code, erased, env.rng, SOURCE);
    setup.error = stripe_error(setup.segment, 1024, 0, env.rng);
  } else {
    std::copy(setup.block->data.begin(), setup.block->data.end(), block.data.begin());
    write_block(block, env.axi.memory, env.rng);
  }
  setup.block = &block;
  Job& job = rs_check(host, 0, block, {setup.error}, 2);
  expect_rs(job, {pen::OUT_COMPLETE, 1, static_cast<int>(setup.segment), 2, 27});
  return job;
}

void bring_up_location(Host& host) {
  bring_up(host);
  host.load_profile(0, location_code(), 0, 0);
  host.wait_all();
}

JobStatus reach_location(Env& env, Host& host, const Job& job) {
  JobStatus location = wait_phase(env, host, job, PHASE_LOCATION, 0, 4000000);
  checker().note("JOB_STATUS shows location of job " + std::to_string(job.seq) + " at cycle " +
                 std::to_string(location.cycle));
  return location;
}

// Every response of the data phase arrives before location is shown, so
// no block read follows, and no second attempt began
void check_stopped_in_location(const Env& env, const Job& job, const LocationCase& setup,
                               const JobStatus& location) {
  Attempts seen = attempts_of(env, job, *setup.block, ~0ull);
  Checker& c = checker();
  c.check(seen.bitmap_reads.size() == 1, "the job started a second attempt");
  c.check(reads_after(env, block_range(*setup.block), location.cycle - 1) == 0,
          "the job read its block after JOB_STATUS showed location");
}

}  // namespace

TB_TEST(rscheck_abort_location) {
  (void)args;
  LocationCase setup;
  bring_up_location(host);
  Job& target = location_job(env, host, setup, true);
  std::vector<uint8_t> before = block_image(env, *setup.block);

  // the ABORT acts when its descriptor has been read, far inside location
  JobStatus location = reach_location(env, host, target);
  pen::Descriptor abort;
  abort.opcode = pen::OP_ABORT;
  abort.target_seq = target.seq;
  expect_outcome(host.post(abort, true), pen::OUT_COMPLETE);
  expect_stopped_check(env, target, pen::OUT_ABORTED);
  JobStatus next = wait_phase_change(env, host, target, location, 400000);
  Checker& c = checker();
  c.check(!next.valid || (next.seq == target.seq && next.attempt == 0 &&
                          (next.phase == PHASE_BITMAP || next.phase == PHASE_RECORD)),
          std::string("after the ABORT, JOB_STATUS went from location to ") + job_phase_name(next.phase) +
              " of attempt " + std::to_string(next.attempt));
  host.wait_all();

  c.check(target.record.outcome == pen::OUT_ABORTED, "target did not end ABORTED");
  check_stopped_in_location(env, target, setup, location);
  c.check(block_image(env, *setup.block) == before, "the aborted CHECK job changed its block");

  // the next CHECK job locates as usual
  Job& after = location_job(env, host, setup, false);
  std::vector<Tracked> tracked = {track(env, after, *setup.block)};
  host.wait_all();
  check_tracked(env, tracked);
}

TB_TEST(rscheck_reset_location) {
  (void)args;
  LocationCase setup;
  bring_up_location(host);
  Job& target = location_job(env, host, setup, true);
  JobStatus location = reach_location(env, host, target);
  env.run(env.rng.below(600));
  Checker& c = checker();
  c.check(read_job_status(env).shows(target, PHASE_LOCATION, 0), "test setup: the job left location before the reset");
  check_stopped_in_location(env, target, setup, location);
  env.reset(3 + env.rng.below(5));
  host.after_reset();

  env.apb_first_cycle = true;
  c.check(env.apb_read(R_ID) == 0x50454E46, "ID wrong in the first cycle after reset");
  c.check(env.apb_read(R_STATUS) == 0x2, "STATUS not at its reset value after reset");
  c.check(env.apb_read(R_JOB_STATUS) == 0, "JOB_STATUS not cleared by reset");
  c.check(env.apb_read(R_STAT_LOCATED) == 0, "STAT_LOCATED not cleared by reset");
  env.axi.memory.write_block(host.sq_base, std::vector<uint8_t>(64 * 64, 0));
  bring_up(host, 6, 6, 0x300000);
  host.load_profile(0, location_code(), 0, 0);
  Job& after = location_job(env, host, setup, false);
  std::vector<Tracked> tracked = {track(env, after, *setup.block)};
  host.wait_all();
  check_tracked(env, tracked);
  c.check(after.seq == 1, "sequence numbers did not restart at 0 after reset");
}

namespace {

// The last word of the highest received column holds residual
// coefficients only and is read near the end of location. The flip is
// applied once JOB_STATUS shows location and kept until the next bitmap
// read.
void matrix_flip(Env& env, Host& host, int bits) {
  LocationCase setup;
  bring_up_location(host);
  Flipper flipper(env);
  int array = find_ram({"gfinv"});
  const pen::Code& code = location_code();
  Job& job = location_job(env, host, setup, true);
  std::vector<uint8_t> before = block_image(env, *setup.block);
  uint32_t column = code.n - 1;
  while (setup.block->erased[column]) column--;
  int word = static_cast<int>(8 * column + (code.m - 1) / 4);
  checker().note("flipping " + std::to_string(bits) + " bits in word " + std::to_string(word) + " of " +
                 pen_ram_name(array));
  uint32_t ce_before = env.apb_read(stat_ecc_ce(GFINV_SOURCE));
  uint32_t ue_before = env.apb_read(stat_ecc_ue(GFINV_SOURCE));

  WordFlip& flip = flipper.add(array, word, bits, env.rng);
  flip.sticky = true;
  bool started = false;
  flip.start = [&started] { return started; };
  std::unique_ptr<ReadCursor> next_attempt;
  pen::Range bitmap{job.desc.erasure_addr, 16};
  flip.stop = [&] { return job.done || (next_attempt && next_attempt->seen(bitmap)); };
  JobStatus location = reach_location(env, host, job);
  next_attempt = std::make_unique<ReadCursor>(env);
  started = true;
  if (bits == 2) expect_stopped_check(env, job, pen::OUT_ECC_ERROR);
  host.wait_all();
  env.run(16);

  Checker& c = checker();
  c.check(flip.applied > 0, "the matrix word was never flipped");
  uint32_t ce = env.apb_read(stat_ecc_ce(GFINV_SOURCE)) - ce_before;
  uint32_t ue = env.apb_read(stat_ecc_ue(GFINV_SOURCE)) - ue_before;
  uint32_t irq = env.apb_read(R_IRQ_STATUS);
  if (bits == 1) {
    c.check(ce > 0 && ue == 0, "matrix flip: STAT_CE_GFINV rose by " + std::to_string(ce) + ", STAT_UE_GFINV by " +
                                   std::to_string(ue));
    c.check(irq & IRQ_ECC_CE, "IRQ_STATUS.ECC_CORRECTED not set by a corrected matrix word");
    check_recovered_set(env, job, *setup.block, before);
  } else {
    c.check(ue > 0, "matrix flip: STAT_UE_GFINV did not rise after an uncorrectable matrix word");
    c.check(irq & IRQ_ECC_UE, "IRQ_STATUS.ECC_UNCORRECTED not set by an uncorrectable matrix word");
    check_stopped_in_location(env, job, setup, location);
    c.check(block_image(env, *setup.block) == before, "the job with an uncorrectable matrix word changed its block");
  }
}

}  // namespace

TB_TEST(rscheck_flip1_matrix) { (void)args; matrix_flip(env, host, 1); }
TB_TEST(rscheck_flip2_matrix) { (void)args; matrix_flip(env, host, 2); }

// ============================================================================
// Cycle measurements
// ============================================================================

namespace {

void report(const char* name, const Job& job) {
  bool valid = job.done && job.record.outcome == job.expect.outcome && checker().failures() == 0;
  std::printf("MEASURE %-24s cycles=%llu attempts=%u located=%u residual=%u %s (make top-check-cycles)\n", name,
              static_cast<unsigned long long>(job.record.cycles), job.record.attempts, job.record.located,
              job.record.residual, valid ? "no target" : "INVALID, job did not complete as the model predicts");
  checker().check(valid, std::string(name) + " did not complete as predicted");
}

// Structure phase, data phases and, for a located error, the end of
// attempt 0 to the next bitmap read, which holds the residual tests and
// location
void print_phases(const char* name, const Env& env, const Job& job, const Block& block) {
  Attempts seen = attempts_of(env, job, block, job.done_cycle);
  uint64_t first_block = 0;
  for (const ReadLog& read : env.axi.reads) {
    if (read.cycle < job.post_cycle || read.cycle > job.done_cycle) continue;
    if (read.addr < block.base + block.bytes() && block.base < read.addr + read.beats * 16ull) {
      first_block = read.cycle;
      break;
    }
  }
  if (seen.bitmap_reads.empty() || !first_block) {
    std::printf("MEASURE %-24s phases not seen at the ports\n", name);
    return;
  }
  std::printf("MEASURE %-24s structure=%llu data=%llu bitmap_reads=%zu (make top-check-cycles)\n", name,
              static_cast<unsigned long long>(first_block - seen.bitmap_reads[0]),
              static_cast<unsigned long long>(job.done_cycle - first_block), seen.bitmap_reads.size());
  if (seen.bitmap_reads.size() > 1)
    std::printf("MEASURE %-24s attempt0_last_read_to_second_bitmap_read=%llu (make top-check-cycles)\n", name,
                static_cast<unsigned long long>(seen.bitmap_reads[1] - seen.last_block_read));
}

// The same block decoded without and then with CHECK
void rscheck_cycles(Env& env, Host& host, bool error) {
  env.axi.config.write_latency = 150;
  const pen::Code& code = rs_table("255_223", true);
  bring_up(host);
  host.load_profile(0, code, 0, 0);
  host.wait_all();
  Blocks blocks;
  Block& block = rs_block(host, blocks, code, 1024, 1024, false, rs_erasures(code, 10, env.rng));
  Job& plain = decode(host, 0, block);
  host.wait_all(4000000);
  if (!error) report("rscheck_plain_decode", plain);

  std::vector<pen::SegmentError> errors;
  uint32_t segment = pick_received(code, block.erased, env.rng, SOURCE);
  if (error) errors.push_back(stripe_error(segment, 1024, 0, env.rng));
  Block& checked = rs_block(host, blocks, code, 1024, 1024, false, block.erased);
  std::copy(block.data.begin(), block.data.end(), checked.data.begin());
  write_block(checked, env.axi.memory, env.rng);
  Job& job = rs_check(host, 0, checked, errors, 2);
  if (error)
    expect_rs(job, {pen::OUT_COMPLETE, 1, static_cast<int>(segment), 2, 21});
  else
    expect_rs(job, {pen::OUT_COMPLETE, 0, -1, 1, 22});
  run_tracked(env, host, {track(env, job, checked)}, true, 8000000);
  const char* label = error ? "rscheck_decode_located" : "rscheck_decode";
  report(label, job);
  print_phases(label, env, job, checked);
}

}  // namespace

TB_TEST(rscheck_cycles_decode) { (void)args; rscheck_cycles(env, host, false); }
TB_TEST(rscheck_cycles_located) { (void)args; rscheck_cycles(env, host, true); }

}  // namespace tb
