// ============================================================================
// tb_tests_rs.cpp : Reed-Solomon decoding and encoding
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <filesystem>
#include <fstream>

#include "tb_ctl.h"

namespace tb {

// ============================================================================
// Reads of the block
// ============================================================================

// Each beat of a received segment is read at most once an attempt, and a
// segment with a non-zero coefficient for a computed target is read whole
void check_rs_reads(Env& env, const Job& job, const Block& block, uint32_t attempts) {
  Checker& c = checker();
  const pen::Code& code = *block.code;
  std::string who = "job " + std::to_string(job.seq);
  uint64_t beats = block.bytes() / 16;
  std::vector<uint32_t> count(beats, 0);
  for (const ReadLog& read : env.axi.reads)
    for (uint32_t b = 0; b < read.beats; b++) {
      uint64_t addr = read.addr + 16ull * b;
      if (addr >= block.base && addr < block.base + block.bytes()) count[(addr - block.base) / 16]++;
    }

  // Needed segments of the first attempt, and of the last one after a CRC retry
  std::vector<uint8_t> must(code.n, 0), may(code.n, 0);
  std::vector<uint8_t> last(code.n, 0);
  for (uint32_t v : job.pred.erased) last[v] = 1;
  const std::vector<uint8_t>* sets[] = {&block.erased, &last};

  // A DECODE that requests no erased segment has no data phase and reads nothing
  bool want_parity = job.desc.opcode == pen::OP_ENCODE || job.desc.restore_parity;
  bool requested = false;
  for (uint32_t v = 0; v < code.n; v++) requested |= block.erased[v] && (v < code.k || want_parity);
  for (const std::vector<uint8_t>* erased : sets) {
    if (!requested) break;
    if (erased == &last && attempts == 1) break;
    pen::RsStructure s = pen::rs_structure(code, *erased);
    if (s.erased.empty() || !s.determined) continue;
    std::vector<uint32_t> written = expected_written(block, job.desc, *erased);
    for (size_t t = 0; t < s.erased.size(); t++) {
      bool computed = block.trailers || std::binary_search(written.begin(), written.end(), s.erased[t]);
      for (size_t j = 0; j < s.received.size(); j++) {
        if (!s.recovery[t][j]) continue;
        may[s.received[j]] = 1;
        if (computed && erased == &block.erased) must[s.received[j]] = 1;
      }
    }
  }

  bool clean = job.expect.outcome == pen::OUT_COMPLETE || job.expect.outcome == pen::OUT_PARTIAL;
  uint32_t span = block.T / 16 + (block.trailers ? 1 : 0);
  uint32_t stride = block.stride / 16;
  uint32_t faults = 0;
  for (uint32_t v = 0; v < code.n; v++) {
    uint32_t lowest = ~0u, highest = 0;
    bool outside = false;
    for (uint32_t b = 0; b < stride; b++) {
      uint32_t n = count[static_cast<uint64_t>(v) * stride + b];
      if (b >= span) {
        outside |= n > 0;
        continue;
      }
      lowest = std::min(lowest, n);
      highest = std::max(highest, n);
    }
    std::string why;
    if (outside)
      why = "was read outside its payload and trailer";
    else if (highest > attempts)
      why = "has a beat read " + std::to_string(highest) + " times";
    else if (!may[v] && highest)
      why = block.erased[v] ? "is erased and was read" : "was read, though no target needs it";
    else if (clean && must[v] && !lowest)
      why = "was not read whole";
    else if (clean && attempts == 1 && highest && !lowest)
      why = "was read in part";
    if (!why.empty() && faults++ < 4) c.fail(who + ": segment " + std::to_string(v) + " " + why);
  }
}

namespace {

// ============================================================================
// Codewords
// ============================================================================

const pen::Code& rs_code(const std::string& shape, const std::string& form) {
  return case_code("rs_" + shape + "_" + form);
}

// Parity from the model's recovery matrix with every parity segment erased,
// then every check of the table verified on the whole block
Block& add_rs(Blocks& blocks, Host& host, const pen::Code& code, uint32_t T, uint32_t stride, bool trailers,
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

  std::vector<uint8_t> parity(code.n, 0);
  for (uint32_t v = code.k; v < code.n; v++) parity[v] = 1;
  pen::RsStructure enc = pen::rs_structure(code, parity);
  if (!enc.determined) throw TestAbort("test setup: RS parity not determined");
  for (size_t e = 0; e < enc.erased.size(); e++)
    for (size_t r = 0; r < enc.received.size(); r++) {
      uint8_t f = enc.recovery[e][r];
      if (!f) continue;
      const std::vector<uint8_t>& src = block.data[enc.received[r]];
      std::vector<uint8_t>& dst = block.data[enc.erased[e]];
      for (uint32_t b = 0; b < T; b++) dst[b] ^= pen::gf_mul(f, src[b]);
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

enum Placement { AMONG_PARITY, AMONG_SOURCES, MIXED };

const char* placement_name(Placement placement) {
  return placement == AMONG_PARITY ? "parity" : placement == AMONG_SOURCES ? "sources" : "mixed";
}

// Erasures only among parity, only among sources, or in both when the count allows
std::vector<uint8_t> rs_erasures(const pen::Code& code, uint32_t count, Placement& placement, Rng& rng) {
  uint32_t r = code.n - code.k;
  if (placement == AMONG_PARITY && count > r) placement = MIXED;
  if (placement == AMONG_SOURCES && count > code.k) placement = MIXED;
  if (placement == MIXED && count < 2) placement = AMONG_SOURCES;
  std::vector<uint8_t> erased(code.n, 0);
  auto pick = [&](uint32_t lo, uint32_t hi) {
    for (;;) {
      uint32_t v = lo + rng.below(hi - lo);
      if (!erased[v]) {
        erased[v] = 1;
        return;
      }
    }
  };
  if (placement == AMONG_PARITY) {
    for (uint32_t i = 0; i < count; i++) pick(code.k, code.n);
  } else if (placement == AMONG_SOURCES) {
    for (uint32_t i = 0; i < count; i++) pick(0, code.k);
  } else {
    uint32_t lowest = count > code.k ? count - code.k : 1u;
    uint32_t in_parity = std::min(std::max(count / 2, lowest), std::min(r, count - 1));
    pick(0, code.k);
    for (uint32_t i = 0; i < in_parity; i++) pick(code.k, code.n);
    for (uint32_t i = in_parity + 1; i < count; i++) pick(0, code.k);
  }
  return erased;
}

// ============================================================================
// Model results for reedsolo
// ============================================================================

// Four byte columns a job, received bytes with the erased ones zero and the
// model's full codeword, in the format of dv/check/check_reedsolo.py
class RsDump {
 public:
  explicit RsDump(const TestArgs& args) {
    auto it = args.plusargs.find("dump");
    if (it == args.plusargs.end()) {
      checker().note("no +dump folder given, the model's RS results are not dumped for reedsolo");
      return;
    }
    std::filesystem::create_directories(it->second);
    out_.open(it->second + "/rs_cases.txt");
    if (!out_) throw TestAbort("cannot write " + it->second + "/rs_cases.txt");
  }

  void add(const std::string& name, const Job& job, const Block& block) {
    const pen::Code& code = *block.code;
    std::vector<uint8_t> erased(code.n, 0);
    for (uint32_t v : job.pred.erased) erased[v] = 1;
    pen::RsStructure s = pen::rs_structure(code, erased);
    std::vector<int32_t> target(code.n, -1);
    for (size_t t = 0; t < s.erased.size(); t++) target[s.erased[t]] = static_cast<int32_t>(t);

    std::vector<uint32_t> columns = {0, 1, block.T / 2, block.T - 1};
    std::vector<std::vector<uint8_t>> received(columns.size(), std::vector<uint8_t>(code.n, 0));
    std::vector<std::vector<uint8_t>> model = received;
    for (size_t col = 0; col < columns.size(); col++) {
      for (uint32_t v = 0; v < code.n; v++) received[col][v] = erased[v] ? 0 : block.data[v][columns[col]];
      model[col] = received[col];
      if (!s.determined) continue;
      for (size_t t = 0; t < s.erased.size(); t++) {
        uint8_t sum = 0;
        for (size_t j = 0; j < s.received.size(); j++)
          sum ^= pen::gf_mul(s.recovery[t][j], received[col][s.received[j]]);
        model[col][s.erased[t]] = sum;
      }
    }

    // The predicted writes are the values dumped here
    for (const pen::WriteChunk& chunk : job.pred.writes) {
      if (chunk.kind != pen::W_PAYLOAD) continue;
      for (size_t col = 0; col < columns.size(); col++)
        if (target[chunk.segment] < 0 || chunk.bytes[columns[col]] != model[col][chunk.segment]) {
          checker().fail("job " + std::to_string(job.seq) + ": predicted segment " + std::to_string(chunk.segment) +
                         " differs from the model's recovery matrix");
          break;
        }
    }
    if (!out_) return;

    out_ << "case " << name << " " << code.n << " " << code.k << "\nerased";
    for (uint32_t v : s.erased) out_ << " " << v;
    out_ << "\nstatus " << (s.determined ? "complete" : "partial") << "\n";
    for (size_t col = 0; col < columns.size(); col++) {
      out_ << "received";
      for (uint8_t x : received[col]) out_ << " " << unsigned(x);
      out_ << "\nmodel";
      for (uint8_t x : model[col]) out_ << " " << unsigned(x);
      out_ << "\n";
    }
    out_ << "end\n";
    out_.flush();
  }

 private:
  std::ofstream out_;
};

struct Tracked {
  std::string name;
  Job* job;
  const Block* block;
  std::vector<uint8_t> before;
};

void check_tracked(Env& env, const std::deque<Tracked>& tracked) {
  for (const Tracked& t : tracked) {
    check_recovered_set(env, *t.job, *t.block, t.before);
    check_rs_reads(env, *t.job, *t.block);
  }
}

// ============================================================================
// Erasure counts from 0 to n - k + 1
// ============================================================================

void rs_sweep(Env& env, Host& host, const TestArgs& args, const std::string& shape, uint32_t T) {
  noisy_memory(env);
  bring_up(host);
  RsDump dump(args);
  Blocks blocks;
  const pen::Code& root = rs_code(shape, "root");
  const pen::Code& sys = rs_code(shape, "sys");
  host.load_profile(0, root, 0, 0);
  host.load_profile(1, sys, 8192, 0);
  host.wait_all();

  uint32_t r = root.n - root.k;
  std::deque<Tracked> tracked;
  for (uint32_t e = 0; e <= r + 1; e++) {
    bool systematic = e % 2;
    bool trailers = (e / 2) % 2;
    bool restore = e % 4 == 3 || e == r + 1;
    Placement placement = static_cast<Placement>(e % 3);
    const pen::Code& code = systematic ? sys : root;
    std::vector<uint8_t> erased = rs_erasures(code, e, placement, env.rng);
    Block& block = add_rs(blocks, host, code, T, T + 32, trailers, erased);
    std::vector<uint8_t> before = block_image(env, block);
    Job& job = decode(host, systematic, block, restore);
    std::string name = "rs_" + shape + "_e" + std::to_string(e) + "_" + placement_name(placement);
    expect_outcome(job, e <= r ? pen::OUT_COMPLETE : pen::OUT_PARTIAL);
    if (e > r) {
      uint32_t sources = static_cast<uint32_t>(std::count(erased.begin(), erased.begin() + code.k, 1));
      checker().check(job.expect.unrecovered == sources && job.expect.recovered == 0 && job.expect.restored == 0,
                      "test setup: model does not list every erased source");
    }
    dump.add(name, job, block);
    tracked.push_back({name, &job, &block, before});
    if (host.jobs.size() - host.records_seen >= 12) host.wait_all(8000000);
  }
  host.wait_all(8000000);
  check_tracked(env, tracked);
  for (const Tracked& t : tracked) {
    uint32_t e = static_cast<uint32_t>(std::count(t.block->erased.begin(), t.block->erased.end(), 1));
    if ((e == 0 || e > r) && host.segment_reads(*t.block))
      checker().fail(t.name + ": " + std::to_string(host.segment_reads(*t.block)) + " reads of the block");
  }
}

}  // namespace

TB_TEST(rs_15_11) { rs_sweep(env, host, args, "15_11", 272); }
TB_TEST(rs_64_56) { rs_sweep(env, host, args, "64_56", 272); }
TB_TEST(rs_40_8) { rs_sweep(env, host, args, "40_8", 272); }
TB_TEST(rs_255_223) { rs_sweep(env, host, args, "255_223", 32); }

// ============================================================================
// Encode
// ============================================================================

TB_TEST(rs_encode) {
  noisy_memory(env);
  bring_up(host);
  RsDump dump(args);
  Blocks blocks;
  std::deque<Tracked> tracked;
  uint32_t edge = 0;
  int slot = 0;
  for (const char* shape : {"15_11", "64_56", "40_8", "255_223"})
    for (const char* form : {"root", "sys"}) {
      const pen::Code& code = rs_code(shape, form);
      host.load_profile(static_cast<uint32_t>(slot % 4), code, edge, 0);
      edge += code.edge_words();
      bool trailers = slot % 2 == 0;
      std::vector<uint8_t> erased(code.n, 0);
      for (uint32_t v = code.k; v < code.n; v++) erased[v] = 1;
      Block& block = add_rs(blocks, host, code, 64, trailers ? 96 : 64, trailers, erased);
      std::vector<uint8_t> before = block_image(env, block);
      Job& job = encode(host, static_cast<uint32_t>(slot % 4), block);
      expect_outcome(job, pen::OUT_COMPLETE);
      std::string name = std::string("rs_encode_") + shape + "_" + form;
      dump.add(name, job, block);
      tracked.push_back({name, &job, &block, before});
      slot++;
      if (slot % 4 == 0) host.wait_all(8000000);
    }
  host.wait_all(8000000);
  check_tracked(env, tracked);
}

// ============================================================================
// CRC failure, bus error and reset
// ============================================================================

TB_TEST(rs_crc_last_read) {
  bring_up(host);
  RsDump dump(args);
  Blocks blocks;
  const pen::Code& code = rs_code("64_56", "sys");
  host.load_profile(0, code, 0, 0);
  Placement placement = MIXED;
  std::vector<uint8_t> erased = rs_erasures(code, 5, placement, env.rng);
  Block& clean = add_rs(blocks, host, code, 512, 528, true, erased);
  Job& first = decode(host, 0, clean);
  expect_outcome(first, pen::OUT_COMPLETE);
  dump.add("rs_crc_clean", first, clean);
  host.wait_all();
  check_rs_reads(env, first, clean);

  // Received segment whose trailer was read last
  int64_t victim = -1;
  for (auto it = env.axi.reads.rbegin(); it != env.axi.reads.rend() && victim < 0; ++it) {
    if (it->addr < clean.base || it->addr >= clean.base + clean.bytes()) continue;
    uint64_t end = it->addr + it->beats * 16ull;
    for (uint32_t v = 0; v < code.n; v++) {
      uint64_t trailer = clean.segment(v) + clean.T;
      if (!clean.erased[v] && trailer >= it->addr && trailer < end) {
        victim = v;
        break;
      }
    }
  }
  if (victim < 0) throw TestAbort("no trailer read seen in the clean run");
  checker().note("segment " + std::to_string(victim) + " had the last trailer read");

  std::deque<Tracked> tracked;
  for (int retry = 1; retry >= 0; retry--) {
    Block& bad = add_rs(blocks, host, code, 512, 528, true, erased);
    uint64_t at = bad.segment(static_cast<uint32_t>(victim)) + bad.T;
    env.axi.memory.write(at, static_cast<uint8_t>(env.axi.memory.read(at) ^ 0x5A));
    std::vector<uint8_t> before = block_image(env, bad);
    pen::Descriptor desc = host.coding(pen::OP_DECODE, 0, bad, 64);
    desc.retry_limit = static_cast<uint8_t>(retry);
    Job& job = host.post(desc, true, &bad);
    expect_outcome(job, retry ? pen::OUT_COMPLETE : pen::OUT_CRC_ERROR);
    checker().check(job.expect.crc_failures == 1 && job.expect.attempts == retry + 1,
                    "test setup: model predicts " + std::to_string(job.expect.attempts) + " attempts");
    std::string name = "rs_crc_retry" + std::to_string(retry);
    dump.add(name, job, bad);
    tracked.push_back({name, &job, &bad, before});
  }
  host.wait_all();
  for (const Tracked& t : tracked) {
    check_recovered_set(env, *t.job, *t.block, t.before);
    check_rs_reads(env, *t.job, *t.block, t.job->expect.attempts);
  }
}

TB_TEST(rs_slverr_stream) {
  bring_up(host);
  RsDump dump(args);
  Blocks blocks;
  const pen::Code& code = rs_code("255_223", "root");
  host.load_profile(0, code, 0, 0);
  Placement placement = MIXED;
  std::vector<uint8_t> erased = rs_erasures(code, 16, placement, env.rng);
  Block& block = add_rs(blocks, host, code, 1024, 1024, false, erased);

  // Stripe 2 of the received segment in the middle of the stream
  std::vector<uint32_t> received;
  for (uint32_t v = 0; v < code.n; v++)
    if (!erased[v]) received.push_back(v);
  uint32_t victim = received[received.size() / 2];
  pen::Range range{block.segment(victim) + 2 * 256, 256};
  ErrorRule rule;
  rule.range = range;
  env.axi.errors.push_back(rule);
  host.faults.read_errors = {range};
  std::vector<uint8_t> before = block_image(env, block);
  Job& job = decode(host, 0, block);
  host.faults = {};
  expect_outcome(job, pen::OUT_BUS_ERROR);
  dump.add("rs_slverr", job, block);
  host.wait_all();
  Checker& c = checker();
  c.check(env.axi.errors[0].injected >= 1, "SLVERR not injected");
  check_recovered_set(env, job, block, before);
  check_rs_reads(env, job, block);
}

TB_TEST(rs_reset_inversion) {
  bring_up(host);
  RsDump dump(args);
  Blocks blocks;
  const pen::Code& code = rs_code("255_223", "sys");
  host.load_profile(0, code, 0, 0);
  host.wait_all();
  Placement placement = MIXED;
  Block& block = add_rs(blocks, host, code, 256, 256, false, rs_erasures(code, 32, placement, env.rng));
  Job& job = decode(host, 0, block);
  expect_outcome(job, pen::OUT_COMPLETE);
  dump.add("rs_reset_target", job, block);

  // The inversion runs between the erasure bitmap read and the first segment read
  auto bitmap_read = [&]() -> uint64_t {
    for (const ReadLog& read : env.axi.reads)
      if (read.addr == job.desc.erasure_addr) return read.cycle;
    return 0;
  };
  wait_until(env, host, [&] { return bitmap_read() != 0 || job.done; }, 400000, "the erasure bitmap read");
  uint64_t start = bitmap_read();
  wait_until(env, host, [&] { return env.cycle >= start + 2000 || job.done || host.segment_reads(block) > 0; },
             400000, "the inversion");
  if (job.done || host.segment_reads(block) > 0)
    throw TestAbort("the structure phase ended within 2,000 cycles of the erasure bitmap read");
  checker().note("reset 2,000 cycles after the erasure bitmap read, at cycle " + std::to_string(env.cycle));
  env.reset(3 + env.rng.below(5));
  host.after_reset();

  env.apb_first_cycle = true;
  Checker& c = checker();
  c.check(env.apb_read(R_ID) == 0x50454E46, "ID wrong in the first cycle after reset");
  c.check(env.apb_read(R_STATUS) == 0x2, "STATUS not at its reset value after reset");
  env.axi.memory.write_block(host.sq_base, std::vector<uint8_t>(64 * 64, 0));
  bring_up(host, 6, 6, 0x300000);
  host.load_profile(0, code, 0, 0);
  Block& fresh = add_rs(blocks, host, code, 256, 256, false, rs_erasures(code, 32, placement, env.rng));
  std::vector<uint8_t> before = block_image(env, fresh);
  Job& after = decode(host, 0, fresh);
  expect_outcome(after, pen::OUT_COMPLETE);
  dump.add("rs_reset_fresh", after, fresh);
  host.wait_all();
  check_tracked(env, {{"rs_reset_fresh", &after, &fresh, before}});
}

// ABORT of an RS DECODE in its inversion, which runs between the erasure
// bitmap read and the first segment read, while the inversion loads its
// columns, eliminates and builds the recovery matrix. The target ends
// ABORTED with no segment read, its block unchanged and every source bit of
// its bitmap set, because a stopped structure phase leaves the erasure set
// unknown. A fresh DECODE completes.
TB_TEST(rs_abort_inversion) {
  (void)args;
  bring_up(host);
  Blocks blocks;
  const pen::Code& code = rs_code("255_223", "sys");
  host.load_profile(0, code, 0, 0);
  host.wait_all();
  Checker& c = checker();
  Placement placement = MIXED;
  for (uint32_t delay : {1200u, 1800u, 6000u}) {
    Block& block = add_rs(blocks, host, code, 256, 256, false, rs_erasures(code, 32, placement, env.rng));
    std::vector<uint8_t> before = block_image(env, block);
    Job& target = decode(host, 0, block);
    expect_outcome(target, pen::OUT_COMPLETE);
    auto bitmap_read = [&]() -> uint64_t {
      for (const ReadLog& read : env.axi.reads)
        if (read.cycle >= target.post_cycle && read.addr == target.desc.erasure_addr) return read.cycle;
      return 0;
    };
    wait_until(env, host, [&] { return bitmap_read() != 0 || target.done; }, 400000, "the erasure bitmap read");
    uint64_t start = bitmap_read();
    wait_until(env, host, [&] {
      return env.cycle >= start + delay || target.done || host.segment_reads(block) > 0;
    }, 400000, "the inversion");
    if (target.done || host.segment_reads(block) > 0)
      throw TestAbort("test setup: the structure phase ended within " + std::to_string(delay) +
                      " cycles of the erasure bitmap read");

    pen::Descriptor abort;
    abort.opcode = pen::OP_ABORT;
    abort.target_seq = target.seq;
    expect_outcome(host.post(abort, true), pen::OUT_COMPLETE);
    expect_stopped_unknown(target, pen::OUT_ABORTED);
    host.wait_all();
    c.check(target.record.outcome == pen::OUT_ABORTED, "target did not end ABORTED");
    c.check(host.segment_reads(block) == 0, "the aborted DECODE read a segment, so the ABORT missed its structure phase");
    c.check(block_image(env, block) == before, "the aborted DECODE changed its block");
  }

  Block& fresh = add_rs(blocks, host, code, 256, 256, false, rs_erasures(code, 32, placement, env.rng));
  std::vector<uint8_t> before = block_image(env, fresh);
  Job& after = decode(host, 0, fresh);
  expect_outcome(after, pen::OUT_COMPLETE);
  host.wait_all();
  check_tracked(env, {{"rs_abort_fresh", &after, &fresh, before}});
}

}  // namespace tb
