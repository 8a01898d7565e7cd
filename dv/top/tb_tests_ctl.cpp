// ============================================================================
// tb_tests_ctl.cpp : resets and aborts by phase, word flips, statistics
// ============================================================================

#include <algorithm>
#include <cstdio>

#include "pen_ram_flip.h"
#include "tb_ctl.h"

namespace tb {

namespace {

enum Phase { PH_LOAD, PH_BITMAP, PH_STRUCTURE, PH_DATA, PH_COMMIT, PH_RECORD };

const pen::Code& ctl_code() {
  static pen::Code code = make_code(SHAPE_IRA, 200, 100, 131);
  return code;
}

pen::Range bitmap_range(const Job& job) {
  return {job.desc.erasure_addr, (job.block->code->n + 127) / 128 * 16ull};
}

pen::Range cq_range(const Host& host) { return {host.cq_base, host.cq_entries() * 32ull}; }

bool erased_write_outstanding(const Env& env, const Block& block) {
  for (const OutstandingWrite& write : env.axi.outstanding_writes())
    for (uint32_t v = 0; v < block.code->n; v++)
      if (block.erased[v] && segment_range(block, v).overlaps({write.addr, write.beats * 16ull})) return true;
  return false;
}

void light_noise(Env& env) {
  AxiConfig& config = env.axi.config;
  config.read_jitter = 40;
  config.write_jitter = 40;
  config.w_ready = 0.8;
  config.aw_ready = 0.8;
  config.b_valid = 0.8;
}

Job& post_abort(Host& host, const Job& target) {
  pen::Descriptor abort;
  abort.opcode = pen::OP_ABORT;
  abort.tag = static_cast<uint16_t>(host.env.rng.next());
  abort.target_seq = target.seq;
  Job& job = host.post(abort, true);
  expect_outcome(job, pen::OUT_COMPLETE);
  return job;
}

// Cycle at which the ABORT descriptor was read, from the read log
uint64_t fetch_cycle(const Env& env, const Host& host, const Job& job) {
  uint64_t entry = host.sq_base + static_cast<uint64_t>(job.seq % (1u << host.sq_log2)) * pen::DESC_BYTES;
  for (const ReadLog& read : env.axi.reads)
    if (read.cycle >= job.post_cycle && pen::Range{read.addr, read.beats * 16ull}.contains(entry)) return read.cycle;
  return 0;
}

}  // namespace

// ============================================================================
// Reset in each job phase
// ============================================================================

namespace {

void reset_in_phase(Env& env, Host& host, Phase phase) {
  Checker& c = checker();
  light_noise(env);
  bring_up(host);
  Blocks blocks;
  const pen::Code& code = ctl_code();
  const pen::Code& big = case_code("ira_2048_1024");

  // run to the phase
  ReadCursor meta(env), data(env);
  if (phase == PH_LOAD) {
    Job& load = host.load_profile(0, big, 0, 0);
    pen::Range image = load.pred.meta_reads.at(0);
    env.axi.slow_reads.push_back({image, 400});
    wait_until(env, host, [&] { return meta.seen(image); }, 200000, "the profile image read");
    env.run(env.rng.below(200));
    c.check(!load.done, "test setup: the load completed before the reset");
  } else {
    host.load_profile(0, code, 0, 0);
    host.wait_all();
    Block& block = blocks.add(host, code, 1024, 1040, true, peelable_erasures(code, 40, env.rng));
    Job& job = decode(host, 0, block);
    pen::Range bitmap = bitmap_range(job);
    pen::Range segments = block_range(block);
    switch (phase) {
      case PH_BITMAP:
        env.axi.slow_reads.push_back({bitmap, 300});
        wait_until(env, host, [&] { return meta.seen(bitmap); }, 200000, "the erasure bitmap read");
        env.run(env.rng.below(100));
        break;
      case PH_STRUCTURE:
        wait_until(env, host, [&] { return meta.seen(bitmap) && env.axi.reads_outstanding() == 0; }, 200000,
                   "the end of the erasure bitmap read");
        env.run(env.rng.below(20));
        c.check(!data.seen(segments), "test setup: the data phase started before the reset");
        break;
      case PH_DATA:
        wait_until(env, host, [&] { return data.seen(segments) && env.axi.reads_outstanding() == 16; }, 1000000,
                   "16 reads in flight");
        break;
      case PH_COMMIT:
        wait_until(env, host, [&] { return erased_write_outstanding(env, block); }, 2000000, "the commit copies");
        break;
      default:
        wait_until(env, host, [&] { return write_outstanding(env, cq_range(host)); }, 2000000, "the record write");
        break;
    }
    c.check(!job.done, "test setup: the job completed before the reset");
  }
  c.note("reset at cycle " + std::to_string(env.cycle) + " with " + std::to_string(env.axi.reads_outstanding()) +
         " reads and " + std::to_string(env.axi.writes_outstanding()) + " writes outstanding");

  // An APB write and every AXI valid and ready input are driven throughout reset
  env.reset_stimulus = [](Vpen_top& dut, uint32_t cycle) {
    dut.i_psel = 1;
    dut.i_penable = cycle & 1;
    dut.i_pwrite = 1;
    dut.i_paddr = R_SCRUB_INTERVAL;
    dut.i_pwdata = 0x00ABCDEF;
    dut.i_pstrb = 0xF;
    dut.i_arready = 1;
    dut.i_awready = 1;
    dut.i_wready = 1;
    dut.i_rvalid = 1;
    dut.i_rid = cycle & 15;
    dut.i_rresp = 0;
    dut.i_rlast = 1;
    dut.i_bvalid = 1;
    dut.i_bid = cycle & 7;
    dut.i_bresp = 0;
  };
  env.reset(2 + env.rng.below(6));
  env.reset_stimulus = nullptr;
  env.dut->i_psel = 0;
  env.dut->i_penable = 0;
  env.axi.slow_reads.clear();
  host.after_reset();

  // access in the first cycle after reset, a read or a write
  env.apb_first_cycle = true;
  bool first_write = phase % 2 == 1;
  if (first_write) {
    c.check(!env.apb_write(R_IRQ_ENABLE, IRQ_ECC_CE), "IRQ_ENABLE write in the first cycle after reset refused");
  } else {
    bool error = true;
    uint32_t id = env.apb_read(R_ID, &error);
    c.check(id == 0x50454E46 && !error, "ID read in the first cycle after reset gave " + hex(id));
  }
  for (const RegInfo& reg : register_table()) {
    uint32_t want = reg.reset;
    if (first_write && reg.offset == R_IRQ_ENABLE) want = IRQ_ECC_CE;
    uint32_t value = env.apb_read(reg.offset);
    c.check(value == want, std::string(reg.name) + " is " + hex(value) + " after reset, expected " + hex(want));
  }
  c.check(env.dut->o_irq == 0, "interrupt high after reset");
  env.apb_write(R_IRQ_ENABLE, 0);

  // the next jobs: no profile is valid, sequence numbers restart
  env.axi.memory.write_block(host.sq_base, std::vector<uint8_t>(64 * 64, 0));
  bring_up(host, 6, 6, 0x300000);
  Block& early = blocks.add(host, code, 256, 272, true, peelable_erasures(code, 30, env.rng));
  Job& invalid = decode(host, 0, early);
  expect_outcome(invalid, pen::OUT_PROFILE_INVALID);
  host.load_profile(0, code, 0, 0);
  Block& fresh = blocks.add(host, code, 1024, 1040, true, peelable_erasures(code, 40, env.rng));
  expect_outcome(decode(host, 0, fresh), pen::OUT_COMPLETE);
  host.wait_all();
  c.check(invalid.seq == 0, "sequence numbers did not restart at 0 after reset");
}

}  // namespace

TB_TEST(reset_load) { (void)args; reset_in_phase(env, host, PH_LOAD); }
TB_TEST(reset_bitmap) { (void)args; reset_in_phase(env, host, PH_BITMAP); }
TB_TEST(reset_structure) { (void)args; reset_in_phase(env, host, PH_STRUCTURE); }
TB_TEST(reset_data) { (void)args; reset_in_phase(env, host, PH_DATA); }
TB_TEST(reset_commit) { (void)args; reset_in_phase(env, host, PH_COMMIT); }
TB_TEST(reset_record) { (void)args; reset_in_phase(env, host, PH_RECORD); }

// ============================================================================
// ABORT of a running job in each phase
// ============================================================================

namespace {

void abort_in_phase(Env& env, Host& host, Phase phase) {
  Checker& c = checker();
  bring_up(host);
  Blocks blocks;
  const pen::Code& code = ctl_code();
  const pen::Code& big = case_code("ira_2048_1024");
  host.load_profile(0, code, 0, 0);
  host.wait_all();
  ReadCursor meta(env);

  // a running load of slot 1, which held a valid profile before
  if (phase == PH_LOAD) {
    host.load_profile(1, small_ldpc(), 10000, 5000);
    host.wait_all();
    Job& load = host.load_profile(1, big, 20000, 10000);
    pen::Range image = load.pred.meta_reads.at(0);
    env.axi.slow_reads.push_back({image, 1500});
    wait_until(env, host, [&] { return meta.seen(image); }, 200000, "the profile image read");
    Job& abort = post_abort(host, load);
    load.expect = load.pred.record_stopped;
    host.model.apply_abort(load.seq);
    Block& block = blocks.add(host, small_ldpc(), 64, 64, false, peelable_erasures(small_ldpc(), 6, env.rng));
    expect_outcome(decode(host, 1, block), pen::OUT_PROFILE_INVALID);
    host.wait_all();
    env.run(16);
    c.check(((env.apb_read(R_STATUS) >> 5) & 1) == 0, "slot 1 still valid after its load was aborted");
    c.check(abort.done_cycle >= load.done_cycle, "ABORT record before its target's record");
    env.axi.slow_reads.clear();
    host.load_profile(1, small_ldpc(), 10000, 5000);
    Block& again = blocks.add(host, small_ldpc(), 64, 64, false, peelable_erasures(small_ldpc(), 6, env.rng));
    expect_outcome(decode(host, 1, again), pen::OUT_COMPLETE);
    host.wait_all();
    check_full_read_depth(env, host, blocks, 0, code);
    return;
  }

  Block* block = nullptr;
  Job* target = nullptr;
  switch (phase) {
    case PH_BITMAP: {
      block = &blocks.add(host, code, 1024, 1040, true, peelable_erasures(code, 40, env.rng));
      target = &decode(host, 0, *block);
      pen::Range bitmap = bitmap_range(*target);
      env.axi.slow_reads.push_back({bitmap, 3000});
      wait_until(env, host, [&] { return meta.seen(bitmap); }, 200000, "the erasure bitmap read");
      break;
    }
    default:
      block = &blocks.add(host, code, 1024, 1040, true, peelable_erasures(code, 50, env.rng));
      target = &decode(host, 0, *block);
      wait_until(env, host, [&] { return erased_write_outstanding(env, *block); }, 4000000, "the commit copies");
      break;
  }
  uint64_t posted = env.cycle;
  Job& abort = post_abort(host, *target);
  if (phase == PH_COMMIT)
    expect_stopped(*target, pen::OUT_ABORTED);
  else
    expect_stopped_unknown(*target, pen::OUT_ABORTED);
  host.wait_all();

  // where the ABORT acted and what the target did after it
  uint64_t fetched = fetch_cycle(env, host, abort);
  c.note("ABORT posted at cycle " + std::to_string(posted) + ", read at " + std::to_string(fetched) +
         ", target record at " + std::to_string(target->done_cycle));
  if (phase == PH_BITMAP)
    c.check(host.segment_reads(*block) == 0, "the target read segments, so the ABORT did not act before its data phase");
  uint32_t late = reads_after(env, block_range(*block), fetched + env.axi.config.read_latency + 200);
  c.check(late == 0, std::to_string(late) + " segment reads issued more than 200 cycles after the ABORT arrived");
  check_full_read_depth(env, host, blocks, 0, code);
}

}  // namespace

TB_TEST(abort_bitmap) { (void)args; abort_in_phase(env, host, PH_BITMAP); }
TB_TEST(abort_commit) { (void)args; abort_in_phase(env, host, PH_COMMIT); }
TB_TEST(abort_reload) { (void)args; abort_in_phase(env, host, PH_LOAD); }

// ============================================================================
// One chosen SRAM word flipped during a job
// ============================================================================

namespace {

enum Ram {
  RAM_EDGE_COL,
  RAM_EDGE_ROW,
  RAM_POINTER,
  RAM_PEEL_VAR,
  RAM_PEEL_VAR_LATE,
  RAM_PEEL_CHK,
  RAM_PEEL_REC,
  RAM_PEEL_FAILED,
  RAM_XENG_BUFFER,
  RAM_XENG_CRC,
  RAM_XENG_GATHER,
  RAM_AXI_REORDER,
  RAM_INACT_COEF,
  RAM_GFINV_MATRIX
};

struct RamInfo {
  std::vector<std::string> path;
  bool                     profile;   // an uncorrectable word invalidates the slot
  bool                     unknown;   // found in the structure phase
};

RamInfo ram_info(Ram ram) {
  switch (ram) {
    case RAM_EDGE_COL: return {{"codemem", "col_ram"}, true, true};
    case RAM_EDGE_ROW: return {{"codemem", "row_ram"}, true, false};
    case RAM_POINTER: return {{"codemem", "ptr_ram"}, true, true};
    case RAM_PEEL_VAR:
    case RAM_PEEL_VAR_LATE: return {{"peel", "u_var"}, false, false};
    case RAM_PEEL_CHK: return {{"peel", "u_chk"}, false, true};
    case RAM_PEEL_REC: return {{"peel", "queue"}, false, false};
    case RAM_PEEL_FAILED: return {{"peel", "fail"}, false, true};
    case RAM_XENG_BUFFER: return {{"xeng", "g_lane[0]"}, false, false};
    case RAM_XENG_CRC: return {{"xeng", "crc"}, false, false};
    case RAM_XENG_GATHER: return {{"xeng", "gather"}, false, false};
    case RAM_AXI_REORDER: return {{"axi", "rob"}, false, false};
    case RAM_INACT_COEF: return {{"inact"}, false, true};
    default: return {{"gfinv"}, false, false};
  }
}

// Received segment whose payload the job reads in its data phase
uint32_t received_read(const pen::Prediction& pred, const Block& block, uint32_t skip = ~0u) {
  for (uint32_t v = 0; v < block.code->n; v++) {
    if (block.erased[v] || v == skip) continue;
    pen::Range payload{block.segment(v), block.T};
    for (const pen::Range& range : pred.data_reads)
      if (range.overlaps(payload)) return v;
  }
  throw TestAbort("test setup: the model reads no received segment");
}

uint32_t first_erased(const Block& block, uint32_t below) {
  for (uint32_t v = 0; v < below; v++)
    if (block.erased[v]) return v;
  throw TestAbort("test setup: no erased segment");
}

// Erasures that need inactivation and leave full rank, and the first variable
// inactivated, which is the lowest erased variable left by plain peeling
std::vector<uint8_t> inactivating_erasures(const pen::Code& code, Rng& rng, uint32_t& first) {
  for (int attempt = 0; attempt < 4000; attempt++) {
    std::vector<uint8_t> erased = random_erasures(code.n, 0.42, rng);
    pen::BinaryStructure s = pen::binary_structure(code, erased);
    if (s.inactivations == 0 || s.cap_inact || s.cap_erasures) continue;
    bool all = true;
    for (uint32_t v = 0; v < code.n; v++) all &= !erased[v] || s.state[v] == pen::VS_DETERMINED;
    if (!all) continue;
    for (first = 0; first < code.n; first++)
      if (erased[first] && s.iter_state[first] != pen::VS_DETERMINED) return erased;
  }
  throw TestAbort("test setup: no pattern with inactivation found");
}

void flip_case(Env& env, Host& host, Ram ram, int bits) {
  Checker& c = checker();
  bring_up(host);
  Blocks blocks;
  Flipper flipper(env);
  RamInfo info = ram_info(ram);
  int array = find_ram(info.path);
  static pen::Code code = make_code(SHAPE_IRA, 128, 64, 141);
  static pen::Code dense = make_code(SHAPE_TRIANGULAR, 200, 100, 61);
  const pen::Code& rs = case_code("rs_40_8_sys");
  const pen::Code& used = ram == RAM_INACT_COEF ? dense : ram == RAM_GFINV_MATRIX ? rs : code;
  host.load_profile(0, used, 0, 0);
  host.wait_all();

  // block and descriptor
  bool trailers = ram == RAM_PEEL_FAILED || ram == RAM_XENG_CRC;
  uint32_t first_inactive = 0;
  Block* block = nullptr;
  if (ram == RAM_GFINV_MATRIX) {
    // a source segment must be erased, or the job reads nothing
    std::vector<uint8_t> erased = random_count(rs.n, 5, env.rng);
    erased[env.rng.below(rs.k)] = 1;
    block = &rs_block(host, blocks, rs, 1024, 1024, false, erased);
  } else if (ram == RAM_INACT_COEF)
    block = &blocks.add(host, dense, 256, 256, false, inactivating_erasures(dense, env.rng, first_inactive));
  else
    block = &blocks.add(host, code, ram == RAM_PEEL_VAR_LATE ? 256 : 1024, trailers ? 1040 : 1024, trailers,
                        peelable_erasures(code, 20, env.rng));
  pen::Descriptor desc = host.coding(pen::OP_DECODE, 0, *block, 200);
  uint32_t victim = ~0u;
  if (ram == RAM_PEEL_FAILED) {
    pen::Model probe = host.model;
    victim = received_read(probe.predict(desc, host.next_seq, env.axi.memory), *block);
    uint64_t at = block->segment(victim) + block->T;
    env.axi.memory.write(at, static_cast<uint8_t>(env.axi.memory.read(at) ^ 0x5A));
    desc.retry_limit = 2;
  }
  pen::BinaryStructure s = used.kind == pen::KIND_BINARY ? pen::binary_structure(used, block->erased)
                                                         : pen::BinaryStructure();

  // the chosen word, from the specified layouts
  int word = 0;
  switch (ram) {
    case RAM_EDGE_COL: word = static_cast<int>(column_pointers(used)[first_erased(*block, used.n)]); break;
    case RAM_EDGE_ROW: word = static_cast<int>(row_pointers(used)[s.record_checks.at(0)]); break;
    case RAM_POINTER: word = static_cast<int>(first_erased(*block, used.n)); break;
    case RAM_PEEL_VAR:
    case RAM_PEEL_VAR_LATE: word = static_cast<int>(first_erased(*block, used.k)); break;
    case RAM_PEEL_CHK: {
      // check c is word c div 2 of bank c mod 2
      uint32_t check = s.record_checks.at(0);
      array = find_ram({"peel", "u_chk", "g_bank[" + std::to_string(check % 2) + "]"});
      word = static_cast<int>(check / 2);
      break;
    }
    case RAM_PEEL_REC: word = 0; break;
    case RAM_PEEL_FAILED: word = victim == 0 ? 1 : 0; break;
    case RAM_XENG_BUFFER: word = 0; break;
    case RAM_XENG_CRC: word = 0; break;
    case RAM_XENG_GATHER: word = 0; break;
    case RAM_AXI_REORDER: word = 0; break;
    case RAM_INACT_COEF: {
      int ordinal = 0;
      for (uint32_t v = 0; v < first_inactive; v++) ordinal += block->erased[v];
      word = ordinal;
      break;
    }
    default: {
      pen::RsStructure r = pen::rs_structure(used, block->erased);
      for (size_t t = 0; t < r.received.size(); t++) {
        bool nonzero = false;
        for (const auto& row : r.recovery) nonzero |= row[t] != 0;
        if (nonzero) {
          word = static_cast<int>(8 * r.received[t]);
          break;
        }
      }
      break;
    }
  }

  Job& job = host.post(desc, false, block);
  if (ram == RAM_XENG_CRC) word = static_cast<int>(received_read(job.pred, *block));
  c.note(std::string("flipping ") + std::to_string(bits) + " bits in word " + std::to_string(word) + " of " +
         pen_ram_name(array));
  pen::Range segments = block_range(*block);
  pen::Range bitmap = bitmap_range(job);
  auto data = std::make_shared<ReadCursor>(env);
  auto meta = std::make_shared<ReadCursor>(env);
  WordFlip& flip = flipper.add(array, word, bits, env.rng);
  switch (ram) {
    case RAM_EDGE_COL:
    case RAM_EDGE_ROW:
    case RAM_POINTER:
      break;
    case RAM_PEEL_CHK:
    case RAM_INACT_COEF:
      flip.sticky = true;
      flip.start = [meta, bitmap] { return meta->seen(bitmap); };
      flip.stop = [data, segments] { return data->seen(segments); };
      break;
    case RAM_XENG_GATHER: {
      // The bitmap beat is gathered too, so the flip ends with the first
      // write of the job, to a segment or to scratch, to keep the bitmap
      // out of it
      flip.sticky = true;
      flip.start = [data, segments] { return data->seen(segments); };
      pen::Range scratch = job.pred.scratch;
      flip.stop = [&env, &job, segments, scratch] {
        return write_outstanding(env, segments) || write_outstanding(env, scratch) || job.done;
      };
      break;
    }
    case RAM_XENG_BUFFER:
    case RAM_XENG_CRC:
    case RAM_AXI_REORDER:
      flip.sticky = true;
      flip.start = [data, segments] { return data->seen(segments); };
      flip.stop = [&job] { return job.done; };
      break;
    case RAM_PEEL_VAR_LATE: {
      // once every segment the job writes has had its write issued
      auto pending = std::make_shared<std::vector<uint32_t>>(job.pred.written);
      const Block* target = block;
      flip.start = [&env, pending, target] {
        for (const OutstandingWrite& write : env.axi.outstanding_writes())
          pending->erase(std::remove_if(pending->begin(), pending->end(),
                                        [&](uint32_t v) {
                                          return segment_range(*target, v).overlaps({write.addr, write.beats * 16ull});
                                        }),
                         pending->end());
        return pending->empty();
      };
      break;
    }
    default:
      flip.start = [data, segments] { return data->seen(segments); };
      break;
  }
  flipper.step();
  host.ring_doorbell();

  if (bits == 2) {
    if (info.unknown)
      expect_stopped_unknown(job, pen::OUT_ECC_ERROR);
    else
      expect_stopped(job, pen::OUT_ECC_ERROR);
    if (info.profile) host.model.invalidate_slot(0, false);
  }
  host.wait_all();
  env.run(16);

  std::string erased;
  for (uint32_t v = 0; v < used.n; v++)
    if (block->erased[v]) erased += " " + std::to_string(v);
  c.note("erased" + erased + ", " + std::to_string(host.segment_reads(*block)) + " segment reads");
  c.check(flip.applied > 0, "test setup: the flip was never applied");
  c.note("flip applied " + std::to_string(flip.applied) + " times");
  uint32_t corrected = env.apb_read(R_STAT_ECC_CE);
  uint32_t uncorrectable = env.apb_read(R_STAT_ECC_UE);
  uint32_t irq = env.apb_read(R_IRQ_STATUS);
  c.note("STAT_ECC_CE " + std::to_string(corrected) + ", STAT_ECC_UE " + std::to_string(uncorrectable));
  if (bits == 1) {
    c.check(corrected > 0, "STAT_ECC_CE did not count the corrected word");
    c.check(uncorrectable == 0, "STAT_ECC_UE counted a single-bit flip");
    c.check(irq & IRQ_ECC_CE, "IRQ_STATUS.ECC_CORRECTED not set");
  } else {
    c.check(uncorrectable > 0, "STAT_ECC_UE did not count the uncorrectable word");
    c.check(irq & IRQ_ECC_UE, "IRQ_STATUS.ECC_UNCORRECTED not set");
    uint32_t valid = (env.apb_read(R_STATUS) >> 4) & 1;
    if (info.profile)
      c.check(valid == 0, "profile slot still valid after an uncorrectable profile word");
    else
      c.check(valid == 1, "profile slot invalidated by an uncorrectable word outside the profile RAMs");
  }
}

}  // namespace

TB_TEST(flip1_edge_col) { (void)args; flip_case(env, host, RAM_EDGE_COL, 1); }
TB_TEST(flip2_edge_col) { (void)args; flip_case(env, host, RAM_EDGE_COL, 2); }
TB_TEST(flip1_edge_row) { (void)args; flip_case(env, host, RAM_EDGE_ROW, 1); }
TB_TEST(flip2_edge_row) { (void)args; flip_case(env, host, RAM_EDGE_ROW, 2); }
TB_TEST(flip1_pointer) { (void)args; flip_case(env, host, RAM_POINTER, 1); }
TB_TEST(flip2_pointer) { (void)args; flip_case(env, host, RAM_POINTER, 2); }
TB_TEST(flip1_peel_var) { (void)args; flip_case(env, host, RAM_PEEL_VAR, 1); }
TB_TEST(flip2_peel_var) { (void)args; flip_case(env, host, RAM_PEEL_VAR, 2); }
TB_TEST(flip1_peel_var_late) { (void)args; flip_case(env, host, RAM_PEEL_VAR_LATE, 1); }
TB_TEST(flip2_peel_var_late) { (void)args; flip_case(env, host, RAM_PEEL_VAR_LATE, 2); }
TB_TEST(flip1_peel_chk) { (void)args; flip_case(env, host, RAM_PEEL_CHK, 1); }
TB_TEST(flip2_peel_chk) { (void)args; flip_case(env, host, RAM_PEEL_CHK, 2); }
TB_TEST(flip1_peel_rec) { (void)args; flip_case(env, host, RAM_PEEL_REC, 1); }
TB_TEST(flip2_peel_rec) { (void)args; flip_case(env, host, RAM_PEEL_REC, 2); }
TB_TEST(flip1_peel_failed) { (void)args; flip_case(env, host, RAM_PEEL_FAILED, 1); }
TB_TEST(flip2_peel_failed) { (void)args; flip_case(env, host, RAM_PEEL_FAILED, 2); }
TB_TEST(flip1_xeng_buffer) { (void)args; flip_case(env, host, RAM_XENG_BUFFER, 1); }
TB_TEST(flip2_xeng_buffer) { (void)args; flip_case(env, host, RAM_XENG_BUFFER, 2); }
TB_TEST(flip1_xeng_crc) { (void)args; flip_case(env, host, RAM_XENG_CRC, 1); }
TB_TEST(flip2_xeng_crc) { (void)args; flip_case(env, host, RAM_XENG_CRC, 2); }
TB_TEST(flip1_xeng_gather) { (void)args; flip_case(env, host, RAM_XENG_GATHER, 1); }
TB_TEST(flip2_xeng_gather) { (void)args; flip_case(env, host, RAM_XENG_GATHER, 2); }
TB_TEST(flip1_axi_reorder) { (void)args; flip_case(env, host, RAM_AXI_REORDER, 1); }
TB_TEST(flip2_axi_reorder) { (void)args; flip_case(env, host, RAM_AXI_REORDER, 2); }
TB_TEST(flip1_inact_coef) { (void)args; flip_case(env, host, RAM_INACT_COEF, 1); }
TB_TEST(flip2_inact_coef) { (void)args; flip_case(env, host, RAM_INACT_COEF, 2); }
TB_TEST(flip1_gfinv_matrix) { (void)args; flip_case(env, host, RAM_GFINV_MATRIX, 1); }
TB_TEST(flip2_gfinv_matrix) { (void)args; flip_case(env, host, RAM_GFINV_MATRIX, 2); }

// ============================================================================
// Statistics after a known sequence of jobs
// ============================================================================

namespace {

// Fields the host does not compare come from the record, the rest from the
// model's prediction that the record was checked against
struct Tally {
  uint32_t jobs = 0, failed = 0, recovered = 0, unrecovered = 0, crc = 0;
  uint32_t source = 0, restored = 0, retries = 0, located = 0;
  uint32_t outcomes[STAT_OUTCOMES] = {};

