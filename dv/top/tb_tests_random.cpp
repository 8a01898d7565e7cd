// ============================================================================
// tb_tests_random.cpp : random mixed job stream at the top level
// ============================================================================

#include <algorithm>
#include <cstdio>

#include "pen_ram_flip.h"
#include "tb_ctl.h"

namespace tb {

namespace {

// ============================================================================
// Stream settings
// ============================================================================

struct MixOptions {
  uint32_t jobs;
  bool     rs;              // RS profile in slot 3
  bool     ml;              // patterns that need inactivation
  bool     abort_running;   // ABORT of the running job
  bool     reset;           // one reset in mid-traffic
  bool     check;           // DECODEs with CHECK, some with a wrong segment
  bool     locate_rs;       // RS tables in both forms, with located errors on each
  uint32_t block_bytes;     // largest block, 0 for no limit
  uint32_t long_code_n;     // largest code that draws 4 KiB segments
};

// Each slot owns a quarter of both pools, so reloads never conflict
constexpr uint32_t SLOT_EDGES    = 16384;
constexpr uint32_t SLOT_POINTERS = 8192;

const std::vector<pen::Code>& binary_pool() {
  static const std::vector<pen::Code> pool = {
      make_code(SHAPE_IRA, 64, 32, 201),         make_code(SHAPE_TRIANGULAR, 96, 48, 202),
      make_code(SHAPE_IRA, 200, 100, 203),       make_code(SHAPE_TRIANGULAR, 128, 64, 204),
      make_code(SHAPE_IRA, 256, 192, 205),       make_code(SHAPE_TRIANGULAR, 48, 24, 206),
  };
  return pool;
}

class Mix {
 public:
  Mix(Env& env, Host& host, const MixOptions& options)
      : env_(env), host_(host), options_(options), rng_(env.rng.next()), flipper_(env) {}

  void run();

 private:
  Env&              env_;
  Host&             host_;
  MixOptions        options_;
  Rng               rng_;
  Flipper           flipper_;
  Blocks            blocks_;
  const pen::Code*  slot_code_[4] = {};
  uint32_t          counts_[13] = {};
  uint32_t          step_ = 0;
  uint64_t          bus_errors_base_ = 0;

  // RS table form of each slot (0 systematic, 1 root, -1 binary), and the
  // located segments of each form, by the records and by posted jobs
  int               rs_form_[4] = {-1, -1, -1, -1};
  uint32_t          rs_located_[2] = {};
  uint32_t          rs_pending_[2] = {};
  uint32_t          rs_locate_jobs_ = 0;

  // Faults not yet drawn are preferred in the second half of the stream
  bool     late() const { return step_ >= options_.jobs / 2; }
  bool     want_double_flip() const { return late() && !counts_[3]; }

  uint32_t pick_slot(bool binary_only);
  std::vector<uint8_t> draw_erasures(const pen::Code& code, bool encode);
  Block&   make_block(const pen::Code& code, bool encode);
  pen::Descriptor coding_desc(uint8_t opcode, uint32_t slot, Block& block);
  bool     needs_ml(const pen::Prediction& pred) const;
  void     throttle(size_t limit);

