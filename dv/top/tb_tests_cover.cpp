// ============================================================================
// tb_tests_cover.cpp : directed tests of job phases met by a ring error
// ============================================================================

#include <algorithm>
#include <functional>
#include <string>
#include <vector>

#include "tb_tests.h"

namespace tb {

namespace {

// Recovery of the rules of the interface specification, section 7
void recover_from_ring_error(Env& env, Host& host, uint32_t entry) {
  host.enable(false);
  wait_until(env, host, [&] { return (env.apb_read(R_STATUS) & STATUS_IDLE) != 0; }, 400000, "idle");
  host.enable(true);
  env.apb_write(R_IRQ_STATUS, IRQ_RING_ERROR);
  checker().check((env.apb_read(R_STATUS) & STATUS_RING_ERROR) == 0,
                  "RING_ERROR not cleared by disable and enable");
  host.forget_entry(entry);
}

// True while a write to [start, end) is outstanding at the memory model
bool writing_to(Env& env, uint64_t start, uint64_t end) {
  for (const OutstandingWrite& write : env.axi.outstanding_writes())
    if (write.addr < end && write.addr + 16ull * write.beats > start) return true;
  return false;
}

// True once the job's erasure bitmap has been read
bool bitmap_read(Env& env, const Job& job) {
  for (const ReadLog& read : env.axi.reads)
    if (read.addr == job.desc.erasure_addr) return true;
  return false;
}

// Point of a coding job at which the ring error is made to arrive
enum HaltPoint { AT_STRUCTURE, AT_DATA };

// A reload of slot 1 is posted ahead of the coding job under test, with an
// error rule on its record, and runs beside it. Once the reload's record
// write is issued, every write response is held, so the record waits while
// the job under test runs its structure phase and its data phase reads. At the chosen point the responses are let
// go, the record write fails, and the engine halts with the job in progress.
// The job is discarded without a record, every write it made is judged as
// usual, and a fresh job completes after recovery.
void halt_rounds(Env& env, Host& host, uint32_t slot,
                 const std::function<Block&()>& make, const std::vector<HaltPoint>& points) {
  Checker& c = checker();
  host.load_profile(1, small_ldpc(), 40000, 20000);
  host.wait_all();

  int discarded = 0;
  for (HaltPoint point : points) {
    Block& block = make();
    const uint32_t entry = host.records_seen % host.cq_entries();
    const uint64_t record = host.cq_base + entry * pen::RECORD_BYTES;
    ErrorRule rule;
    rule.write = true;
    rule.range = {record, 16};
    rule.count = 1;
    env.axi.errors.push_back(rule);

    Job& first = host.load_profile(1, small_ldpc(), 40000, 20000, false);
    Job& job = decode(host, slot, block, false, -1, false);
    host.ring_doorbell();
    wait_until(env, host, [&] { return writing_to(env, record, record + 16); }, 400000, "the record write");
    const double b_valid = env.axi.config.b_valid;
    env.axi.config.b_valid = 0.0;

    if (point == AT_STRUCTURE) {
      wait_until(env, host, [&] { return bitmap_read(env, job); }, 400000, "the erasure bitmap read");
      env.run(300);
    } else {
      wait_until(env, host, [&] { return host.segment_reads(block) >= 20; }, 4000000, "the data phase");
    }
    const uint64_t reads = host.segment_reads(block);
    c.check(!job.done, "the job under test completed while responses were held");
    c.check((env.apb_read(R_STATUS) & STATUS_RING_ERROR) == 0, "STATUS.RING_ERROR set while responses were held");
    env.axi.config.b_valid = b_valid;
    c.note("ring error " + std::to_string(reads) + " segment reads into the job under test");
    first.discarded = true;
    job.discarded = true;
    env.run(500);
    c.check((env.apb_read(R_STATUS) & STATUS_RING_ERROR) != 0, "STATUS.RING_ERROR not set after a record write error");
    c.check((env.apb_read(R_IRQ_STATUS) & IRQ_RING_ERROR) != 0, "IRQ_STATUS.RING_ERROR not set");
    c.check((env.apb_read(R_CQ_HEAD) & 0xFFF) == entry, "CQ_HEAD moved past the failed record");
    recover_from_ring_error(env, host, entry);
    c.check(!job.done, "the job in progress at the ring error wrote a record");
    discarded += !job.done;
    env.axi.errors.clear();

    Block& next = make();
    Job& after = decode(host, slot, next);
    expect_outcome(after, pen::OUT_COMPLETE);
    host.wait_all();
    c.check(after.seq == job.seq + 1, "sequence numbers not consecutive across the ring error");
  }
  c.check(discarded == static_cast<int>(points.size()), "a job in progress was not discarded");
}

// RS codeword: parity from the model's recovery matrix with every parity
// segment erased, checked against every row of the table
Block& add_rs_block(Blocks& blocks, Host& host, const pen::Code& code, uint32_t T,
                    const std::vector<uint8_t>& erased) {
  blocks.list.emplace_back();
  Block& block = blocks.list.back();
  block.code = &code;
  block.T = T;
  block.stride = T;
  block.trailers = false;
  block.erased = erased;
  block.base = host.alloc.take(static_cast<uint64_t>(code.n) * T + 4096);
  block.data.assign(code.n, std::vector<uint8_t>(T, 0));
  for (uint32_t v = 0; v < code.k; v++)
    for (auto& byte : block.data[v]) byte = static_cast<uint8_t>(host.env.rng.next());
  std::vector<uint8_t> parity(code.n, 0);
  for (uint32_t v = code.k; v < code.n; v++) parity[v] = 1;
  pen::RsStructure enc = pen::rs_structure(code, parity);
  if (!enc.determined) throw TestAbort("test setup: RS parity not determined");
  for (size_t e = 0; e < enc.erased.size(); e++)
    for (size_t r = 0; r < enc.received.size(); r++) {
      const uint8_t f = enc.recovery[e][r];
      if (!f) continue;
      for (uint32_t b = 0; b < T; b++) block.data[enc.erased[e]][b] ^= pen::gf_mul(f, block.data[enc.received[r]][b]);
    }
  for (uint32_t i = 0; i < code.n - code.k; i++)
    for (uint32_t b = 0; b < T; b++) {
      uint8_t sum = 0;
      for (uint32_t j = 0; j < code.n; j++) sum ^= pen::gf_mul(code.h[i][j], block.data[j][b]);
      if (sum) throw TestAbort("test setup: RS codeword fails row " + std::to_string(i) + " of its table");
    }
  write_block(block, host.env.axi.memory, host.env.rng);
  return block;
}

}  // namespace

// Ring errors in the structure phase and the data phase of a binary DECODE
// with trailers
TB_TEST(halt_in_phase) {
  (void)args;
  bring_up(host);
  Blocks blocks;
  static pen::Code code = make_code(SHAPE_IRA, 256, 128, 93);
  host.load_profile(0, code, 0, 0);
  host.wait_all();
  halt_rounds(env, host, 0,
              [&]() -> Block& {
                return blocks.add(host, code, 1024, 1040, true, peelable_erasures(code, 40, env.rng));
              },
              {AT_STRUCTURE, AT_DATA});
}

// Ring errors in the RS inversion and in the data phase of an RS (255, 223)
// DECODE
TB_TEST(halt_in_phase_rs) {
  (void)args;
  bring_up(host);
  Blocks blocks;
  const pen::Code& code = case_code("rs_255_223_sys");
  host.load_profile(0, code, 0, 0);
  host.wait_all();
  halt_rounds(env, host, 0,
              [&]() -> Block& {
                std::vector<uint8_t> erased(code.n, 0);
                for (uint32_t count = 0; count < 32;) {
                  const uint32_t v = env.rng.below(code.n);
                  if (!erased[v]) {
                    erased[v] = 1;
                    ++count;
                  }
                }
                return add_rs_block(blocks, host, code, 256, erased);
              },
              {AT_STRUCTURE, AT_DATA});
}

// SLVERR on a profile image read and on an erasure bitmap read: the load
// completes with BUS_ERROR and leaves its slot invalid, the DECODE with
// BUS_ERROR and every bitmap bit set, and the next jobs run
TB_TEST(read_error_image_bitmap) {
  (void)args;
  Checker& c = checker();
  bring_up(host);
  Blocks blocks;
  host.load_profile(0, small_ldpc(), 0, 0);
  host.wait_all();

  // the model takes every read of this one load as failing, the memory
  // model fails its image read alone
  host.faults.read_errors = {{0, 1ull << 40}};
  Job& load = host.load_profile(1, small_ldpc(), 10000, 5000, false);
  host.faults = {};
  ErrorRule image;
  image.range = load.pred.meta_reads.at(0);
  image.count = 1;
  env.axi.errors.push_back(image);
  host.ring_doorbell();
  expect_outcome(load, pen::OUT_BUS_ERROR);
  host.wait_all();
  c.check(env.axi.errors.back().injected == 1, "the image read error was not injected");
  c.check(((env.apb_read(R_STATUS) >> 5) & 1) == 0, "slot 1 valid after a failed load");
  env.axi.errors.clear();

  Block& block = blocks.add(host, small_ldpc(), 64, 64, false, peelable_erasures(small_ldpc(), 6, env.rng));
  pen::Descriptor desc = host.coding(pen::OP_DECODE, 0, block, 40);
  host.faults.read_errors = {{desc.erasure_addr, 16}};
  ErrorRule bitmap;
  bitmap.range = {desc.erasure_addr, 16};
  bitmap.resp = 3;
  bitmap.count = 1;
  env.axi.errors.push_back(bitmap);
  Job& job = host.post(desc, true, &block);
  host.faults = {};
  expect_outcome(job, pen::OUT_BUS_ERROR);
  host.wait_all();
  c.check(env.axi.errors.back().injected == 1, "the erasure bitmap read error was not injected");
  c.check(host.segment_reads(block) == 0, "segments read after an erasure bitmap read error");
  env.axi.errors.clear();

  host.load_profile(1, small_ldpc(), 10000, 5000);
  Block& next = blocks.add(host, small_ldpc(), 64, 64, false, peelable_erasures(small_ldpc(), 6, env.rng));
  expect_outcome(decode(host, 1, next), pen::OUT_COMPLETE);
  host.wait_all();
}

}  // namespace tb
