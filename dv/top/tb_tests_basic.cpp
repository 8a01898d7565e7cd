// ============================================================================
// tb_tests_basic.cpp : registers, rings, profiles and coding jobs
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <deque>
#include <map>
#include <set>

#include "tb_tests.h"

#if __has_include("pen_regs.h")
#include "pen_regs.h"
#define TB_HAVE_REGS_H 1
#endif

namespace tb {

// ============================================================================
// Shared setup
// ============================================================================

void bring_up(Host& host, uint32_t sq_bits, uint32_t cq_bits, uint64_t cq_base) {
  host.configure(0x100000, sq_bits, cq_base, cq_bits);
  host.enable(true);
}

void noisy_memory(Env& env) {
  AxiConfig& config = env.axi.config;
  config.read_jitter = 40;
  config.ar_ready = 0.7;
  config.r_valid = 0.8;
  config.aw_ready = 0.7;
  config.w_ready = 0.75;
  config.b_valid = 0.8;
  config.write_latency = 20;
  config.write_jitter = 40;
}

std::vector<uint8_t> peelable_erasures(const pen::Code& code, uint32_t count, Rng& rng) {
  for (int attempt = 0; attempt < 400; attempt++) {
    std::vector<uint8_t> erased(code.n, 0);
    for (uint32_t placed = 0; placed < count;) {
      uint32_t v = rng.below(code.n);
      if (!erased[v]) {
        erased[v] = 1;
        placed++;
      }
    }
    pen::BinaryStructure s = pen::binary_structure(code, erased);
    bool all = s.inactivations == 0 && !s.cap_erasures;
    for (uint32_t v = 0; v < code.n && all; v++)
      if (erased[v] && s.state[v] != pen::VS_DETERMINED) all = false;
    if (all) return erased;
  }
  throw TestAbort("no peelable erasure pattern of " + std::to_string(count) + " segments found");
}

void wait_until(Env& env, Host& host, const std::function<bool()>& done, uint64_t max_cycles,
                const std::string& what) {
  uint64_t limit = env.cycle + max_cycles;
  while (!done()) {
    if (env.cycle > limit) throw TestAbort("timed out waiting for " + what);
    env.tick();
    host.service();
  }
}

void print_pattern(const std::string& label, uint32_t index, const Block& block, const Job& job) {
  uint32_t erased = 0;
  uint32_t hash = 2166136261u;
  for (uint8_t flag : block.erased) {
    erased += flag;
    hash = (hash ^ flag) * 16777619u;
  }
  const pen::Record& record = job.record;
  bool complete = job.done && record.outcome == pen::OUT_COMPLETE;
  std::printf("PATTERN %s %u erased=%u hash=%08x outcome=%u complete=%u inactivations=%u cap_erasures=%u "
              "recovered=%u unrecovered=%u\n",
              label.c_str(), index, erased, hash, record.outcome, complete ? 1u : 0u, record.inactivations,
              record.cap_erasures ? 1u : 0u, record.recovered, record.unrecovered);
}

Job& decode(Host& host, uint32_t slot, const Block& block, bool restore, int slots, bool doorbell) {
  uint32_t erased = static_cast<uint32_t>(std::count(block.erased.begin(), block.erased.end(), 1));
  uint16_t scratch = static_cast<uint16_t>(slots < 0 ? erased + 130 : slots);
  return host.post(host.coding(pen::OP_DECODE, slot, block, scratch, restore), doorbell, &block);
}

Job& encode(Host& host, uint32_t slot, const Block& block, bool doorbell) {
  uint16_t scratch = static_cast<uint16_t>(std::min<uint32_t>(block.code->m + 130, 0xFFFF));
  return host.post(host.coding(pen::OP_ENCODE, slot, block, scratch), doorbell, &block);
}

std::vector<uint8_t> parity_erased(const pen::Code& code) {
  std::vector<uint8_t> erased(code.n, 0);
  for (uint32_t v = code.k; v < code.n; v++) erased[v] = 1;
  return erased;
}

std::string& cases_dir() {
  static std::string dir = "dv/tests/cases";
  return dir;
}

const pen::Code& case_code(const std::string& name) {
  static std::map<std::string, pen::Code> loaded;
  auto it = loaded.find(name);
  if (it != loaded.end()) return it->second;
  try {
    return loaded[name] = pen::Code::load(cases_dir() + "/" + name + ".code");
  } catch (const std::exception& error) {
    throw TestAbort("case file " + name + ": " + error.what());
  }
}

const pen::Code& small_ldpc() {
  static pen::Code code = make_code(SHAPE_TRIANGULAR, 64, 32, 11);
  return code;
}

const pen::Code& small_ira() {
  static pen::Code code = make_code(SHAPE_IRA, 64, 32, 12);
  return code;
}

void expect_outcome(const Job& job, uint8_t outcome) {
  checker().check(job.pred.record.outcome == outcome,
                  "test setup: model predicts " + std::string(pen::outcome_name(job.pred.record.outcome)) +
                      " for job " + std::to_string(job.seq) + ", test intends " + pen::outcome_name(outcome));
}

// ============================================================================
// Registers
// ============================================================================

TB_TEST(reg_reset) {
  (void)host;
  (void)args;
  Checker& c = checker();

  // access in the first cycle after reset
  env.apb_first_cycle = true;
  bool err = true;
  uint32_t id = env.apb_read(R_ID, &err);
  c.check(id == 0x50454E46 && !err, "ID read in the first cycle after reset gave " + hex(id));

  for (const RegInfo& reg : register_table()) {
    uint32_t value = env.apb_read(reg.offset, &err);
    c.check(!err, std::string(reg.name) + " read completed with PSLVERR");
    c.check(value == reg.reset, std::string(reg.name) + " resets to " + hex(value) + ", expected " + hex(reg.reset));
  }

#ifdef TB_HAVE_REGS_H
  // header of the software interface against the specification
  struct Pair {
    const char* name;
    uint32_t header;
    uint32_t spec;
  };
  const Pair offsets[] = {
      {"ID", PEN_ID, R_ID},
      {"VERSION", PEN_VERSION, R_VERSION},
      {"CTRL", PEN_CTRL, R_CTRL},
      {"STATUS", PEN_STATUS, R_STATUS},
      {"IRQ_STATUS", PEN_IRQ_STATUS, R_IRQ_STATUS},
      {"IRQ_ENABLE", PEN_IRQ_ENABLE, R_IRQ_ENABLE},
      {"SQ_BASE_LO", PEN_SQ_BASE_LO, R_SQ_BASE_LO},
      {"SQ_BASE_HI", PEN_SQ_BASE_HI, R_SQ_BASE_HI},
      {"SQ_SIZE", PEN_SQ_SIZE, R_SQ_SIZE},
      {"SQ_TAIL", PEN_SQ_TAIL, R_SQ_TAIL},
      {"SQ_HEAD", PEN_SQ_HEAD, R_SQ_HEAD},
      {"CQ_BASE_LO", PEN_CQ_BASE_LO, R_CQ_BASE_LO},
      {"CQ_BASE_HI", PEN_CQ_BASE_HI, R_CQ_BASE_HI},
      {"CQ_SIZE", PEN_CQ_SIZE, R_CQ_SIZE},
      {"CQ_HEAD", PEN_CQ_HEAD, R_CQ_HEAD},
      {"CQ_TAIL", PEN_CQ_TAIL, R_CQ_TAIL},
      {"SCRUB_INTERVAL", PEN_SCRUB_INTERVAL, R_SCRUB_INTERVAL},
      {"JOB_STATUS", PEN_JOB_STATUS, R_JOB_STATUS},
      {"STAT_JOBS", PEN_STAT_JOBS, R_STAT_JOBS},
      {"STAT_FAILED", PEN_STAT_FAILED, R_STAT_FAILED},
      {"STAT_RECOVERED", PEN_STAT_RECOVERED, R_STAT_RECOVERED},
      {"STAT_UNRECOV", PEN_STAT_UNRECOV, R_STAT_UNRECOV},
      {"STAT_CRC_FAIL", PEN_STAT_CRC_FAIL, R_STAT_CRC_FAIL},
      {"STAT_BUS_ERR", PEN_STAT_BUS_ERR, R_STAT_BUS_ERR},
      {"STAT_ECC_CE", PEN_STAT_ECC_CE, R_STAT_ECC_CE},
      {"STAT_ECC_UE", PEN_STAT_ECC_UE, R_STAT_ECC_UE},
      {"STAT_OUT_COMPLETE", PEN_STAT_OUT_COMPLETE, stat_outcome(0x00)},
      {"STAT_OUT_NOT_FOUND", PEN_STAT_OUT_NOT_FOUND, stat_outcome(0x0A)},
      {"STAT_OUTCOME(PROFILE_INVALID)", PEN_STAT_OUTCOME(PEN_OUT_PROFILE_INVALID), stat_outcome(0x07)},
      {"STAT_RECOV_SRC", PEN_STAT_RECOV_SRC, R_STAT_RECOV_SRC},
      {"STAT_RESTORED", PEN_STAT_RESTORED, R_STAT_RESTORED},
      {"STAT_RETRIES", PEN_STAT_RETRIES, R_STAT_RETRIES},
      {"STAT_LOCATED", PEN_STAT_LOCATED, R_STAT_LOCATED},
      {"STAT_OUT_ERRORS_DETECTED", PEN_STAT_OUT_ERRORS_DETECTED, stat_outcome(0x0B)},
      {"STAT_CE_AXI", PEN_STAT_CE_AXI, stat_ecc_ce(0)},
      {"STAT_UE_CODEMEM", PEN_STAT_UE_CODEMEM, stat_ecc_ue(1)},
      {"STAT_CE_OF(XENG)", PEN_STAT_CE_OF(PEN_ECC_SRC_XENG), stat_ecc_ce(3)},
      {"STAT_UE_OF(SCRUB)", PEN_STAT_UE_OF(PEN_ECC_SRC_SCRUB), stat_ecc_ue(6)},
      {"STAT_UE_GFINV", PEN_STAT_UE_GFINV, stat_ecc_ue(5)},
  };
  for (const Pair& pair : offsets)
    c.check(pair.header == pair.spec, std::string("pen_regs.h places ") + pair.name + " at " + hex(pair.header));
  const Pair fields[] = {
      {"ID value", PEN_ID_VALUE, 0x50454E46},
      {"VERSION value", PEN_VERSION_VALUE, 0x00010100},
      {"STATUS reset", PEN_STATUS_RESET, 0x00000002},
      {"SQ_SIZE reset", PEN_SQ_SIZE_RESET, 4},
      {"CQ_SIZE reset", PEN_CQ_SIZE_RESET, 4},
      {"CQ_HEAD reset", PEN_CQ_HEAD_RESET, 0x00010000},
      {"CTRL.ENABLE", PEN_CTRL_ENABLE, 1u << 0},
      {"STATUS.BUSY", PEN_STATUS_BUSY, 1u << 0},
      {"STATUS.IDLE", PEN_STATUS_IDLE, 1u << 1},
      {"STATUS.RING_ERROR", PEN_STATUS_RING_ERROR, 1u << 2},
      {"STATUS.PROFILE_VALID", PEN_STATUS_PROFILE_VALID_MASK, 0xF0},
      {"STATUS.CONTEXTS", PEN_STATUS_CONTEXTS_MASK, 0xF00},
      {"IRQ DONE", PEN_IRQ_DONE, 1u << 0},
      {"IRQ RING_ERROR", PEN_IRQ_RING_ERROR, 1u << 1},
      {"IRQ ECC_UNCORRECTED", PEN_IRQ_ECC_UNCORRECTED, 1u << 2},
      {"IRQ ECC_CORRECTED", PEN_IRQ_ECC_CORRECTED, 1u << 3},
      {"CQ_HEAD phase", PEN_CQ_HEAD_PHASE, 1u << 16},
      {"ring index mask", PEN_RING_INDEX_MASK, 0xFFF},
      {"SCRUB_INTERVAL mask", PEN_SCRUB_INTERVAL_MASK, 0xFFFFFF},
      {"JOB_STATUS.SEQ", PEN_JOB_STATUS_SEQ_MASK, 0xFFFF},
      {"JOB_STATUS.PHASE", PEN_JOB_STATUS_PHASE_MASK, 0xF0000},
      {"JOB_STATUS.ATTEMPT", PEN_JOB_STATUS_ATTEMPT_MASK, 0xF00000},
      {"JOB_STATUS.VALID", PEN_JOB_STATUS_VALID, 1u << 31},
      {"phase LOCATION", PEN_PHASE_LOCATION, 0x5},
      {"phase RECORD", PEN_PHASE_RECORD, 0xA},
      {"descriptor bytes", PEN_DESC_BYTES, 64},
      {"descriptor profile", PEN_DESC_PROFILE_MASK, 0x300},
      {"descriptor tag", PEN_DESC_TAG_MASK, 0xFFFF0000},
      {"descriptor TRAILERS", PEN_DESC_TRAILERS, 1},
      {"descriptor RESTORE_PARITY", PEN_DESC_RESTORE_PARITY, 2},
      {"descriptor IRQ", PEN_DESC_IRQ, 4},
      {"descriptor CHECK", PEN_DESC_CHECK, 8},
      {"descriptor retry", PEN_DESC_RETRY_MASK, 0xF00},
      {"descriptor segment size", PEN_DESC_SEG_SIZE_MASK, 0x1FFFF},
      {"descriptor stride", PEN_DESC_STRIDE_MASK, 0xFFFFFF},
      {"descriptor pointer offset", PEN_DESC_PTR_BASE_MASK, 0x7FFF},
      {"descriptor erasure address", PEN_DESC_ERASURE_ADDR_OFS, 0x18},
      {"descriptor unrecovered address", PEN_DESC_UNREC_ADDR_OFS, 0x20},
      {"descriptor scratch base", PEN_DESC_SCRATCH_BASE_OFS, 0x28},
      {"descriptor scratch slots", PEN_DESC_SCRATCH_SLOTS_OFS, 0x30},
      {"descriptor target", PEN_DESC_TARGET_OFS, 0x34},
      {"record bytes", PEN_REC_BYTES, 32},
      {"record CAP_ERASURES", PEN_REC_CAP_ERASURES, 1u << 16},
      {"record CAP_INACT", PEN_REC_CAP_INACT, 1u << 17},
      {"record attempts", PEN_REC_ATTEMPTS_MASK, 0xFF000000},
      {"record rank", PEN_REC_RANK_MASK, 0xFF00},
      {"record located", PEN_REC_LOCATED_MASK, 0xFF0000},
      {"record residual word", PEN_REC_CHECK_OFS, 0x18},
      {"record residual", PEN_REC_RESIDUAL_MASK, 0xFFFF},
      {"record last located", PEN_REC_LAST_LOCATED_MASK, 0xFFFF0000},
      {"record cycles", PEN_REC_CYCLES_OFS, 0x14},
      {"record phase", PEN_REC_PHASE, 1u << 31},
      {"record phase word", PEN_REC_PHASE_OFS, 0x1C},
      {"NOT_FOUND", PEN_OUT_NOT_FOUND, 0x0A},
      {"ERRORS_DETECTED", PEN_OUT_ERRORS_DETECTED, 0x0B},
      {"POOL_CONFLICT", PEN_OUT_POOL_CONFLICT, 0x09},
      {"SCRATCH_TOO_SMALL", PEN_OUT_SCRATCH_TOO_SMALL, 0x08},
      {"image edges mask", PEN_IMG_EDGES_MASK, 0x1FFFF},
  };
  for (const Pair& pair : fields)
    c.check(pair.header == pair.spec, std::string("pen_regs.h gives ") + pair.name + " as " + hex(pair.header));
#else
  c.fail("sw/pen_regs.h is absent, so the header cannot be compared with the specification");
#endif
}

// A transfer whose setup phase came before a reset and whose access phase is
// still held when the reset ends completes with PSLVERR and changes nothing
TB_TEST(reg_reset_held_access) {
  (void)args;
  Checker& c = checker();
  struct Held {
    bool        write;
    uint32_t    addr;
    uint32_t    data;
    const char* what;
  };
  const Held cases[] = {
      {true, R_IRQ_ENABLE, 0x3, "IRQ_ENABLE write"},
      {true, R_SQ_SIZE, 0x1F, "SQ_SIZE write out of range"},
      {true, R_ID, 0x12345678, "ID write"},
      {false, R_ID, 0, "ID read"},
  };
  for (const Held& held : cases) {
    // setup phase, then the access phase held through a reset
    Vpen_top& dut = *env.dut;
    dut.i_psel = 1;
    dut.i_penable = 0;
    dut.i_pwrite = held.write;
    dut.i_paddr = held.addr;
    dut.i_pwdata = held.data;
    dut.i_pstrb = held.write ? 0xF : 0;
    env.tick();
    env.reset_stimulus = [held](Vpen_top& pins, uint32_t) {
      pins.i_psel = 1;
      pins.i_penable = 1;
      pins.i_pwrite = held.write;
      pins.i_paddr = held.addr;
      pins.i_pwdata = held.data;
      pins.i_pstrb = held.write ? 0xF : 0;
    };
    env.reset(2 + env.rng.below(6));
    env.reset_stimulus = nullptr;
    host.after_reset();

    bool err = false;
    env.apb_complete(&err);
    c.check(err, std::string(held.what) + " held across a reset completed without PSLVERR");

    // nothing changed, and the next access completes as usual
    for (const RegInfo& reg : register_table()) {
      if (reg.offset != R_IRQ_ENABLE && reg.offset != R_SQ_SIZE && reg.offset != R_ID) continue;
      bool read_err = true;
      uint32_t value = env.apb_read(reg.offset, &read_err);
      c.check(!read_err, std::string(reg.name) + " read after the held access completed with PSLVERR");
      c.check(value == reg.reset, std::string(reg.name) + " is " + hex(value) + " after the held " + held.what +
                                      ", expected its reset value " + hex(reg.reset));
    }
  }
}

TB_TEST(reg_access) {
  (void)host;
  (void)args;
  Checker& c = checker();
  bool err = false;

  // counters of RESUME and KEEP after reset
  const uint32_t harq_counters[] = {stat_outcome(pen::OUT_BAD_STATE), R_STAT_RESUME, R_STAT_KEPT};
  for (uint32_t offset : harq_counters) {
    uint32_t value = env.apb_read(offset, &err);
    c.check(!err && value == 0, hex(offset) + " reads " + hex(value) + (err ? " with PSLVERR" : "") + " after reset");
  }

  // writable registers with byte strobes
  for (const RegInfo& reg : register_table()) {
    if (reg.access != ACC_RW || reg.offset == R_CTRL || reg.offset == R_SQ_SIZE || reg.offset == R_CQ_SIZE)
      continue;
    uint32_t pattern = static_cast<uint32_t>(env.rng.next());
    c.check(!env.apb_write(reg.offset, pattern), std::string(reg.name) + " write refused");
    uint32_t got = env.apb_read(reg.offset);
    c.check(got == (pattern & reg.mask), std::string(reg.name) + " reads " + hex(got) + " after writing " + hex(pattern));
    uint32_t second = static_cast<uint32_t>(env.rng.next());
    env.apb_write(reg.offset, second, 0x2);
    uint32_t merged = ((pattern & ~0x0000FF00u) | (second & 0x0000FF00u)) & reg.mask;
    got = env.apb_read(reg.offset);
    c.check(got == merged, std::string(reg.name) + " ignores byte strobes: " + hex(got) + ", expected " + hex(merged));
    env.apb_write(reg.offset, reg.reset);
  }

  // ring sizes: only 4 to 12
  for (uint32_t offset : {static_cast<uint32_t>(R_SQ_SIZE), static_cast<uint32_t>(R_CQ_SIZE)}) {
    c.check(!env.apb_write(offset, 9), "ring size 9 refused");
    c.check(env.apb_write(offset, 3), "ring size 3 accepted");
    c.check(env.apb_write(offset, 13), "ring size 13 accepted");
    c.check(env.apb_read(offset) == 9, "refused ring size write changed the register");
    env.apb_write(offset, 4);
  }

  // read-only registers
  for (const RegInfo& reg : register_table()) {
    if (reg.access != ACC_RO) continue;
    uint32_t before = env.apb_read(reg.offset);
    c.check(env.apb_write(reg.offset, ~before), std::string("write to read-only ") + reg.name + " without PSLVERR");
    c.check(env.apb_read(reg.offset) == before, std::string("write to read-only ") + reg.name + " changed it");
  }

  // every word outside the register table is unmapped
  std::set<uint32_t> mapped;
  for (const RegInfo& reg : register_table()) mapped.insert(reg.offset);
  uint32_t unmapped = 0;
  for (uint32_t offset = 0; offset < 0x1000; offset += 4) {
    if (mapped.count(offset)) continue;
    unmapped++;
    uint32_t value = env.apb_read(offset, &err);
    c.check(err && value == 0, "unmapped " + hex(offset) + " read " + hex(value) + (err ? "" : " without PSLVERR"));
    c.check(env.apb_write(offset, 0xFFFFFFFF), "unmapped " + hex(offset) + " write without PSLVERR");
  }
  c.note(std::to_string(unmapped) + " unmapped words swept");
  for (const RegInfo& reg : register_table()) {
    uint32_t value = env.apb_read(reg.offset, &err);
    c.check(!err && value == reg.reset, std::string(reg.name) + " reads " + hex(value) +
                                            " after the unmapped writes, expected " + hex(reg.reset));
  }

  // ring register writes reset the indices
  env.apb_write(R_SQ_TAIL, 5);
  env.apb_write(R_SQ_BASE_LO, 0x1000);
  c.check(env.apb_read(R_SQ_TAIL) == 0 && env.apb_read(R_SQ_HEAD) == 0, "SQ_BASE_LO write did not reset SQ indices");
  env.apb_write(R_CQ_TAIL, 7);
  env.apb_write(R_CQ_SIZE, 5);
  c.check(env.apb_read(R_CQ_TAIL) == 0 && env.apb_read(R_CQ_HEAD) == 0x10000,
          "CQ_SIZE write did not reset CQ_HEAD to 0 with phase 1 and CQ_TAIL to 0");

  // ring registers refused while enabled
  env.apb_write(R_CTRL, 1);
  c.check(env.apb_write(R_SQ_BASE_LO, 0x2000), "SQ_BASE_LO written while enabled without PSLVERR");
  c.check(env.apb_write(R_CQ_SIZE, 6), "CQ_SIZE written while enabled without PSLVERR");
  c.check(env.apb_read(R_SQ_BASE_LO) == 0x1000 && env.apb_read(R_CQ_SIZE) == 5,
          "refused ring write changed a register");
  env.apb_write(R_CTRL, 0);

  // W1C and WC
  env.apb_write(R_IRQ_STATUS, 0xF);
  c.check(env.apb_read(R_IRQ_STATUS) == 0, "IRQ_STATUS not zero");
  c.check(!env.apb_write(R_STAT_JOBS, 0x1234), "STAT_JOBS write refused");
  c.check(env.apb_read(R_STAT_JOBS) == 0, "STAT_JOBS not cleared by a write");
  for (uint32_t offset : harq_counters) {
    c.check(!env.apb_write(offset, 0xFFFFFFFF, 0x4), hex(offset) + " write refused");
    uint32_t value = env.apb_read(offset);
    c.check(value == 0, hex(offset) + " reads " + hex(value) + " after a write");
  }
  c.check(env.dut->o_irq == 0, "interrupt high with nothing pending");
}

TB_TEST(enable_idle) {
  (void)host;
  (void)args;
  Checker& c = checker();
  c.check((env.apb_read(R_STATUS) & (STATUS_BUSY | STATUS_IDLE)) == STATUS_IDLE, "STATUS not idle after reset");
  env.apb_write(R_CTRL, 1);
  env.run(4);
  uint32_t status = env.apb_read(R_STATUS);
  c.check((status & STATUS_IDLE) == 0, "STATUS.IDLE set while enabled");
  c.check((status & STATUS_BUSY) == 0, "STATUS.BUSY set with nothing posted");
  c.check(env.apb_read(R_CTRL) == 1, "CTRL.ENABLE not set");
  env.apb_write(R_CTRL, 0);
  env.run(4);
  c.check((env.apb_read(R_STATUS) & 0xF07) == STATUS_IDLE, "STATUS not idle after disable");
  c.check(env.axi.reads.empty(), "reads issued with nothing posted");
}

// ============================================================================
// Profiles and small coding jobs
// ============================================================================

TB_TEST(load_profile) {
  (void)args;
  bring_up(host);
  Job& job = host.load_profile(0, small_ldpc(), 0, 0);
  expect_outcome(job, pen::OUT_COMPLETE);
  host.wait_all();
  env.run(16);
  uint32_t status = env.apb_read(R_STATUS);
  checker().check(((status >> 4) & 0xF) == 0x1, "STATUS.PROFILE_VALID is " + hex((status >> 4) & 0xF));
  checker().check(env.apb_read(R_STAT_JOBS) == 1, "STAT_JOBS is not 1");
}

static void small_decode(Env& env, Host& host, bool trailers, bool noisy) {
  if (noisy) noisy_memory(env);
  bring_up(host);
  Blocks blocks;
  host.load_profile(0, small_ldpc(), 0, 0);
  for (int round = 0; round < 3; round++) {
    std::vector<uint8_t> erased = peelable_erasures(small_ldpc(), 6 + round * 3, env.rng);
    Block& block = blocks.add(host, small_ldpc(), 64 + 64 * round, 96 + 64 * round, trailers, erased);
    Job& job = decode(host, 0, block);
    expect_outcome(job, pen::OUT_COMPLETE);
  }
  host.wait_all();
  checker().check(env.axi.error_responses == 0, "unexpected error responses");
}

TB_TEST(decode_small) {
  (void)args;
  small_decode(env, host, false, false);
}

TB_TEST(decode_small_trailers) {
  (void)args;
  small_decode(env, host, true, true);
}

TB_TEST(encode_small) {
  (void)args;
  noisy_memory(env);
  bring_up(host);
  Blocks blocks;
  host.load_profile(1, small_ira(), 100, 200);
  Block& plain = blocks.add(host, small_ira(), 128, 128, false, parity_erased(small_ira()));
  expect_outcome(encode(host, 1, plain), pen::OUT_COMPLETE);
  Block& trailed = blocks.add(host, small_ira(), 272, 304, true, parity_erased(small_ira()));
  expect_outcome(encode(host, 1, trailed), pen::OUT_COMPLETE);
  host.wait_all();
}

TB_TEST(no_erasures) {
  (void)args;
  noisy_memory(env);
  bring_up(host);
  Blocks blocks;
  host.load_profile(0, small_ldpc(), 0, 0);
  Block& block = blocks.add(host, small_ldpc(), 256, 272, true, std::vector<uint8_t>(64, 0));
  Job& job = decode(host, 0, block);
  expect_outcome(job, pen::OUT_COMPLETE);
  host.wait_all();
  checker().check(host.segment_reads(block) == 0,
                  std::to_string(host.segment_reads(block)) + " reads of the block with no erasures");
}

// ============================================================================
// Rings
// ============================================================================

TB_TEST(ring_wrap) {
  noisy_memory(env);
  host.mode = BY_BOTH;
  bring_up(host, 4, 4);
  Blocks blocks;
  host.load_profile(0, small_ldpc(), 0, 0);
  uint32_t jobs = static_cast<uint32_t>(args.get("jobs", 40));
  for (uint32_t i = 0; i < jobs; i++) {
    bool empty = env.rng.chance(0.5);
    std::vector<uint8_t> erased =
        empty ? std::vector<uint8_t>(64, 0) : peelable_erasures(small_ldpc(), 1 + env.rng.below(8), env.rng);
    Block& block = blocks.add(host, small_ldpc(), 16, 32, env.rng.chance(0.5), erased);
    pen::Descriptor desc = host.coding(pen::OP_DECODE, 0, block, 40);
    desc.irq = env.rng.chance(0.7);
    host.post(desc, true, &block);
    // at most 15 entries in flight in a ring of 16
    while (host.jobs.size() - host.records_seen >= 12) {
      env.tick();
      host.service();
    }
  }
  host.wait_all();
  checker().check(host.records_seen == jobs + 1, "record count " + std::to_string(host.records_seen));
}

TB_TEST(cq_full) {
  (void)args;
  bring_up(host, 6, 4);
  host.hold_release = true;
  Blocks blocks;
  Block& block = blocks.add(host, small_ldpc(), 16, 16, false, std::vector<uint8_t>(64, 0));
  host.load_profile(0, small_ldpc(), 0, 0);
  for (int i = 0; i < 24; i++) decode(host, 0, block, false, 4, i == 23);
  wait_until(env, host, [&] { return host.records_seen >= 15; }, 400000, "15 records");
  env.run(3000);
  host.service();
  Checker& c = checker();
  c.check(host.records_seen == 15, std::to_string(host.records_seen) + " records in a ring of 16 entries");
  c.check((env.apb_read(R_CQ_HEAD) & 0xFFF) == 15, "CQ_HEAD does not stop at 15");
  uint32_t status = env.apb_read(R_STATUS);
  c.check(status & STATUS_BUSY, "STATUS.BUSY clear with jobs stalled");
  c.check(((status >> 8) & 0xF) == 8, "STATUS.CONTEXTS is " + std::to_string((status >> 8) & 0xF) + " while stalled");
  host.hold_release = false;
  host.release_all();
  host.wait_all();
}

// ============================================================================
// Descriptor and profile rejection
// ============================================================================

TB_TEST(bad_descriptor) {
  (void)args;
  bring_up(host);
  Blocks blocks;
  host.load_profile(0, small_ldpc(), 0, 0);
  Block& block = blocks.add(host, small_ldpc(), 64, 96, false, peelable_erasures(small_ldpc(), 3, env.rng));
  std::vector<std::function<void(pen::Descriptor&)>> faults = {
      [](pen::Descriptor& d) { d.opcode = 0; },
      [](pen::Descriptor& d) { d.opcode = 6; },
      [](pen::Descriptor& d) { d.opcode = 0xFF; },
      [](pen::Descriptor& d) { d.seg_size = 0; },
      [](pen::Descriptor& d) { d.seg_size = 65552; d.stride = 65552; },
      [](pen::Descriptor& d) { d.seg_size = 72; },
      [](pen::Descriptor& d) { d.stride = 104; },
      [](pen::Descriptor& d) { d.stride = 48; },
      [](pen::Descriptor& d) { d.trailers = true; d.stride = 64; },
      [](pen::Descriptor& d) { d.block_base += 8; },
      [](pen::Descriptor& d) { d.unrec_addr += 4; },
      [](pen::Descriptor& d) { d.scratch_base += 1; },
      [](pen::Descriptor& d) { d.erasure_addr += 2; },
  };
  for (auto& fault : faults) {
    pen::Descriptor desc = host.coding(pen::OP_DECODE, 0, block, 40);
    fault(desc);
    expect_outcome(host.post(desc, true, &block), pen::OUT_BAD_DESCRIPTOR);
  }
  pen::Descriptor encode_desc = host.coding(pen::OP_ENCODE, 0, block, 40);
  encode_desc.opcode = pen::OP_ENCODE;
  encode_desc.seg_size = 40;
  expect_outcome(host.post(encode_desc, true, &block), pen::OUT_BAD_DESCRIPTOR);

  pen::Descriptor load;
  load.opcode = pen::OP_LOAD_PROFILE;
  load.profile = 2;
  load.image_addr = 0x1238;
  expect_outcome(host.post(load), pen::OUT_BAD_DESCRIPTOR);
  host.wait_all();
  env.run(16);
  uint32_t failed = env.apb_read(R_STAT_FAILED);
  checker().check(failed == faults.size() + 2, "STAT_FAILED is " + std::to_string(failed) + ", expected " +
                                                   std::to_string(faults.size() + 2));
}

TB_TEST(profile_invalid) {
  (void)args;
  bring_up(host);
  Blocks blocks;
  const pen::Code& code = small_ldpc();
  Block& block = blocks.add(host, code, 32, 32, false, peelable_erasures(code, 3, env.rng));
  expect_outcome(decode(host, 3, block), pen::OUT_PROFILE_INVALID);

  // images rejected by the loader
  auto bad_image = [&](const std::function<void(std::vector<uint8_t>&)>& change, uint32_t edge, uint32_t ptr) {
    std::vector<uint8_t> image = code.image();
    change(image);
    uint64_t addr = host.alloc.take(image.size(), 16);
    env.axi.memory.write_block(addr, image);
    pen::Descriptor desc;
    desc.opcode = pen::OP_LOAD_PROFILE;
    desc.profile = 1;
    desc.edge_offset = static_cast<uint16_t>(edge);
    desc.ptr_offset = static_cast<uint16_t>(ptr);
    desc.image_addr = addr;
    return &host.post(desc);
  };
  auto put32 = [](std::vector<uint8_t>& image, size_t at, uint32_t value) {
    for (int b = 0; b < 4; b++) image[at + b] = static_cast<uint8_t>(value >> (8 * b));
  };
  uint32_t E = code.edges();
  size_t col_entries = 32 + ((code.n + 1) * 4 + 15) / 16 * 16;
  expect_outcome(*bad_image([&](auto& im) { im[0] = 3; }, 0, 0), pen::OUT_PROFILE_INVALID);
  expect_outcome(*bad_image([&](auto& im) { put32(im, 4, 16 | 8 << 16); }, 0, 0), pen::OUT_PROFILE_INVALID);
  expect_outcome(*bad_image([&](auto& im) { put32(im, 4, 64); }, 0, 0), pen::OUT_PROFILE_INVALID);
  expect_outcome(*bad_image([&](auto& im) { put32(im, 32 + 4 * 5, 0); }, 0, 0), pen::OUT_PROFILE_INVALID);
  expect_outcome(*bad_image([&](auto& im) { im[col_entries] = 200; }, 0, 0), pen::OUT_PROFILE_INVALID);
  expect_outcome(*bad_image([&](auto& im) { im[col_entries] ^= 1; }, 0, 0), pen::OUT_PROFILE_INVALID);
  expect_outcome(*bad_image([](auto&) {}, 65536 - E / 2, 0), pen::OUT_PROFILE_INVALID);
  expect_outcome(*bad_image([](auto&) {}, 0, 32768 - 20), pen::OUT_PROFILE_INVALID);

  // overlap with a valid slot
  host.load_profile(0, code, 1000, 1000);
  expect_outcome(*bad_image([](auto&) {}, 1000 + E / 2, 5000), pen::OUT_POOL_CONFLICT);
  expect_outcome(*bad_image([](auto&) {}, 5000, 1000 + 10), pen::OUT_POOL_CONFLICT);
  expect_outcome(decode(host, 1, block), pen::OUT_PROFILE_INVALID);
  host.wait_all();
  checker().check(((env.apb_read(R_STATUS) >> 4) & 0xF) == 0x1, "only slot 0 should be valid");
}

// ============================================================================
// Several profiles, sizes and flags
// ============================================================================

TB_TEST(multi_profile) {
  (void)args;
  noisy_memory(env);
  bring_up(host);
  Blocks blocks;
  static pen::Code codes[4] = {make_code(SHAPE_TRIANGULAR, 96, 48, 21), make_code(SHAPE_IRA, 200, 100, 22),
                               make_code(SHAPE_IRA, 32, 16, 23), make_code(SHAPE_TRIANGULAR, 300, 200, 24)};
  static pen::Code reload_a = make_code(SHAPE_IRA, 128, 64, 25);
  static pen::Code reload_c = make_code(SHAPE_TRIANGULAR, 48, 24, 26);
  uint32_t edge = 0, ptr = 0;
  for (uint32_t s = 0; s < 4; s++) {
    host.load_profile(s, codes[s], edge, ptr);
    edge += codes[s].edge_words() + 7;
    ptr += codes[s].ptr_words() + 3;
  }
  host.wait_all();
  checker().check(((env.apb_read(R_STATUS) >> 4) & 0xF) == 0xF, "not every slot valid after four loads");

  // a long job on slot 1 with a reload of slot 0 beside it
  Block& long_block = blocks.add(host, codes[1], 1024, 1040, true, peelable_erasures(codes[1], 30, env.rng));
  decode(host, 1, long_block, false, -1, false);
  host.load_profile(0, reload_a, edge, ptr, false);
  edge += reload_a.edge_words();
  ptr += reload_a.ptr_words();
  Block& on_a = blocks.add(host, reload_a, 64, 64, false, peelable_erasures(reload_a, 10, env.rng));
  decode(host, 0, on_a, false, -1, true);

  // reload of slot 2 in place with a decode right after it
  host.load_profile(2, reload_c, 40000, 20000, false);
  Block& on_c = blocks.add(host, reload_c, 32, 48, false, peelable_erasures(reload_c, 5, env.rng));
  decode(host, 2, on_c, false, -1, true);
  Block& on_d = blocks.add(host, codes[3], 48, 64, false, peelable_erasures(codes[3], 20, env.rng));
  decode(host, 3, on_d);
  for (const Job& job : host.jobs) expect_outcome(job, pen::OUT_COMPLETE);
  host.wait_all();
}

TB_TEST(segment_sizes) {
  (void)args;
  noisy_memory(env);
  bring_up(host);
  Blocks blocks;
  static pen::Code code = make_code(SHAPE_IRA, 32, 16, 31);
  host.load_profile(0, code, 0, 0);
  struct Size {
    uint32_t T, stride;
    bool trailers;
  };
  // strides that are not multiples of 4 KiB so that stripes cross pages
  const Size sizes[] = {{16, 16, false}, {16, 48, true}, {256, 272, true}, {256, 4000, false},
                        {1024, 1104, true}, {4096, 4112, true}, {4096, 4176, false}, {65536, 65552, true}};
  for (const Size& size : sizes) {
    Block& block = blocks.add(host, code, size.T, size.stride, size.trailers, peelable_erasures(code, 4, env.rng));
    expect_outcome(decode(host, 0, block), pen::OUT_COMPLETE);
    host.wait_all(8000000);
  }
}

TB_TEST(restore_parity) {
  (void)args;
  noisy_memory(env);
  bring_up(host);
  Blocks blocks;
  static pen::Code code = make_code(SHAPE_IRA, 128, 64, 41);
  host.load_profile(0, code, 0, 0);
  for (int trailers = 0; trailers < 2; trailers++)
    for (int restore = 0; restore < 2; restore++) {
      std::vector<uint8_t> erased = peelable_erasures(code, 20, env.rng);
      erased[100] = 1;
      pen::BinaryStructure s = pen::binary_structure(code, erased);
      if (s.inactivations) erased[100] = 0;
      Block& block = blocks.add(host, code, 128, 160, trailers, erased);
      Job& job = decode(host, 0, block, restore);
      checker().check(restore ? job.expect.restored > 0 : job.expect.restored == 0,
                      "test setup: restore count " + std::to_string(job.expect.restored));
    }
  host.wait_all();
}

TB_TEST(partial) {
  (void)args;
  noisy_memory(env);
  bring_up(host);
  Blocks blocks;
  static pen::Code code = make_code(SHAPE_TRIANGULAR, 64, 32, 51);
  host.load_profile(0, code, 0, 0);
  int posted = 0;
  for (int attempt = 0; attempt < 2000 && posted < 3; attempt++) {
    std::vector<uint8_t> erased = random_erasures(code.n, 0.55, env.rng);
    pen::BinaryStructure s = pen::binary_structure(code, erased);
    if (s.ml_state != s.iter_state) continue;
    bool some = false;
    for (uint32_t v = 0; v < code.k; v++) some |= s.state[v] == pen::VS_UNKNOWN;
    if (!some) continue;
    Block& block = blocks.add(host, code, 64, 80, posted & 1, erased);
    expect_outcome(decode(host, 0, block), pen::OUT_PARTIAL);
    posted++;
  }
  checker().check(posted == 3, "test setup: not enough stopping patterns");
  host.wait_all();
}

TB_TEST(inactivation) {
  (void)args;
  noisy_memory(env);
  bring_up(host);
  Blocks blocks;
  static pen::Code code = make_code(SHAPE_TRIANGULAR, 200, 100, 61);
  host.load_profile(0, code, 0, 0);
  int full = 0, deficient = 0;
  for (int attempt = 0; attempt < 4000 && (full < 3 || deficient < 2); attempt++) {
    std::vector<uint8_t> erased = random_erasures(code.n, 0.42, env.rng);
    pen::BinaryStructure s = pen::binary_structure(code, erased);
    if (s.inactivations == 0 || s.cap_inact || s.cap_erasures) continue;
    bool any_unknown = false, ml_gain = s.ml_state != s.iter_state;
    for (uint32_t v = 0; v < code.n; v++) any_unknown |= s.state[v] == pen::VS_UNKNOWN;
    if (!ml_gain) continue;
    if (!any_unknown && full >= 3) continue;
    if (any_unknown && deficient >= 2) continue;
    Block& block = blocks.add(host, code, 64, 96, attempt & 1, erased);
    decode(host, 0, block, env.rng.chance(0.5));
    (any_unknown ? deficient : full)++;
  }
  checker().check(full == 3 && deficient == 2, "test setup: patterns with inactivation not found");
  host.wait_all();
}

TB_TEST(back_to_back) {
  (void)args;
  noisy_memory(env);
  bring_up(host);
  Blocks blocks;
  static pen::Code code = make_code(SHAPE_IRA, 160, 80, 71);
  host.load_profile(0, code, 0, 0);
  for (int i = 0; i < 6; i++) {
    Block& block = blocks.add(host, code, 32, 48, i & 1, peelable_erasures(code, 10 + 5 * i, env.rng));
    expect_outcome(decode(host, 0, block, i == 3), pen::OUT_COMPLETE);
  }
  host.wait_all();
}

TB_TEST(back_to_back_inact) {
  (void)args;
  bring_up(host);
  Blocks blocks;
  static pen::Code code = make_code(SHAPE_TRIANGULAR, 160, 80, 72);
  host.load_profile(0, code, 0, 0);
  int posted = 0;
  for (int attempt = 0; attempt < 4000 && posted < 5; attempt++) {
    std::vector<uint8_t> erased = random_erasures(code.n, 0.40, env.rng);
    pen::BinaryStructure s = pen::binary_structure(code, erased);
    if (s.inactivations < 2 || s.cap_inact) continue;
    Block& block = blocks.add(host, code, 32, 32, false, erased);
    decode(host, 0, block);
    posted++;
  }
  checker().check(posted == 5, "test setup: patterns with inactivation not found");
  host.wait_all();
}

TB_TEST(scratch_small) {
  (void)args;
  bring_up(host);
  Blocks blocks;
  host.load_profile(0, small_ldpc(), 0, 0);
  std::vector<uint8_t> erased = peelable_erasures(small_ldpc(), 8, env.rng);
  Block& block = blocks.add(host, small_ldpc(), 64, 80, true, erased);
  expect_outcome(decode(host, 0, block, false, 7), pen::OUT_SCRATCH_TOO_SMALL);
  expect_outcome(decode(host, 0, block, false, 8), pen::OUT_COMPLETE);
  host.wait_all();
}

TB_TEST(team_code) {
  (void)args;
  noisy_memory(env);
  bring_up(host);
  Blocks blocks;
  const pen::Code& code = case_code("ira_2048_1024");
  host.load_profile(0, code, 0, 0);
  Block& encoded = blocks.add(host, code, 32, 48, true, parity_erased(code));
  expect_outcome(encode(host, 0, encoded), pen::OUT_COMPLETE);
  Block& decoded = blocks.add(host, code, 64, 64, false, random_erasures(code.n, 0.30, env.rng));
  decode(host, 0, decoded, true);
  host.wait_all(20000000);
}

TB_TEST(cap_erasures) {
  (void)args;
  bring_up(host);
  Blocks blocks;
  const pen::Code& peels = case_code("ira_4400_200");
  const pen::Code& stalls = case_code("ring_4400_200");
  host.load_profile(0, peels, 0, 0);
  host.load_profile(1, stalls, peels.edge_words(), peels.ptr_words());
  Block& a = blocks.add(host, peels, 16, 16, false, parity_erased(peels));
  Job& ja = encode(host, 0, a);
  expect_outcome(ja, pen::OUT_COMPLETE);
  checker().check(ja.expect.cap_erasures, "test setup: CAP_ERASURES not predicted");
  Block& b = blocks.add(host, stalls, 16, 32, true, parity_erased(stalls));
  Job& jb = encode(host, 1, b);
  expect_outcome(jb, pen::OUT_PARTIAL);
  checker().check(jb.expect.cap_erasures, "test setup: CAP_ERASURES not predicted");
  std::vector<uint8_t> erased = random_erasures(peels.n, 0.96, env.rng);
  Block& c = blocks.add(host, peels, 16, 16, false, erased);
  Job& jc = decode(host, 0, c);
  checker().check(jc.expect.cap_erasures && jc.expect.unrecovered > 0, "test setup: decode beyond 4,096 erasures");
  host.wait_all(40000000);
}


// ============================================================================
// Interrupt status and enable
// ============================================================================

TB_TEST(irq_clear) {
  (void)args;
  Checker& c = checker();
  bring_up(host);
  env.apb_write(R_IRQ_ENABLE, IRQ_DONE);
  Blocks blocks;
  host.load_profile(1, small_ira(), 100, 200);
  Block& block = blocks.add(host, small_ira(), 64, 64, false, parity_erased(small_ira()));
  expect_outcome(encode(host, 1, block), pen::OUT_COMPLETE);
  host.wait_all();
  env.run(16);
  c.check(env.apb_read(R_IRQ_STATUS) & IRQ_DONE, "IRQ_STATUS.DONE not set by a record with the IRQ flag");
  c.check(env.dut->o_irq == 1, "interrupt low with DONE set and enabled");

  // writes elsewhere, or of zero, leave the bit set
  env.apb_write(R_CTRL, 1);
  env.apb_write(R_IRQ_ENABLE, IRQ_DONE);
  env.apb_write(R_IRQ_STATUS, 0);
  env.run(2);
  c.check(env.apb_read(R_IRQ_STATUS) & IRQ_DONE, "IRQ_STATUS.DONE cleared by a write that holds no one for it");

  // the enable masks the line
  env.apb_write(R_IRQ_ENABLE, 0);
  env.run(2);
  c.check(env.dut->o_irq == 0, "interrupt high with DONE masked");
  env.apb_write(R_IRQ_ENABLE, IRQ_DONE);
  env.run(2);
  c.check(env.dut->o_irq == 1, "interrupt low after DONE was enabled again");

  // write one to clear
  env.apb_write(R_IRQ_STATUS, IRQ_DONE);
  env.run(2);
  c.check((env.apb_read(R_IRQ_STATUS) & IRQ_DONE) == 0, "IRQ_STATUS.DONE not cleared by writing one");
  c.check(env.dut->o_irq == 0, "interrupt high after DONE was cleared");
}

}  // namespace tb
