// ============================================================================
// tb_tests_faults.cpp : lost RS slots, aborts and corrupted state-in
// ============================================================================

#include <algorithm>
#include <string>

#include "pen_ram_flip.h"
#include "tb_ctl.h"
#include "tb_tests.h"

namespace tb {

namespace {

constexpr uint32_t CODEMEM_SOURCE = 1;

uint32_t profile_valid(Env& env) { return (env.apb_read(R_STATUS) >> 4) & 0xF; }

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

}  // namespace tb
