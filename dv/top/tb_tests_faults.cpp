// ============================================================================
// tb_tests_faults.cpp : lost RS slots, aborts and corrupted state-in
// ============================================================================

#include <algorithm>
#include <deque>
#include <functional>
#include <string>

#include "pen_ram_flip.h"
#include "tb_ctl.h"
#include "tb_harq.h"
#include "tb_tests.h"

namespace tb {

namespace {

constexpr uint32_t CODEMEM_SOURCE = 1;

uint32_t profile_valid(Env& env) { return (env.apb_read(R_STATUS) >> 4) & 0xF; }

std::vector<uint8_t> all_sources(uint32_t k) {
  std::vector<uint8_t> bitmap(pen::bitmap_bytes(k), 0);
  for (uint32_t i = 0; i < k; i++) bitmap[i / 8] |= static_cast<uint8_t>(1u << (i % 8));
  return bitmap;
}

uint32_t bits_set(const std::vector<uint8_t>& bitmap) {
  uint32_t count = 0;
  for (uint8_t byte : bitmap) count += static_cast<uint32_t>(__builtin_popcount(byte));
  return count;
}

std::vector<uint8_t> read_bytes(Env& env, uint64_t addr, uint64_t size) {
  std::vector<uint8_t> data(size);
  env.axi.memory.read_block(addr, data.data(), data.size());
  return data;
}

uint32_t read32(Env& env, uint64_t addr) {
  uint32_t value = 0;
  for (uint32_t b = 0; b < 4; b++) value |= static_cast<uint32_t>(env.axi.memory.read(addr + b)) << (8 * b);
  return value;
}

void toggle(Env& env, uint64_t addr, uint8_t mask) {
  env.axi.memory.write(addr, static_cast<uint8_t>(env.axi.memory.read(addr) ^ mask));
}

Job& post_abort(Host& host, const Job& target) {
  pen::Descriptor abort;
  abort.opcode = pen::OP_ABORT;
  abort.tag = static_cast<uint16_t>(host.env.rng.next());
  abort.target_seq = target.seq;
  return host.post(abort, true);
}

// AR cycle of the descriptor read that covers the job's ring entry, 0 before it
uint64_t fetch_cycle(const Env& env, const Host& host, const Job& job) {
  uint64_t entry = host.sq_base + static_cast<uint64_t>(job.seq % (1u << host.sq_log2)) * pen::DESC_BYTES;
  for (const ReadLog& read : env.axi.reads)
    if (read.cycle >= job.post_cycle && pen::Range{read.addr, read.beats * 16ull}.contains(entry)) return read.cycle;
  return 0;
}

}  // namespace

// ============================================================================
// Uncorrectable words of a slot met by a job
// ============================================================================

namespace {

// Two bits of each word in [first, first + count) of one RAM
void flip_range(int array, uint32_t first, uint32_t count, Rng& rng) {
  int width = pen_ram_width(array);
  if (static_cast<int>(first + count) > pen_ram_depth(array))
    throw TestAbort(std::string("test setup: words past the end of ") + pen_ram_name(array));
  for (uint32_t word = first; word < first + count; word++) {
    int a = static_cast<int>(rng.below(static_cast<uint32_t>(width)));
    int b = (a + 1 + static_cast<int>(rng.below(static_cast<uint32_t>(width - 1)))) % width;
    pen_ram_flip(array, static_cast<int>(word), a);
    pen_ram_flip(array, static_cast<int>(word), b);
  }
}

// A DECODE meets the flipped words and ends ECC_ERROR, the slot is then
// invalid, and a DECODE posted after that record ends PROFILE_INVALID
void expect_slot_lost(Env& env, Host& host, uint32_t slot, const Block& first, const Block& second,
                      const std::string& what) {
  Checker& c = checker();
  uint32_t ue_before = env.apb_read(stat_ecc_ue(CODEMEM_SOURCE));
  env.apb_write(R_IRQ_STATUS, IRQ_ECC_UE | IRQ_ECC_CE);

  // The structure phase fails, so every source is listed
  Job& job = decode(host, slot, first, true);
  expect_stopped_unknown(job, pen::OUT_ECC_ERROR);
  host.wait_all();
  env.run(16);
  c.check(job.record.outcome == pen::OUT_ECC_ERROR,
          what + ": the DECODE on the flipped slot ended " + pen::outcome_name(job.record.outcome) +
              ", expected ECC_ERROR");
  uint32_t ue = env.apb_read(stat_ecc_ue(CODEMEM_SOURCE)) - ue_before;
  c.check(ue >= 1, what + ": STAT_UE of CODEMEM did not count the uncorrectable word");
  c.check(env.apb_read(R_IRQ_STATUS) & IRQ_ECC_UE, what + ": IRQ_STATUS.ECC_UNCORRECTED not set");
  uint32_t valid = profile_valid(env);
  c.check(!((valid >> slot) & 1), what + ": STATUS.PROFILE_VALID reads " + hex(valid) + " once the ECC_ERROR " +
                                      "record is visible, slot " + std::to_string(slot) + " is still valid");

  // The slot is invalid, so the next DECODE on it never runs
  host.model.invalidate_slot(slot, false);
  Job& again = decode(host, slot, second);
  expect_outcome(again, pen::OUT_PROFILE_INVALID);
  host.wait_all();
  c.check(again.record.outcome == pen::OUT_PROFILE_INVALID,
          what + ": the DECODE posted after the ECC_ERROR record ended " + pen::outcome_name(again.record.outcome) +
              ", expected PROFILE_INVALID");
  c.note(what + ": " + std::to_string(ue) + " uncorrectable words counted, PROFILE_VALID " + hex(valid));
}

}  // namespace

TB_TEST(rs_table_ue_invalidates) {
  (void)args;
  bring_up(host);
  Checker& c = checker();
  Blocks blocks;
  const pen::Code& rs = case_code("rs_40_8_sys");
  static pen::Code binary = make_code(SHAPE_IRA, 48, 24, 911);
  constexpr uint32_t RS_SLOT = 2, BINARY_SLOT = 1;
  constexpr uint32_t RS_EDGES = 4096;
  host.load_profile(BINARY_SLOT, binary, 0, 0);
  host.load_profile(RS_SLOT, rs, RS_EDGES, 0);
  host.wait_all();
  c.check(profile_valid(env) == ((1u << RS_SLOT) | (1u << BINARY_SLOT)), "test setup: both slots are not valid");
  int col = find_ram({"u_codemem", "u_col_ram"});
  int row = find_ram({"u_codemem", "u_row_ram"});
  int ptr = find_ram({"u_codemem", "u_ptr_ram"});

  // RS: the table is in the column-order edge RAM
  std::vector<uint8_t> rs_erased(rs.n, 0);
  rs_erased[3] = rs_erased[rs.k + 1] = rs_erased[rs.k + 5] = 1;
  Block& rs_first = rs_block(host, blocks, rs, 64, 64, false, rs_erased);
  Block& rs_second = rs_block(host, blocks, rs, 64, 64, false, rs_erased);
  flip_range(col, RS_EDGES, rs.edge_words(), env.rng);
  c.note("two bits flipped in each of " + std::to_string(rs.edge_words()) + " table words of slot " +
         std::to_string(RS_SLOT));
  expect_slot_lost(env, host, RS_SLOT, rs_first, rs_second, "RS slot");
  c.check((profile_valid(env) >> BINARY_SLOT) & 1, "the binary slot lost its valid bit with the RS slot");

  // Binary: both edge orders and the pointers
  std::vector<uint8_t> erased;
  do erased = peelable_erasures(binary, 6, env.rng);
  while (std::find(erased.begin(), erased.begin() + binary.k, 1) == erased.begin() + binary.k);
  Block& first = blocks.add(host, binary, 64, 64, false, erased);
  Block& second = blocks.add(host, binary, 64, 64, false, erased);
  flip_range(col, 0, binary.edges(), env.rng);
  flip_range(row, 0, binary.edges(), env.rng);
  flip_range(ptr, 0, binary.n + binary.m + 2, env.rng);
  expect_slot_lost(env, host, BINARY_SLOT, first, second, "binary slot");

  // Reloads write every word again
  host.load_profile(BINARY_SLOT, binary, 0, 0);
  host.load_profile(RS_SLOT, rs, RS_EDGES, 0);
  Block& rs_fresh = rs_block(host, blocks, rs, 64, 64, false, rs_erased);
  expect_outcome(decode(host, RS_SLOT, rs_fresh, true), pen::OUT_COMPLETE);
  Block& fresh = blocks.add(host, binary, 64, 64, false, erased);
  expect_outcome(decode(host, BINARY_SLOT, fresh), pen::OUT_COMPLETE);
  host.wait_all();
}

// ============================================================================
// ABORT of an RS DECODE in its data phase
// ============================================================================

TB_TEST(rs_abort_data_chain) {
  (void)args;
  bring_up(host);
  Checker& c = checker();
  Blocks blocks;
  const pen::Code& code = case_code("rs_40_8_sys");
  host.load_profile(0, code, 0, 0);
  host.wait_all();

  // Sources 1 and 5 and five parity segments erased. Reads of the block are
  // slowed in some placements, so that the ABORT meets a data phase whose
  // program waits with every read in flight.
  std::vector<uint8_t> erased(code.n, 0);
  for (uint32_t v : {1u, 5u, 9u, 12u, 20u, 27u, 33u}) erased[v] = 1;
  struct Placement {
    uint32_t delay;
    uint32_t T;
    bool     trailers;
    uint32_t slow;
  };
  const Placement placements[] = {
      {0, 128, false, 0}, {60, 256, true, 0}, {120, 512, false, 1000}, {160, 384, true, 1000}, {200, 448, false, 400},
  };
  uint32_t aborted = 0;
  for (const Placement& at : placements) {
    uint32_t stride = at.T + (at.trailers ? 16 : 0);
    Block& block = rs_block(host, blocks, code, at.T, stride, at.trailers, erased);
    std::vector<uint8_t> before = block_image(env, block);
    env.axi.slow_reads.clear();
    if (at.slow) env.axi.slow_reads.push_back({block_range(block), at.slow});
    Job& target = decode(host, 0, block, true);
    expect_outcome(target, pen::OUT_COMPLETE);

    JobStatus shown = wait_phase(env, host, target, PHASE_DATA, 0, 400000);
    wait_until(env, host, [&] { return env.cycle >= shown.cycle + at.delay; }, 10000, "the ABORT placement");
    Job& abort = post_abort(host, target);
    expect_outcome(abort, pen::OUT_COMPLETE);
    stop_expected(target, pen::OUT_ABORTED);
    host.wait_all();

    std::string where = "T " + std::to_string(at.T) + (at.trailers ? " with trailers" : "") + ", reads slowed by " +
                        std::to_string(at.slow) + ", ABORT " + std::to_string(at.delay) + " cycles after DATA";
    c.check(target.record.outcome == pen::OUT_ABORTED,
            where + ": the DECODE ended " + pen::outcome_name(target.record.outcome) + ", expected ABORTED");
    aborted += target.record.outcome == pen::OUT_ABORTED;
    check_recovered_set(env, target, block, before);
    check_rs_reads(env, target, block);
    c.note(where + ": DATA shown at cycle " + std::to_string(shown.cycle) + ", ABORT read issued at cycle " +
           std::to_string(fetch_cycle(env, host, abort)) + ", record at cycle " + std::to_string(target.done_cycle));
  }
  env.axi.slow_reads.clear();
  c.check(aborted == sizeof placements / sizeof placements[0], "not every placement met the data phase");

  // The next DECODE runs as usual
  Block& fresh = rs_block(host, blocks, code, 256, 256, false, erased);
  std::vector<uint8_t> before = block_image(env, fresh);
  Job& after = decode(host, 0, fresh, true);
  expect_outcome(after, pen::OUT_COMPLETE);
  host.wait_all();
  check_recovered_set(env, after, fresh, before);
}

// ============================================================================
// ABORT of a RESUME from an ELIM image
// ============================================================================

namespace {

// Phases of JOB_STATUS as read, each with its first and last sighting
struct Sighting {
  uint32_t phase;
  uint64_t first;
  uint64_t last;
};

struct Trail {
  std::vector<Sighting> phases;
  void add(const JobStatus& s) {
    if (phases.empty() || phases.back().phase != s.phase) phases.push_back({s.phase, s.cycle, s.cycle});
    phases.back().last = s.cycle;
  }
  const Sighting* find(uint32_t phase) const {
    for (const Sighting& s : phases)
      if (s.phase == phase) return &s;
    return nullptr;
  }
  bool has(uint32_t phase) const { return find(phase) != nullptr; }
  std::string text() const {
    std::string out;
    for (const Sighting& s : phases)
      out += std::string(out.empty() ? "" : ", ") + job_phase_name(s.phase) + " " + std::to_string(s.first) + "-" +
             std::to_string(s.last);
    return out;
  }
};

bool ending(uint32_t phase) {
  return phase == PHASE_BITMAP_CHECK || phase == PHASE_BITMAP || phase == PHASE_RECORD || phase == PHASE_STATE_SAVE;
}

// Reads JOB_STATUS with no gap between accesses until the job's record is
// read. step runs before each read, and at_end once the job shows a phase
// of its end, before its record can be read.
Trail follow(Env& env, Host& host, Job& job, const std::function<void()>& step,
             const std::function<void(const Trail&)>& at_end) {
  Trail trail;
  bool ended = false;
  uint64_t limit = env.cycle + 200000;
  env.apb_gaps = false;
  while (!job.done) {
    if (env.cycle > limit) throw TestAbort("timed out following job " + std::to_string(job.seq));
    if (step) step();
    JobStatus s = read_job_status(env);
    if (s.valid && s.seq == job.seq) trail.add(s);
    if (!ended && s.valid && s.seq == job.seq && ending(s.phase)) {
      ended = true;
      if (at_end) at_end(trail);
    }
    host.service();
  }
  env.apb_gaps = true;
  return trail;
}

// Expectations of a RESUME stopped by an ABORT. A stop in STATE_LOAD or
// STRUCTURE leaves the erasure set unknown and lists every source, a stop
// in SCRATCH or DATA lists the sources of X. JOB_STATUS is read every two
// cycles, so the one-cycle SCRATCH phase can pass unseen. A STRUCTURE that
// ended MARGIN or more cycles short of its length in the same RESUME without
// an ABORT was cut by the ABORT. Otherwise the ABORT may have met the end of
// the phase, and either list is taken.
constexpr uint64_t MARGIN = 16;

void expect_resume_stopped(Env& env, Job& job, const Trail& trail, const Trail& natural) {
  stop_expected(job, pen::OUT_ABORTED);
  const uint32_t k = job.block->code->k;
  std::vector<uint8_t> known = job.pred.bitmap_stopped;
  std::vector<uint8_t> unknown = all_sources(k);
  if (trail.has(PHASE_SCRATCH) || trail.has(PHASE_DATA)) return;
  job.pred.bitmap = unknown;
  job.expect.unrecovered = static_cast<uint16_t>(k);

  const Sighting* cut = nullptr;
  for (const Sighting& s : trail.phases)
    if (s.phase == PHASE_STATE_LOAD || s.phase == PHASE_STRUCTURE) cut = &s;
  const Sighting* whole = cut ? natural.find(cut->phase) : nullptr;
  if (!cut || (whole && cut->last - cut->first + MARGIN <= whole->last - whole->first)) return;

  job.check_bitmap = false;
  job.ignore |= pen::F_UNRECOVERED;
  std::string phases = trail.text();
  std::function<void(Job&)> before = job.on_done;
  job.on_done = [&env, known, unknown, phases, before](Job& done) {
    if (before) before(done);
    std::vector<uint8_t> got = read_bytes(env, done.desc.unrec_addr, known.size());
    std::string who = "job " + std::to_string(done.seq);
    checker().check(got == known || got == unknown,
                    who + ": the bitmap of the aborted RESUME lists neither every source nor the sources of X (" +
                        phases + ")");
    checker().check(done.record.unrecovered == bits_set(got),
                    who + ": unrecovered " + std::to_string(done.record.unrecovered) + " differs from the " +
                        std::to_string(bits_set(got)) + " bits of the bitmap");
  };
}

}  // namespace

TB_TEST(harq_abort_resume_structure) {
  (void)args;
  bring_up(host);
  Checker& c = checker();
  static pen::Code code = make_code(SHAPE_IRA, 60, 30, 913);
  host.load_profile(0, code, 0, 0);
  host.wait_all();
  KeepPattern pattern = open_pattern(code, env.rng);
  Blocks blocks;
  Block& block = blocks.add(host, code, 128, 144, true, pattern.erased);
  HarqMonitor monitor(host);
  HarqChain chain(host, monitor, block);
  chain.start(0, wide_slots(code));
  const pen::StateImage& image = chain.image();
  if (image.kind != pen::STATE_ELIM) throw TestAbort("test setup: the DECODE kept no ELIM image");

  // About 60% of the open segments arrive
  std::vector<uint32_t> open = members(image.open);
  for (size_t i = open.size(); i > 1; i--) std::swap(open[i - 1], open[env.rng.below(static_cast<uint32_t>(i))]);
  std::vector<uint32_t> arrivals(open.begin(), open.begin() + (open.size() * 3 + 4) / 5);
  std::sort(arrivals.begin(), arrivals.end());
  pen::Descriptor desc = chain.next(arrivals);
  c.note(std::to_string(arrivals.size()) + " of " + std::to_string(open.size()) + " open segments arrive");

  // The same RESUME without KEEP gives the length of each phase
  pen::Descriptor pilot_desc = desc;
  pilot_desc.keep = false;
  Job& pilot = chain.post(pilot_desc);
  c.check(pilot.pred.record.outcome <= pen::OUT_PARTIAL && pilot.pred.record.new_pivots > 0,
          "test setup: the RESUME is predicted " + pilot.pred.record.to_string());
  Trail natural = follow(env, host, pilot, nullptr, nullptr);
  host.wait_all();
  chain.settle(pilot);
  c.note("RESUME without ABORT: " + natural.text());

  // The RESUME with KEEP is posted again after each ABORT, because an
  // aborted RESUME leaves state-in live. Delays count from its descriptor read.
  uint32_t in_structure = 0;
  for (uint32_t delay : {100u, 300u, 450u, 550u, 600u, 650u, 700u, 800u}) {
    Job& job = chain.post(desc);
    uint64_t fetched = 0;
    Job* abort = nullptr;
    auto step = [&]() {
      if (!fetched) fetched = fetch_cycle(env, host, job);
      if (!abort && fetched && env.cycle >= fetched + delay) abort = &post_abort(host, job);
    };
    auto at_end = [&](const Trail& trail) {
      if (!abort || !fetch_cycle(env, host, *abort) || trail.has(PHASE_BITMAP_CHECK))
        throw TestAbort("test setup: the RESUME reached its bitmap phase before the ABORT placed " +
                        std::to_string(delay) + " cycles after its fetch (" + trail.text() + ")");
      expect_outcome(*abort, pen::OUT_COMPLETE);
      expect_resume_stopped(env, job, trail, natural);
    };
    Trail trail = follow(env, host, job, step, at_end);
    host.wait_all();
    chain.settle(job);
    c.check(job.record.outcome == pen::OUT_ABORTED,
            "RESUME aborted " + std::to_string(delay) + " cycles after its fetch ended " +
                pen::outcome_name(job.record.outcome));
    in_structure += trail.has(PHASE_STRUCTURE) && !trail.has(PHASE_DATA) && !trail.has(PHASE_SCRATCH);
    c.note("ABORT " + std::to_string(delay) + " cycles after the fetch, its read issued at cycle " +
           std::to_string(abort ? fetch_cycle(env, host, *abort) : 0) + ": " + trail.text());
  }
  c.check(in_structure > 0, "test setup: no ABORT met the structure phase of the RESUME");

  // state-in is still live
  Job& last = chain.post(desc);
  c.check(last.pred.record.outcome <= pen::OUT_PARTIAL, "test setup: the RESUME posted last fails");
  host.wait_all();
  chain.settle(last);
  chain.check_end();
  check_harq_counters(env, host);
}

// ============================================================================
// Out-of-range fields in state-in
// ============================================================================

// The body after the free column beat is read in groups of an entry beat of
// four 32-bit entries and the vector beats of those entries. Bits 13:0 of an
// entry hold the segment index and bits 25:14 the ordinal of its work slots.
// Both are checked against the image the DECODE wrote before any flip. At
// full size the index cannot pass 16,383 nor the ordinal 4,095, so only the
// counts of the header carry values past the limits of 4,096 open segments
// and 128 inactivations.
TB_TEST(harq_state_in_index_flip) {
  (void)args;
  bring_up(host);
  Checker& c = checker();
  static pen::Code code = make_code(SHAPE_IRA, 60, 30, 917);
  host.load_profile(0, code, 0, 0);
  host.wait_all();
  KeepPattern pattern = open_pattern(code, env.rng);
  Blocks blocks;
  Block& block = blocks.add(host, code, 64, 80, true, pattern.erased);
  HarqMonitor monitor(host);
  HarqChain chain(host, monitor, block);
  chain.start(0, wide_slots(code));
  const pen::StateImage& image = chain.image();
  if (image.kind != pen::STATE_ELIM) throw TestAbort("test setup: the DECODE kept no ELIM image");
  const uint64_t in = chain.live;
  const uint64_t body = in + pen::STATE_HDR_BYTES + 32ull * image.bitmap_beats();
  const std::vector<uint32_t> open = members(image.open);
  const std::vector<uint32_t> numbering = chain.head->pred.state.numbering;
  auto entry_addr = [&](size_t rank) { return body + 16ull * (1 + 5 * (rank / 4)) + 4ull * (rank % 4); };
  auto vector_addr = [&](size_t rank) { return body + 16ull * (2 + 5 * (rank / 4) + rank % 4); };

  // Layout of the entries as written
  for (size_t r = 0; r < open.size(); r++) {
    uint32_t entry = read32(env, entry_addr(r));
    auto ordinal = std::find(numbering.begin(), numbering.end(), open[r]) - numbering.begin();
    if ((entry & 0x3FFF) != open[r] || ((entry >> 14) & 0xFFF) != static_cast<uint32_t>(ordinal))
      throw TestAbort("test setup: body entry " + std::to_string(r) + " reads " + hex(entry) + ", not segment " +
                      std::to_string(open[r]) + " with ordinal " + std::to_string(ordinal));
  }

  std::vector<uint32_t> arrivals = completing(code, image.invalid, parity_first(code, image), false);
  pen::Descriptor desc = chain.next(arrivals);
  const pen::Range scratch{desc.scratch_base, static_cast<uint64_t>(desc.scratch_slots) * desc.stride};

  // Each case is a set of bytes and masks toggled in state-in
  struct Flip {
    uint64_t addr;
    uint8_t  mask;
  };
  struct Case {
    std::string       what;
    std::vector<Flip> flips;
  };
  std::vector<Case> cases = {
      {"bit 5 of byte 1 of body beat 1, index bit 13 of entry 0", {{entry_addr(0) + 1, 0x20}}},
      {"ordinal bit 11 of the last entry", {{entry_addr(open.size() - 1) + 3, 0x02}}},
      {"column 127 of the first vector", {{vector_addr(0) + 15, 0x80}}},
      {"open count bit 15", {{in + 0x33, 0x80}}},
      {"erased count bit 15", {{in + 0x31, 0x80}}},
      {"inactivations bit 7", {{in + 0x36, 0x80}}},
      {"free columns bit 7", {{in + 0x37, 0x80}}},
  };
  Case several{"index bit 13 and ordinal bit 11 of every entry, open count bit 15 and inactivations bit 7", {}};
  for (size_t r = 0; r < open.size(); r++) {
    several.flips.push_back({entry_addr(r) + 1, 0x20});
    several.flips.push_back({entry_addr(r) + 3, 0x02});
  }
  several.flips.push_back({in + 0x33, 0x80});
  several.flips.push_back({in + 0x36, 0x80});
  cases.push_back(several);

  uint32_t refused = 0;
  for (const Case& item : cases) {
    for (const Flip& flip : item.flips) toggle(env, flip.addr, flip.mask);
    std::vector<uint8_t> scratch_before = read_bytes(env, scratch.base, scratch.size);
    std::vector<uint8_t> out_before = read_bytes(env, desc.state_out, pen::STATE_AREA_BYTES);
    Job& job = chain.post(desc);
    expect_outcome(job, pen::OUT_BAD_STATE);
    c.check(job.pred.state.bad_state_checks == pen::SC_IMAGE_CRC,
            "test setup: " + item.what + " fails checks " + hex(job.pred.state.bad_state_checks) +
                ", the test intends the image CRC alone");
    host.wait_all();
    chain.settle(job);

    std::string who = item.what + ": ";
    c.check(job.record.outcome == pen::OUT_BAD_STATE,
            who + "outcome " + pen::outcome_name(job.record.outcome) + ", expected BAD_STATE");
    c.check(read_bytes(env, desc.unrec_addr, pen::bitmap_bytes(code.k)) == all_sources(code.k),
            who + "the unrecovered bitmap does not list all " + std::to_string(code.k) + " sources");
    c.check(!job.record.kept && job.record.recovered == 0 && job.record.restored == 0,
            who + "KEPT or written segments in the record");
    c.check(read_bytes(env, scratch.base, scratch.size) == scratch_before,
            who + "the scratch area or the generation word was written");
    c.check(read_bytes(env, desc.state_out, pen::STATE_AREA_BYTES) == out_before, who + "state-out was written");
    refused++;
    for (const Flip& flip : item.flips) toggle(env, flip.addr, flip.mask);
  }

  // The image as written resumes
  Job& resumed = chain.post(desc);
  expect_outcome(resumed, pen::OUT_COMPLETE);
  host.wait_all();
  chain.settle(resumed);
  chain.check_end();
  check_harq_counters(env, host);
  uint32_t counted = env.apb_read(stat_outcome(pen::OUT_BAD_STATE));
  c.check(counted == refused, "STAT_OUT_BAD_STATE is " + std::to_string(counted) + ", expected " +
                                  std::to_string(refused));
}

}  // namespace tb