  void load(uint32_t slot, const pen::Code& code);
  void load_rs(uint32_t slot, const std::string& table);
  int  locate_wanted() const;
  Block& locate_block(const pen::Code& code);
  void coding_job(uint8_t opcode);
  void abort_queued();
  void abort_running();
  void bad_descriptor();
  void load_all();
  void reset_in_traffic();
};

// ============================================================================
// Choices
// ============================================================================

uint32_t Mix::pick_slot(bool binary_only) {
  for (;;) {
    uint32_t slot = rng_.below(4);
    if (!binary_only || slot_code_[slot]->kind == pen::KIND_BINARY) return slot;
  }
}

std::vector<uint8_t> Mix::draw_erasures(const pen::Code& code, bool encode) {
  if (encode) return parity_erased(code);
  uint32_t parity = code.n - code.k;
  if (code.kind == pen::KIND_RS) return random_count(code.n, rng_.below(parity + 3), rng_);

  // none, some, or beyond the parity count
  double shape = rng_.below(100) / 100.0;
  uint32_t count = rng_.chance(0.1) ? 0 : static_cast<uint32_t>(shape * shape * (parity * 5 / 4));
  for (int attempt = 0; attempt < 60; attempt++) {
    std::vector<uint8_t> erased(code.n, 0);
    for (uint32_t placed = 0; placed < count;) {
      uint32_t v = rng_.below(code.n);
      if (!erased[v]) erased[v] = 1, placed++;
    }
    if (options_.ml) return erased;
    pen::BinaryStructure s = pen::binary_structure(code, erased);
    if (s.inactivations == 0 && !s.cap_inact) return erased;
    if (attempt % 10 == 9) count = count * 3 / 4;
  }
  return std::vector<uint8_t>(code.n, 0);
}

Block& Mix::make_block(const pen::Code& code, bool encode) {
  static const uint32_t sizes[] = {16, 32, 48, 64, 128, 256, 512, 1024, 2048};
  uint32_t T = sizes[want_double_flip() ? 5 + rng_.below(4) : rng_.below(9)];
  while (options_.block_bytes && T > 256 && code.n * T > options_.block_bytes) T /= 2;
  if (code.n <= options_.long_code_n && rng_.chance(0.05)) T = 4096;
  bool trailers = rng_.chance(0.5);
  uint32_t stride = T + (trailers ? 16 : 0) + 16 * rng_.below(4);
  if (code.kind == pen::KIND_RS) return rs_block(host_, blocks_, code, T, stride, trailers, draw_erasures(code, encode));
  return blocks_.add(host_, code, T, stride, trailers, draw_erasures(code, encode));
}

pen::Descriptor Mix::coding_desc(uint8_t opcode, uint32_t slot, Block& block) {
  uint32_t erased = static_cast<uint32_t>(std::count(block.erased.begin(), block.erased.end(), 1));
  uint16_t scratch = static_cast<uint16_t>(erased + 130);
  if (rng_.chance(0.05)) scratch = static_cast<uint16_t>(erased / 2);
  pen::Descriptor desc = host_.coding(opcode, slot, block, scratch, opcode == pen::OP_DECODE && rng_.chance(0.3));
  desc.retry_limit = static_cast<uint8_t>(rng_.below(4));
  desc.irq = rng_.chance(0.5);
  return desc;
}

bool Mix::needs_ml(const pen::Prediction& pred) const {
  return pred.record.inactivations != 0 || pred.record.cap_inact;
}

void Mix::throttle(size_t limit) {
  while (host_.jobs.size() - host_.records_seen >= limit) {
    env_.tick();
    host_.service();
  }
}

// ============================================================================
// Jobs
// ============================================================================

void Mix::load(uint32_t slot, const pen::Code& code) {
  host_.load_profile(slot, code, slot * SLOT_EDGES, slot * SLOT_POINTERS);
  slot_code_[slot] = &code;
  rs_form_[slot] = -1;
  counts_[0]++;
}

void Mix::load_rs(uint32_t slot, const std::string& table) {
  load(slot, case_code(table));
  rs_form_[slot] = table.find("_root") != std::string::npos ? 1 : 0;
}

// A form whose tables have located nothing yet, and no job of it pending
int Mix::locate_wanted() const {
  for (int form = 0; form < 2; form++) {
    if (rs_located_[form] || rs_pending_[form]) continue;
    for (uint32_t slot = 0; slot < 4; slot++)
      if (rs_form_[slot] == form) return form;
  }
  return -1;
}

// At least three residual checks remain, so a single wrong segment is located
Block& Mix::locate_block(const pen::Code& code) {
  static const uint32_t sizes[] = {16, 32, 48, 64, 128, 256, 512, 1024, 2048};
  uint32_t T = sizes[rng_.below(9)];
  bool trailers = rng_.chance(0.5);
  uint32_t stride = T + (trailers ? 16 : 0) + 16 * rng_.below(4);
  return rs_block(host_, blocks_, code, T, stride, trailers, random_count(code.n, rng_.below(code.m - 2), rng_));
}

void Mix::coding_job(uint8_t opcode) {
  // a stream with RS and CHECK draws at least one wrong RS segment
  bool rs_wanted = options_.check && options_.rs && opcode == pen::OP_DECODE && late() && !counts_[12];
  uint32_t slot = rs_wanted ? 3 : pick_slot(opcode == pen::OP_ENCODE || want_double_flip());

  // a stream with both RS forms locates a wrong segment on each
  int locate_form = options_.locate_rs && opcode == pen::OP_DECODE && late() ? locate_wanted() : -1;
  if (locate_form >= 0) {
    rs_wanted = true;
    slot = 3;
    while (rs_form_[slot] != locate_form) slot--;
  }
  const pen::Code& code = *slot_code_[slot];
  Block& block = locate_form >= 0 ? locate_block(code) : make_block(code, opcode == pen::OP_ENCODE);
  pen::Descriptor desc;
  if (locate_form >= 0) {
    uint32_t erased = static_cast<uint32_t>(std::count(block.erased.begin(), block.erased.end(), 1));
    desc = host_.coding(opcode, slot, block, static_cast<uint16_t>(erased + 8), rng_.chance(0.3));
    desc.retry_limit = static_cast<uint8_t>(1 + rng_.below(3));
    desc.irq = rng_.chance(0.5);
  } else {
    desc = coding_desc(opcode, slot, block);
  }
  // RS slots take CHECK only in streams that load one
  desc.check = rs_wanted || (options_.check && opcode == pen::OP_DECODE &&
                              (code.kind == pen::KIND_BINARY || options_.rs) && rng_.chance(0.5));
  pen::Model probe = host_.model;
  pen::Prediction plan = probe.predict(desc, host_.next_seq, env_.axi.memory);
  if (!options_.ml && needs_ml(plan)) return;

  // at most one fault that changes the outcome
  std::vector<pen::Range> received;
  for (const pen::Range& range : plan.data_reads)
    for (uint32_t v = 0; v < code.n; v++)
      if (!block.erased[v] && range.overlaps({block.segment(v), block.T})) {
        received.push_back(range);
        break;
      }
  // a sporadic wrong segment, mostly with a trailer that matches it
  if (desc.check) {
    counts_[10]++;
    std::vector<uint32_t> read;
    for (uint32_t v = 0; v < code.n; v++) {
      if (block.erased[v]) continue;
      for (const pen::Range& range : plan.data_reads)
        if (range.overlaps({block.segment(v), block.T})) {
          read.push_back(v);
          break;
        }
    }
    if (!read.empty() && (rs_wanted || rng_.chance(0.6))) {
      pen::SegmentError error;
      error.segment = read[rng_.below(static_cast<uint32_t>(read.size()))];
      uint32_t bytes = 1 + rng_.below(std::min<uint32_t>(16, block.T));
      error.offset = rng_.below(block.T - bytes + 1);
      for (uint32_t b = 0; b < bytes; b++) error.pattern.push_back(static_cast<uint8_t>(1 + rng_.below(255)));
      error.recompute_trailer = locate_form >= 0 || rng_.chance(0.85);
      host_.inject(desc, {error});
      counts_[11]++;
      counts_[12] += code.kind == pen::KIND_RS;
    }
  }

  uint32_t fault = rng_.below(100);
  bool flip_fits = code.kind == pen::KIND_BINARY && !plan.written.empty() &&
                   plan.record.outcome <= pen::OUT_PARTIAL && plan.crc_failed.empty() && block.T >= 256;
  if (late()) {
    if (!counts_[1] && block.trailers && !received.empty())
      fault = 0;
    else if (!counts_[2] && !received.empty())
      fault = 15;
    else if (!counts_[8] && plan.has_bitmap)
      fault = 23;
    else if (!counts_[3] && flip_fits)
      fault = 27;
  }
  if (locate_form >= 0) fault = 100;
  bool double_flip = false;
  bool bitmap_error = false;
  size_t read_rule = SIZE_MAX;
  if (fault < 15 && block.trailers && !received.empty()) {
    for (uint32_t v = 0; v < code.n; v++) {
      if (block.erased[v] || !received.front().overlaps({block.segment(v), block.T})) continue;
      uint64_t at = block.segment(v) + block.T;
      env_.axi.memory.write(at, static_cast<uint8_t>(env_.axi.memory.read(at) ^ 0x5A));
      break;
    }
    pen::Model retry = host_.model;
    if (!options_.ml && needs_ml(retry.predict(desc, host_.next_seq, env_.axi.memory))) {
      write_block(block, env_.axi.memory, rng_);
    } else {
      counts_[1]++;
    }
  } else if (fault < 23 && !received.empty()) {
    const pen::Range& range = received[rng_.below(static_cast<uint32_t>(received.size()))];
    ErrorRule rule;
    rule.range = {range.base + (range.size / 16 - 1) * 16 * rng_.below(2), 16};
    rule.resp = rng_.chance(0.5) ? 2 : 3;
    env_.axi.errors.push_back(rule);
    host_.faults.read_errors = {rule.range};
    read_rule = env_.axi.errors.size() - 1;
    counts_[2]++;
  } else if (fault < 27 && plan.has_bitmap) {
    ErrorRule rule;
    rule.write = true;
    rule.range = {desc.unrec_addr, 16};
    env_.axi.errors.push_back(rule);
    host_.faults.write_errors = {rule.range};
    bitmap_error = true;
    counts_[8]++;
  } else if (fault < 32 && flip_fits) {
    // A read that closely follows the last write of the flipped word is
    // forwarded past the RAM. With short stripes every read can be, and the
    // flip is never seen, so it is drawn only with a full first stripe.
    double_flip = true;
  }

  Job& job = host_.post(desc, false, &block);
  host_.faults = {};
  if (desc.check && code.kind == pen::KIND_RS)
    checker().note("job " + std::to_string(job.seq) + ": RS CHECK, n " + std::to_string(code.n) + ", e " +
                   std::to_string(std::count(block.erased.begin(), block.erased.end(), 1)) + ", scratch " +
                   std::to_string(desc.scratch_slots) + ", " + pen::outcome_name(job.expect.outcome) + " predicted");

  // a bitmap beat with an error response is not applied to memory
  if (bitmap_error) job.check_bitmap = false;
  if (read_rule != SIZE_MAX)
    job.on_done = [this, read_rule](Job& done) {
      const ErrorRule& rule = env_.axi.errors[read_rule];
      if (!rule.injected)
        checker().note("job " + std::to_string(done.seq) + ": no read of " + hex(rule.range.base) +
                       ", which the model reads, " + pen::outcome_name(done.record.outcome));
    };

  // located RS segments of each table form, counted from the records
  int form = desc.check ? rs_form_[slot] : -1;
  if (form >= 0) {
    bool pending = job.expect.located > 0;
    if (locate_form >= 0) {
      rs_locate_jobs_++;
      checker().note("job " + std::to_string(job.seq) + ": RS CHECK drawn to locate on a " +
                     (form ? "root-form" : "systematic") + " table, " + std::to_string(job.expect.located) +
                     " located predicted");
    }
    rs_pending_[form] += pending;
    std::function<void(Job&)> before = job.on_done;
    job.on_done = [this, before, form, pending](Job& done) {
      if (before) before(done);
      rs_located_[form] += done.record.located;
      if (pending && rs_pending_[form]) rs_pending_[form]--;
    };
  }
  auto cursor = std::make_shared<ReadCursor>(env_);
  pen::Range segments = block_range(block);
  if (double_flip) {
    WordFlip& flip = flipper_.add(find_ram({"xeng", "g_lane[0]"}), 0, 2, rng_);
    flip.sticky = true;
    flip.start = [cursor, segments] { return cursor->seen(segments); };
    flip.stop = [&job] { return job.done; };
    if (desc.check)
      expect_stopped_check(env_, job, pen::OUT_ECC_ERROR);
    else
      expect_stopped(job, pen::OUT_ECC_ERROR);
    counts_[3]++;
  } else if (rng_.chance(0.15) || (late() && !counts_[4])) {
    WordFlip& flip = flipper_.add(find_ram({"axi", "rob"}), static_cast<int>(rng_.below(256)), 1, rng_);
    flip.sticky = true;
    flip.start = [cursor, segments] { return cursor->seen(segments); };
    flip.stop = [&job] { return job.done; };
    counts_[4]++;
  }
  host_.ring_doorbell();
  counts_[5]++;
}

void Mix::abort_queued() {
  uint32_t slot = pick_slot(true);
  const pen::Code& code = *slot_code_[slot];

  // a long job ahead keeps the target queued when the ABORT is fetched
  Block& ahead = blocks_.add(host_, code, 2048, 2048, false, std::vector<uint8_t>(code.n, 0));
  ahead.erased[0] = 1;
  write_block(ahead, env_.axi.memory, rng_);
  Block& block = make_block(code, false);
  decode(host_, slot, ahead, false, -1, false);
  Job& target = host_.post(coding_desc(pen::OP_DECODE, slot, block), false, &block);
  pen::Descriptor abort;
  abort.opcode = pen::OP_ABORT;
  abort.tag = static_cast<uint16_t>(rng_.next());
  abort.target_seq = target.seq;
  Job& job = host_.post(abort, true);
  expect_outcome(job, pen::OUT_COMPLETE);
  target.expect = target.pred.record_aborted_queued;
  target.pred.has_bitmap = false;
  target.pred.writes_required = false;
  counts_[6]++;
}

void Mix::abort_running() {
  throttle(1);
  uint32_t slot = pick_slot(true);
  const pen::Code& code = *slot_code_[slot];
  Block& block = blocks_.add(host_, code, 2048, 2064, true, peelable_erasures(code, code.n / 5, rng_));
  Job& target = decode(host_, slot, block);
  ReadCursor data(env_);
  wait_until(env_, host_, [&] { return data.seen(block_range(block)) || target.done; }, 2000000,
             "the data phase of the target");
  pen::Descriptor abort;
  abort.opcode = pen::OP_ABORT;
  abort.target_seq = target.seq;
  expect_outcome(host_.post(abort, true), pen::OUT_COMPLETE);
  expect_stopped(target, pen::OUT_ABORTED);
  counts_[7]++;
}

void Mix::bad_descriptor() {
  uint32_t slot = pick_slot(false);
  Block& block = make_block(*slot_code_[slot], false);
  pen::Descriptor desc = coding_desc(pen::OP_DECODE, slot, block);
  desc.seg_size += 8;
  expect_outcome(host_.post(desc, true, &block), pen::OUT_BAD_DESCRIPTOR);
}

// ============================================================================
// Stream
// ============================================================================

void Mix::load_all() {
  const std::vector<pen::Code>& pool = binary_pool();
  for (uint32_t slot = 0; slot < 4; slot++) load(slot, pool[(slot + counts_[9]) % pool.size()]);
  if (options_.rs) load_rs(3, "rs_40_8_sys");
  if (options_.locate_rs) load_rs(2, "rs_40_8_root");
}

// A reset at a random point of the stream, with the jobs in flight
// forgotten, then an access in the first cycle after it, fresh rings and
// profiles, and the rest of the stream
void Mix::reset_in_traffic() {
  Checker& c = checker();
  auto pending = [this] {
    uint32_t count = 0;
    for (const Job& job : host_.jobs) count += !job.done;
    return count;
  };

  // run to a random cycle at which transfers are outstanding, posting
  // DECODEs whenever the stream has gone idle
  uint32_t wait = rng_.below(4000);
  uint32_t posted = 0;
  for (uint64_t cycle = 0; cycle < 2000000; cycle++) {
    bool busy = env_.axi.reads_outstanding() + env_.axi.writes_outstanding() > 0;
    if (cycle >= wait && busy && pending()) break;
    if (!pending()) {
      if (posted++ == 8) throw TestAbort("test setup: no traffic for the reset");
      coding_job(pen::OP_DECODE);
    }
    env_.tick();
    host_.service();
  }
  c.note("reset at cycle " + std::to_string(env_.cycle) + " with " + std::to_string(pending()) + " jobs pending, " +
         std::to_string(env_.axi.reads_outstanding()) + " reads and " + std::to_string(env_.axi.writes_outstanding()) +
         " writes outstanding");
  flipper_.cancel();
  env_.axi.errors.clear();
  rs_pending_[0] = rs_pending_[1] = 0;

  // an APB write and every AXI input may be driven during reset
  if (rng_.chance(0.5)) {
    env_.reset_stimulus = [](Vpen_top& dut, uint32_t cycle) {
      dut.i_psel = 1;
      dut.i_penable = cycle & 1;
      dut.i_pwrite = 1;
      dut.i_paddr = R_CTRL;
      dut.i_pwdata = 1;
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
  }
  env_.reset(2 + rng_.below(6));
  env_.reset_stimulus = nullptr;
  env_.dut->i_psel = 0;
  env_.dut->i_penable = 0;
  bus_errors_base_ = env_.axi.error_responses;
  host_.after_reset();
  counts_[9]++;

  // access in the first cycle after reset, a read or a write
  env_.apb_first_cycle = true;
  if (rng_.chance(0.5)) {
    bool error = true;
    uint32_t id = env_.apb_read(R_ID, &error);
    c.check(id == 0x50454E46 && !error, "ID read in the first cycle after reset gave " + hex(id));
  } else {
    c.check(!env_.apb_write(R_SCRUB_INTERVAL, 0), "SCRUB_INTERVAL write in the first cycle after reset refused");
  }
  c.check(env_.apb_read(R_CTRL) == 0, "CTRL not at its reset value after reset");
  c.check(env_.apb_read(R_STATUS) == 0x2, "STATUS not at its reset value after reset");
  c.check(env_.apb_read(R_CQ_HEAD) == 0x10000, "CQ_HEAD not at its reset value after reset");
  c.check(env_.apb_read(R_STAT_JOBS) == 0, "STAT_JOBS not cleared by reset");

  env_.axi.memory.write_block(host_.sq_base, std::vector<uint8_t>(64 * 64, 0));
  bring_up(host_, 6, 6, 0x300000 + 0x10000 * counts_[9]);
  load_all();
}

void Mix::run() {
  noisy_memory(env_);
  env_.axi.config.write_jitter = 120;
  bring_up(host_, 6, 6);
  const std::vector<pen::Code>& pool = binary_pool();
  load_all();
  uint32_t reset_step = options_.reset ? 2 + rng_.below(options_.jobs - 4) : options_.jobs;

  for (step_ = 0; step_ < options_.jobs; step_++) {
    if (step_ == reset_step) reset_in_traffic();
    throttle(6);
    uint32_t pick = rng_.below(100);
    if (late() && !counts_[6])
      pick = 6;
    else if (late() && options_.abort_running && !counts_[7])
      pick = 11;
    else if (late() && options_.locate_rs && locate_wanted() >= 0)
      pick = 99;
    if (pick < 6) {
      uint32_t slot = rng_.below(4);
      if (options_.rs && slot == 3)
        load_rs(3, rng_.chance(0.5) ? "rs_40_8_sys" : "rs_15_11_sys");
      else if (options_.locate_rs && slot == 2)
        load_rs(2, rng_.chance(0.5) ? "rs_40_8_root" : "rs_15_11_root");
      else
        load(slot, pool[rng_.below(static_cast<uint32_t>(pool.size()))]);
    } else if (pick < 11) {
      abort_queued();
    } else if (pick < 14 && options_.abort_running) {
      abort_running();
    } else if (pick < 16) {
      bad_descriptor();
    } else if (pick < 32) {
      coding_job(pen::OP_ENCODE);
    } else {
      coding_job(pen::OP_DECODE);
    }
  }
  host_.wait_all(20000000);
  env_.run(16);

  // the counters agree with the records
  Checker& c = checker();
  uint32_t failed = 0, recovered = 0, unrecovered = 0, crc = 0;
  for (const Job& job : host_.jobs) {
    failed += job.record.outcome != pen::OUT_COMPLETE && job.record.outcome != pen::OUT_PARTIAL;
    recovered += job.record.recovered + job.record.restored;
    unrecovered += job.record.unrecovered;
    crc += job.record.crc_failures;
  }
  c.check(env_.apb_read(R_STAT_JOBS) == host_.records_seen, "STAT_JOBS differs from the records seen");
  c.check(env_.apb_read(R_STAT_FAILED) == failed, "STAT_FAILED differs from the records");
  c.check(env_.apb_read(R_STAT_RECOVERED) == recovered, "STAT_RECOVERED differs from the records");
  c.check(env_.apb_read(R_STAT_UNRECOV) == unrecovered, "STAT_UNRECOV differs from the records");
  c.check(env_.apb_read(R_STAT_CRC_FAIL) == crc, "STAT_CRC_FAIL differs from the records");
  c.check(env_.apb_read(R_STAT_BUS_ERR) == env_.axi.error_responses - bus_errors_base_,
          "STAT_BUS_ERR differs from the error responses");
  uint32_t located = 0;
  for (const Job& job : host_.jobs) located += job.record.located;
  c.check(env_.apb_read(R_STAT_LOCATED) == located, "STAT_LOCATED differs from the records");

  uint32_t outcomes[STAT_OUTCOMES] = {};
  for (const Job& job : host_.jobs)
    if (job.record.outcome < STAT_OUTCOMES) outcomes[job.record.outcome]++;
  std::string tally;
  for (uint8_t outcome = 0; outcome < STAT_OUTCOMES; outcome++)
    if (outcomes[outcome]) tally += std::string(" ") + pen::outcome_name(outcome) + "=" + std::to_string(outcomes[outcome]);
  c.note(std::to_string(host_.jobs.size()) + " jobs:" + tally);
  c.note("loads " + std::to_string(counts_[0]) + ", coding " + std::to_string(counts_[5]) + ", CRC faults " +
         std::to_string(counts_[1]) + ", read errors " + std::to_string(counts_[2]) + ", bitmap write errors " +
         std::to_string(counts_[8]) + ", double flips " + std::to_string(counts_[3]) + ", single flips " +
         std::to_string(counts_[4]) + ", queued aborts " + std::to_string(counts_[6]) + ", running aborts " +
         std::to_string(counts_[7]) + ", resets " + std::to_string(counts_[9]) + ", CHECK decodes " +
         std::to_string(counts_[10]) + " with " + std::to_string(counts_[11]) + " wrong segments, " +
         std::to_string(counts_[12]) + " of them RS");
  if (options_.locate_rs)
    c.note("RS segments located by the records: " + std::to_string(rs_located_[0]) + " on systematic tables, " +
           std::to_string(rs_located_[1]) + " on root-form tables, " + std::to_string(rs_locate_jobs_) +
           " jobs drawn to locate");

  // the stream must have drawn every fault it stands for
  c.check(counts_[2] > 0, "the stream drew no read error response");
  c.check(counts_[3] > 0, "the stream drew no double flip");
  c.check(counts_[4] > 0, "the stream drew no single flip");
  c.check(counts_[6] + counts_[7] > 0, "the stream drew no ABORT");
  c.check(counts_[9] == (options_.reset ? 1u : 0u), "the stream did not reset as asked");
  if (options_.check) c.check(counts_[11] > 0, "the stream drew no CHECK decode with a wrong segment");
  if (options_.check && options_.rs) c.check(counts_[12] > 0, "the stream drew no RS CHECK decode with a wrong segment");
  if (options_.locate_rs) {
    c.check(rs_located_[0] > 0, "the stream located no RS segment on a systematic table");
    c.check(rs_located_[1] > 0, "the stream located no RS segment on a root-form table");
  }
}

}  // namespace

namespace {

void run_mix(Env& env, Host& host, const TestArgs& args, bool rs_check) {
  MixOptions options;
  options.jobs = static_cast<uint32_t>(args.get("jobs", 36));
  options.rs = rs_check || args.get("rs", 0) != 0;
  options.ml = args.get("ml", 0) != 0;
  options.abort_running = args.get("abort_running", 0) != 0;
  options.reset = args.get("reset", 1) != 0;
  options.check = rs_check || args.get("check", 0) != 0;
  options.locate_rs = rs_check;
  // random_mix holds its blocks to 64 KiB, apart from the rare 4 KiB
  // segments, which it draws for codes of at most 64 segments.
  // random_mix_rscheck keeps the sizes of the first streams.
  options.block_bytes = rs_check ? 0 : 65536;
  options.long_code_n = rs_check ? 96 : 64;
  Mix mix(env, host, options);
  mix.run();
}

}  // namespace

TB_TEST(random_mix) { run_mix(env, host, args, false); }

// The stream with CHECK on binary and RS slots alike, under its own name so
// that its seeds are listed apart from the other streams
TB_TEST(random_mix_rscheck) { run_mix(env, host, args, true); }

}  // namespace tb
