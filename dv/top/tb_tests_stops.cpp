// ============================================================================
// tb_tests_stops.cpp : stopped data phases, interrupt in reset, CHECK flag
// ============================================================================

#include <algorithm>
#include <set>

#include "pen_ram_flip.h"
#include "tb_ctl.h"

namespace tb {

namespace {

enum Stop { STOP_BUS_ERROR, STOP_ABORT, STOP_ECC };

const pen::Code& stop_code() {
  static pen::Code code = make_code(SHAPE_IRA, 60, 30, 161);
  return code;
}

std::set<uint32_t> listed_bits(const std::vector<uint8_t>& bitmap) {
  std::set<uint32_t> listed;
  for (uint32_t v = 0; v < bitmap.size() * 8; v++)
    if (bitmap[v / 8] >> (v % 8) & 1) listed.insert(v);
  return listed;
}

std::string list_text(const std::set<uint32_t>& values) {
  std::string text = "{";
  for (uint32_t v : values) text += (text.size() > 1 ? ", " : "") + std::to_string(v);
  return text + "}";
}

// One erased source and three erased parity segments, all determined by
// peeling. Any such set is determined for an RS code.
std::vector<uint8_t> stop_erasures(const pen::Code& code, Rng& rng, uint32_t& source) {
  for (int attempt = 0; attempt < 1000; attempt++) {
    std::vector<uint8_t> erased(code.n, 0);
    source = rng.below(code.k);
    erased[source] = 1;
    for (uint32_t placed = 0; placed < 3;) {
      uint32_t v = code.k + rng.below(code.n - code.k);
      if (!erased[v]) erased[v] = 1, placed++;
    }
    if (code.kind == pen::KIND_RS) return erased;
    pen::BinaryStructure s = pen::binary_structure(code, erased);
    bool all = s.inactivations == 0 && !s.cap_erasures;
    for (uint32_t v = 0; v < code.n; v++) all &= !erased[v] || s.state[v] == pen::VS_DETERMINED;
    if (all) return erased;
  }
  throw TestAbort("test setup: no peelable set of one source and three parity segments");
}

Block& stop_block(Host& host, Blocks& blocks, const pen::Code& code, uint32_t T, const std::vector<uint8_t>& erased) {
  if (code.kind == pen::KIND_RS) return rs_block(host, blocks, code, T, T + 16, true, erased);
  return blocks.add(host, code, T, T + 16, true, erased);
}

pen::Descriptor stop_descriptor(Host& host, const Block& block) {
  uint32_t erased = static_cast<uint32_t>(std::count(block.erased.begin(), block.erased.end(), 1));
  pen::Descriptor desc = host.coding(pen::OP_DECODE, 0, block, static_cast<uint16_t>(erased + 130), true);
  desc.retry_limit = 0;
  return desc;
}

uint64_t return_cycle(const Env& env, size_t from, const pen::Range& range, uint64_t after = 0) {
  for (size_t i = from; i < env.axi.returned.size(); i++) {
    const ReadLog& burst = env.axi.returned[i];
    if (burst.cycle >= after && range.overlaps({burst.addr, burst.beats * 16ull})) return burst.cycle;
  }
  return 0;
}

// Phases of JOB_STATUS allowed for a job stopped in its data phase, in
// their order: no MARK, COMMIT or BITMAP_CHECK, and one attempt
void check_stop_phases(const std::vector<JobStatus>& reads) {
  Checker& c = checker();
  const std::set<uint32_t> allowed = {PHASE_STRUCTURE, PHASE_INVERSION, PHASE_SCRATCH,
                                      PHASE_DATA,      PHASE_BITMAP,    PHASE_RECORD};
  std::vector<uint32_t> shown;
  for (const JobStatus& status : reads) {
    c.check(status.attempt == 0, "JOB_STATUS shows attempt " + std::to_string(status.attempt) + " in " +
                                     job_phase_name(status.phase) + " with retry limit 0");
    if (shown.empty() || shown.back() != status.phase) shown.push_back(status.phase);
  }
  std::string text;
  for (uint32_t phase : shown) text += std::string(" ") + job_phase_name(phase);
  c.note("JOB_STATUS showed" + text);
  bool ordered = true;
  for (size_t i = 0; i < shown.size(); i++) {
    ordered &= allowed.count(shown[i]) == 1;
    if (i) ordered &= shown[i] > shown[i - 1];
  }
  c.check(ordered, "JOB_STATUS showed" + text + ", where a job stopped in DATA goes on to BITMAP and RECORD only");
  c.check(std::find(shown.begin(), shown.end(), PHASE_DATA) != shown.end(), "test setup: DATA never shown");
}

void stop_case(Env& env, Host& host, Stop stop, bool rs) {
  Checker& c = checker();
  AxiConfig& config = env.axi.config;
  config.reorder = false;
  config.interleave = false;
  bring_up(host);
  Blocks blocks;
  Flipper flipper(env);
  const pen::Code& code = rs ? case_code("rs_40_8_sys") : stop_code();
  const uint32_t T = 256;
  host.load_profile(0, code, 0, 0);
  host.wait_all();
  uint32_t a = 0;
  std::vector<uint8_t> erased = stop_erasures(code, env.rng, a);

  // Read order from a clean run of the same erasures: b is the received
  // source read first, and the block read after its trailer carries the stop
  Block& clean = stop_block(host, blocks, code, T, erased);
  size_t clean_reads = env.axi.reads.size();
  Job& probe = host.post(stop_descriptor(host, clean), true, &clean);
  expect_outcome(probe, pen::OUT_COMPLETE);
  host.wait_all();
  std::vector<ReadLog> block_reads;
  for (size_t r = clean_reads; r < env.axi.reads.size(); r++)
    if (block_range(clean).overlaps({env.axi.reads[r].addr, env.axi.reads[r].beats * 16ull}))
      block_reads.push_back(env.axi.reads[r]);
  if (block_reads.empty()) throw TestAbort("test setup: the clean run read no segment");
  const uint32_t b = static_cast<uint32_t>((block_reads[0].addr - clean.base) / clean.stride);
  if (b >= code.k || clean.erased[b])
    throw TestAbort("test setup: segment " + std::to_string(b) + ", read first, is no received source");
  size_t next = 0;
  for (size_t i = 0; i < block_reads.size() && !next; i++) {
    pen::Range burst{block_reads[i].addr, block_reads[i].beats * 16ull};
    if (!segment_range(clean, b).overlaps(burst))
      throw TestAbort("test setup: a read of another segment comes before the trailer of " + std::to_string(b));
    if (burst.contains(clean.segment(b) + T)) next = i + 1;
  }
  // A reorder buffer word is read at once when its burst returns in order,
  // before a flip can follow the write, so the flipped burst is the second
  // after the trailer and returns fast, to wait behind the slow first one.
  const size_t stop_index = stop == STOP_ECC ? next + 1 : next;
  if (!next || stop_index >= block_reads.size())
    throw TestAbort("test setup: too few block reads follow the trailer of " + std::to_string(b));
  const uint64_t stop_offset = block_reads[stop_index].addr - clean.base;
  const uint64_t next_offset = block_reads[next].addr - clean.base;

  // Source b arrives with a payload that fails its trailer. The rest of the
  // block is slow, so b's trailer returns well before the next read and an
  // ABORT posted then meets the data phase.
  Block& block = stop_block(host, blocks, code, T, erased);
  pen::Range own = segment_range(block, b);
  pen::Range stop_read{block.base + stop_offset, block_reads[stop_index].beats * 16ull};
  std::vector<pen::Range> fast = {own};
  if (stop == STOP_ECC) fast.push_back(stop_read);
  uint64_t from = block.base;
  for (const pen::Range& range : fast) {
    env.axi.slow_reads.push_back({{from, range.base - from}, 400});
    from = range.end();
  }
  env.axi.slow_reads.push_back({{from, block.base + block.bytes() - from}, 400});
  uint64_t at = block.segment(b) + 5;
  env.axi.memory.write(at, static_cast<uint8_t>(env.axi.memory.read(at) ^ 0x5A));
  std::vector<uint8_t> before = block_image(env, block);
  pen::Descriptor desc = stop_descriptor(host, block);
  Job& job = host.post(desc, false, &block);
  c.note("erased source " + std::to_string(a) + ", source " + std::to_string(b) + " fails its CRC, stop at " +
         hex(stop_read.base));

  // The model's stop after the failed trailer lists a and b
  const uint8_t outcome = stop == STOP_BUS_ERROR ? pen::OUT_BUS_ERROR
                          : stop == STOP_ABORT   ? pen::OUT_ABORTED
                                                 : pen::OUT_ECC_ERROR;
  const std::set<uint32_t> want = {a, b};
  expect_outcome(job, pen::OUT_CRC_ERROR);
  c.check(job.pred.crc_failed == std::vector<uint32_t>{b}, "test setup: the model sees other CRC failures than " +
                                                              std::to_string(b));
  c.check(listed_bits(job.pred.bitmap_stopped) == want && job.pred.record_stopped.unrecovered == 2 &&
              job.pred.record_stopped.crc_failures == 1,
          "test setup: the model's stopped job lists " + list_text(listed_bits(job.pred.bitmap_stopped)) +
              " with unrecovered " + std::to_string(job.pred.record_stopped.unrecovered) + " and CRC failures " +
              std::to_string(job.pred.record_stopped.crc_failures));
  expect_stopped(job, outcome);
  size_t rule = SIZE_MAX;
  if (stop == STOP_BUS_ERROR) {
    ErrorRule error;
    error.range = stop_read;
    error.count = 1;
    env.axi.errors.push_back(error);
    rule = env.axi.errors.size() - 1;
  }

  // Run with JOB_STATUS polled
  pen::Range trailer{block.segment(b) + T, 16};
  pen::Range segments = block_range(block);
  size_t reads_from = env.axi.reads.size();
  size_t returns_from = env.axi.returned.size();
  host.ring_doorbell();
  std::vector<JobStatus> shown;
  uint64_t trailer_back = 0;
  uint64_t stop_back = 0;
  Job* abort = nullptr;
  WordFlip* flip = nullptr;
  bool data_after_stop = false;
  uint64_t limit = env.cycle + 400000;
  while (!job.done) {
    JobStatus status = read_job_status(env);
    if (status.valid && status.seq == job.seq) {
      shown.push_back(status);
      data_after_stop |= stop_back && status.cycle > stop_back && status.phase == PHASE_DATA;
    }
    host.service();
    if (env.cycle > limit) throw TestAbort("job " + std::to_string(job.seq) + " did not complete");

    // two bits of the stop read's first beat in its reorder buffer region
    if (stop == STOP_ECC && !flip)
      for (size_t r = reads_from; r < env.axi.reads.size() && !flip; r++) {
        const ReadLog& read = env.axi.reads[r];
        if (!stop_read.overlaps({read.addr, read.beats * 16ull})) continue;
        flip = &flipper.add(find_ram({"axi", "rob"}), 16 * read.id, 2, env.rng);
        flip->sticky = true;
        flip->stop = [&job] { return job.done; };
      }

    if (!trailer_back) {
      trailer_back = return_cycle(env, returns_from, trailer);
      if (trailer_back && stop == STOP_ABORT) {
        if (shown.empty() || shown.back().phase != PHASE_DATA)
          throw TestAbort("test setup: JOB_STATUS does not show DATA when the ABORT is posted");
        pen::Descriptor stop_desc;
        stop_desc.opcode = pen::OP_ABORT;
        stop_desc.tag = static_cast<uint16_t>(env.rng.next());
        stop_desc.target_seq = job.seq;
        abort = &host.post(stop_desc, true);
        expect_outcome(*abort, pen::OUT_COMPLETE);
      }
    } else if (!stop_back) {
      pen::Range carrier = {block.base + next_offset, 16};
      if (abort)
        carrier = {host.sq_base + static_cast<uint64_t>(abort->seq % (1u << host.sq_log2)) * pen::DESC_BYTES,
                   pen::DESC_BYTES};
      stop_back = return_cycle(env, returns_from, carrier);
    }
  }
  env.run(16);

  // placement of the stop
  c.note("trailer of " + std::to_string(b) + " returned at cycle " + std::to_string(trailer_back) +
         ", the stop at cycle " + std::to_string(stop_back));
  c.check(trailer_back && stop_back > trailer_back, "test setup: the stop did not return after the trailer of " +
                                                        std::to_string(b));
  for (size_t r = reads_from; r < env.axi.reads.size(); r++) {
    pen::Range burst{env.axi.reads[r].addr, env.axi.reads[r].beats * 16ull};
    if (!segments.overlaps(burst)) continue;
    c.check(own.overlaps(burst), "test setup: the first block read is not of segment " + std::to_string(b));
    break;
  }
  if (rule != SIZE_MAX) c.check(env.axi.errors[rule].injected == 1, "test setup: no SLVERR was given");
  if (stop == STOP_ECC) {
    uint32_t uncorrectable = env.apb_read(stat_ecc_ue(0));
    c.note("reorder buffer flip applied " + std::to_string(flip ? flip->applied : 0) + " times, STAT_UE_AXI " +
           std::to_string(uncorrectable));
    c.check(flip && uncorrectable > 0, "test setup: no uncorrectable reorder buffer word was read");
  }
  if (stop == STOP_ABORT) c.check(data_after_stop, "test setup: JOB_STATUS did not show DATA after the ABORT was read");
  uint32_t late = reads_after(env, segments, stop_back + 200);
  c.check(late == 0, std::to_string(late) + " block reads issued more than 200 cycles after the stop returned");
  uint32_t bitmap_reads = 0;
  for (size_t r = reads_from; r < env.axi.reads.size(); r++)
    bitmap_reads += pen::Range{desc.erasure_addr, 16}.overlaps({env.axi.reads[r].addr, env.axi.reads[r].beats * 16ull});
  c.check(bitmap_reads == 1, "the erasure bitmap was read " + std::to_string(bitmap_reads) +
                                 " times, so a structure phase ran after the stop");
  check_stop_phases(shown);

  // record, bitmap and block
  std::string who = "job " + std::to_string(job.seq) + " (" + pen::outcome_name(outcome) + ")";
  std::vector<uint8_t> bitmap(pen::bitmap_bytes(code.k));
  env.axi.memory.read_block(desc.unrec_addr, bitmap.data(), bitmap.size());
  std::set<uint32_t> got = listed_bits(bitmap);
  c.check(job.record.outcome == outcome, who + ": record outcome " + pen::outcome_name(job.record.outcome));
  c.check(got == want, who + ": unrecovered bitmap lists " + list_text(got) + ", expected " + list_text(want));
  c.check(job.record.unrecovered == 2, who + ": unrecovered " + std::to_string(job.record.unrecovered) + ", expected 2");
  c.check(job.record.crc_failures == 1, who + ": CRC failures " + std::to_string(job.record.crc_failures) +
                                            ", expected 1");
  c.check(job.record.recovered == 0 && job.record.restored == 0, who + ": counts written segments");
  c.check(block_image(env, block) == before, who + ": the block changed");
  c.check(env.apb_read(R_STAT_UNRECOV) == 2, "STAT_UNRECOV is not the 2 of the stopped job");
  c.check(env.apb_read(R_STAT_CRC_FAIL) == 1, "STAT_CRC_FAIL is not the 1 of the stopped job");
}

}  // namespace

// ============================================================================
// Bitmap of a job stopped in its data phase after a CRC failure
// ============================================================================

TB_TEST(stop_crc_bitmap_bus_error) { (void)args; stop_case(env, host, STOP_BUS_ERROR, false); }
TB_TEST(stop_crc_bitmap_abort) { (void)args; stop_case(env, host, STOP_ABORT, false); }
TB_TEST(stop_crc_bitmap_ecc) { (void)args; stop_case(env, host, STOP_ECC, false); }
TB_TEST(stop_crc_bitmap_rs) { (void)args; stop_case(env, host, STOP_BUS_ERROR, true); }

// ============================================================================
// Interrupt while i_rst_n is low
// ============================================================================

// The reset check of the environment covers every reset cycle, the first
// included, so the test holds o_irq high into resets of one and five cycles.
TB_TEST(irq_low_in_reset) {
  (void)args;
  Checker& c = checker();
  Blocks blocks;
  const pen::Code& code = small_ira();
  for (uint32_t length : {1u, 5u}) {
    bring_up(host);
    host.load_profile(0, code, 0, 0);
    Block& block = blocks.add(host, code, 64, 80, true, peelable_erasures(code, 6, env.rng));
    Job& job = decode(host, 0, block);
    expect_outcome(job, pen::OUT_COMPLETE);
    host.wait_all();
    env.run(16);
    c.check(job.desc.irq && (env.apb_read(R_IRQ_STATUS) & IRQ_DONE), "test setup: IRQ_STATUS.DONE not set");
    c.check(env.dut->o_irq == 1, "test setup: o_irq low with IRQ_STATUS.DONE set and enabled");

    uint64_t checked = env.reset_cycles_checked;
    env.reset(length);
    host.after_reset();
    c.check(env.reset_cycles_checked - checked == length,
            "the reset check ran in " + std::to_string(env.reset_cycles_checked - checked) + " of " +
                std::to_string(length) + " reset cycles");
    c.check(env.dut->o_irq == 0, "o_irq high after a reset of " + std::to_string(length) + " cycles");
    c.check(env.apb_read(R_IRQ_STATUS) == 0, "IRQ_STATUS not cleared by the reset");
  }
}

// ============================================================================
// CHECK flag on LOAD_PROFILE and ABORT
// ============================================================================

TB_TEST(check_flag_load_abort) {
  (void)args;
  Checker& c = checker();
  bring_up(host);
  Blocks blocks;
  const pen::Code& code = small_ira();
  host.load_profile(0, code, 0, 0);
  host.wait_all();

  // ABORT with CHECK of a job queued behind a slow one, then of a completed job
  Block& ahead = blocks.add(host, code, 256, 256, false, peelable_erasures(code, 6, env.rng));
  Block& queued = blocks.add(host, code, 256, 256, false, peelable_erasures(code, 6, env.rng));
  env.axi.slow_reads.push_back({block_range(ahead), 600});
  Job& first = decode(host, 0, ahead, false, -1, false);
  Job& target = decode(host, 0, queued, false, -1, false);
  pen::Descriptor abort;
  abort.opcode = pen::OP_ABORT;
  abort.tag = 0xC4EC;
  abort.check = true;
  abort.target_seq = target.seq;
  Job& found = host.post(abort, true);
  expect_outcome(found, pen::OUT_COMPLETE);
  target.expect = target.pred.record_aborted_queued;
  target.pred.has_bitmap = false;
  target.pred.writes_required = false;
  host.wait_all();
  c.check(first.record.outcome == pen::OUT_COMPLETE, "the job ahead of the target did not complete");
  c.check(host.segment_reads(queued) == 0, "the target of the ABORT with CHECK read its block");
  abort.target_seq = first.seq;
  Job& late = host.post(abort, true);
  late.expect = late.pred.record_not_found;
  host.wait_all();

  // LOAD_PROFILE with CHECK, and a DECODE on the slot it loaded
  const pen::Code& other = small_ldpc();
  std::vector<uint8_t> image = other.image();
  pen::Descriptor load;
  load.opcode = pen::OP_LOAD_PROFILE;
  load.profile = 1;
  load.tag = 0xC4ED;
  load.check = true;
  load.edge_offset = 4000;
  load.ptr_offset = 2000;
  load.image_addr = host.alloc.take(image.size(), 16);
  env.axi.memory.write_block(load.image_addr, image);
  expect_outcome(host.post(load, true), pen::OUT_COMPLETE);
  host.wait_all();
  c.check((env.apb_read(R_STATUS) >> 5 & 1) == 1, "slot 1 not valid after its LOAD_PROFILE with CHECK");
  Block& block = blocks.add(host, other, 128, 144, true, peelable_erasures(other, 8, env.rng));
  std::vector<uint8_t> before = block_image(env, block);
  Job& job = decode(host, 1, block);
  expect_outcome(job, pen::OUT_COMPLETE);
  host.wait_all();
  check_recovered_set(env, job, block, before);
}

}  // namespace tb
