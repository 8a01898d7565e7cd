// ============================================================================
// tb_host.cpp : processor model, rings, blocks and codes
// ============================================================================

#include "tb_host.h"

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <set>

namespace tb {

// ============================================================================
// Register map
// ============================================================================

const std::vector<RegInfo>& register_table() {
  static const std::vector<RegInfo> table = {
      {"ID",             R_ID,             ACC_RO,  0x50454E46, 0xFFFFFFFF},
      {"VERSION",        R_VERSION,        ACC_RO,  0x00010100, 0xFFFFFFFF},
      {"CTRL",           R_CTRL,           ACC_RW,  0x00000000, 0x00000001},
      {"STATUS",         R_STATUS,         ACC_RO,  0x00000002, 0x00000FF7},
      {"IRQ_STATUS",     R_IRQ_STATUS,     ACC_W1C, 0x00000000, 0x0000000F},
      {"IRQ_ENABLE",     R_IRQ_ENABLE,     ACC_RW,  0x00000000, 0x0000000F},
      {"SQ_BASE_LO",     R_SQ_BASE_LO,     ACC_RW,  0x00000000, 0xFFFFFFF0},
      {"SQ_BASE_HI",     R_SQ_BASE_HI,     ACC_RW,  0x00000000, 0x000000FF},
      {"SQ_SIZE",        R_SQ_SIZE,        ACC_RW,  0x00000004, 0x0000000F},
      {"SQ_TAIL",        R_SQ_TAIL,        ACC_RW,  0x00000000, 0x00000FFF},
      {"SQ_HEAD",        R_SQ_HEAD,        ACC_RO,  0x00000000, 0x00000FFF},
      {"CQ_BASE_LO",     R_CQ_BASE_LO,     ACC_RW,  0x00000000, 0xFFFFFFF0},
      {"CQ_BASE_HI",     R_CQ_BASE_HI,     ACC_RW,  0x00000000, 0x000000FF},
      {"CQ_SIZE",        R_CQ_SIZE,        ACC_RW,  0x00000004, 0x0000000F},
      {"CQ_HEAD",        R_CQ_HEAD,        ACC_RO,  0x00010000, 0x00010FFF},
      {"CQ_TAIL",        R_CQ_TAIL,        ACC_RW,  0x00000000, 0x00000FFF},
      {"SCRUB_INTERVAL", R_SCRUB_INTERVAL, ACC_RW,  0x00000000, 0x00FFFFFF},
      {"JOB_STATUS",     R_JOB_STATUS,     ACC_RO,  0x00000000, 0x80FFFFFF},
      {"STAT_JOBS",      R_STAT_JOBS,      ACC_WC,  0x00000000, 0xFFFFFFFF},
      {"STAT_FAILED",    R_STAT_FAILED,    ACC_WC,  0x00000000, 0xFFFFFFFF},
      {"STAT_RECOVERED", R_STAT_RECOVERED, ACC_WC,  0x00000000, 0xFFFFFFFF},
      {"STAT_UNRECOV",   R_STAT_UNRECOV,   ACC_WC,  0x00000000, 0xFFFFFFFF},
      {"STAT_CRC_FAIL",  R_STAT_CRC_FAIL,  ACC_WC,  0x00000000, 0xFFFFFFFF},
      {"STAT_BUS_ERR",   R_STAT_BUS_ERR,   ACC_WC,  0x00000000, 0xFFFFFFFF},
      {"STAT_ECC_CE",    R_STAT_ECC_CE,    ACC_WC,  0x00000000, 0xFFFFFFFF},
      {"STAT_ECC_UE",    R_STAT_ECC_UE,    ACC_WC,  0x00000000, 0xFFFFFFFF},
      {"STAT_OUT_COMPLETE",        0x0A0,            ACC_WC,  0x00000000, 0xFFFFFFFF},
      {"STAT_OUT_PARTIAL",         0x0A4,            ACC_WC,  0x00000000, 0xFFFFFFFF},
      {"STAT_OUT_CRC_ERROR",       0x0A8,            ACC_WC,  0x00000000, 0xFFFFFFFF},
      {"STAT_OUT_BUS_ERROR",       0x0AC,            ACC_WC,  0x00000000, 0xFFFFFFFF},
      {"STAT_OUT_ECC_ERROR",       0x0B0,            ACC_WC,  0x00000000, 0xFFFFFFFF},
      {"STAT_OUT_ABORTED",         0x0B4,            ACC_WC,  0x00000000, 0xFFFFFFFF},
      {"STAT_OUT_BAD_DESC",        0x0B8,            ACC_WC,  0x00000000, 0xFFFFFFFF},
      {"STAT_OUT_PROFILE_INVALID", 0x0BC,            ACC_WC,  0x00000000, 0xFFFFFFFF},
      {"STAT_OUT_SCRATCH_SMALL",   0x0C0,            ACC_WC,  0x00000000, 0xFFFFFFFF},
      {"STAT_OUT_POOL_CONFLICT",   0x0C4,            ACC_WC,  0x00000000, 0xFFFFFFFF},
      {"STAT_OUT_NOT_FOUND",       0x0C8,            ACC_WC,  0x00000000, 0xFFFFFFFF},
      {"STAT_OUT_ERRORS_DETECTED", 0x0CC,            ACC_WC,  0x00000000, 0xFFFFFFFF},
      {"STAT_OUT_BAD_STATE",       0x0D0,            ACC_WC,  0x00000000, 0xFFFFFFFF},
      {"STAT_RECOV_SRC",           0x0E0,            ACC_WC,  0x00000000, 0xFFFFFFFF},
      {"STAT_RESTORED",            0x0E4,            ACC_WC,  0x00000000, 0xFFFFFFFF},
      {"STAT_RETRIES",             0x0E8,            ACC_WC,  0x00000000, 0xFFFFFFFF},
      {"STAT_LOCATED",             0x0EC,            ACC_WC,  0x00000000, 0xFFFFFFFF},
      {"STAT_RESUME",              R_STAT_RESUME,    ACC_WC,  0x00000000, 0xFFFFFFFF},
      {"STAT_KEPT",                R_STAT_KEPT,      ACC_WC,  0x00000000, 0xFFFFFFFF},
      {"STAT_CE_AXI",              0x100,            ACC_WC,  0x00000000, 0xFFFFFFFF},
      {"STAT_UE_AXI",              0x104,            ACC_WC,  0x00000000, 0xFFFFFFFF},
      {"STAT_CE_CODEMEM",          0x108,            ACC_WC,  0x00000000, 0xFFFFFFFF},
      {"STAT_UE_CODEMEM",          0x10C,            ACC_WC,  0x00000000, 0xFFFFFFFF},
      {"STAT_CE_PEEL",             0x110,            ACC_WC,  0x00000000, 0xFFFFFFFF},
      {"STAT_UE_PEEL",             0x114,            ACC_WC,  0x00000000, 0xFFFFFFFF},
      {"STAT_CE_XENG",             0x118,            ACC_WC,  0x00000000, 0xFFFFFFFF},
      {"STAT_UE_XENG",             0x11C,            ACC_WC,  0x00000000, 0xFFFFFFFF},
      {"STAT_CE_INACT",            0x120,            ACC_WC,  0x00000000, 0xFFFFFFFF},
      {"STAT_UE_INACT",            0x124,            ACC_WC,  0x00000000, 0xFFFFFFFF},
      {"STAT_CE_GFINV",            0x128,            ACC_WC,  0x00000000, 0xFFFFFFFF},
      {"STAT_UE_GFINV",            0x12C,            ACC_WC,  0x00000000, 0xFFFFFFFF},
      {"STAT_CE_SCRUB",            0x130,            ACC_WC,  0x00000000, 0xFFFFFFFF},
      {"STAT_UE_SCRUB",            0x134,            ACC_WC,  0x00000000, 0xFFFFFFFF},
  };
  return table;
}

// ============================================================================
// Codes
// ============================================================================

namespace {

void add_edge(pen::Code& code, uint32_t v, uint32_t c) {
  auto& list = code.cols[v];
  if (std::find(list.begin(), list.end(), c) == list.end()) list.push_back(static_cast<uint16_t>(c));
}

}  // namespace

pen::Code make_code(CodeShape shape, uint32_t n, uint32_t k, uint64_t seed, uint32_t degree) {
  Rng rng(seed);
  pen::Code code;
  code.kind = pen::KIND_BINARY;
  code.n = n;
  code.k = k;
  code.m = n - k;
  uint32_t m = code.m;
  code.cols.assign(n, {});

  // source columns
  for (uint32_t v = 0; v < k; v++) {
    uint32_t want = std::min(degree, m);
    while (code.cols[v].size() < want) add_edge(code, v, rng.below(m));
  }

  // parity columns
  for (uint32_t j = 0; j < m; j++) {
    uint32_t v = k + j;
    add_edge(code, v, j);
    switch (shape) {
      case SHAPE_IRA:
        if (j + 1 < m) add_edge(code, v, j + 1);
        break;
      case SHAPE_TRIANGULAR:
        for (int extra = 0; extra < 2 && j + 1 < m; extra++)
          add_edge(code, v, j + 1 + rng.below(m - j - 1));
        break;
    }
  }

  // every check needs a source so that no parity is forced to zero
  std::vector<uint32_t> source_count(m, 0);
  for (uint32_t v = 0; v < k; v++)
    for (uint16_t c : code.cols[v]) source_count[c]++;
  for (uint32_t c = 0; c < m; c++)
    if (!source_count[c]) add_edge(code, rng.below(k), c);

  for (auto& list : code.cols) std::sort(list.begin(), list.end());
  code.build_rows();
  return code;
}

// ============================================================================
// Blocks
// ============================================================================

uint64_t Alloc::take(uint64_t bytes, uint64_t align) {
  next_ = (next_ + align - 1) / align * align;
  uint64_t at = next_;
  next_ += bytes;
  return at;
}

std::vector<uint8_t> bitmap_of(const std::vector<uint8_t>& flags) {
  size_t beats = (flags.size() + 127) / 128;
  std::vector<uint8_t> bytes(beats * 16, 0);
  for (size_t i = 0; i < flags.size(); i++)
    if (flags[i]) bytes[i / 8] |= static_cast<uint8_t>(1u << (i % 8));
  return bytes;
}

std::vector<uint8_t> random_erasures(uint32_t n, double p, Rng& rng) {
  std::vector<uint8_t> erased(n, 0);
  for (uint32_t i = 0; i < n; i++) erased[i] = rng.chance(p);
  return erased;
}

void make_block(Block& block, pen::SparseMemory& mem, Rng& rng) {
  const pen::Code& code = *block.code;
  uint32_t n = code.n, k = code.k, m = code.m, T = block.T;
  block.data.assign(n, std::vector<uint8_t>(T, 0));
  block.codeword = true;
  if (block.erased.size() != n) block.erased.assign(n, 0);
  for (uint32_t v = 0; v < k; v++)
    for (uint32_t b = 0; b < T; b++) block.data[v][b] = static_cast<uint8_t>(rng.next());

  auto xor_row = [&](uint32_t c, uint32_t skip_a, uint32_t skip_b, std::vector<uint8_t>& out) {
    std::fill(out.begin(), out.end(), 0);
    for (uint16_t u : code.rows[c]) {
      if (u == skip_a || u == skip_b) continue;
      for (uint32_t b = 0; b < T; b++) out[b] ^= block.data[u][b];
    }
  };

  // forward substitution, parity j is the last unknown of check j
  std::vector<uint8_t> acc(T);
  for (uint32_t j = 0; j < m; j++) {
    xor_row(j, k + j, n, acc);
    block.data[k + j] = acc;
  }

  // codeword self-check
  for (uint32_t c = 0; c < m; c++) {
    xor_row(c, n, n, acc);
    if (std::any_of(acc.begin(), acc.end(), [](uint8_t x) { return x != 0; })) block.codeword = false;
  }
  write_block(block, mem, rng);
}

void write_block(const Block& block, pen::SparseMemory& mem, Rng& rng) {
  uint32_t T = block.T;
  std::vector<uint8_t> image(block.stride);
  for (uint32_t v = 0; v < block.code->n; v++) {
    for (auto& byte : image) byte = static_cast<uint8_t>(rng.next());
    if (!block.erased[v]) {
      std::copy(block.data[v].begin(), block.data[v].end(), image.begin());
      if (block.trailers) {
        uint32_t crc = pen::crc32(block.data[v].data(), T);
        for (int b = 0; b < 4; b++) image[T + b] = static_cast<uint8_t>(crc >> (24 - 8 * b));
      }
    }
    mem.write_block(block.segment(v), image.data(), image.size());
  }
}

// ============================================================================
// Processor model
// ============================================================================

Host::Host(Env& environment) : env(environment), alloc(0x8000000000ull) {
  env.axi.judge = this;
}

void Host::after_reset() {
  model.reset();
  jobs.clear();
  next_seq = 0;
  records_seen = 0;
  sq_tail = 0;
  cq_tail = 0;
  consumed_ = 0;
  occupied_ = 0;
  entry_state_.assign(cq_entries(), E_FREE);
}

void Host::configure(uint64_t sq, uint32_t sq_bits, uint64_t cq, uint32_t cq_bits) {
  sq_base = sq;
  cq_base = cq;
  sq_log2 = sq_bits;
  cq_log2 = cq_bits;
  Checker& c = checker();
  c.check(!env.apb_write(R_SQ_BASE_LO, static_cast<uint32_t>(sq)), "SQ_BASE_LO write refused");
  c.check(!env.apb_write(R_SQ_BASE_HI, static_cast<uint32_t>(sq >> 32)), "SQ_BASE_HI write refused");
  c.check(!env.apb_write(R_SQ_SIZE, sq_bits), "SQ_SIZE write refused");
  c.check(!env.apb_write(R_CQ_BASE_LO, static_cast<uint32_t>(cq)), "CQ_BASE_LO write refused");
  c.check(!env.apb_write(R_CQ_BASE_HI, static_cast<uint32_t>(cq >> 32)), "CQ_BASE_HI write refused");
  c.check(!env.apb_write(R_CQ_SIZE, cq_bits), "CQ_SIZE write refused");
  c.check(!env.apb_write(R_IRQ_ENABLE, IRQ_DONE | IRQ_RING_ERROR), "IRQ_ENABLE write refused");
  std::vector<uint8_t> zero(static_cast<size_t>(cq_entries()) * pen::RECORD_BYTES, 0);
  env.axi.memory.write_block(cq_base, zero);
  cq_phase = true;
  sq_tail = 0;
  cq_tail = 0;
  consumed_ = 0;
  occupied_ = 0;
  records_seen = 0;
  entry_state_.assign(cq_entries(), E_FREE);
}

void Host::inject(const pen::Descriptor& desc, const std::vector<pen::SegmentError>& errors) {
  pen::inject_errors(env.axi.memory, desc, errors);
  faults.segment_errors.insert(faults.segment_errors.end(), errors.begin(), errors.end());
}

void Host::enable(bool on) { checker().check(!env.apb_write(R_CTRL, on ? 1 : 0), "CTRL write refused"); }

Job& Host::post(const pen::Descriptor& desc, bool doorbell, const Block* block) {
  uint32_t entries = 1u << sq_log2;
  uint8_t bytes[pen::DESC_BYTES];
  desc.to_bytes(bytes);
  env.axi.memory.write_block(sq_base + static_cast<uint64_t>(sq_tail) * pen::DESC_BYTES, bytes,
                             pen::DESC_BYTES);
  sq_tail = (sq_tail + 1) % entries;

  Job job;
  job.desc = desc;
  job.seq = next_seq++;
  job.block = block;
  job.pred = model.predict(desc, job.seq, env.axi.memory, faults);
  job.expect = job.pred.record;
  job.segment_errors = std::move(faults.segment_errors);
  faults.segment_errors.clear();
  job.post_cycle = env.cycle;
  if (job.pred.has_bitmap) {
    const pen::Code& code = block ? *block->code : model.slot(desc.profile).code;
    job.segments = code.n;
    job.rs = code.kind == pen::KIND_RS;
    job.bitmap_writes.assign(job.pred.bitmap.size() / pen::BEAT_BYTES, 0);
  }
  if (block && !block->codeword)
    for (const pen::WriteChunk& chunk : job.pred.writes)
      if (chunk.kind == pen::W_PAYLOAD || chunk.kind == pen::W_TRAILER) {
        checker().fail("test setup: job " + std::to_string(job.seq) + " writes segments of a block that is no codeword");
        break;
      }
  if (desc.check && job.pred.check.enabled) judge_check(job);
  if (job.pred.record.inactivations || job.pred.record.cap_inact)
    checker().note("job " + std::to_string(job.seq) + " needs " + std::to_string(job.pred.record.inactivations) +
                   " inactivations" + (job.pred.record.cap_inact ? " and exceeds 128" : ""));
  jobs.push_back(std::move(job));
  if (doorbell) ring_doorbell();
  return jobs.back();
}

void Host::ring_doorbell() { checker().check(!env.apb_write(R_SQ_TAIL, sq_tail), "SQ_TAIL write refused"); }

Job& Host::load_profile(uint32_t slot, const pen::Code& code, uint32_t edge_offset,
                        uint32_t ptr_offset, bool doorbell) {
  std::vector<uint8_t> image = code.image();
  uint64_t addr = alloc.take(image.size(), 16);
  env.axi.memory.write_block(addr, image);
  pen::Descriptor desc;
  desc.opcode = pen::OP_LOAD_PROFILE;
  desc.profile = static_cast<uint8_t>(slot);
  desc.tag = static_cast<uint16_t>(env.rng.next());
  desc.edge_offset = static_cast<uint16_t>(edge_offset);
  desc.ptr_offset = static_cast<uint16_t>(ptr_offset);
  desc.image_addr = addr;
  return post(desc, doorbell);
}

pen::Descriptor Host::coding(uint8_t opcode, uint32_t slot, const Block& block,
                             uint16_t scratch_slots, bool restore) {
  pen::Descriptor desc;
  desc.opcode = opcode;
  desc.profile = static_cast<uint8_t>(slot);
  desc.tag = static_cast<uint16_t>(env.rng.next());
  desc.trailers = block.trailers;
  desc.restore_parity = restore;
  desc.irq = true;
  desc.seg_size = block.T;
  desc.stride = block.stride;
  desc.block_base = block.base;
  if (opcode == pen::OP_DECODE) {
    std::vector<uint8_t> bitmap = bitmap_of(block.erased);
    desc.erasure_addr = alloc.take(bitmap.size(), 16);
    env.axi.memory.write_block(desc.erasure_addr, bitmap);
  }
  desc.unrec_addr = alloc.take(pen::bitmap_bytes(block.code->k), 16);
  desc.scratch_base = alloc.take(static_cast<uint64_t>(scratch_slots) * block.stride + 16, 16);
  desc.scratch_slots = scratch_slots;
  return desc;
}

bool Host::all_done() const {
  for (const Job& job : jobs)
    if (!job.done && !job.discarded) return false;
  return true;
}

Job* Host::job_by_seq(uint16_t seq) {
  for (Job& job : jobs)
    if (job.seq == seq) return &job;
  return nullptr;
}

void Host::wait_all(uint64_t max_cycles) {
  uint64_t limit = env.cycle + max_cycles;
  while (!all_done()) {
    if (env.cycle > limit) {
      std::string pending;
      for (const Job& job : jobs)
        if (!job.done && !job.discarded) pending += " " + std::to_string(job.seq);
      checker().note("pending jobs:" + pending + ", reads outstanding " +
                     std::to_string(env.axi.reads_outstanding()) + ", writes outstanding " +
                     std::to_string(env.axi.writes_outstanding()) + ", last read at cycle " +
                     (env.axi.reads.empty() ? std::string("none") : std::to_string(env.axi.reads.back().cycle)));
      throw TestAbort("jobs did not complete within " + std::to_string(max_cycles) + " cycles");
    }
    env.tick();
    service();
  }
}

bool Host::in_cq(uint64_t addr) const {
  return addr >= cq_base && addr < cq_base + static_cast<uint64_t>(cq_entries()) * pen::RECORD_BYTES;
}

void Host::service() {
  uint32_t size = cq_entries();
  auto read_entry = [&](uint32_t index, uint8_t* bytes) {
    env.axi.memory.read_block(cq_base + static_cast<uint64_t>(index) * pen::RECORD_BYTES, bytes,
                              pen::RECORD_BYTES);
  };
  uint8_t bytes[pen::RECORD_BYTES];
  if (mode != BY_IRQ) {
    for (;;) {
      uint32_t index = (cq_tail + consumed_) % size;
      read_entry(index, bytes);
      bool phase = bytes[31] >> 7;
      if (phase != cq_phase || entry_state_[index] != E_FULL) break;
      consume_record(index, bytes);
    }
  }
  if (mode != BY_POLL && env.dut->o_irq) {
    uint32_t status = env.apb_read(R_IRQ_STATUS);
    env.apb_write(R_IRQ_STATUS, status);
    uint32_t head = env.apb_read(R_CQ_HEAD);
    uint32_t head_index = (head & 0xFFF) % size;
    while ((cq_tail + consumed_) % size != head_index) {
      uint32_t index = (cq_tail + consumed_) % size;
      read_entry(index, bytes);
      checker().check((bytes[31] >> 7) == cq_phase, "record at entry " + std::to_string(index) +
                                                        " has the wrong phase bit");
      consume_record(index, bytes);
    }
  }
}

void Host::consume_record(uint32_t entry, const uint8_t* bytes) {
  Checker& c = checker();
  pen::Record record = pen::Record::from_bytes(bytes);
  uint32_t words[8];
  std::memcpy(words, bytes, sizeof words);
  c.check((words[1] & 0x00FC0000u) == 0, "record at entry " + std::to_string(entry) + " has reserved bits set");
  consumed_++;
  records_seen++;
  if ((cq_tail + consumed_) % cq_entries() == 0) cq_phase = !cq_phase;

  Job* next = nullptr;
  for (Job& job : jobs)
    if (!job.done && !job.discarded) {
      next = &job;
      break;
    }
  if (!next) {
    c.fail("record for sequence " + std::to_string(record.sequence) + " with no job outstanding");
  } else if (record.sequence != next->seq) {
    Job* other = job_by_seq(record.sequence);
    c.fail("record for sequence " + std::to_string(record.sequence) + (other && other->done ? " repeated" : " out of order") +
           ", expected " + std::to_string(next->seq));
  } else {
    next->record = record;
    next->done = true;
    next->done_cycle = env.cycle;
    check_job(*next);
    model.job_done(next->seq);
  }
  if (!hold_release) release(consumed_);
}

void Host::check_job(Job& job) {
  Checker& c = checker();
  std::string who = "job " + std::to_string(job.seq) + " (" + pen::opcode_name(job.desc.opcode) + ")";
  std::string diff = job.expect.compare(job.record, job.ignore);
  if (!diff.empty()) {
    c.fail(who + " record: " + diff);
    c.note("expected " + job.expect.to_string());
    c.note("got      " + job.record.to_string());
  }
  if (job.bounds_only) check_bounds(job);
  bool as_predicted = job.record.outcome == job.pred.record.outcome && !job.bounds_only;
  if (job.check_bitmap && job.pred.has_bitmap && as_predicted) {
    std::vector<uint8_t> got(job.pred.bitmap.size());
    env.axi.memory.read_block(job.pred.bitmap_addr, got.data(), got.size());
    if (got != job.pred.bitmap) c.fail(who + ": unrecovered bitmap differs from the model");
  }
  if (job.check_writes && job.pred.writes_required && as_predicted) {
    for (const pen::WriteChunk& chunk : job.pred.writes) {
      std::vector<uint8_t> got(chunk.bytes.size());
      env.axi.memory.read_block(chunk.addr, got.data(), got.size());
      if (got != chunk.bytes) {
        c.fail(who + ": segment " + std::to_string(chunk.segment) + " at " + hex(chunk.addr) +
               " not written with its value");
        break;
      }
    }
  }
  if (job.rereads > 1)
    c.note(who + ": " + std::to_string(job.rereads) + " beats read again within one attempt in all");
  bool ran = job.record.outcome <= pen::OUT_CRC_ERROR;
  if (ran && job.most_beat_reads > job.record.attempts)
    c.fail(who + ": a " + (job.rs ? "segment beat" : "trailer beat") + " was read " +
           std::to_string(job.most_beat_reads) + " times in " + std::to_string(job.record.attempts) + " attempts");
  if (job.on_done) job.on_done(job);
}

void Host::release(uint32_t count) {
  if (!count) return;
  uint32_t size = cq_entries();
  for (uint32_t i = 0; i < count; i++) {
    entry_state_[(cq_tail + i) % size] = E_FREE;
  }
  cq_tail = (cq_tail + count) % size;
  consumed_ -= count;
  occupied_ -= count;
  checker().check(!env.apb_write(R_CQ_TAIL, cq_tail), "CQ_TAIL write refused");
}

void Host::release_all() { release(consumed_); }

// ============================================================================
// Write judge
// ============================================================================

// Coding jobs run one at a time, so the oldest one that has not started its
// bitmap owns the block reads
Job* Host::data_phase_job() {
  for (Job& job : jobs) {
    bool coding = job.desc.opcode == pen::OP_DECODE || job.desc.opcode == pen::OP_ENCODE ||
                  job.desc.opcode == pen::OP_RESUME;
    if (!job.done && !job.discarded && coding && job.pred.has_bitmap && !job.bitmap_started) return &job;
  }
  return nullptr;
}

void Host::on_ar(uint64_t addr, uint32_t beats, const uint8_t* data) {
  for (WriteJudge* monitor : monitors) monitor->on_ar(addr, beats, data);
  Job* job = data_phase_job();
  if (!job || !job->segments) return;
  const pen::Descriptor& desc = job->desc;
  uint64_t end = desc.block_base + static_cast<uint64_t>(job->segments) * desc.stride;
  uint32_t failing = 0;
  for (uint32_t b = 0; b < beats; b++) {
    uint64_t at = addr + 16ull * b;
    if (at < desc.block_base || at >= end) continue;
    uint32_t segment = static_cast<uint32_t>((at - desc.block_base) / desc.stride);
    uint32_t offset = static_cast<uint32_t>((at - desc.block_base) % desc.stride);
    bool trailer = desc.trailers && offset == desc.seg_size;
    bool tracked = trailer || (job->rs && offset < desc.seg_size);
    if (!tracked) continue;

    // Before any failing trailer no attempt can have ended, so a re-read is a
    // fault. Later reads of attempts that overlap the failure are judged at
    // the record, against its attempts.
    auto& entry = job->beat_reads[at];
    if (entry.first && job->failing_trailers == 0 && !job->multi_attempt && job->rereads++ == 0)
      checker().fail("job " + std::to_string(job->seq) + " read " + (trailer ? "the trailer beat" : "beat " +
                     std::to_string(offset / 16)) + " of segment " + std::to_string(segment) +
                     " again within one attempt");
    entry.first++;
    entry.second = job->failing_trailers;
    job->most_beat_reads = std::max(job->most_beat_reads, entry.first);

    // a trailer that fails its CRC may end the attempt
    if (trailer) {
      std::vector<uint8_t> payload(desc.seg_size);
      env.axi.memory.read_block(at - desc.seg_size, payload.data(), payload.size());
      const uint8_t* stored = data + 16ull * b;
      uint32_t crc = pen::crc32(payload.data(), payload.size());
      uint32_t word = static_cast<uint32_t>(stored[0]) << 24 | static_cast<uint32_t>(stored[1]) << 16 |
                      static_cast<uint32_t>(stored[2]) << 8 | stored[3];
      failing += crc != word;
    }
  }
  job->failing_trailers += failing;
}

void Host::judge_bitmap_write(uint64_t addr, uint32_t beats) {
  for (Job& job : jobs) {
    if (job.done || job.discarded || !job.pred.has_bitmap) continue;
    uint64_t base = job.pred.bitmap_addr;
    uint64_t bytes = job.pred.bitmap.size();
    if (addr >= base + bytes || base >= addr + beats * 16ull) continue;
    job.bitmap_started = true;
    job.bitmap_writes.resize(std::max<size_t>(job.bitmap_writes.size(), bytes / 16), 0);
    for (uint32_t b = 0; b < beats; b++) {
      uint64_t at = addr + 16ull * b;
      if (at < base || at >= base + bytes) continue;
      uint32_t beat = static_cast<uint32_t>((at - base) / 16);
      if (++job.bitmap_writes[beat] == 2)
        checker().fail("job " + std::to_string(job.seq) + " wrote beat " + std::to_string(beat) +
                       " of its unrecovered bitmap twice");
    }
    return;
  }
}

void Host::on_aw(uint64_t addr, uint32_t beats) {
  for (WriteJudge* monitor : monitors) monitor->on_aw(addr, beats);
  Checker& c = checker();
  if (!in_cq(addr)) {
    judge_bitmap_write(addr, beats);
    return;
  }
  uint64_t offset = addr - cq_base;
  uint32_t entry = static_cast<uint32_t>(offset / pen::RECORD_BYTES);
  bool second = (offset % pen::RECORD_BYTES) != 0;
  c.check(beats == 1, "record write of " + std::to_string(beats) + " beats, expected single beats");
  if (!second) {
    c.check(entry_state_[entry] == E_FREE, "record written into entry " + std::to_string(entry) +
                                               " that software has not released");
    c.check(occupied_ + 1 < cq_entries(), "record written while the completion ring is full");
    entry_state_[entry] = E_BEAT0;

    // the job's bitmap and data writes must all have their responses
    for (Job& job : jobs) {
      if (job.done || job.discarded) continue;
      for (const OutstandingWrite& write : env.axi.outstanding_writes()) {
        uint8_t value;
        if (in_cq(write.addr)) continue;
        if (job.pred.free_write(write.addr) || job.pred.expected(write.addr, value))
          c.fail("record of job " + std::to_string(job.seq) + " issued before the response of its write at " +
                 hex(write.addr));
      }
      break;
    }
  } else {
    c.check(entry_state_[entry] == E_BEAT0_DONE,
            "second record beat of entry " + std::to_string(entry) + " issued before the first beat's response");
    entry_state_[entry] = E_BEAT1;
  }
}

void Host::on_b(uint64_t addr, uint32_t beats, uint8_t resp) {
  for (WriteJudge* monitor : monitors) monitor->on_b(addr, beats, resp);
  if (!in_cq(addr) || resp) return;
  uint64_t offset = addr - cq_base;
  uint32_t entry = static_cast<uint32_t>(offset / pen::RECORD_BYTES);
  if (offset % pen::RECORD_BYTES == 0) {
    if (entry_state_[entry] == E_BEAT0) entry_state_[entry] = E_BEAT0_DONE;
  } else if (entry_state_[entry] == E_BEAT1) {
    entry_state_[entry] = E_FULL;
    occupied_++;
  }
}

void Host::on_write(uint64_t addr, const uint8_t* data, uint16_t strobes) {
  for (WriteJudge* monitor : monitors) monitor->on_write(addr, data, strobes);
  Checker& c = checker();
  if (in_cq(addr)) return;
  for (int b = 0; b < 16; b++) {
    if (!(strobes >> b & 1)) continue;
    uint64_t at = addr + b;
    bool allowed = false;
    bool mismatch = false;
    uint8_t want = 0;
    const Job* owner = nullptr;
    for (const Job& job : jobs) {
      if (job.done) continue;
      bool free = job.pred.free_write(at);
      for (const pen::Range& range : job.any_value) free |= range.contains(at);
      if (free) {
        allowed = true;
        break;
      }
      uint8_t value;
      bool in_bitmap = job.pred.has_bitmap && at >= job.pred.bitmap_addr &&
                       at < job.pred.bitmap_addr + job.pred.bitmap.size();
      if (in_bitmap) value = job.pred.bitmap[at - job.pred.bitmap_addr];
      if (in_bitmap || job.pred.expected(at, value)) {
        owner = &job;
        if (value == data[b]) {
          allowed = true;
          break;
        }
        mismatch = true;
        want = value;
      }
    }
    if (!allowed) {
      if (mismatch) {
        std::string where;
        if (owner->block && at >= owner->block->base && at < owner->block->base + owner->block->bytes())
          where = " (segment " + std::to_string((at - owner->block->base) / owner->block->stride) + " byte " +
                  std::to_string((at - owner->block->base) % owner->block->stride) + ")";
        else if (owner->pred.has_bitmap && at >= owner->pred.bitmap_addr &&
                 at < owner->pred.bitmap_addr + owner->pred.bitmap.size())
          where = " (unrecovered bitmap byte " + std::to_string(at - owner->pred.bitmap_addr) + ")";
        c.fail("job " + std::to_string(owner->seq) + " write at " + hex(at) + where + " of " + hex(data[b]) +
               ", model expects " + hex(want));
      }
      else
        c.fail("write at " + hex(at) + " outside every permitted region");
      return;
    }

    // independent check against the testbench codeword
    if (owner && owner->block && owner->block->codeword && at >= owner->block->base && at < owner->block->base + owner->block->bytes()) {
      const Block& block = *owner->block;
      uint64_t rel = at - block.base;
      uint32_t seg = static_cast<uint32_t>(rel / block.stride);
      uint32_t off = static_cast<uint32_t>(rel % block.stride);
      if (owner->wrong_allowed.count(seg)) continue;
      uint8_t value = 0;
      bool known = true;
      if (off < block.T) {
        value = block.data[seg][off];
      } else if (block.trailers && off < block.T + 16) {
        uint32_t crc = pen::crc32(block.data[seg].data(), block.T);
        value = off < block.T + 4 ? static_cast<uint8_t>(crc >> (24 - 8 * (off - block.T))) : 0;
      } else {
        known = false;
      }
      if (!known || value != data[b]) {
        c.fail("segment " + std::to_string(seg) + " byte " + std::to_string(off) +
               " written with a value other than the codeword");
        return;
      }
    }
  }
}

// ============================================================================
// CHECK decoding
// ============================================================================

namespace {

// Two errors touch one stripe of the same byte columns
bool errors_share_stripe(const std::vector<pen::SegmentError>& errors) {
  for (size_t a = 0; a < errors.size(); a++)
    for (size_t b = a + 1; b < errors.size(); b++) {
      const pen::SegmentError& x = errors[a];
      const pen::SegmentError& y = errors[b];
      if (x.segment == y.segment || x.pattern.empty() || y.pattern.empty()) continue;
      uint32_t x_first = x.offset / pen::STRIPE_BYTES;
      uint32_t x_last = (x.offset + static_cast<uint32_t>(x.pattern.size()) - 1) / pen::STRIPE_BYTES;
      uint32_t y_first = y.offset / pen::STRIPE_BYTES;
      uint32_t y_last = (y.offset + static_cast<uint32_t>(y.pattern.size()) - 1) / pen::STRIPE_BYTES;
      if (x_first <= y_last && y_first <= x_last) return true;
    }
  return false;
}

}  // namespace

// A written value may differ from the decode without errors only within
// the limits of CHECK decoding: an error that no residual check of the
// committing attempt sees, or errors in several segments of one stripe.
void Host::judge_check(Job& job) {
  Checker& c = checker();
  const pen::CheckPrediction& check = job.pred.check;
  std::string who = "job " + std::to_string(job.seq);
  job.multi_attempt = !check.exact || job.pred.record.attempts > 1;
  if (!job.block) {
    c.fail("test setup: " + who + " decodes with CHECK without a testbench block");
    return;
  }
  const Block& block = *job.block;
  const pen::Code& code = *block.code;

  // bounds only: codeword values of every segment the job may write
  if (!check.exact) {
    job.bounds_only = true;
    job.ignore = ~static_cast<uint32_t>(pen::F_SEQUENCE | pen::F_TAG | pen::F_OPCODE);
    job.check_bitmap = false;
    job.pred.writes_required = false;
    c.note(who + ": CHECK prediction holds bounds only (" + check.why + ")" +
           (check.bounded ? "" : ", the model's search of locations was cut short"));
    std::vector<pen::WriteChunk> writes;
    for (uint32_t v : check.may_write) {
      pen::WriteChunk payload;
      payload.addr = block.segment(v);
      payload.segment = v;
      payload.bytes = block.data[v];
      writes.push_back(payload);
      if (block.trailers) {
        pen::WriteChunk trailer;
        trailer.addr = block.segment(v) + block.T;
        trailer.kind = pen::W_TRAILER;
        trailer.segment = v;
        trailer.bytes.assign(16, 0);
        uint32_t crc = pen::crc32(block.data[v].data(), block.T);
        for (int b = 0; b < 4; b++) trailer.bytes[b] = static_cast<uint8_t>(crc >> (24 - 8 * b));
        writes.push_back(trailer);
      }
    }
    job.pred.writes = writes;
    job.pred.build_index();
    if (job.pred.has_bitmap) job.any_value.push_back({job.pred.bitmap_addr, job.pred.bitmap.size()});
  }

  std::set<uint32_t> wrong;
  if (check.exact) {
    for (const pen::WriteChunk& chunk : job.pred.writes)
      if (!chunk.correct && chunk.kind != pen::W_BITMAP) wrong.insert(chunk.segment);
  } else if (check.wrong_write_possible) {
    wrong.insert(check.may_write.begin(), check.may_write.end());
  }
  if (wrong.empty()) return;

  bool undetectable = false;
  if (check.exact) {
    std::vector<uint8_t> erased(code.n, 0);
    for (uint32_t v : job.pred.erased) erased[v] = 1;
    if (code.kind == pen::KIND_RS) {
      // every column of H' of an MDS table is non-zero while a residual check is left
      uint32_t count = static_cast<uint32_t>(job.pred.erased.size());
      bool none_left = count >= code.m;
      for (const pen::SegmentError& error : job.segment_errors) undetectable |= !erased[error.segment] && none_left;
    } else {
      pen::ResidualInfo info = pen::residual_info(code, erased);
      for (const pen::SegmentError& error : job.segment_errors)
        undetectable |= !erased[error.segment] && !info.detectable[error.segment];
    }
  } else {
    for (const pen::ErrorClass& error : check.errors) undetectable |= !error.detectable;
  }
  bool shared = errors_share_stripe(job.segment_errors);
  if (!undetectable && !shared) {
    if (check.exact)
      c.fail(who + ": the model writes segment " + std::to_string(*wrong.begin()) +
             " wrong although every injected error is detectable and no two share a stripe");
    else
      c.note(who + ": the model's bounds allow a wrong write that the limits of CHECK decoding do not, "
             "so codeword values are required");
    return;
  }
  job.wrong_allowed = wrong;
  if (!check.exact)
    for (uint32_t v : wrong) job.any_value.push_back({block.segment(v), block.T + (block.trailers ? 16u : 0u)});
}

// The weaker invariant of a job whose location depends on the engine's pivots
void Host::check_bounds(Job& job) {
  Checker& c = checker();
  const pen::CheckPrediction& check = job.pred.check;
  const pen::Record& record = job.record;
  std::string who = "job " + std::to_string(job.seq);
  if (std::find(check.outcomes.begin(), check.outcomes.end(), record.outcome) == check.outcomes.end())
    c.fail(who + ": outcome " + pen::outcome_name(record.outcome) + " is not among the model's possible outcomes");
  bool clean = record.outcome == pen::OUT_COMPLETE || record.outcome == pen::OUT_PARTIAL;
  if (!clean)
    c.check(record.recovered == 0 && record.restored == 0, who + ": a failed job counts written segments");
  c.check(record.attempts >= 1 && record.attempts <= job.desc.retry_limit + 1u,
          who + ": " + std::to_string(record.attempts) + " attempts with retry limit " +
              std::to_string(job.desc.retry_limit));
  c.check(record.located < record.attempts,
          who + ": " + std::to_string(record.located) + " located segments in " + std::to_string(record.attempts) +
              " attempts");
  if (!job.block || !job.pred.has_bitmap) return;

  // bitmap against the record and the erasures
  const Block& block = *job.block;
  std::vector<uint8_t> bitmap(job.pred.bitmap.size());
  env.axi.memory.read_block(job.pred.bitmap_addr, bitmap.data(), bitmap.size());
  uint32_t set = 0;
  for (uint32_t v = 0; v < block.code->k; v++) {
    bool listed = bitmap[v / 8] >> (v % 8) & 1;
    set += listed;
    bool may_write = std::find(check.may_write.begin(), check.may_write.end(), v) != check.may_write.end();
    if (block.erased[v] && (!clean || !may_write) && !listed)
      c.fail(who + ": erased source " + std::to_string(v) + " not listed in the unrecovered bitmap");
  }
  for (uint32_t v = block.code->k; v < bitmap.size() * 8; v++)
    if (bitmap[v / 8] >> (v % 8) & 1) {
      c.fail(who + ": unrecovered bitmap bit " + std::to_string(v) + " set at k or above");
      break;
    }
  c.check(set == record.unrecovered, who + ": unrecovered " + std::to_string(record.unrecovered) +
                                         " differs from the " + std::to_string(set) + " bits of the bitmap");
}

uint64_t Host::segment_reads(const Block& block) const {
  uint64_t count = 0;
  for (const ReadLog& read : env.axi.reads)
    if (read.addr < block.base + block.bytes() && block.base < read.addr + read.beats * 16ull) count++;
  return count;
}

}  // namespace tb
