// ============================================================================
// tb_tests_harq_errors.cpp : bad images, bus errors, flips and resets
// ============================================================================

#include <algorithm>
#include <deque>
#include <string>

#include "tb_ctl.h"
#include "tb_harq.h"
#include "tb_tests.h"

#if __has_include("pen_ram_flip.h")
#include "pen_ram_flip.h"
#define TB_HAVE_RAM_FLIP 1
#endif

namespace tb {

namespace {

constexpr uint32_t JOB_VALID   = 1u << 31;
constexpr uint32_t INACT_SOURCE = 4;

std::vector<uint8_t> all_sources(uint32_t k) {
  std::vector<uint8_t> bitmap(pen::bitmap_bytes(k), 0);
  for (uint32_t i = 0; i < k; i++) bitmap[i / 8] |= static_cast<uint8_t>(1u << (i % 8));
  return bitmap;
}

void toggle(pen::SparseMemory& mem, uint64_t addr, uint8_t mask) {
  mem.write(addr, static_cast<uint8_t>(mem.read(addr) ^ mask));
}

void put32(pen::SparseMemory& mem, uint64_t addr, uint32_t value) {
  for (uint32_t b = 0; b < 4; b++) mem.write(addr + b, static_cast<uint8_t>(value >> (8 * b)));
}

void put16(pen::SparseMemory& mem, uint64_t addr, uint32_t value) {
  mem.write(addr, static_cast<uint8_t>(value));
  mem.write(addr + 1, static_cast<uint8_t>(value >> 8));
}

// A chain of small_ira with open sources and parity, its DECODE done
struct Setup {
  Blocks       blocks;
  KeepPattern  pattern;
  Block*       block = nullptr;
};

Block& open_block(Env& env, Host& host, Setup& setup, uint32_t T, uint32_t stride, bool trailers) {
  const pen::Code& code = small_ira();
  host.load_profile(0, code, 0, 0);
  host.wait_all();
  setup.pattern = open_pattern(code, env.rng);
  setup.block = &setup.blocks.add(host, code, T, stride, trailers, setup.pattern.erased);
  return *setup.block;
}

// Outcome CLEAN stands for COMPLETE or PARTIAL
constexpr uint8_t CLEAN = 0xFF;

Job& run(HarqChain& chain, const pen::Descriptor& desc, uint8_t outcome, uint32_t cause = 0) {
  Job& job = chain.post(desc);
  if (outcome == CLEAN)
    checker().check(job.pred.record.outcome <= pen::OUT_PARTIAL,
                    "test setup: job " + std::to_string(job.seq) + " is predicted " +
                        pen::outcome_name(job.pred.record.outcome));
  else
    expect_outcome(job, outcome);
  if (cause)
    checker().check(job.pred.state.bad_state_cause == cause,
                    "test setup: BAD_STATE of cause " + std::to_string(job.pred.state.bad_state_cause) +
                        ", the test intends " + std::to_string(cause));
  chain.host.wait_all();
  chain.settle(job);
  return job;
}

}  // namespace

// ============================================================================
// BAD_STATE causes
// ============================================================================

TB_TEST(harq_bad_state) {
  (void)args;
  bring_up(host);
  Checker& c = checker();
  Setup setup;
  Block& block = open_block(env, host, setup, 64, 96, false);
  const pen::Code& code = *block.code;
  HarqMonitor monitor(host);
  HarqChain chain(host, monitor, block);
  chain.start(0, wide_slots(code));
  const uint64_t in = chain.live;
  const uint64_t body = in + pen::STATE_HDR_BYTES + 32ull * chain.image().bitmap_beats();

  // Corrupted images, each put right before the next
  toggle(env.axi.memory, body + 5, 0x10);
  run(chain, chain.next({}), pen::OUT_BAD_STATE, 6);
  toggle(env.axi.memory, body + 5, 0x10);
  toggle(env.axi.memory, in + 1, 0x01);
  run(chain, chain.next({}), pen::OUT_BAD_STATE, 1);
  toggle(env.axi.memory, in + 1, 0x01);
  toggle(env.axi.memory, in + 0x39, 0x40);
  run(chain, chain.next({}), pen::OUT_BAD_STATE, 4);
  toggle(env.axi.memory, in + 0x39, 0x40);

  // Descriptor fields that must agree with the image
  struct Edit {
    const char* field;
    std::function<void(pen::Descriptor&)> apply;
  };
  const Edit edits[] = {
      {"T", [](pen::Descriptor& d) { d.seg_size -= 16; }},
      {"stride",
       [](pen::Descriptor& d) {
         d.scratch_slots = static_cast<uint16_t>(d.scratch_slots * d.stride / (d.stride + 16));
         d.stride += 16;
       }},
      {"block base", [](pen::Descriptor& d) { d.block_base += 16; }},
      {"scratch base", [](pen::Descriptor& d) { d.scratch_base += 16; }},
      {"TRAILERS", [](pen::Descriptor& d) { d.trailers = !d.trailers; }},
      {"RESTORE_PARITY", [](pen::Descriptor& d) { d.restore_parity = !d.restore_parity; }},
  };
  for (const Edit& edit : edits) {
    pen::Descriptor desc = chain.next({});
    edit.apply(desc);
    c.note(std::string("descriptor differs in ") + edit.field);
    run(chain, desc, pen::OUT_BAD_STATE, 3);
  }

  // The same profile image reloaded elsewhere keeps the image valid
  host.load_profile(0, code, 4000, 2000);
  host.wait_all();
  Job& same = run(chain, chain.next({parity_first(code, chain.image()).front()}), CLEAN);
  c.check(same.record.outcome != pen::OUT_BAD_STATE, "BAD_STATE after the same profile image was reloaded");

  // Another image in the slot makes it stale, the first one again makes it valid
  static pen::Code other = make_code(SHAPE_IRA, 64, 32, 313);
  host.load_profile(0, other, 0, 0);
  host.wait_all();
  run(chain, chain.next({}), pen::OUT_BAD_STATE, 2);
  host.load_profile(0, code, 200, 300);
  host.wait_all();
  std::vector<uint32_t> arrivals = completing(code, chain.image().invalid, parity_first(code, chain.image()), false);
  run(chain, chain.next(arrivals), pen::OUT_COMPLETE);
  chain.check_end();
  check_harq_counters(env, host);

  // Counts cleared by any write, whatever its strobes
  const uint32_t counters[] = {stat_outcome(pen::OUT_BAD_STATE), R_STAT_RESUME, R_STAT_KEPT};
  for (uint32_t offset : counters) {
    c.check(env.apb_read(offset) > 0, "test setup: counter " + hex(offset) + " is 0 before its clear");
    c.check(!env.apb_write(offset, 0, 0x1), "write to counter " + hex(offset) + " refused");
    uint32_t value = env.apb_read(offset);
    c.check(value == 0, "counter " + hex(offset) + " reads " + hex(value) + " after a write");
  }
}

// ============================================================================
// BAD_STATE causes of the header, one check each
// ============================================================================

namespace {

// A RESUME that the model refuses on exactly the given checks of state-in
Job& refuse(HarqChain& chain, const pen::Descriptor& desc, uint32_t checks, const std::string& what) {
  Checker& c = checker();
  Env& env = chain.host.env;
  c.note("state-in refused: " + what);
  Job& job = chain.post(desc);
  expect_outcome(job, pen::OUT_BAD_STATE);
  c.check(job.pred.state.bad_state_checks == checks,
          "test setup: " + what + " fails checks " + hex(job.pred.state.bad_state_checks) + ", the test intends " +
              hex(checks));
  chain.host.wait_all();
  chain.settle(job);

  // Every source listed, by the k of the slot
  uint32_t k = chain.host.model.slot(desc.profile).code.k;
  std::vector<uint8_t> bitmap(pen::bitmap_bytes(k));
  env.axi.memory.read_block(desc.unrec_addr, bitmap.data(), bitmap.size());
  c.check(job.done && job.record.outcome == pen::OUT_BAD_STATE,
          what + ": outcome " + pen::outcome_name(job.record.outcome) + ", expected BAD_STATE");
  c.check(bitmap == all_sources(k), what + ": the unrecovered bitmap does not list all " + std::to_string(k) + " sources");
  c.check(!job.record.kept && job.record.recovered == 0 && job.record.restored == 0,
          what + ": KEPT or written segments in the record");
  return job;
}

}  // namespace

TB_TEST(harq_bad_state_header) {
  (void)args;
  bring_up(host);
  Checker& c = checker();
  pen::SparseMemory& memory = env.axi.memory;
  Setup setup;
  Block& block = open_block(env, host, setup, 64, 96, false);
  const pen::Code& code = *block.code;
  HarqMonitor monitor(host);
  HarqChain chain(host, monitor, block);
  chain.start(0, wide_slots(code));
  const uint64_t in = chain.live;
  const uint64_t word = chain.head->desc.scratch_base;
  c.check(chain.image().kind == pen::STATE_ELIM, "test setup: the DECODE keeps no ELIM image");
  std::vector<uint8_t> header(pen::STATE_HDR_BYTES);
  memory.read_block(in, header.data(), header.size());
  std::vector<uint8_t> generation(pen::BEAT_BYTES);
  memory.read_block(word, generation.data(), generation.size());
  auto restore = [&]() {
    memory.write_block(in, header);
    memory.write_block(word, generation);
  };
  uint32_t refused = 0;

  // Header fields edited without a new CRC, which the header checks never reach
  toggle(memory, in + 0x04, 0x02);
  refuse(chain, chain.next({}), pen::SC_VERSION, "version 3");
  refused++;
  restore();
  toggle(memory, in + 0x05, 0x02);
  refuse(chain, chain.next({}), pen::SC_KIND, "kind 3");
  refused++;
  restore();
  toggle(memory, in + 0x10, 0x01);
  refuse(chain, chain.next({}), pen::SC_N, "n of the header");
  refused++;
  restore();
  toggle(memory, in + 0x12, 0x01);
  refuse(chain, chain.next({}), pen::SC_K, "k of the header");
  refused++;
  restore();

  // Generation 0 in the word as well, so that the word still agrees with the header
  put32(memory, in + 0x08, 0);
  put32(memory, word, 0);
  refuse(chain, chain.next({}), pen::SC_GEN_ZERO, "generation 0");
  refused++;
  restore();

  // The same profile image in slot 1 has the identity, n and k of slot 0
  host.load_profile(1, code, 4000, 2000);
  host.wait_all();
  pen::Descriptor other_slot = chain.next({});
  other_slot.profile = 1;
  refuse(chain, other_slot, pen::SC_PROFILE, "profile slot 1 against 0");
  refused++;

  // ELIM image on an RS slot, the header made to name that slot
  const pen::Code& rs = case_code("rs_64_56_sys");
  host.load_profile(2, rs, 8000, 8000);
  host.wait_all();
  c.check(rs.n == code.n, "test setup: the RS code has another n than the chain");
  memory.write(in + 0x06, static_cast<uint8_t>((header[0x06] & ~0x03u) | 2u));
  put32(memory, in + 0x0C, host.model.slot(2).identity);
  put16(memory, in + 0x12, rs.k);
  pen::Descriptor on_rs = chain.next({});
  on_rs.profile = 2;
  refuse(chain, on_rs, pen::SC_ELIM_RS, "ELIM image on an RS profile");
  restore();
  refused++;

  // Another binary code of other n and k in the chain's slot
  static pen::Code smaller = make_code(SHAPE_IRA, 48, 20, 313);
  host.load_profile(0, smaller, 0, 0);
  host.wait_all();
  refuse(chain, chain.next({}), pen::SC_IDENTITY | pen::SC_N | pen::SC_K, "another code in the slot");
  refused++;

  // The chain's code back in its slot, and the untouched chain resumes
  host.load_profile(0, code, 200, 300);
  host.wait_all();
  std::vector<uint32_t> arrivals = completing(code, chain.image().invalid, parity_first(code, chain.image()), false);
  run(chain, chain.next(arrivals), pen::OUT_COMPLETE);
  chain.check_end();
  check_harq_counters(env, host);
  uint32_t counted = env.apb_read(stat_outcome(pen::OUT_BAD_STATE));
  c.check(counted == refused, "STAT_OUT_BAD_STATE is " + std::to_string(counted) + ", expected " +
                                  std::to_string(refused));
}

// ============================================================================
// Bus errors on state-in and state-out
// ============================================================================

TB_TEST(harq_slverr_state_read) {
  (void)args;
  bring_up(host);
  Checker& c = checker();
  Setup setup;
  Block& block = open_block(env, host, setup, 64, 80, true);
  const pen::Code& code = *block.code;
  HarqMonitor monitor(host);
  HarqChain chain(host, monitor, block);
  chain.start(0, wide_slots(code));

  // Error on the bitmaps and body of state-in, once
  pen::Descriptor desc = chain.next({parity_first(code, chain.image()).front()});
  pen::Range rest{desc.state_in + pen::STATE_HDR_BYTES, pen::STATE_AREA_BYTES - pen::STATE_HDR_BYTES};
  ErrorRule rule;
  rule.range = rest;
  rule.count = 1;
  env.axi.errors.push_back(rule);
  host.faults.read_errors = {rest};
  Job& failed = run(chain, desc, pen::OUT_BUS_ERROR);
  host.faults.read_errors.clear();
  c.check(failed.pred.bitmap == all_sources(code.k), "test setup: the failed RESUME lists fewer than every source");
  c.check(env.axi.errors[0].injected == 1, "the state-in read error was not injected");
  c.check(env.apb_read(R_STAT_BUS_ERR) >= 1, "STAT_BUS_ERR did not count the state-in read error");

  // state-in is still the live image
  run(chain, desc, CLEAN);
  chain.check_end();
  check_harq_counters(env, host);
}

TB_TEST(harq_slverr_state_write) {
  (void)args;
  bring_up(host);
  Checker& c = checker();
  Setup setup;
  Block& block = open_block(env, host, setup, 64, 80, true);
  const pen::Code& code = *block.code;
  HarqMonitor monitor(host);
  HarqChain chain(host, monitor, block);
  chain.start(0, wide_slots(code));

  // Error on the bitmaps and body of state-out, once
  pen::Descriptor desc = chain.next({parity_first(code, chain.image()).front()});
  pen::Range rest{desc.state_out + pen::STATE_HDR_BYTES, pen::STATE_AREA_BYTES - pen::STATE_HDR_BYTES};
  ErrorRule rule;
  rule.range = rest;
  rule.write = true;
  rule.count = 1;
  env.axi.errors.push_back(rule);
  host.faults.write_errors = {rest};
  Job& failed = chain.post(desc);
  host.faults.write_errors.clear();
  expect_outcome(failed, pen::OUT_BUS_ERROR);
  c.check(!failed.pred.state.kept, "test setup: the model keeps the image");
  c.check(!failed.pred.writes_required, "test setup: the model requires the writes of the failed image");
  host.wait_all();
  chain.settle(failed);
  c.check(env.axi.errors[0].injected == 1, "the state-out write error was not injected");
  c.check(env.apb_read(R_STAT_BUS_ERR) >= 1, "STAT_BUS_ERR did not count the state-out write error");

  // No generation word was written, so the same RESUME runs again
  Job& again = chain.post(desc);
  c.check(again.pred.record.outcome <= pen::OUT_PARTIAL, "test setup: the RESUME posted again fails");
  host.wait_all();
  chain.settle(again);
  chain.check_end();
  check_harq_counters(env, host);
}

// ============================================================================
// SRAM flips in the restored vectors of pen_inact
// ============================================================================

#ifdef TB_HAVE_RAM_FLIP
namespace {

constexpr uint32_t ARRIVAL_DELAY = 3000;

std::vector<int> inact_rams() {
  std::vector<int> found;
  for (int i = 0; i < pen_ram_count(); i++) {
    std::string name = pen_ram_name(i);
    std::transform(name.begin(), name.end(), name.begin(), [](unsigned char ch) { return std::tolower(ch); });
    if (name.find("inact") != std::string::npos) found.push_back(i);
  }
  if (found.empty()) throw TestAbort("no RAM of pen_inact found");
  return found;
}

uint32_t rank_in(const std::vector<uint8_t>& flags, uint32_t v) {
  uint32_t rank = 0;
  for (uint32_t u = 0; u < v; u++) rank += flags[u] != 0;
  return rank;
}

void restore_flip(Env& env, Host& host, int bits) {
  bring_up(host);
  Checker& c = checker();
  Setup setup;
  Block& block = open_block(env, host, setup, 64, 80, true);
  const pen::Code& code = *block.code;
  HarqMonitor monitor(host);
  HarqChain chain(host, monitor, block);
  chain.start(0, wide_slots(code));
  const pen::StateImage image = chain.image();
  if (image.kind != pen::STATE_ELIM) throw TestAbort("test setup: the DECODE kept no ELIM image");
  std::vector<uint32_t> arrivals = completing(code, image.invalid, parity_first(code, image), false);
  pen::Descriptor desc = chain.next(arrivals);

  // The first open arrival in index order always adds a pivot, so its
  // vector is read to be sent as a row. The vector of an open variable is
  // at its rank in the open set.
  uint32_t pivot = code.n;
  for (uint32_t v : arrivals)
    if (image.open[v]) pivot = std::min(pivot, v);
  if (pivot == code.n) throw TestAbort("test setup: no arrival is open");
  const uint32_t open_count = static_cast<uint32_t>(members(image.open).size());
  const int pivot_word = static_cast<int>(rank_in(image.open, pivot));

  // Memory that a failed RESUME must leave alone
  pen::Range scratch{desc.scratch_base, static_cast<uint64_t>(desc.scratch_slots) * desc.stride};
  std::vector<uint8_t> block_before = block_image(env, block);
  std::vector<uint8_t> scratch_before(scratch.size), out_before(pen::STATE_AREA_BYTES);
  env.axi.memory.read_block(scratch.base, scratch_before.data(), scratch_before.size());
  env.axi.memory.read_block(desc.state_out, out_before.data(), out_before.size());

  // The arrival bitmap is slowed, so the structure phase is still waiting
  // for it when the flips land after the state load
  pen::Range arrival_map{desc.erasure_addr, 16ull * image.bitmap_beats()};
  env.axi.slow_reads.push_back({arrival_map, ARRIVAL_DELAY});
  const uint64_t posted = env.cycle;
  Job& job = chain.post(desc);
  c.check(job.pred.record.new_pivots > 0, "test setup: the RESUME adds no pivot");
  env.apb_gaps = false;
  JobStatus shown = wait_phase(env, host, job, PHASE_STRUCTURE, 0, 400000);
  env.apb_gaps = true;
  for (const ReadLog& read : env.axi.reads)
    if (arrival_map.overlaps({read.addr, read.beats * 16ull}) && read.cycle + ARRIVAL_DELAY <= env.cycle)
      throw TestAbort("test setup: the arrival bitmap may have returned before the flips");

  std::vector<int> arrays = inact_rams();
  for (int array : arrays) {
    int width = pen_ram_width(array);
    if (bits == 1) {
      for (uint32_t word = 0; word < open_count && static_cast<int>(word) < pen_ram_depth(array); word++)
        pen_ram_flip(array, static_cast<int>(word), static_cast<int>(env.rng.below(static_cast<uint32_t>(width))));
    } else if (pivot_word < pen_ram_depth(array)) {
      int first = static_cast<int>(env.rng.below(static_cast<uint32_t>(width)));
      pen_ram_flip(array, pivot_word, first);
      pen_ram_flip(array, pivot_word, (first + 1 + static_cast<int>(env.rng.below(width - 1))) % width);
    }
    c.note(std::string("flipped in ") + pen_ram_name(array) + ", " + std::to_string(pen_ram_depth(array)) +
           " words of " + std::to_string(width) + " bits");
  }
  c.note(bits == 1 ? "one bit flipped in each of the " + std::to_string(open_count) + " open vectors"
                   : "two bits flipped in the vector of arrival " + std::to_string(pivot) + ", word " +
                         std::to_string(pivot_word));
  c.note("flips at cycle " + std::to_string(env.cycle) + ", STRUCTURE shown at cycle " +
         std::to_string(shown.cycle));

  // A double flip stops the structure phase, so the erasure set is unknown
  if (bits == 2) expect_stopped_unknown(job, pen::OUT_ECC_ERROR);
  host.wait_all();
  env.run(16);
  env.axi.slow_reads.clear();
  chain.settle(job);
  c.check(reads_after(env, arrival_map, posted) > 0, "the RESUME never read its arrival bitmap");
  uint32_t irq = env.apb_read(R_IRQ_STATUS);
  if (bits == 1) {
    c.check(env.apb_read(stat_ecc_ce(INACT_SOURCE)) > 0, "STAT_CE of INACT did not count the corrected words");
    c.check(env.apb_read(R_STAT_ECC_CE) > 0, "STAT_ECC_CE did not count the corrected words");
    c.check(env.apb_read(R_STAT_ECC_UE) == 0, "STAT_ECC_UE counted a single-bit flip");
    c.check(irq & IRQ_ECC_CE, "IRQ_STATUS.ECC_CORRECTED not set");
  } else {
    c.check(env.apb_read(stat_ecc_ue(INACT_SOURCE)) > 0, "STAT_UE of INACT did not count the uncorrectable word");
    c.check(env.apb_read(R_STAT_ECC_UE) > 0, "STAT_ECC_UE did not count the uncorrectable word");
    c.check(irq & IRQ_ECC_UE, "IRQ_STATUS.ECC_UNCORRECTED not set");
    std::vector<uint8_t> scratch_after(scratch.size), out_after(pen::STATE_AREA_BYTES);
    env.axi.memory.read_block(scratch.base, scratch_after.data(), scratch_after.size());
    env.axi.memory.read_block(desc.state_out, out_after.data(), out_after.size());
    c.check(block_image(env, block) == block_before, "the failed RESUME wrote into its block");
    c.check(scratch_after == scratch_before, "the failed RESUME wrote its scratch area or generation word");
    c.check(out_after == out_before, "the failed RESUME wrote state-out");

    // state-in is still live
    Job& again = chain.post(desc);
    expect_outcome(again, pen::OUT_COMPLETE);
    host.wait_all();
    chain.settle(again);
  }
  chain.check_end();
  check_harq_counters(env, host);
}

}  // namespace

TB_TEST(harq_flip1_restore) {
  (void)args;
  restore_flip(env, host, 1);
}

TB_TEST(harq_flip2_restore) {
  (void)args;
  restore_flip(env, host, 2);
}
#else
TB_TEST(harq_flip1_restore) {
  (void)env, (void)host, (void)args;
  checker().fail("dv/models/pen_ram_flip.h is absent, SRAM flips cannot be injected");
}

TB_TEST(harq_flip2_restore) {
  (void)env, (void)host, (void)args;
  checker().fail("dv/models/pen_ram_flip.h is absent, SRAM flips cannot be injected");
}
#endif

// ============================================================================
// Reset in each phase of a RESUME
// ============================================================================

namespace {

constexpr uint32_t AT_SAVE = 0x10;   // image writes, seen at the ports

void reset_resume(Env& env, Host& host, uint32_t phase) {
  bring_up(host);
  Checker& c = checker();
  Setup setup;
  Block& block = open_block(env, host, setup, 256, 272, true);
  const pen::Code& code = *block.code;
  std::deque<Job> store;
  HarqMonitor monitor(host);
  HarqChain chain(host, monitor, block);
  pen::Descriptor desc;
  Job interrupted;
  {
    HarqMonitor before_monitor(host);
    HarqChain before(host, before_monitor, block);
    before.start(0, wide_slots(code));
    desc = before.next(completing(code, before.image().invalid, parity_first(code, before.image()), false));
    Job& job = before.post(desc);
    c.check(job.pred.record.new_pivots > 0, "test setup: the RESUME has no data phase");

    // Polls JOB_STATUS for the phase, or watches the image writes
    env.apb_gaps = false;
    pen::Range out{desc.state_out, pen::STATE_AREA_BYTES};
    uint64_t limit = env.cycle + 1000000;
    for (;;) {
      if (job.done) throw TestAbort("the RESUME completed before phase " + hex(phase) + " was seen");
      if (env.cycle > limit) throw TestAbort("timed out waiting for phase " + hex(phase));
      if (phase == AT_SAVE) {
        env.tick();
        host.service();
        if (write_outstanding(env, out)) break;
        continue;
      }
      uint32_t status = env.apb_read(R_JOB_STATUS);
      host.service();
      if ((status & JOB_VALID) && (status & 0xFFFF) == job.seq && ((status >> 16) & 0xF) == phase) break;
    }
    env.apb_gaps = true;
    c.note("reset at cycle " + std::to_string(env.cycle));
    env.reset(2 + env.rng.below(6));
    chain.adopt(before, store);
    interrupted = job;
    interrupted.on_done = nullptr;
    host.after_reset();
  }

  // First access after the reset
  env.apb_first_cycle = true;
  bool error = true;
  uint32_t id = env.apb_read(R_ID, &error);
  c.check(id == 0x50454E46 && !error, "ID read in the first cycle after reset gave " + hex(id));
  c.check(env.apb_read(R_JOB_STATUS) == 0, "JOB_STATUS not zero after reset");

  // The live image is the one the generation word names
  env.axi.memory.write_block(host.sq_base, std::vector<uint8_t>(64 * 64, 0));
  bring_up(host, 6, 6, 0x300000);
  host.load_profile(0, code, 0, 0);
  host.wait_all();
  uint8_t word[4], header[12];
  env.axi.memory.read_block(desc.scratch_base, word, sizeof word);
  env.axi.memory.read_block(desc.state_out, header, sizeof header);
  bool replaced = std::equal(word, word + 4, header + 8) && (word[0] | word[1] | word[2] | word[3]) != 0;
  c.note(replaced ? "the new generation word reached memory before the reset" : "state-in is still live");

  // With its image live, the interrupted RESUME counts in the chain as the
  // model predicted it, because every segment write precedes the image
  if (replaced) {
    interrupted.done = true;
    interrupted.record = interrupted.pred.record;
    chain.steps.push_back(&interrupted);
    chain.head = &interrupted;
  }
  Job& stale = chain.post(replaced ? desc : resume_descriptor(host, *chain.head, block, {}, desc.state_out,
                                                              desc.state_in, true));
  expect_outcome(stale, pen::OUT_BAD_STATE);
  host.wait_all();
  chain.settle(stale);
  if (replaced) {
    Job& next = chain.post(resume_descriptor(host, interrupted, block, {}, desc.state_out, desc.state_in, true));
    c.check(next.pred.record.outcome <= pen::OUT_PARTIAL, "test setup: the RESUME from state-out fails");
    host.wait_all();
    chain.settle(next);
  } else {
    Job& again = chain.post(desc);
    expect_outcome(again, pen::OUT_COMPLETE);
    host.wait_all();
    chain.settle(again);
  }
  chain.check_end();
  check_harq_counters(env, host);
}

}  // namespace

TB_TEST(harq_reset_structure) {
  (void)args;
  reset_resume(env, host, 0x1);
}

TB_TEST(harq_reset_data) {
  (void)args;
  reset_resume(env, host, 0x4);
}

TB_TEST(harq_reset_commit) {
  (void)args;
  reset_resume(env, host, 0x7);
}

TB_TEST(harq_reset_bitmap_check) {
  (void)args;
  reset_resume(env, host, 0x8);
}

TB_TEST(harq_reset_bitmap) {
  (void)args;
  reset_resume(env, host, 0x9);
}

TB_TEST(harq_reset_save) {
  (void)args;
  reset_resume(env, host, AT_SAVE);
}

TB_TEST(harq_reset_record) {
  (void)args;
  reset_resume(env, host, 0xA);
}

// ============================================================================
// BAD_DESCRIPTOR cases of KEEP and RESUME
// ============================================================================

TB_TEST(harq_bad_descriptor) {
  (void)args;
  bring_up(host);
  Checker& c = checker();
  Setup setup;
  Block& block = open_block(env, host, setup, 64, 80, false);
  const pen::Code& code = *block.code;
  HarqMonitor monitor(host);
  HarqChain chain(host, monitor, block);
  chain.start(0, wide_slots(code));
  const uint64_t spare = state_area(host);

  struct Case {
    const char* what;
    bool        resume;
    std::function<void(pen::Descriptor&)> apply;
  };
  const Case cases[] = {
      {"RESUME with CHECK", true, [](pen::Descriptor& d) { d.check = true; }},
      {"RESUME with state-in misaligned", true, [](pen::Descriptor& d) { d.state_in += 8; }},
      {"RESUME with state-out misaligned", true, [](pen::Descriptor& d) { d.state_out += 4; }},
      {"RESUME with 0 scratch slots", true, [](pen::Descriptor& d) { d.scratch_slots = 0; }},
      {"RESUME with state-in over the block", true, [&](pen::Descriptor& d) { d.state_in = block.base + 16; }},
      {"RESUME with state-in over the unrecovered bitmap", true,
       [](pen::Descriptor& d) { d.unrec_addr = d.state_in + 0x1000; }},
      {"RESUME with state-out over state-in", true, [](pen::Descriptor& d) { d.state_out = d.state_in + 0x100; }},
      {"RESUME with state-out over the arrival bitmap", true,
       [](pen::Descriptor& d) { d.erasure_addr = d.state_out + 0x40; }},
      {"RESUME with scratch over the unrecovered bitmap", true,
       [](pen::Descriptor& d) { d.scratch_slots = static_cast<uint16_t>((d.unrec_addr - d.scratch_base) / d.stride + 1); }},
      {"RESUME with fewer slots than the chain holds", true, [&](pen::Descriptor& d) {
         d.scratch_slots = static_cast<uint16_t>(2 * chain.image().erased);
       }},
      {"DECODE with CHECK and KEEP", false, [](pen::Descriptor& d) { d.check = true; }},
      {"DECODE with KEEP and state-out misaligned", false, [](pen::Descriptor& d) { d.state_out += 8; }},
      {"DECODE with KEEP and 0 scratch slots", false, [](pen::Descriptor& d) { d.scratch_slots = 0; }},
      {"DECODE with KEEP and state-out over the erasure bitmap", false,
       [](pen::Descriptor& d) { d.state_out = d.erasure_addr - 0x20; }},
      {"ENCODE with KEEP", false, [](pen::Descriptor& d) { d.opcode = pen::OP_ENCODE; }},
  };
  std::vector<Job*> posted;
  for (const Case& item : cases) {
    pen::Descriptor desc;
    const Block* other = nullptr;
    if (item.resume) {
      desc = chain.next({parity_first(code, chain.image()).front()});
    } else {
      other = &setup.blocks.add(host, code, 64, 80, false, peelable_erasures(code, 4, env.rng));
      desc = keep_descriptor(host, 0, *other, wide_slots(code), spare);
    }
    item.apply(desc);
    Job& job = item.resume ? chain.post(desc, false) : host.post(desc, false, other);
    c.check(job.pred.record.outcome == pen::OUT_BAD_DESCRIPTOR && !job.pred.has_bitmap,
            std::string("test setup: ") + item.what + " is predicted " + pen::outcome_name(job.pred.record.outcome));
    posted.push_back(&job);
  }

  // A RESUME without KEEP may leave state-out anywhere
  pen::Descriptor free_out = chain.next({}, false);
  free_out.state_out = free_out.state_in + 3;
  Job& allowed = chain.post(free_out, true);
  c.check(allowed.pred.record.outcome <= pen::OUT_PARTIAL, "test setup: the RESUME without KEEP fails");
  host.wait_all();
  for (Job* job : posted)
    if (job->desc.opcode == pen::OP_RESUME) chain.settle(*job);
  chain.settle(allowed);

  // state-in is still live
  std::vector<uint32_t> arrivals = completing(code, chain.image().invalid, parity_first(code, chain.image()), false);
  run(chain, chain.next(arrivals), pen::OUT_COMPLETE);
  chain.check_end();
  check_harq_counters(env, host);
}

}  // namespace tb
