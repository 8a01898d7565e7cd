// ============================================================================
// pen_model.cpp : job predictions of the reference model
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <sstream>
#include <stdexcept>

#include "pen_model_int.h"

namespace pen {

// ============================================================================
// Prediction lookups
// ============================================================================

void Prediction::build_index() {
  index.clear();
  for (uint32_t i = 0; i < writes.size(); i++) index.emplace_back(writes[i].addr, i);
  std::sort(index.begin(), index.end());
}

bool Prediction::expected(uint64_t addr, uint8_t& value) const {
  auto it = std::upper_bound(index.begin(), index.end(),
                             std::make_pair(addr, uint32_t(0xFFFFFFFFu)));
  while (it != index.begin()) {
    --it;
    const WriteChunk& w = writes[it->second];
    if (addr >= w.addr && addr < w.addr + w.bytes.size()) {
      value = w.bytes[addr - w.addr];
      return true;
    }
    // chunks never overlap, so only the nearest start can hold addr
    break;
  }
  return false;
}

bool Prediction::free_write(uint64_t addr) const {
  if (scratch.contains(addr)) return true;
  for (const Range& r : free_writes) {
    if (r.contains(addr)) return true;
  }
  return false;
}

std::string Prediction::summary() const {
  std::ostringstream s;
  s << record.to_string() << " erased " << erased.size() << " determined " << determined.size()
    << " written " << written.size() << " reads " << data_reads.size();
  return s.str();
}

// ============================================================================
// Model state
// ============================================================================

Model::Model() { reset(); }

void Model::reset() {
  for (Slot& s : slots_) s = Slot();
  next_seq_ = 0;
  posted_.clear();
  images_.clear();
  words_.clear();
  segments_.clear();
}

void Model::apply_abort(uint16_t target_seq) {
  for (const Posted& p : posted_) {
    if (p.seq == target_seq && p.opcode == OP_LOAD_PROFILE) {
      slots_[p.profile] = Slot();
    }
  }
}

void Model::invalidate_slot(uint32_t slot, bool keep_reserved) {
  slots_.at(slot).valid = false;
  slots_.at(slot).keep_reserved = keep_reserved;
}

void Model::release_slot(uint32_t slot) {
  if (!slots_.at(slot).valid) slots_.at(slot) = Slot();
}

void Model::install_profile(uint32_t slot, const Code& code, uint32_t edge_offset,
                            uint32_t ptr_offset) {
  Slot& s = slots_.at(slot);
  s.valid = true;
  s.keep_reserved = false;
  s.code = code;
  s.edge_range = {edge_offset, code.edge_words()};
  s.ptr_range = {ptr_offset, code.ptr_words()};
  SparseMemory image;
  image.write_block(0, code.image());
  s.identity = profile_identity(image, 0);
}

namespace {

Record base_record(const Descriptor& d, uint16_t seq) {
  Record r;
  r.sequence = seq;
  r.tag = d.tag;
  r.opcode = d.opcode;
  return r;
}

uint32_t popcount(const std::vector<uint8_t>& bytes) {
  uint32_t c = 0;
  for (uint8_t b : bytes) c += uint32_t(__builtin_popcount(b));
  return c;
}

}  // namespace

Prediction Model::predict(const Descriptor& desc, uint16_t seq, const MemView& mem,
                          const Faults& faults) {
  Prediction p;
  next_seq_ = uint16_t(seq + 1);
  if (descriptor_bad(desc)) {
    p.sequence = seq;
    p.opcode = desc.opcode;
    p.record = base_record(desc, seq);
    p.record.outcome = OUT_BAD_DESCRIPTOR;
  } else if (desc.opcode == OP_LOAD_PROFILE) {
    p = predict_load(desc, mem, faults);
  } else if (desc.opcode == OP_ABORT) {
    p = predict_abort(desc);
  } else {
    p = predict_coding(desc, mem, faults);
  }
  p.sequence = seq;
  p.opcode = desc.opcode;
  for (Record* r : {&p.record, &p.record_stopped, &p.record_aborted_queued, &p.record_not_found}) {
    r->sequence = seq;
    r->tag = desc.tag;
    r->opcode = desc.opcode;
  }
  if (p.record_aborted_queued.outcome == OUT_COMPLETE) {
    p.record_aborted_queued = base_record(desc, seq);
    p.record_aborted_queued.outcome = OUT_ABORTED;
  }
  if (p.record_stopped.outcome == OUT_COMPLETE) {
    p.record_stopped.outcome = OUT_ABORTED;
  }
  p.build_index();
  remember_chain(desc, seq, p);

  posted_.push_back({seq, desc.opcode, desc.profile});
  if (posted_.size() > CONTEXTS) posted_.erase(posted_.begin());
  return p;
}

Prediction Model::predict_fetch_error(uint16_t seq) {
  Prediction p;
  next_seq_ = uint16_t(seq + 1);
  p.sequence = seq;
  p.record.sequence = seq;
  p.record.outcome = OUT_BUS_ERROR;
  p.record_stopped = p.record;
  p.record_aborted_queued = p.record;
  posted_.push_back({seq, OP_NONE, 0});
  if (posted_.size() > CONTEXTS) posted_.erase(posted_.begin());
  return p;
}

// ============================================================================
// ABORT
// ============================================================================

Prediction Model::predict_abort(const Descriptor& desc) {
  Prediction p;
  // The ABORT is fetched with at most seven earlier jobs still in contexts.
  uint32_t back = CONTEXTS - 1;
  p.found_possible = false;
  for (size_t i = posted_.size() > back ? posted_.size() - back : 0; i < posted_.size(); i++) {
    if (posted_[i].seq == desc.target_seq) p.found_possible = true;
  }
  p.record.outcome = p.found_possible ? OUT_COMPLETE : OUT_NOT_FOUND;
  p.record_not_found.outcome = OUT_NOT_FOUND;
  return p;
}

// ============================================================================
// LOAD_PROFILE
// ============================================================================

Prediction Model::predict_load(const Descriptor& desc, const MemView& mem, const Faults& faults) {
  Prediction p;
  Slot& target = slots_[desc.profile];
  target = Slot();

  std::vector<Range> edges, ptrs;
  for (uint32_t s = 0; s < SLOTS; s++) {
    if (s == desc.profile) continue;
    if (slots_[s].valid || slots_[s].keep_reserved) {
      edges.push_back(slots_[s].edge_range);
      ptrs.push_back(slots_[s].ptr_range);
    }
  }
  ImageResult img = parse_image(mem, desc.image_addr, desc.edge_offset, desc.ptr_offset, edges, ptrs);
  p.meta_reads.push_back(img.read_range);
  if (any_overlap(faults.read_errors, img.read_range)) {
    p.record.outcome = OUT_BUS_ERROR;
  } else {
    p.record.outcome = img.outcome;
  }
  if (p.record.outcome == OUT_COMPLETE) {
    target.valid = true;
    target.code = std::move(img.code);
    target.edge_range = img.edge_range;
    target.ptr_range = img.ptr_range;
    std::vector<uint8_t> bytes(img.read_range.size);
    mem.read_block(img.read_range.base, bytes.data(), bytes.size());
    target.identity = crc32(bytes.data(), bytes.size());
  }
  p.record_stopped.outcome = OUT_ABORTED;
  return p;
}

// ============================================================================
// DECODE and ENCODE
// ============================================================================

// Values of the written binary segments by the rank rule
void binary_values_ml(const JobMemory& job, const std::vector<uint8_t>& erased,
                      const std::vector<uint32_t>& wanted,
                      std::vector<std::vector<uint8_t>>& values) {
  const Code& code = job.code;
  Gf2Solve s = gf2_solve(code, erased);
  std::vector<int32_t> column(code.n, -1);
  for (uint32_t j = 0; j < s.columns; j++) column[s.variable[j]] = int32_t(j);
  uint32_t rows = uint32_t(s.check.size());
  uint32_t t = job.d.seg_size;
  const uint32_t chunk = 4096;
  std::vector<std::vector<uint8_t>> received(code.n);
  for (uint32_t start = 0; start < t; start += chunk) {
    uint32_t len = std::min(chunk, t - start);
    std::vector<uint8_t> rhs(size_t(rows) * len, 0);
    for (uint32_t r = 0; r < rows; r++) {
      uint8_t* dst = &rhs[size_t(r) * len];
      for (uint16_t u : code.rows[s.check[r]]) {
        if (erased[u]) continue;
        if (received[u].empty()) received[u] = job.payload(u);
        for (uint32_t b = 0; b < len; b++) dst[b] ^= received[u][start + b];
      }
    }
    for (const auto& op : s.ops) {
      uint8_t* dst = &rhs[size_t(op.first) * len];
      const uint8_t* src = &rhs[size_t(op.second) * len];
      for (uint32_t b = 0; b < len; b++) dst[b] ^= src[b];
    }
    for (uint32_t i = 0; i < wanted.size(); i++) {
      int32_t j = column[wanted[i]];
      if (j < 0 || !s.determined[j]) throw std::logic_error("value of an undetermined segment");
      const uint8_t* src = &rhs[size_t(s.pivot_row[j]) * len];
      std::copy(src, src + len, values[i].begin() + start);
    }
  }
}

// Values of the written binary segments in peeling order
void binary_values_peel(const JobMemory& job, const std::vector<uint8_t>& erased,
                        const std::vector<uint32_t>& wanted,
                        std::vector<std::vector<uint8_t>>& values) {
  const Code& code = job.code;
  PeelRun run = peel(code, erased, false);
  std::vector<std::vector<uint8_t>> known(code.n);
  auto value = [&](uint32_t u) -> const std::vector<uint8_t>& {
    if (known[u].empty()) {
      if (erased[u]) throw std::logic_error("peeling read an unresolved segment");
      known[u] = job.payload(u);
    }
    return known[u];
  };
  for (uint32_t i = 0; i < run.before_first_inact; i++) {
    const PeelEntry& e = run.record[i];
    std::vector<uint8_t> x(job.d.seg_size, 0);
    for (uint16_t u : code.rows[e.check]) {
      if (u == e.variable) continue;
      const std::vector<uint8_t>& y = value(u);
      for (uint32_t b = 0; b < x.size(); b++) x[b] ^= y[b];
    }
    known[e.variable] = std::move(x);
  }
  for (uint32_t i = 0; i < wanted.size(); i++) values[i] = value(wanted[i]);
}

// ============================================================================
// Decoding attempts
// ============================================================================

std::vector<uint8_t> source_bitmap(uint32_t k, const std::vector<uint8_t>& flags) {
  std::vector<uint8_t> bm(bitmap_bytes(k), 0);
  for (uint32_t i = 0; i < k; i++) {
    if (flags[i]) bm[i / 8] |= uint8_t(1u << (i % 8));
  }
  return bm;
}

void decode_attempts(const Descriptor& desc, const Code& code, const MemView& mem, const Faults& faults,
                     std::vector<uint8_t>& erased, bool keep, Prediction& p, DecodeRun& run) {
  Record& rec = p.record;
  const uint32_t n = code.n;
  const uint32_t k = code.k;
  const bool want_parity = desc.opcode == OP_ENCODE || desc.restore_parity;
  JobMemory job{desc, code, mem};

  auto finish_failed = [&](uint8_t outcome) {
    rec.outcome = outcome;
    rec.recovered = 0;
    rec.restored = 0;
    p.bitmap = source_bitmap(k, erased);
  };

  for (uint32_t attempt = 0;; attempt++) {
    p.erased.clear();
    for (uint32_t i = 0; i < n; i++) {
      if (erased[i]) p.erased.push_back(i);
    }
    const uint32_t e = uint32_t(p.erased.size());
    rec.attempts = uint8_t(attempt + 1);
    rec.inactivations = 0;
    rec.rank = 0;
    rec.cap_erasures = false;
    rec.cap_inact = false;
    p.determined.clear();
    p.data_reads.clear();
    run.written.clear();
    run.values.clear();
    run.state.assign(n, VS_RECEIVED);
    run.by_rank = code.kind == KIND_BINARY;
    if (e == 0) {
      rec.outcome = OUT_COMPLETE;
      break;
    }

    // Structure phase
    std::vector<uint8_t>& state = run.state;
    std::vector<uint32_t> read_segments;
    uint32_t need = 0;
    uint32_t rank = 0;
    if (code.kind == KIND_BINARY) {
      BinaryStructure b = binary_structure(code, erased);
      if (!b.consistent) {
        std::fprintf(stderr, "pen_model: inactivation result differs from the rank rule\n");
      }
      rec.cap_erasures = b.cap_erasures;
      rec.cap_inact = b.cap_inact;
      rec.inactivations = uint8_t(b.inactivations);
      rec.rank = uint8_t(b.rank);
      rank = b.rank;
      run.by_rank = !b.cap_erasures && !b.cap_inact;
      state = run.by_rank ? b.ml_state : b.state;
      need = e + b.rank;
      std::vector<uint8_t> used(n, 0);
      for (const auto* list : {&b.record_checks, &b.pivot_checks}) {
        for (uint32_t c : *list) {
          for (uint16_t u : code.rows[c]) {
            if (!erased[u]) used[u] = 1;
          }
        }
      }
      for (uint32_t i = 0; i < n; i++) {
        if (used[i]) read_segments.push_back(i);
      }
    } else {
      RsStructure r = rs_structure(code, erased);
      for (uint32_t i : p.erased) state[i] = r.determined ? VS_DETERMINED : VS_UNKNOWN;
      need = desc.trailers ? e : 0;
      // A received segment is read when a computed target has a non-zero
      // coefficient for it. Without trailers only written targets are computed.
      if (r.determined) {
        for (size_t j = 0; j < r.received.size(); j++) {
          bool needed = false;
          for (size_t t = 0; t < r.erased.size(); t++) {
            bool computed = desc.trailers || r.erased[t] < k || want_parity;
            if (computed && r.recovery[t][j] != 0) needed = true;
          }
          if (needed) read_segments.push_back(r.received[j]);
        }
      }
    }
    bool open_left = false;
    for (uint32_t i : p.erased) {
      if (state[i] == VS_DETERMINED) {
        p.determined.push_back(i);
      } else {
        open_left = true;
      }
    }

    // No data phase and no scratch when nothing is determined, or when a
    // DECODE without RESTORE_PARITY has no erased source to write. Under
    // KEEP a binary job within capacity still computes every open partial
    // value, and slot 0 holds the generation word.
    bool source_erased = !p.erased.empty() && p.erased.front() < k;
    bool data_phase = !(p.determined.empty() || (!want_parity && !source_erased));
    if (keep && run.by_rank && open_left) data_phase = true;
    if (!data_phase) {
      need = 0;
      read_segments.clear();
    }
    if (keep) need = !data_phase ? 1 : run.by_rank ? 1 + 2 * e + rank : 1 + need;

    // Scratch check
    if (need > desc.scratch_slots) {
      finish_failed(OUT_SCRATCH_TOO_SMALL);
      break;
    }

    for (uint32_t i : p.determined) {
      if (i < k || want_parity) run.written.push_back(i);
    }
    bool complete = true;
    for (uint32_t i : p.erased) {
      if ((i < k || want_parity) && state[i] != VS_DETERMINED) complete = false;
    }

    // Data phase reads
    for (uint32_t i : read_segments) p.data_reads.push_back(job.read_range(i));
    bool read_error = false;
    for (const Range& r : p.data_reads) read_error |= any_overlap(faults.read_errors, r);

    // Values of the written segments
    std::vector<uint32_t>& written = run.written;
    std::vector<std::vector<uint8_t>>& values = run.values;
    values.assign(written.size(), std::vector<uint8_t>(desc.seg_size, 0));
    if (!written.empty()) {
      if (code.kind == KIND_BINARY) {
        if (run.by_rank) {
          binary_values_ml(job, erased, written, values);
        } else {
          binary_values_peel(job, erased, written, values);
        }
      } else {
        RsStructure r = rs_structure(code, erased);
        std::vector<int32_t> row(n, -1);
        for (uint32_t j = 0; j < r.erased.size(); j++) row[r.erased[j]] = int32_t(j);
        for (size_t t = 0; t < r.received.size(); t++) {
          std::vector<uint8_t> x = job.payload(r.received[t]);
          for (uint32_t w = 0; w < written.size(); w++) {
            uint8_t f = r.recovery[row[written[w]]][t];
            if (f == 0) continue;
            for (uint32_t b = 0; b < desc.seg_size; b++) values[w][b] ^= gf_mul(f, x[b]);
          }
        }
      }
    }
    if (read_error) {
      finish_failed(OUT_BUS_ERROR);
      run.segment_writes = true;
      break;
    }

    // Trailers of the segments read
    if (desc.trailers) {
      std::vector<uint32_t> fresh;
      for (uint32_t i : read_segments) {
        if (!job.crc_ok(i)) fresh.push_back(i);
      }
      if (!fresh.empty()) {
        run.crc_total += uint32_t(fresh.size());
        for (uint32_t i : fresh) {
          run.crc_failed.push_back(i);
          erased[i] = 1;
        }
        if (attempt >= desc.retry_limit) {
          p.erased.clear();
          for (uint32_t i = 0; i < n; i++) {
            if (erased[i]) p.erased.push_back(i);
          }
          finish_failed(OUT_CRC_ERROR);
          written.clear();
          break;
        }
        continue;
      }
    }

    // Clean attempt
    rec.outcome = complete ? OUT_COMPLETE : OUT_PARTIAL;
    run.segment_writes = true;
    for (uint32_t i : written) {
      if (i < k) {
        rec.recovered++;
      } else {
        rec.restored++;
      }
    }
    for (uint32_t i = 0; i < k; i++) {
      if (erased[i] && !std::binary_search(written.begin(), written.end(), i)) {
        p.bitmap[i / 8] |= uint8_t(1u << (i % 8));
      }
    }
    break;
  }
}

// Segment, bitmap and state image writes of a coding job whose outcome and
// bitmap are decided, with the write errors the test injects
void finish_coding(const Descriptor& desc, const Code& code, const MemView& mem, const Faults& faults,
                   const std::vector<uint8_t>& erased, DecodeRun& run, Prediction& p) {
  Record& rec = p.record;
  const uint32_t k = code.k;
  JobMemory job{desc, code, mem};
  std::vector<uint32_t>& written = run.written;
  auto fail = [&]() {
    rec.outcome = OUT_BUS_ERROR;
    rec.recovered = 0;
    rec.restored = 0;
    rec.new_pivots = 0;
    rec.arrivals_used = 0;
    rec.newly_determined = 0;
  };

  // Segments
  if (run.segment_writes) {
    for (uint32_t w = 0; w < written.size(); w++) {
      uint32_t i = written[w];
      p.writes.push_back({job.segment_addr(i), W_PAYLOAD, i, run.values[w]});
      if (desc.trailers) {
        std::vector<uint8_t> t(BEAT_BYTES, 0);
        uint32_t c = crc32(run.values[w].data(), run.values[w].size());
        t[0] = uint8_t(c >> 24);
        t[1] = uint8_t(c >> 16);
        t[2] = uint8_t(c >> 8);
        t[3] = uint8_t(c);
        p.writes.push_back({job.segment_addr(i) + desc.seg_size, W_TRAILER, i, t});
      }
    }
  }
  bool clean = rec.outcome == OUT_COMPLETE || rec.outcome == OUT_PARTIAL;
  if (clean) {
    bool write_error = false;
    for (const WriteChunk& w : p.writes) {
      write_error |= any_overlap(faults.write_errors, {w.addr, w.bytes.size()});
    }
    if (write_error) {
      fail();
      p.bitmap = source_bitmap(k, erased);
      clean = false;
    } else if (any_overlap(faults.write_errors, {desc.unrec_addr, p.bitmap.size()})) {
      // The bitmap goes out with its normal contents before the error is seen
      fail();
      clean = false;
    }
  }
  p.writes_required = clean;
  p.written = clean ? written : std::vector<uint32_t>();
  p.crc_failed = run.crc_failed;
  p.writes.push_back({desc.unrec_addr, W_BITMAP, 0, p.bitmap});
  rec.unrecovered = uint16_t(popcount(p.bitmap));
  rec.crc_failures = uint16_t(run.crc_total);

  // State image after the bitmap: bitmaps and body, header, generation word
  StatePrediction& st = p.state;
  if (clean && st.keep) {
    const StateImage& img = st.image;
    std::vector<uint8_t> doc = img.documented();
    uint64_t bitmaps = STATE_HDR_BYTES;
    uint64_t body = bitmaps + 32ull * img.bitmap_beats();
    Range header{st.addr, STATE_HDR_BYTES};
    Range rest{st.addr + bitmaps, img.bytes() - bitmaps};
    Range word{st.word_addr, BEAT_BYTES};
    const bool rest_error = any_overlap(faults.write_errors, rest);
    const bool header_error = any_overlap(faults.write_errors, header);
    p.writes.push_back({st.addr + bitmaps, W_STATE, 0, std::vector<uint8_t>(doc.begin() + bitmaps, doc.end())});
    if (img.body_beats) p.free_writes.push_back({st.addr + body, 16ull * img.body_beats});

    // No header follows an error on the bitmaps or the body
    if (!rest_error) {
      p.writes.push_back({st.addr, W_STATE, 0, std::vector<uint8_t>(doc.begin(), doc.begin() + 0x3C)});
      p.free_writes.push_back({st.addr + 0x3C, 4});
    }

    // A failed image leaves its writes permitted only, and its segments
    // count as not written
    if (rest_error || header_error) {
      fail();
      p.writes_required = false;
      p.written.clear();
    } else if (any_overlap(faults.write_errors, word)) {
      fail();
      st.word_open = true;
    } else {
      st.kept = true;
      rec.kept = true;
    }
  }

  p.bitmap_stopped = source_bitmap(k, erased);
  p.record_stopped = rec;
  p.record_stopped.outcome = OUT_ABORTED;
  p.record_stopped.recovered = 0;
  p.record_stopped.restored = 0;
  p.record_stopped.unrecovered = uint16_t(popcount(p.bitmap_stopped));
  p.record_stopped.new_pivots = 0;
  p.record_stopped.arrivals_used = 0;
  p.record_stopped.newly_determined = 0;
  p.record_stopped.kept = false;
}

// Documented part of the image that a DECODE, or a RESUME from an ERASURES
// image, writes once its last attempt is clean
void decode_image(const Descriptor& desc, const Code& code, const Slot& slot, const std::vector<uint8_t>& erased,
                  const DecodeRun& run, const Record& rec, uint32_t generation, StatePrediction& st) {
  StateImage& img = st.image;
  img = StateImage();
  img.kind = code.kind == KIND_BINARY && !rec.cap_erasures && !rec.cap_inact ? STATE_ELIM : STATE_ERASURES;
  img.profile = desc.profile;
  img.trailers = desc.trailers;
  img.restore_parity = desc.restore_parity;
  img.generation = generation;
  img.identity = slot.identity;
  img.n = code.n;
  img.k = code.k;
  img.seg_size = desc.seg_size;
  img.stride = desc.stride;
  img.block_base = desc.block_base;
  img.scratch_base = desc.scratch_base;
  img.invalid.assign(code.n, 0);
  img.open.assign(code.n, 0);
  st.numbering.clear();
  const bool rs_solved = code.kind == KIND_RS && rs_image_determined(code, erased, desc.restore_parity);
  for (uint32_t v = 0; v < code.n; v++) {
    if (!erased[v]) continue;
    st.numbering.push_back(v);
    img.invalid[v] = !std::binary_search(run.written.begin(), run.written.end(), v);
    img.open[v] = code.kind == KIND_RS ? !rs_solved : run.state[v] != VS_DETERMINED;
    img.invalid_count += img.invalid[v];
    img.open_count += img.open[v];
  }
  if (img.kind == STATE_ELIM) {
    img.erased = uint32_t(st.numbering.size());
    img.inactivations = rec.inactivations;
    img.free_columns = uint32_t(rec.inactivations) - rec.rank;
    img.body_beats = elim_body_beats(img.open_count);
  } else {
    st.numbering.clear();
  }
}

// Areas of a DECODE with KEEP or a RESUME that must not overlap (section 5)
bool state_areas_overlap(const Descriptor& d, const Code& code) {
  Range block{d.block_base, uint64_t(code.n) * d.stride};
  Range arrivals{d.erasure_addr, 16ull * ((code.n + 127) / 128)};
  Range unrec{d.unrec_addr, bitmap_bytes(code.k)};
  Range scratch{d.scratch_base, uint64_t(d.scratch_slots) * d.stride};
  Range in{d.state_in, STATE_AREA_BYTES};
  Range out{d.state_out, STATE_AREA_BYTES};
  bool resume = d.opcode == OP_RESUME;
  for (const Range& r : {block, arrivals, unrec}) {
    if (scratch.overlaps(r)) return true;
  }
  if (d.keep) {
    if (resume && out.overlaps(in)) return true;
    for (const Range& r : {block, arrivals, unrec, scratch}) {
      if (out.overlaps(r)) return true;
    }
  }
  if (resume) {
    for (const Range& r : {block, unrec, scratch}) {
      if (in.overlaps(r)) return true;
    }
  }
  return false;
}

Prediction Model::predict_coding(const Descriptor& desc, const MemView& mem, const Faults& faults) {
  Prediction p;
  Record& rec = p.record;
  const Slot& slot = slots_[desc.profile];
  if (!slot.valid) {
    rec.outcome = OUT_PROFILE_INVALID;
    return p;
  }
  const Code& code = slot.code;
  bool keep = desc.keep && desc.opcode != OP_ENCODE;
  if ((keep || desc.opcode == OP_RESUME) && state_areas_overlap(desc, code)) {
    rec.outcome = OUT_BAD_DESCRIPTOR;
    return p;
  }
  if (desc.check && desc.opcode == OP_DECODE) {
    if (code.kind == KIND_RS) return predict_rs_check(desc, code, mem, faults);
    return predict_check(desc, code, mem, faults);
  }
  const uint32_t n = code.n;
  const uint32_t k = code.k;

  p.scratch = {desc.scratch_base, uint64_t(desc.scratch_slots) * desc.stride};
  p.has_bitmap = true;
  p.bitmap_addr = desc.unrec_addr;
  p.bitmap.assign(bitmap_bytes(k), 0);
  p.state.keep = keep;
  p.state.addr = desc.state_out;
  p.state.word_addr = desc.scratch_base;
  if (desc.opcode == OP_RESUME) {
    predict_resume(desc, code, mem, faults, p);
    return p;
  }

  // A DECODE with KEEP clears the generation word before it reads anything
  if (keep) {
    p.state.clears = true;
    if (any_overlap(faults.write_errors, {desc.scratch_base, BEAT_BYTES})) {
      std::vector<uint8_t> all(n, 0);
      std::fill(all.begin(), all.begin() + k, 1);
      rec.attempts = 1;
      rec.outcome = OUT_BUS_ERROR;
      for (uint32_t i = 0; i < k; i++) p.erased.push_back(i);
      p.bitmap = source_bitmap(k, all);
      p.state.word_open = true;
      DecodeRun none;
      finish_coding(desc, code, mem, faults, all, none, p);
      return p;
    }
  }

  // Erasure intake
  std::vector<uint8_t> erased(n, 0);
  if (desc.opcode == OP_ENCODE) {
    for (uint32_t i = k; i < n; i++) erased[i] = 1;
  } else {
    Range bm{desc.erasure_addr, uint64_t((n + 127) / 128) * BEAT_BYTES};
    p.meta_reads.push_back(bm);
    if (any_overlap(faults.read_errors, bm)) {
      std::fill(erased.begin(), erased.begin() + k, 1);
      rec.attempts = 1;
      rec.outcome = OUT_BUS_ERROR;
      for (uint32_t i = 0; i < k; i++) p.erased.push_back(i);
      DecodeRun none;
      p.bitmap = source_bitmap(k, erased);
      finish_coding(desc, code, mem, faults, erased, none, p);
      return p;
    }
    for (uint32_t i = 0; i < n; i++) erased[i] = (mem.read(desc.erasure_addr + i / 8) >> (i % 8)) & 1u;
  }

  DecodeRun run;
  decode_attempts(desc, code, mem, faults, erased, keep, p, run);
  if (keep) decode_image(desc, code, slot, erased, run, rec, 1, p.state);
  finish_coding(desc, code, mem, faults, erased, run, p);
  return p;
}

}  // namespace pen
