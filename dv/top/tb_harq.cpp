// ============================================================================
// tb_harq.cpp : checks of KEEP and RESUME jobs at the top level
// ============================================================================

#include "tb_harq.h"

#include <algorithm>

#include "pen_model_int.h"
#include "tb_tests.h"

namespace tb {

namespace {

std::string who(const Job& job) { return "job " + std::to_string(job.seq) + " (" + pen::opcode_name(job.desc.opcode) + ")"; }

bool clean(uint8_t outcome) { return outcome == pen::OUT_COMPLETE || outcome == pen::OUT_PARTIAL; }

std::vector<uint8_t> read(Env& env, uint64_t addr, uint64_t bytes) {
  std::vector<uint8_t> data(bytes);
  env.axi.memory.read_block(addr, data.data(), data.size());
  return data;
}

// Codeword payload and trailer beat of a segment, as the engine writes them
std::vector<uint8_t> segment_value(const Block& block, uint32_t v) {
  std::vector<uint8_t> value(block.T + (block.trailers ? 16u : 0u), 0);
  std::copy(block.data[v].begin(), block.data[v].end(), value.begin());
  if (block.trailers) {
    uint32_t crc = pen::crc32(block.data[v].data(), block.T);
    for (uint32_t b = 0; b < 4; b++) value[block.T + b] = static_cast<uint8_t>(crc >> (24 - 8 * b));
  }
  return value;
}

}  // namespace

// ============================================================================
// Descriptors
// ============================================================================

uint64_t state_area(Host& host) { return host.alloc.take(pen::STATE_AREA_BYTES, 16); }

pen::Descriptor keep_descriptor(Host& host, uint32_t slot, const Block& block, uint16_t scratch_slots,
                                uint64_t state_out, bool restore) {
  pen::Descriptor desc = host.coding(pen::OP_DECODE, slot, block, scratch_slots, restore);
  desc.keep = true;
  desc.state_out = state_out;
  return desc;
}

pen::Descriptor resume_descriptor(Host& host, const Job& prev, const Block& block,
                                  const std::vector<uint32_t>& arrivals, uint64_t state_in, uint64_t state_out,
                                  bool keep) {
  pen::Descriptor desc = prev.desc;
  desc.opcode = pen::OP_RESUME;
  desc.tag = static_cast<uint16_t>(host.env.rng.next());
  desc.keep = keep;
  desc.check = false;
  desc.state_in = state_in;
  desc.state_out = state_out;

  // Arrived segments, then their bitmap
  std::vector<uint8_t> flags(block.code->n, 0);
  for (uint32_t v : arrivals) {
    std::vector<uint8_t> value = segment_value(block, v);
    host.env.axi.memory.write_block(block.segment(v), value);
    flags.at(v) = 1;
  }
  std::vector<uint8_t> bitmap = bitmap_of(flags);
  desc.erasure_addr = host.alloc.take(bitmap.size(), 16);
  host.env.axi.memory.write_block(desc.erasure_addr, bitmap);
  desc.unrec_addr = host.alloc.take(pen::bitmap_bytes(block.code->k), 16);
  return desc;
}

// ============================================================================
// Image and write checks
// ============================================================================

void check_state(Env& env, const Job& job) {
  const pen::StatePrediction& st = job.pred.state;
  if (!st.keep || !job.done) return;
  Checker& c = checker();
  bool kept = st.kept && job.expect.kept;
  c.check(job.record.kept == kept, who(job) + ": KEPT " + std::to_string(job.record.kept) + ", model " +
                                       std::to_string(kept));
  if (!kept || !job.record.kept) return;
  for (const std::string& error : pen::check_state_image(env.axi.memory, st.addr, st.word_addr, st.image))
    c.fail(who(job) + ": " + error);
}

ResumeSnapshot snapshot(Env& env, const pen::Descriptor& desc, const Block& block) {
  ResumeSnapshot s;
  s.block = block_image(env, block);
  s.state_in = read(env, desc.state_in, pen::STATE_AREA_BYTES);
  s.word = read(env, desc.scratch_base, pen::BEAT_BYTES);
  return s;
}

ResumeSnapshot snapshot(Env& env, const Job& job, const Block& block) { return snapshot(env, job.desc, block); }

void check_resume_writes(Env& env, const Job& job, const Block& block, const ResumeSnapshot& before,
                         const std::map<uint32_t, std::vector<uint8_t>>& altered) {
  Checker& c = checker();
  if (!job.done) {
    c.fail(who(job) + " has no record, so its writes cannot be checked");
    return;
  }
  const pen::Prediction& pred = job.pred;
  bool as_predicted = job.record.outcome == pred.record.outcome;
  bool ok = clean(job.record.outcome) && as_predicted;

  // Segments: the written set with the model's value, the rest untouched. A
  // failed job may have written a determined segment, with its value.
  std::vector<uint8_t> now = block_image(env, block);
  uint32_t span = block.T + (block.trailers ? 16u : 0u);
  uint32_t wrong = 0;
  for (uint32_t v = 0; v < block.code->n; v++) {
    bool write = std::binary_search(pred.written.begin(), pred.written.end(), v);
    bool permitted = false;
    for (const pen::WriteChunk& chunk : pred.writes)
      permitted |= chunk.kind == pen::W_PAYLOAD && chunk.segment == v;
    std::vector<uint8_t> value = segment_value(block, v);
    auto changed = altered.find(v);
    if (changed != altered.end()) {
      std::copy(changed->second.begin(), changed->second.end(), value.begin());
      if (block.trailers) {
        uint32_t crc = pen::crc32(changed->second.data(), block.T);
        for (uint32_t b = 0; b < 4; b++) value[block.T + b] = static_cast<uint8_t>(crc >> (24 - 8 * b));
      }
    }
    const uint8_t* got = now.data() + static_cast<size_t>(v) * block.stride;
    const uint8_t* prior = before.block.data() + static_cast<size_t>(v) * block.stride;
    bool seg_ok = true;
    for (uint32_t b = 0; b < block.stride; b++) {
      uint8_t model = 0;
      bool in_span = b < span;
      if (in_span && (write || permitted) && changed == altered.end()) {
        seg_ok &= pred.expected(block.segment(v) + b, model) && model == value[b];
      }
      if (ok && write && in_span)
        seg_ok &= got[b] == value[b];
      else if (permitted && in_span)
        seg_ok &= got[b] == value[b] || got[b] == prior[b];
      else
        seg_ok &= got[b] == prior[b];
    }
    if (!seg_ok && wrong++ < 4)
      c.fail(who(job) + ": segment " + std::to_string(v) +
             (write ? " does not hold its determined value" : " changed although the model writes it not"));
  }

  // state-in is never written, and a job without KEPT leaves the word
  if (read(env, job.desc.state_in, pen::STATE_AREA_BYTES) != before.state_in)
    c.fail(who(job) + ": state-in was written");
  if (!job.record.kept && !pred.state.word_open && read(env, job.desc.scratch_base, pen::BEAT_BYTES) != before.word)
    c.fail(who(job) + ": the generation word changed without KEPT");
}

void check_chain(Env& env, const Block& block, const std::vector<const Job*>& chain) {
  Checker& c = checker();
  const pen::Code& code = *block.code;
  const uint32_t n = code.n;
  if (chain.empty()) return;
  for (const Job* job : chain)
    if (!job->done) {
      c.fail(who(*job) + " has no record, so the chain cannot be checked");
      return;
    }

  // Everything received, and what the jobs wrote
  std::vector<uint8_t> received(n, 0), written(n, 0);
  for (uint32_t v = 0; v < n; v++) received[v] = !block.erased[v];
  bool elim = chain.front()->pred.state.image.kind == pen::STATE_ELIM;
  bool restore = chain.front()->desc.restore_parity;
  for (const Job* job : chain) {
    if (!clean(job->record.outcome)) continue;
    for (uint32_t v : job->pred.state.used) received[v] = 1;
    for (uint32_t v : job->pred.written) written[v] = 1;
    if (job->pred.state.resume && job->pred.state.in.kind != pen::STATE_ELIM) elim = false;
    if (job->pred.state.image.kind != pen::STATE_ELIM) elim = false;
  }
  std::vector<uint8_t> valid(n, 0);
  for (uint32_t v = 0; v < n; v++) valid[v] = received[v] || written[v];
  if (elim && code.kind == pen::KIND_BINARY) {
    std::vector<uint8_t> total(n, 0);
    for (uint32_t v = 0; v < n; v++) total[v] = !received[v];
    pen::BinaryStructure all = pen::binary_structure(code, total);
    for (uint32_t v = 0; v < n; v++) {
      bool expect = received[v] || (all.ml_state[v] == pen::VS_DETERMINED && (v < code.k || restore));
      if (expect != (valid[v] != 0)) {
        c.fail("chain: the model's chain and a decode of everything received differ at segment " +
               std::to_string(v));
        break;
      }
    }
  }

  // Memory holds the codeword on every valid segment. Bytes 4 to 15 of a
  // received trailer are the sender's, so only a written trailer is whole.
  uint32_t wrong = 0;
  for (uint32_t v = 0; v < n; v++) {
    if (!valid[v]) continue;
    uint32_t span = block.T + (block.trailers ? (written[v] ? 16u : 4u) : 0u);
    std::vector<uint8_t> value = segment_value(block, v);
    value.resize(span);
    if (read(env, block.segment(v), span) != value && wrong++ < 4)
      c.fail("chain: segment " + std::to_string(v) + " has no valid value after the chain");
  }

  // The last bitmap lists the source segments still without one
  const Job& last = *chain.back();
  if (clean(last.record.outcome)) {
    std::vector<uint8_t> bitmap = read(env, last.desc.unrec_addr, pen::bitmap_bytes(code.k));
    for (uint32_t v = 0; v < code.k; v++) {
      bool listed = bitmap[v / 8] >> (v % 8) & 1;
      if (listed == (valid[v] != 0)) {
        c.fail("chain: source " + std::to_string(v) + (listed ? " listed" : " not listed") +
               " in the last unrecovered bitmap");
        break;
      }
    }
  }
}

void check_harq_counters(Env& env, const Host& host) {
  // The phase bit of the last record can reach memory before its counters move
  env.run(64);
  pen::HarqCounters sum;
  for (const Job& job : host.jobs) {
    if (job.discarded || !job.done) continue;
    pen::Record record = job.expect;
    if (job.ignore & pen::F_OUTCOME) record.outcome = job.record.outcome;
    if (job.ignore & pen::F_KEPT) record.kept = job.record.kept;
    sum.add(record);
  }
  struct Counter {
    const char* name;
    uint32_t    offset;
    uint32_t    expected;
  };
  const Counter counters[] = {{"STAT_RESUME", 0x0F0, sum.resume},
                              {"STAT_KEPT", 0x0F4, sum.kept},
                              {"STAT_OUT_BAD_STATE", stat_outcome(pen::OUT_BAD_STATE), sum.bad_state}};
  for (const Counter& counter : counters) {
    uint32_t value = env.apb_read(counter.offset);
    checker().check(value == counter.expected, std::string(counter.name) + " is " + std::to_string(value) +
                                                   ", expected " + std::to_string(counter.expected));
  }
}

// ============================================================================
// Chains
// ============================================================================

bool KeepPattern::free_inactive(uint32_t v) const {
  return std::find(inactive.begin(), inactive.end(), v) != inactive.end() &&
         structure.ml_state[v] != pen::VS_DETERMINED;
}

KeepPattern keep_pattern(const pen::Code& code, Rng& rng, double p,
                         const std::function<bool(const KeepPattern&)>& wants, const std::string& what) {
  for (int attempt = 0; attempt < 20000; attempt++) {
    KeepPattern pattern;
    pattern.erased = random_erasures(code.n, p, rng);
    pattern.structure = pen::binary_structure(code, pattern.erased);
    if (pattern.structure.cap_erasures || pattern.structure.cap_inact) continue;
    pattern.inactive = pen::peel(code, pattern.erased, true).inactive;
    for (uint32_t v = 0; v < code.n; v++)
      if (pattern.erased[v] && pattern.structure.ml_state[v] != pen::VS_DETERMINED) pattern.open.push_back(v);
    if (wants(pattern)) return pattern;
  }
  throw TestAbort("test setup: no erasure pattern " + what);
}

std::vector<uint32_t> members(const std::vector<uint8_t>& flags) {
  std::vector<uint32_t> list;
  for (uint32_t v = 0; v < flags.size(); v++)
    if (flags[v]) list.push_back(v);
  return list;
}

KeepPattern open_pattern(const pen::Code& code, Rng& rng, double p) {
  return keep_pattern(
      code, rng, p,
      [&](const KeepPattern& pattern) {
        bool source = false, parity = false;
        for (uint32_t v : pattern.open) (v < code.k ? source : parity) = true;
        return source && parity && pattern.open.size() >= 4;
      },
      "with open sources and parity");
}

uint16_t wide_slots(const pen::Code& code) {
  return static_cast<uint16_t>(std::min<uint32_t>(1 + 2 * code.n + 2 * pen::INACT_MAX, 0xFFFF));
}

std::vector<uint32_t> parity_first(const pen::Code& code, const pen::StateImage& image) {
  std::vector<uint32_t> order;
  for (uint32_t v = code.k; v < code.n; v++)
    if (image.open[v]) order.push_back(v);
  for (uint32_t v = 0; v < code.k; v++)
    if (image.open[v]) order.push_back(v);
  return order;
}

std::vector<uint8_t> kept_invalid(const pen::Code& code, const KeepPattern& pattern, bool restore) {
  std::vector<uint8_t> invalid = pattern.erased;
  for (uint32_t v = 0; v < code.n; v++)
    if (pattern.structure.ml_state[v] == pen::VS_DETERMINED && (v < code.k || restore)) invalid[v] = 0;
  return invalid;
}

std::vector<uint32_t> completing(const pen::Code& code, const std::vector<uint8_t>& invalid,
                                 const std::vector<uint32_t>& candidates, bool restore) {
  std::vector<uint8_t> erased = invalid;
  std::vector<uint32_t> taken;
  for (uint32_t u : candidates) {
    erased[u] = 0;
    taken.push_back(u);
    pen::BinaryStructure s = pen::binary_structure(code, erased);
    bool all = true;
    for (uint32_t v = 0; v < code.n && all; v++)
      all = !erased[v] || (v >= code.k && !restore) || s.ml_state[v] == pen::VS_DETERMINED;
    if (all) return taken;
  }
  throw TestAbort("test setup: the arrivals never complete the block");
}

HarqChain::HarqChain(Host& host_in, HarqMonitor& monitor_in, const Block& block_in)
    : host(host_in), monitor(monitor_in), block(block_in) {
  area[0] = state_area(host);
  area[1] = state_area(host);
  live = area[1];
}

Job& HarqChain::start(uint32_t slot, uint16_t slots, bool restore) {
  Job& job = host.post(keep_descriptor(host, slot, block, slots, other(), restore), true, &block);
  monitor.watch(job);
  host.wait_all();
  settle(job);
  return job;
}

const pen::StateImage& HarqChain::image() const {
  if (!head) throw TestAbort("the chain has no live image, so no job of it has KEPT set");
  return head->pred.state.image;
}

pen::Descriptor HarqChain::next(const std::vector<uint32_t>& arrivals, bool keep) {
  image();
  return resume_descriptor(host, *head, block, arrivals, live, other(), keep);
}

Job& HarqChain::post(const pen::Descriptor& desc, bool doorbell) {
  ResumeSnapshot s = snapshot(host.env, desc, block);
  Job& job = host.post(desc, doorbell, &block);
  before[job.seq] = std::move(s);
  monitor.watch(job);
  return job;
}

void HarqChain::settle(Job& job, const std::map<uint32_t, std::vector<uint8_t>>& altered) {
  if (job.desc.opcode == pen::OP_RESUME) {
    auto it = before.find(job.seq);
    if (it == before.end()) throw TestAbort("test setup: RESUME posted without a snapshot");
    check_resume_writes(host.env, job, block, it->second, altered);
  }
  check_state(host.env, job);
  if (!job.done || !clean(job.record.outcome)) return;
  steps.push_back(&job);
  if (job.record.kept) {
    head = &job;
    live = job.desc.state_out;
  }
}

Job& HarqChain::resume(const std::vector<uint32_t>& arrivals, bool keep,
                       const std::function<void(pen::Descriptor&)>& edit) {
  pen::Descriptor desc = next(arrivals, keep);
  if (edit) edit(desc);
  Job& job = post(desc);
  host.wait_all();
  settle(job);
  return job;
}

void HarqChain::check_end() { check_chain(host.env, block, steps); }

void HarqChain::adopt(const HarqChain& from, std::deque<Job>& store) {
  area[0] = from.area[0];
  area[1] = from.area[1];
  live = from.live;
  steps.clear();
  head = nullptr;
  for (const Job* job : from.steps) {
    store.push_back(*job);
    store.back().on_done = nullptr;
    steps.push_back(&store.back());
    if (job == from.head) head = &store.back();
  }
  if (from.head && !head) {
    store.push_back(*from.head);
    store.back().on_done = nullptr;
    head = &store.back();
  }
}

// ============================================================================
// Write order and work slots
// ============================================================================

namespace {

enum Region : uint8_t { R_NONE, R_BITMAP, R_REST, R_HEADER, R_WORD, R_SCRATCH, R_STATE_IN, R_BLOCK, R_CLEAR };

}  // namespace

HarqMonitor::HarqMonitor(Host& host) : host_(host) { host_.monitors.push_back(this); }

HarqMonitor::~HarqMonitor() {
  auto& list = host_.monitors;
  list.erase(std::remove(list.begin(), list.end(), this), list.end());
  for (Watched* w : watched_) delete w;
}

void HarqMonitor::watch(Job& job) {
  Watched* w = new Watched();
  w->job = &job;
  watched_.push_back(w);
  std::function<void(Job&)> before = job.on_done;
  job.on_done = [this, w, before](Job& done) {
    finish(*w);
    if (before) before(done);
  };
}

void HarqMonitor::fail(Watched& w, const std::string& message) {
  if (w.failed) return;
  w.failed = true;
  checker().fail(who(*w.job) + ": " + message);
}

// The watched job, oldest first, whose regions the burst touches
HarqMonitor::Watched* HarqMonitor::owner(uint64_t addr, uint32_t beats, uint8_t& region) {
  pen::Range burst{addr, 16ull * beats};
  for (Watched* w : watched_) {
    const Job& job = *w->job;
    if (job.done || job.discarded) continue;
    const pen::StatePrediction& st = job.pred.state;
    pen::Range bitmap{job.desc.unrec_addr, job.pred.bitmap.size()};
    pen::Range header{st.addr, pen::STATE_HDR_BYTES};
    pen::Range rest{st.addr + pen::STATE_HDR_BYTES, st.image.bytes() - pen::STATE_HDR_BYTES};
    pen::Range word{st.word_addr, pen::BEAT_BYTES};
    pen::Range scratch = job.pred.scratch;
    pen::Range state_in{job.desc.state_in, pen::STATE_AREA_BYTES};
    pen::Range block{job.desc.block_base, static_cast<uint64_t>(job.segments) * job.desc.stride};
    region = R_NONE;
    if (st.resume && burst.overlaps(state_in)) region = R_STATE_IN;
    else if (st.keep && burst.overlaps(header)) region = R_HEADER;
    else if (st.keep && burst.overlaps(rest)) region = R_REST;
    else if (st.keep && burst.overlaps(word)) region = R_WORD;
    else if (job.pred.has_bitmap && burst.overlaps(bitmap)) region = R_BITMAP;
    else if (burst.overlaps(scratch)) region = R_SCRATCH;
    else if (burst.overlaps(block)) region = R_BLOCK;
    if (region != R_NONE) return w;
  }
  return nullptr;
}

void HarqMonitor::on_ar(uint64_t addr, uint32_t beats, const uint8_t* data) {
  (void)addr;
  (void)beats;
  (void)data;
}

// The clear of a DECODE with KEEP writes a word of zeros
void HarqMonitor::on_write(uint64_t addr, const uint8_t* data, uint16_t strobes) {
  for (Watched* w : watched_) {
    const Job& job = *w->job;
    if (job.done || !job.pred.state.clears || addr != job.pred.state.word_addr || w->clear_checked) continue;
    w->clear_checked = true;
    for (int b = 0; b < 16; b++)
      if ((strobes >> b & 1) && data[b]) fail(*w, "generation word cleared with a value other than 0");
    return;
  }
}

void HarqMonitor::on_aw(uint64_t addr, uint32_t beats) {
  uint8_t region = R_NONE;
  Watched* w = owner(addr, beats, region);
  if (!w) return;
  const Job& job = *w->job;
  const pen::StatePrediction& st = job.pred.state;
  uint32_t rest_total = static_cast<uint32_t>((st.image.bytes() - pen::STATE_HDR_BYTES) / 16);
  bool bitmap_done = w->bitmap_beats * 16ull >= job.pred.bitmap.size() && w->bitmap_open == 0;

  // A DECODE with KEEP clears the word, and has its response, before any other write
  if (st.clears && !w->clear_beats) {
    if (region == R_WORD) {
      w->clear_beats += beats;
      w->clear_open++;
      bursts_.push_back({addr, beats, w, R_CLEAR});
      return;
    }
    fail(*w, "write at " + hex(addr) + " before the generation word was cleared");
  } else if (st.clears && w->clear_open && region != R_STATE_IN) {
    fail(*w, "write at " + hex(addr) + " before the clear of the generation word has its response");
  }
  switch (region) {
    case R_STATE_IN:
      fail(*w, "write at " + hex(addr) + " into state-in");
      break;
    case R_BITMAP:
      if (w->rest_beats || w->header_beats || w->word_beats) fail(*w, "unrecovered bitmap written after the image");
      w->bitmap_beats += beats;
      w->bitmap_open++;
      break;
    case R_REST:
      if (!bitmap_done) fail(*w, "image written before the unrecovered bitmap has its responses");
      if (w->header_beats || w->word_beats) fail(*w, "image bitmaps or body written after the header");
      w->rest_beats += beats;
      w->rest_open++;
      break;
    case R_HEADER:
      if (!bitmap_done) fail(*w, "image header written before the unrecovered bitmap has its responses");
      if (w->rest_beats < rest_total || w->rest_open)
        fail(*w, "image header issued before the bitmaps and body have all their responses");
      if (w->word_beats) fail(*w, "image header written after the generation word");
      w->header_beats += beats;
      w->header_open++;
      break;
    case R_WORD:
      if (w->header_beats < pen::STATE_HDR_BYTES / 16 || w->header_open)
        fail(*w, "generation word issued before the header has all its responses");
      w->word_beats += beats;
      break;
    case R_SCRATCH: {
      if (!st.resume || st.in.kind != pen::STATE_ELIM) break;
      const uint64_t stride = job.desc.stride;
      const uint32_t erased = st.in.erased;
      for (uint32_t b = 0; b < beats; b++) {
        uint64_t at = addr + 16ull * b;
        if (at < job.desc.scratch_base) continue;
        uint64_t slot = (at - job.desc.scratch_base) / stride;
        if (slot == 0 || slot > 2ull * erased) continue;
        uint32_t work = static_cast<uint32_t>(slot - 1);
        w->pairs[work % erased] |= static_cast<uint8_t>(1u << (work / erased));
      }
      break;
    }
    default:
      break;
  }
  if (region != R_SCRATCH && region != R_STATE_IN && region != R_BLOCK) bursts_.push_back({addr, beats, w, region});
}

void HarqMonitor::on_b(uint64_t addr, uint32_t beats, uint8_t resp) {
  (void)resp;
  for (auto it = bursts_.begin(); it != bursts_.end(); ++it) {
    if (it->addr != addr || it->beats != beats) continue;
    Watched& w = *it->owner;
    if (it->region == R_BITMAP && w.bitmap_open) w.bitmap_open--;
    if (it->region == R_REST && w.rest_open) w.rest_open--;
    if (it->region == R_HEADER && w.header_open) w.header_open--;
    if (it->region == R_CLEAR && w.clear_open) w.clear_open--;
    bursts_.erase(it);
    return;
  }
}

void HarqMonitor::finish(Watched& w) {
  const Job& job = *w.job;
  const pen::StatePrediction& st = job.pred.state;
  if (job.record.kept && st.keep) {
    uint32_t rest_total = static_cast<uint32_t>((st.image.bytes() - pen::STATE_HDR_BYTES) / 16);
    if (w.rest_beats < rest_total || w.header_beats < pen::STATE_HDR_BYTES / 16 || w.word_beats < 1)
      fail(w, "KEPT set without the whole image and generation word written");
  }
  if (!job.record.kept && w.word_beats) fail(w, "generation word written without KEPT");
  bool dispatched = job.record.outcome != pen::OUT_BAD_DESCRIPTOR && job.record.outcome != pen::OUT_PROFILE_INVALID &&
                    job.record.outcome != pen::OUT_ABORTED;
  if (st.clears && dispatched && !w.clear_beats) fail(w, "DECODE with KEEP ran without clearing the generation word");

  // Work slots of a RESUME from an ELIM image
  if (st.resume && st.in.kind == pen::STATE_ELIM) {
    const std::vector<uint32_t>& numbering = st.in_numbering;
    auto last = last_pairs_.find(job.desc.scratch_base);
    for (const auto& pair : w.pairs) {
      uint32_t ordinal = pair.first;
      if (pair.second == 3) fail(w, "both work slots of ordinal " + std::to_string(ordinal) + " written");
      bool known = ordinal < numbering.size();
      if (known && !st.in.open[numbering[ordinal]])
        fail(w, "work slot of segment " + std::to_string(numbering[ordinal]) + " written, which state-in holds as not open");
      if (last != last_pairs_.end()) {
        auto before = last->second.find(ordinal);
        bool still_open = known && st.in.open[numbering[ordinal]];
        if (before != last->second.end() && before->second != 3 && still_open && (before->second & pair.second))
          fail(w, "work slot of ordinal " + std::to_string(ordinal) + " that state-in names written");
      }
    }
    // A slot written by an attempt that a CRC failure ended names nothing, so
    // after a retry the named slots are not known
    if (job.record.kept && job.record.attempts == 1) last_pairs_[job.desc.scratch_base] = w.pairs;
    else if (job.record.kept) last_pairs_.erase(job.desc.scratch_base);
  } else if (job.record.kept) {
    last_pairs_.erase(job.desc.scratch_base);
  }
  bursts_.erase(std::remove_if(bursts_.begin(), bursts_.end(), [&](const Burst& b) { return b.owner == &w; }),
                bursts_.end());
  watched_.erase(std::remove(watched_.begin(), watched_.end(), &w), watched_.end());
  delete &w;
}

}  // namespace tb
