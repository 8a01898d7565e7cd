// ============================================================================
// tb_tests_harq.cpp : self-check of the KEEP and RESUME write monitor
// ============================================================================

#include <functional>
#include <string>

#include "tb_harq.h"
#include "tb_tests.h"

namespace tb {

namespace {

// Bursts of at most 64 beats over a range, each answered at once
void write_range(HarqMonitor& monitor, uint64_t addr, uint64_t bytes, bool respond = true) {
  for (uint64_t at = addr; at < addr + bytes; at += 64 * 16) {
    uint32_t beats = static_cast<uint32_t>(std::min<uint64_t>(64, (addr + bytes - at) / 16));
    monitor.on_aw(at, beats);
    if (respond) monitor.on_b(at, beats, 0);
  }
}

// The record of a job as the model predicts it, and its checks
void complete(Job& job) {
  job.record = job.pred.record;
  job.done = true;
  if (job.on_done) job.on_done(job);
}

// Expected failures are counted apart by the checker
int caught(const std::function<void()>& run) {
  Checker& c = checker();
  int before = c.captured();
  c.capture(true);
  run();
  c.capture(false);
  return c.captured() - before;
}

}  // namespace

// The engine does not write images yet, so the monitor is fed the writes a
// job with KEEP would make, in order and out of it. The engine stays idle.
TB_TEST(harq_monitor) {
  (void)args;
  Checker& c = checker();
  const pen::Code& code = small_ira();
  host.model.install_profile(0, code, 0, 0);
  Blocks blocks;
  // An erased set with both determined and open segments
  std::vector<uint8_t> erased;
  for (uint32_t spacing = 2; spacing < 8; spacing++) {
    erased.assign(code.n, 0);
    for (uint32_t v = 0; v < code.n; v++) erased[v] = v < code.k ? v % spacing == 0 : v % spacing != 1;
    pen::BinaryStructure s = pen::binary_structure(code, erased);
    uint32_t open = 0, determined = 0;
    for (uint32_t v = 0; v < code.n; v++) {
      open += erased[v] && s.ml_state[v] != pen::VS_DETERMINED;
      determined += erased[v] && s.ml_state[v] == pen::VS_DETERMINED;
    }
    if (open > 2 && determined && !s.cap_inact) break;
  }
  Block& block = blocks.add(host, code, 64, 80, false, erased);
  uint64_t area_a = state_area(host);
  uint64_t area_b = state_area(host);

  // DECODE with KEEP
  Job& decode = host.post(keep_descriptor(host, 0, block, 4000, area_a), false, &block);
  const pen::StatePrediction& kept = decode.pred.state;
  if (!c.check(kept.kept && kept.image.kind == pen::STATE_ELIM && kept.image.open_count > 2,
               "test setup: the DECODE keeps an ELIM image with open segments: " + decode.pred.record.to_string()))
    return;
  static const uint8_t zeros[16] = {};
  static const uint8_t ones[16] = {1};
  auto image_steps = [&](HarqMonitor& monitor, Job& job, int wrong) {
    const pen::StatePrediction& st = job.pred.state;
    uint64_t rest = st.image.bytes() - pen::STATE_HDR_BYTES;
    if (st.clears && wrong != 5) {
      monitor.on_aw(st.word_addr, 1);
      monitor.on_write(st.word_addr, wrong == 7 ? ones : zeros, 0xFFFF);
      if (wrong != 6) monitor.on_b(st.word_addr, 1, 0);
    }
    write_range(monitor, job.desc.unrec_addr, job.pred.bitmap.size(), wrong != 1);
    write_range(monitor, st.addr + pen::STATE_HDR_BYTES, rest, wrong != 2);
    if (wrong != 3) write_range(monitor, st.addr, pen::STATE_HDR_BYTES, wrong != 4);
    write_range(monitor, st.word_addr, 16);
    if (wrong == 3) write_range(monitor, st.addr, pen::STATE_HDR_BYTES);
  };
  {
    HarqMonitor monitor(host);
    monitor.watch(decode);
    c.check(caught([&] {
              image_steps(monitor, decode, 0);
              complete(decode);
            }) == 0,
            "monitor passes the three steps in order");
  }
  const char* const wrong_steps[] = {"",
                                     "image before the bitmap responses",
                                     "header before the body responses",
                                     "generation word before the header",
                                     "generation word before the header responses",
                                     "bitmap before the clear",
                                     "bitmap before the clear's response",
                                     "clear that is not zero"};
  for (int wrong = 1; wrong <= 7; wrong++) {
    HarqMonitor monitor(host);
    Job& again = host.post(decode.desc, false, &block);
    monitor.watch(again);
    c.check(caught([&] {
              image_steps(monitor, again, wrong);
              complete(again);
            }) == 1,
            std::string("monitor finds the ") + wrong_steps[wrong]);
  }
  for (Job& job : host.jobs) host.model.job_done(job.seq);

  // RESUMEs of the chain, predicted from the DECODE's image before it is written
  host.model.reset();
  host.model.install_profile(0, code, 0, 0);
  host.jobs.clear();
  HarqMonitor monitor(host);
  Job& first = host.post(keep_descriptor(host, 0, block, 4000, area_a), false, &block);
  monitor.watch(first);
  std::vector<uint32_t> open;
  for (uint32_t v = 0; v < code.n; v++)
    if (first.pred.state.image.open[v]) open.push_back(v);
  std::vector<uint32_t> arrivals = {open.back()};
  Job& r1 = host.post(resume_descriptor(host, first, block, arrivals, area_a, area_b, true), false, &block);
  Job& r2 = host.post(resume_descriptor(host, first, block, {}, area_b, area_a, true), false, &block);
  const pen::StatePrediction& s1 = r1.pred.state;
  if (!c.check(s1.in_pending && s1.in.kind == pen::STATE_ELIM && r1.pred.record.new_pivots == 1 &&
                   s1.in_numbering.size() == s1.in.erased && r2.pred.state.in_pending,
               "test setup: RESUMEs from pending images: " + r1.pred.record.to_string()))
    return;
  monitor.watch(r1);
  monitor.watch(r2);
  c.check(caught([&] {
            image_steps(monitor, first, 0);
            complete(first);
          }) == 0,
          "chain DECODE passes");

  // R1 writes the second slot of the ordinal of an open variable it leaves open
  const uint32_t E = s1.in.erased;
  uint32_t ordinal = E;
  for (uint32_t o = 0; o < E && ordinal == E; o++) {
    uint32_t v = s1.in_numbering[o];
    if (s1.in.open[v] && s1.image.open[v]) ordinal = o;
  }
  uint32_t closed = E;
  for (uint32_t o = 0; o < E && closed == E; o++)
    if (!s1.in.open[s1.in_numbering[o]]) closed = o;
  if (!c.check(ordinal < E, "test setup: an open variable left open by R1")) return;
  auto slot = [&](const Job& job, uint32_t work) { return job.desc.scratch_base + (work + 1ull) * job.desc.stride; };
  c.check(caught([&] {
            monitor.on_aw(slot(r1, E + ordinal), 4);
            monitor.on_b(slot(r1, E + ordinal), 4, 0);
            image_steps(monitor, r1, 0);
            complete(r1);
          }) == 0,
          "R1 writing one slot of an open variable passes");

  // R2 writes the slot that its state-in names, and both slots of another
  c.check(caught([&] {
            monitor.on_aw(slot(r2, E + ordinal), 1);
            monitor.on_b(slot(r2, E + ordinal), 1, 0);
            image_steps(monitor, r2, 0);
            complete(r2);
          }) == 1,
          "monitor finds a RESUME writing the slot that state-in names");
  Job& r3 = host.post(resume_descriptor(host, first, block, {}, area_a, area_b, true), false, &block);
  monitor.watch(r3);
  c.check(caught([&] {
            monitor.on_aw(slot(r3, ordinal), 1);
            monitor.on_aw(slot(r3, E + ordinal), 1);
            monitor.on_b(slot(r3, ordinal), 1, 0);
            monitor.on_b(slot(r3, E + ordinal), 1, 0);
            image_steps(monitor, r3, 0);
            complete(r3);
          }) == 1,
          "monitor finds both slots of one ordinal written");
  c.check(closed < E, "test setup: a numbered variable that is not open");
  if (closed < E) {
    Job& r4 = host.post(resume_descriptor(host, first, block, {}, area_b, area_a, true), false, &block);
    c.check(r4.pred.state.kept, "test setup: R4 resumes");
    monitor.watch(r4);
    c.check(caught([&] {
              monitor.on_aw(slot(r4, closed), 1);
              monitor.on_b(slot(r4, closed), 1, 0);
              image_steps(monitor, r4, 0);
              complete(r4);
            }) == 1,
            "monitor finds a work slot of a variable that is not open");
  }
  uint64_t in = closed < E ? area_a : area_b;
  Job& r5 = host.post(resume_descriptor(host, first, block, {}, in, in == area_a ? area_b : area_a, true), false,
                      &block);
  c.check(r3.pred.state.kept && r5.pred.state.kept, "test setup: R3 and R5 resume");
  monitor.watch(r5);
  c.check(caught([&] {
            monitor.on_aw(in + 0x40, 1);
            monitor.on_b(in + 0x40, 1, 0);
            image_steps(monitor, r5, 0);
            complete(r5);
          }) == 1,
          "monitor finds a write into state-in");
}

}  // namespace tb