  void add(const Job& job) {
    const pen::Record& record = job.expect;
    jobs++;
    failed += record.outcome != pen::OUT_COMPLETE && record.outcome != pen::OUT_PARTIAL;
    recovered += record.recovered + record.restored;
    unrecovered += record.unrecovered;
    crc += (job.ignore & pen::F_CRC_FAILURES) ? job.record.crc_failures : record.crc_failures;
    source += record.recovered;
    restored += record.restored;
    uint32_t attempts = (job.ignore & pen::F_ATTEMPTS) ? job.record.attempts : record.attempts;
    retries += attempts > 1 ? attempts - 1 : 0;
    located += (job.ignore & pen::F_LOCATED) ? job.record.located : record.located;
    if (record.outcome < STAT_OUTCOMES) outcomes[record.outcome]++;
  }
};

void compare_counters(Env& env, const Tally& tally, uint64_t bus_errors) {
  Checker& c = checker();
  struct Pair {
    Reg      reg;
    const char* name;
    uint64_t want;
  };
  const Pair pairs[] = {
      {R_STAT_JOBS, "STAT_JOBS", tally.jobs},
      {R_STAT_FAILED, "STAT_FAILED", tally.failed},
      {R_STAT_RECOVERED, "STAT_RECOVERED", tally.recovered},
      {R_STAT_UNRECOV, "STAT_UNRECOV", tally.unrecovered},
      {R_STAT_CRC_FAIL, "STAT_CRC_FAIL", tally.crc},
      {R_STAT_BUS_ERR, "STAT_BUS_ERR", bus_errors},
      {R_STAT_RECOV_SRC, "STAT_RECOV_SRC", tally.source},
      {R_STAT_RESTORED, "STAT_RESTORED", tally.restored},
      {R_STAT_RETRIES, "STAT_RETRIES", tally.retries},
      {R_STAT_LOCATED, "STAT_LOCATED", tally.located},
  };
  for (const Pair& pair : pairs) {
    uint32_t value = env.apb_read(pair.reg);
    c.check(value == pair.want, std::string(pair.name) + " is " + std::to_string(value) + ", the testbench counted " +
                                    std::to_string(pair.want));
  }
  for (uint32_t outcome = 0; outcome < STAT_OUTCOMES; outcome++) {
    uint32_t value = env.apb_read(stat_outcome(outcome));
    c.check(value == tally.outcomes[outcome], std::string("STAT_OUT_") + pen::outcome_name(static_cast<uint8_t>(outcome)) +
                                                  " is " + std::to_string(value) + ", the testbench counted " +
                                                  std::to_string(tally.outcomes[outcome]));
  }
}

// Only the given SEC-DED sources count, and the sums equal the totals
void check_sources(Env& env, uint32_t corrected_source, uint32_t uncorrectable_source) {
  Checker& c = checker();
  uint32_t corrected = 0, uncorrectable = 0;
  for (uint32_t source = 0; source < ECC_SOURCES; source++) {
    uint32_t ce = env.apb_read(stat_ecc_ce(source));
    uint32_t ue = env.apb_read(stat_ecc_ue(source));
    corrected += ce;
    uncorrectable += ue;
    c.check((ce > 0) == (source == corrected_source),
            "corrected words counted " + std::to_string(ce) + " times for SEC-DED source " + std::to_string(source));
    c.check((ue > 0) == (source == uncorrectable_source),
            "uncorrectable words counted " + std::to_string(ue) + " times for SEC-DED source " + std::to_string(source));
  }
  c.check(corrected == env.apb_read(R_STAT_ECC_CE), "STAT_ECC_CE is not the sum over the sources");
  c.check(uncorrectable == env.apb_read(R_STAT_ECC_UE), "STAT_ECC_UE is not the sum over the sources");
}

}  // namespace

TB_TEST(stats_sequence) {
  (void)args;
  Checker& c = checker();
  bring_up(host);
  Blocks blocks;
  Flipper flipper(env);
  static pen::Code code = make_code(SHAPE_TRIANGULAR, 64, 32, 51);
  const pen::Code& ira = small_ira();
  host.load_profile(0, code, 0, 0);
  host.load_profile(1, ira, 1000, 1000);
  host.wait_all();
  c.check(env.apb_read(R_STAT_ECC_CE) == 0 && env.apb_read(R_STAT_ECC_UE) == 0,
          "SEC-DED counters moved before any flip");

  // complete decodes, one restoring parity, and an encode
  Block& plain = blocks.add(host, code, 64, 64, false, peelable_erasures(code, 8, env.rng));
  expect_outcome(decode(host, 0, plain), pen::OUT_COMPLETE);
  std::vector<uint8_t> with_parity = peelable_erasures(code, 10, env.rng);
  Block& restore = blocks.add(host, code, 64, 80, true, with_parity);
  Job& restored = decode(host, 0, restore, true);
  c.check(restored.expect.restored > 0, "test setup: no parity segment restored");
  Block& parity = blocks.add(host, ira, 128, 128, false, parity_erased(ira));
  expect_outcome(encode(host, 1, parity), pen::OUT_COMPLETE);

  // a pattern that stops peeling
  for (int attempt = 0; attempt < 2000; attempt++) {
    std::vector<uint8_t> erased = random_erasures(code.n, 0.55, env.rng);
    pen::BinaryStructure s = pen::binary_structure(code, erased);
    if (s.ml_state != s.iter_state || s.inactivations || s.cap_erasures) continue;
    bool some = false;
    for (uint32_t v = 0; v < code.k; v++) some |= s.state[v] == pen::VS_UNKNOWN;
    if (!some) continue;
    Block& stopped = blocks.add(host, code, 32, 32, false, erased);
    expect_outcome(decode(host, 0, stopped), pen::OUT_PARTIAL);
    break;
  }
  host.wait_all();

  // CRC failures with one retry and with none
  for (int retries = 1; retries >= 0; retries--) {
    Block& block = blocks.add(host, code, 64, 80, true, peelable_erasures(code, 6, env.rng));
    pen::Descriptor desc = host.coding(pen::OP_DECODE, 0, block, 100);
    desc.retry_limit = static_cast<uint8_t>(retries);
    pen::Model probe = host.model;
    uint32_t victim = received_read(probe.predict(desc, host.next_seq, env.axi.memory), block);
    uint64_t at = block.segment(victim) + block.T;
    env.axi.memory.write(at, static_cast<uint8_t>(env.axi.memory.read(at) ^ 0x5A));
    Job& job = host.post(desc, true, &block);
    expect_outcome(job, retries ? pen::OUT_COMPLETE : pen::OUT_CRC_ERROR);
    host.wait_all();
  }

  // a read error and a bitmap write error
  Block& read_fail = blocks.add(host, code, 64, 64, false, peelable_erasures(code, 6, env.rng));
  pen::Descriptor read_desc = host.coding(pen::OP_DECODE, 0, read_fail, 100);
  pen::Model probe = host.model;
  uint32_t victim = received_read(probe.predict(read_desc, host.next_seq, env.axi.memory), read_fail);
  ErrorRule read_rule;
  read_rule.range = {read_fail.segment(victim), 16};
  read_rule.count = 1;
  env.axi.errors.push_back(read_rule);
  host.faults.read_errors = {read_rule.range};
  expect_outcome(host.post(read_desc, true, &read_fail), pen::OUT_BUS_ERROR);
  host.faults = {};
  host.wait_all();
  Block& write_fail = blocks.add(host, code, 64, 64, false, peelable_erasures(code, 6, env.rng));
  pen::Descriptor write_desc = host.coding(pen::OP_DECODE, 0, write_fail, 100);
  ErrorRule write_rule;
  write_rule.write = true;
  write_rule.range = {write_desc.unrec_addr, 16};
  write_rule.count = 1;
  env.axi.errors.push_back(write_rule);
  host.faults.write_errors = {write_rule.range};
  Job& write_job = host.post(write_desc, true, &write_fail);
  expect_outcome(write_job, pen::OUT_BUS_ERROR);
  write_job.check_bitmap = false;
  host.faults = {};
  host.wait_all();

  // descriptor and profile rejections
  pen::Descriptor bad = host.coding(pen::OP_DECODE, 0, plain, 40);
  bad.seg_size = 72;
  expect_outcome(host.post(bad, true, &plain), pen::OUT_BAD_DESCRIPTOR);
  Block& orphan = blocks.add(host, code, 32, 32, false, peelable_erasures(code, 3, env.rng));
  expect_outcome(decode(host, 3, orphan), pen::OUT_PROFILE_INVALID);
  host.wait_all();

  // a corrected profile word, then an uncorrectable variable state word
  Block& corrected = blocks.add(host, code, 64, 64, false, peelable_erasures(code, 8, env.rng));
  int col_ram = find_ram({"codemem", "col_ram"});
  flipper.add(col_ram, static_cast<int>(column_pointers(code)[first_erased(corrected, code.n)]), 1, env.rng);
  flipper.step();
  expect_outcome(decode(host, 0, corrected), pen::OUT_COMPLETE);
  host.wait_all();
  Block& broken = blocks.add(host, code, 1024, 1024, false, peelable_erasures(code, 8, env.rng));
  Job& failing = decode(host, 0, broken, false, -1, false);
  auto cursor = std::make_shared<ReadCursor>(env);
  pen::Range segments = block_range(broken);
  WordFlip& flip = flipper.add(find_ram({"peel", "u_var"}), static_cast<int>(first_erased(broken, code.k)), 2, env.rng);
  flip.start = [cursor, segments] { return cursor->seen(segments); };
  host.ring_doorbell();
  expect_stopped(failing, pen::OUT_ECC_ERROR);
  host.wait_all();

  // an ABORT of a queued job
  Block& first = blocks.add(host, code, 1024, 1024, false, peelable_erasures(code, 8, env.rng));
  Block& second = blocks.add(host, code, 64, 64, false, peelable_erasures(code, 8, env.rng));
  decode(host, 0, first, false, -1, false);
  Job& target = decode(host, 0, second, false, -1, false);
  post_abort(host, target);
  target.expect = target.pred.record_aborted_queued;
  target.pred.has_bitmap = false;
  target.pred.writes_required = false;
  host.wait_all();
  env.run(16);

  // every counter against the testbench's own count
  Tally tally;
  for (const Job& job : host.jobs) tally.add(job);
  c.note(std::to_string(tally.jobs) + " records, " + std::to_string(tally.failed) + " failed, " +
         std::to_string(env.axi.error_responses) + " error responses");
  compare_counters(env, tally, env.axi.error_responses);
  c.check(env.apb_read(R_STAT_ECC_CE) > 0, "STAT_ECC_CE did not count the corrected profile word");
  c.check(env.apb_read(R_STAT_ECC_UE) > 0, "STAT_ECC_UE did not count the uncorrectable word");
  check_sources(env, 1, 2);

  // any write clears a counter, whatever its data and strobes
  for (const RegInfo& reg : register_table()) {
    if (reg.access != ACC_WC) continue;
    uint8_t strobes = static_cast<uint8_t>(env.rng.below(16));
    c.check(!env.apb_write(reg.offset, static_cast<uint32_t>(env.rng.next()), strobes),
            std::string(reg.name) + " write refused");
    uint32_t value = env.apb_read(reg.offset);
    c.check(value == 0, std::string(reg.name) + " is " + hex(value) + " after a write with strobes " + hex(strobes));
  }

  // counting resumes from zero
  size_t before = host.jobs.size();
  Block& last = blocks.add(host, code, 64, 64, false, peelable_erasures(code, 8, env.rng));
  expect_outcome(decode(host, 0, last), pen::OUT_COMPLETE);
  host.wait_all();
  env.run(16);
  Tally after;
  for (size_t i = before; i < host.jobs.size(); i++) after.add(host.jobs[i]);
  compare_counters(env, after, 0);
}

// ============================================================================
// Descriptor fetch beside a data phase
// ============================================================================

namespace {

// Free read IDs are granted round-robin, so a fetch posted while the data
// phase holds 16 reads must be issued within a few read latencies
void fetch_beside_data(Env& env, Host& host, bool warm) {
  bring_up(host);
  Blocks blocks;
  const pen::Code& code = ctl_code();
  host.load_profile(0, code, 0, 0);
  host.wait_all();

  // past the CRC state clear pass that follows reset
  if (warm) env.run(17000);
  Block& block = blocks.add(host, code, 1024, 1040, true, peelable_erasures(code, 50, env.rng));
  Job& running = decode(host, 0, block);
  ReadCursor data(env);
  wait_until(env, host, [&] { return data.seen(block_range(block)) && env.axi.reads_outstanding() == 16; }, 2000000,
             "16 reads in flight");
  Block& next = blocks.add(host, small_ldpc(), 64, 64, false, peelable_erasures(small_ldpc(), 4, env.rng));
  ReadCursor fetch(env);
  host.load_profile(1, small_ldpc(), 10000, 5000);
  Job& queued = decode(host, 1, next);
  uint64_t bound = 4 * env.axi.config.read_latency;
  pen::Range entry{host.sq_base + static_cast<uint64_t>(queued.seq % (1u << host.sq_log2)) * pen::DESC_BYTES,
                   pen::DESC_BYTES};
  wait_until(env, host, [&] { return fetch.seen(entry) || running.done; }, 4000000, "the descriptor read");
  uint64_t delay = fetch_cycle(env, host, queued) - queued.post_cycle;
  checker().note("descriptor read issued " + std::to_string(delay) + " cycles after the doorbell");
  checker().check(!running.done && delay <= bound,
                  "descriptor read issued " + std::to_string(delay) + " cycles after the doorbell, more than " +
                      std::to_string(bound) + " while the data phase ran");
  host.wait_all();
}

}  // namespace

TB_TEST(fetch_during_data) { (void)args; fetch_beside_data(env, host, false); }
TB_TEST(fetch_during_data_warm) { (void)args; fetch_beside_data(env, host, true); }

}  // namespace tb
