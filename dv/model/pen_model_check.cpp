// ============================================================================
// pen_model_check.cpp : residual checks and CHECK decoding
// ============================================================================

#include <algorithm>
#include <cstring>
#include <functional>
#include <map>
#include <set>
#include <stdexcept>

#include "pen_model_int.h"

namespace pen {

// ============================================================================
// Labels
// ============================================================================

uint32_t check_label(uint32_t check) {
  uint32_t x = 0x9E370000u | check;
  x ^= x >> 16;
  x *= 0x7FEB352Du;
  x ^= x >> 15;
  x *= 0x846CA68Bu;
  return x ^ (x >> 16);
}

namespace {

using Bits = std::vector<uint64_t>;

bool bit(const Bits& b, uint32_t i) { return (b[i >> 6] >> (i & 63)) & 1u; }
void flip(Bits& b, uint32_t i) { b[i >> 6] ^= uint64_t(1) << (i & 63); }

// Erased variables that peeling alone resolves. The set does not depend on
// the order in which checks are taken.
std::vector<uint8_t> peel_closure(const Code& code, const std::vector<uint8_t>& erased) {
  std::vector<uint32_t> open(code.m, 0);
  std::vector<uint8_t> resolved(code.n, 0);
  for (uint32_t v = 0; v < code.n; v++) {
    if (!erased[v]) continue;
    for (uint16_t c : code.cols[v]) open[c]++;
  }
  std::vector<uint32_t> ready;
  for (uint32_t c = 0; c < code.m; c++) {
    if (open[c] == 1) ready.push_back(c);
  }
  while (!ready.empty()) {
    uint32_t c = ready.back();
    ready.pop_back();
    if (open[c] != 1) continue;
    uint32_t v = code.n;
    for (uint16_t u : code.rows[c]) {
      if (erased[u] && !resolved[u]) v = u;
    }
    resolved[v] = 1;
    for (uint16_t d : code.cols[v]) {
      open[d]--;
      if (open[d] == 1) ready.push_back(d);
    }
  }
  return resolved;
}

}  // namespace

// ============================================================================
// Residual parity-check matrix
// ============================================================================

namespace {

// Without given pivots the model picks its own, lowest row first. Given
// pivots must be checks of the system that are independent on the erased
// columns and span them.
ResidualInfo build_residual(const Code& code, const std::vector<uint8_t>& erased, bool capacity,
                            const std::vector<uint32_t>* given) {
  if (code.kind != KIND_BINARY) throw std::runtime_error("residual_info on an RS code");
  const uint32_t n = code.n;
  const uint32_t m = code.m;
  const uint32_t words = (n + 63) / 64;
  ResidualInfo info;
  info.capacity = capacity;

  // Rows of the system: every check, or under a capacity flag the checks
  // whose erased variables peeling alone resolves
  std::vector<uint8_t> in_system(m, 1);
  uint32_t resolved_count = 0;
  if (capacity) {
    std::vector<uint8_t> resolved = peel_closure(code, erased);
    for (uint32_t v = 0; v < n; v++) resolved_count += resolved[v];
    for (uint32_t c = 0; c < m; c++) {
      for (uint16_t v : code.rows[c]) {
        if (erased[v] && !resolved[v]) in_system[c] = 0;
      }
    }
  }

  std::vector<Bits> row(m);
  std::vector<uint32_t> active;
  for (uint32_t c = 0; c < m; c++) {
    if (!in_system[c]) continue;
    row[c].assign(words, 0);
    bool any = false;
    for (uint16_t v : code.rows[c]) {
      flip(row[c], v);
      any |= erased[v] != 0;
    }
    if (any) active.push_back(c);
  }

  // Elimination of the erased columns
  std::vector<uint8_t> pivot(m, 0);
  if (given) {
    std::vector<std::pair<uint32_t, uint32_t>> lead;
    for (uint32_t p : *given) {
      if (p >= m || !in_system[p] || pivot[p]) throw std::runtime_error("residual_info: bad pivot check");
      for (const auto& q : lead) {
        if (bit(row[p], q.first)) {
          for (uint32_t w = 0; w < words; w++) row[p][w] ^= row[q.second][w];
        }
      }
      uint32_t v = n;
      for (uint32_t u = 0; u < n && v == n; u++) {
        if (erased[u] && bit(row[p], u)) v = u;
      }
      if (v == n) throw std::runtime_error("residual_info: dependent pivot check");
      for (const auto& q : lead) {
        if (bit(row[q.second], v)) {
          for (uint32_t w = 0; w < words; w++) row[q.second][w] ^= row[p][w];
        }
      }
      lead.emplace_back(v, p);
      pivot[p] = 1;
      info.rank++;
    }
    for (uint32_t c : active) {
      if (pivot[c]) continue;
      for (const auto& q : lead) {
        if (bit(row[c], q.first)) {
          for (uint32_t w = 0; w < words; w++) row[c][w] ^= row[q.second][w];
        }
      }
    }
  } else {
    for (uint32_t v = 0; v < n; v++) {
      if (!erased[v]) continue;
      size_t at = active.size();
      for (size_t i = 0; i < active.size(); i++) {
        if (bit(row[active[i]], v)) {
          at = i;
          break;
        }
      }
      if (at == active.size()) continue;
      uint32_t p = active[at];
      pivot[p] = 1;
      info.rank++;
      active.erase(active.begin() + long(at));
      for (uint32_t c : active) {
        if (!bit(row[c], v)) continue;
        for (uint32_t w = 0; w < words; w++) row[c][w] ^= row[p][w];
      }
    }
  }
  if (capacity && info.rank != resolved_count) {
    throw std::logic_error("residual_info: kept system is not of full column rank");
  }

  // Residual rows over the received columns
  for (uint32_t c = 0; c < m; c++) {
    if (!in_system[c] || pivot[c]) continue;
    ResidualRow r;
    r.check = c;
    for (uint32_t w = 0; w < words; w++) {
      uint64_t x = row[c][w];
      while (x) {
        uint32_t j = w * 64 + uint32_t(__builtin_ctzll(x));
        x &= x - 1;
        if (erased[j]) throw std::runtime_error("residual_info: pivots leave an erased column in a residual row");
        r.segments.push_back(j);
      }
    }
    info.rows.push_back(std::move(r));
  }
  info.count = uint32_t(info.rows.size());

  // Columns, label sums and equal columns
  info.columns.assign(n, {});
  for (uint32_t r = 0; r < info.count; r++) {
    for (uint32_t j : info.rows[r].segments) info.columns[j].push_back(r);
  }
  info.mu.assign(n, 0);
  info.detectable.assign(n, 0);
  info.locatable.assign(n, 0);
  info.twin.assign(n, n);
  info.read.assign(n, 0);
  std::map<std::vector<uint32_t>, std::vector<uint32_t>> groups;
  for (uint32_t j = 0; j < n; j++) {
    for (uint32_t r : info.columns[j]) info.mu[j] ^= check_label(info.rows[r].check);
    info.detectable[j] = !info.columns[j].empty();
    if (info.detectable[j]) groups[info.columns[j]].push_back(j);
  }
  for (const auto& g : groups) {
    if (g.second.size() == 1) {
      info.locatable[g.second[0]] = 1;
      continue;
    }
    for (uint32_t j : g.second) info.twin[j] = g.second[0] != j ? g.second[0] : g.second[1];
  }
  std::map<uint32_t, const std::vector<uint32_t>*> by_label;
  for (const auto& g : groups) {
    uint32_t mu = info.mu[g.second[0]];
    if (mu == 0 || by_label.count(mu)) info.labels_unique = false;
    by_label[mu] = &g.first;
  }

  // Received segments of the checks the data phase sums
  for (uint32_t j = 0; j < n; j++) {
    if (erased[j]) continue;
    for (uint16_t c : code.cols[j]) info.read[j] |= in_system[c];
  }
  return info;
}

}  // namespace

ResidualInfo residual_info(const Code& code, const std::vector<uint8_t>& erased, bool capacity) {
  if (code.kind == KIND_RS) return rs_residual_info(code, erased);
  return build_residual(code, erased, capacity, nullptr);
}

ResidualInfo residual_info(const Code& code, const std::vector<uint8_t>& erased) {
  if (code.kind == KIND_RS) return rs_residual_info(code, erased);
  BinaryStructure b = binary_structure(code, erased);
  return residual_info(code, erased, b.cap_erasures || b.cap_inact);
}

ResidualInfo residual_info_pivots(const Code& code, const std::vector<uint8_t>& erased, bool capacity,
                                  const std::vector<uint32_t>& pivots) {
  return build_residual(code, erased, capacity, &pivots);
}

// ============================================================================
// Error injection
// ============================================================================

void inject_errors(SparseMemory& mem, const Descriptor& desc, const std::vector<SegmentError>& errors) {
  std::set<uint32_t> rewrite;
  for (const SegmentError& e : errors) {
    if (uint64_t(e.offset) + e.pattern.size() > desc.seg_size) {
      throw std::runtime_error("segment error leaves the payload");
    }
    uint64_t addr = desc.block_base + uint64_t(e.segment) * desc.stride + e.offset;
    for (size_t i = 0; i < e.pattern.size(); i++) {
      mem.write(addr + i, uint8_t(mem.read(addr + i) ^ e.pattern[i]));
    }
    if (e.recompute_trailer && desc.trailers) rewrite.insert(e.segment);
  }
  for (uint32_t s : rewrite) {
    uint64_t base = desc.block_base + uint64_t(s) * desc.stride;
    std::vector<uint8_t> payload(desc.seg_size);
    mem.read_block(base, payload.data(), payload.size());
    uint32_t c = crc32(payload.data(), payload.size());
    uint8_t t[4] = {uint8_t(c >> 24), uint8_t(c >> 16), uint8_t(c >> 8), uint8_t(c)};
    mem.write_block(base + desc.seg_size, t, 4);
  }
}

namespace {

// Memory with the injected errors taken out of the payloads
class CleanView : public MemView {
 public:
  CleanView(const MemView& mem, const Descriptor& desc, const std::vector<SegmentError>& errors)
      : mem_(mem) {
    for (const SegmentError& e : errors) {
      uint64_t addr = desc.block_base + uint64_t(e.segment) * desc.stride + e.offset;
      for (size_t i = 0; i < e.pattern.size(); i++) xor_[addr + i] ^= e.pattern[i];
    }
  }
  uint8_t read(uint64_t addr) const override {
    auto it = xor_.find(addr);
    return uint8_t(mem_.read(addr) ^ (it == xor_.end() ? 0 : it->second));
  }
  void read_block(uint64_t addr, uint8_t* dst, size_t length) const override {
    mem_.read_block(addr, dst, length);
    for (auto it = xor_.lower_bound(addr); it != xor_.end() && it->first < addr + length; ++it) {
      dst[it->first - addr] ^= it->second;
    }
  }

 private:
  const MemView& mem_;
  std::map<uint64_t, uint8_t> xor_;
};

// ============================================================================
// One attempt of a CHECK job
// ============================================================================

struct Attempt {
  // Structure phase
  bool     cap_erasures  = false;
  bool     cap_inact     = false;
  uint32_t inactivations = 0;
  uint32_t rank          = 0;
  ResidualInfo res;
  std::vector<uint32_t> erased;
  std::vector<uint32_t> determined;
  std::vector<uint32_t> written;
  bool     complete      = true;
  bool     by_rank       = true;

  // Data phase
  bool     data_phase    = false;
  uint32_t need          = 0;
  std::vector<uint32_t> read_segments;
  std::vector<Range>    reads;          // certain
  bool     bus_error     = false;
  bool     bus_error_late = false;      // only after the failing stripe
  std::vector<uint32_t> crc_failed;
  int32_t  failing_stripe = -1;

  // Location in the failing stripe
  bool     location_exact = true;
  std::string why;
  int32_t  located       = -1;          // model basis
  std::vector<uint32_t> candidates;     // every segment the engine may locate
};

struct Commit {
  std::vector<std::vector<uint8_t>> values;
  std::vector<uint8_t> correct;
};

class CheckJob {
 public:
  CheckJob(const Descriptor& desc, const Code& code, const MemView& mem, const Faults& faults)
      : d_(desc),
        code_(code),
        faults_(faults),
        clean_(mem, desc, faults.segment_errors),
        job_{desc, code, mem},
        clean_job_{desc, code, clean_} {}

  const Attempt& attempt(const std::vector<uint8_t>& erased);
  Commit commit(const std::vector<uint8_t>& erased, const std::vector<uint32_t>& written, bool by_rank);
  uint32_t evaluations() const { return uint32_t(cache_.size()); }

  const Descriptor& d_;
  const Code& code_;
  const Faults& faults_;

 private:
  CleanView clean_;
  JobMemory job_;
  JobMemory clean_job_;
  std::map<std::vector<uint8_t>, Attempt> cache_;
  std::vector<Bits> payload_;

  const Bits& payload(uint32_t j);
  void stripes(Attempt& a);

 public:
  Range job_range(uint32_t j) const { return job_.read_range(j); }
  std::vector<Bits> syndrome_basis(const ResidualInfo& res);

 private:
  void locate(Attempt& a, const std::vector<Bits>& values, uint32_t words);
};

const Bits& CheckJob::payload(uint32_t j) {
  if (payload_.empty()) payload_.resize(code_.n);
  if (payload_[j].empty()) {
    std::vector<uint8_t> bytes = job_.payload(j);
    payload_[j].assign((bytes.size() + 7) / 8, 0);
    std::memcpy(payload_[j].data(), bytes.data(), bytes.size());
  }
  return payload_[j];
}

const Attempt& CheckJob::attempt(const std::vector<uint8_t>& erased) {
  auto hit = cache_.find(erased);
  if (hit != cache_.end()) return hit->second;
  Attempt& a = cache_[erased];
  const uint32_t n = code_.n;
  const uint32_t k = code_.k;
  const bool want_parity = d_.restore_parity;

  // Structure phase
  BinaryStructure b = binary_structure(code_, erased);
  a.cap_erasures = b.cap_erasures;
  a.cap_inact = b.cap_inact;
  a.inactivations = b.inactivations;
  a.rank = b.rank;
  a.by_rank = !b.cap_erasures && !b.cap_inact;
  a.res = residual_info(code_, erased, !a.by_rank);
  const std::vector<uint8_t>& state = a.by_rank ? b.ml_state : b.state;
  bool source_erased = false;
  for (uint32_t i = 0; i < n; i++) {
    if (!erased[i]) continue;
    a.erased.push_back(i);
    source_erased |= i < k;
    bool requested = i < k || want_parity;
    if (state[i] == VS_DETERMINED) {
      a.determined.push_back(i);
      if (requested) a.written.push_back(i);
    } else if (requested) {
      a.complete = false;
    }
  }

  // A residual check keeps the data phase, whatever section 7.3 says
  a.data_phase = a.res.count > 0 || (!a.determined.empty() && (want_parity || source_erased));
  if (!a.data_phase) return a;
  a.need = uint32_t(a.erased.size()) + a.rank;
  for (uint32_t j = 0; j < n; j++) {
    if (a.res.read[j]) a.read_segments.push_back(j);
  }

  if (a.res.count > 0) stripes(a);

  // Reads of the attempt: an attempt without trailers stops at the end of
  // its failing stripe
  for (uint32_t j : a.read_segments) {
    Range whole = job_.read_range(j);
    Range sure = whole;
    if (!d_.trailers && a.failing_stripe >= 0) {
      sure.size = std::min<uint64_t>(d_.seg_size, uint64_t(a.failing_stripe + 1) * STRIPE_BYTES);
    }
    a.reads.push_back(sure);
    if (any_overlap(faults_.read_errors, sure)) {
      a.bus_error = true;
    } else if (any_overlap(faults_.read_errors, whole)) {
      a.bus_error_late = true;
    }
  }

  if (d_.trailers) {
    for (uint32_t j : a.read_segments) {
      if (!job_.crc_ok(j)) a.crc_failed.push_back(j);
    }
  }
  return a;
}

// Residual values stripe by stripe, up to the first failing stripe
void CheckJob::stripes(Attempt& a) {
  const uint32_t total = d_.seg_size / 8;
  const uint32_t per_stripe = STRIPE_BYTES / 8;
  std::vector<Bits> values(a.res.count);
  for (uint32_t s = 0; s * per_stripe < total; s++) {
    uint32_t first = s * per_stripe;
    uint32_t words = std::min(per_stripe, total - first);
    bool failing = false;
    for (uint32_t r = 0; r < a.res.count; r++) {
      Bits& acc = values[r];
      acc.assign(words, 0);
      for (uint32_t j : a.res.rows[r].segments) {
        const Bits& x = payload(j);
        for (uint32_t w = 0; w < words; w++) acc[w] ^= x[first + w];
      }
      for (uint32_t w = 0; w < words; w++) failing |= acc[w] != 0;
    }
    if (failing) {
      a.failing_stripe = int32_t(s);
      locate(a, values, words);
      return;
    }
  }
}

// GF(2) basis of the bit-plane syndromes of every stripe, each reduced
// against the earlier ones and kept with its leading row
namespace {

bool reduce_into(std::vector<std::pair<uint32_t, Bits>>& basis, Bits v) {
  for (const auto& b : basis) {
    if (bit(v, b.first)) {
      for (size_t w = 0; w < v.size(); w++) v[w] ^= b.second[w];
    }
  }
  for (size_t w = 0; w < v.size(); w++) {
    if (v[w]) {
      uint32_t lead = uint32_t(w * 64 + __builtin_ctzll(v[w]));
      for (auto& b : basis) {
        if (bit(b.second, lead)) {
          for (size_t x = 0; x < v.size(); x++) b.second[x] ^= v[x];
        }
      }
      basis.emplace_back(lead, std::move(v));
      return true;
    }
  }
  return false;
}

bool in_span(const std::vector<std::pair<uint32_t, Bits>>& basis, Bits v) {
  for (const auto& b : basis) {
    if (bit(v, b.first)) {
      for (size_t w = 0; w < v.size(); w++) v[w] ^= b.second[w];
    }
  }
  for (uint64_t x : v) {
    if (x) return false;
  }
  return true;
}

}  // namespace

std::vector<Bits> CheckJob::syndrome_basis(const ResidualInfo& res) {
  const uint32_t total = d_.seg_size / 8;
  const uint32_t per_stripe = STRIPE_BYTES / 8;
  const uint32_t rows = res.count;
  const uint32_t row_words = (rows + 63) / 64;
  std::vector<std::pair<uint32_t, Bits>> basis;
  for (uint32_t first = 0; first < total; first += per_stripe) {
    uint32_t words = std::min(per_stripe, total - first);
    std::vector<Bits> planes(words * 64, Bits(row_words, 0));
    for (uint32_t r = 0; r < rows; r++) {
      Bits acc(words, 0);
      for (uint32_t j : res.rows[r].segments) {
        const Bits& x = payload(j);
        for (uint32_t w = 0; w < words; w++) acc[w] ^= x[first + w];
      }
      for (uint32_t w = 0; w < words; w++) {
        uint64_t x = acc[w];
        while (x) {
          uint32_t b = uint32_t(__builtin_ctzll(x));
          x &= x - 1;
          flip(planes[w * 64 + b], r);
        }
      }
    }
    for (Bits& v : planes) reduce_into(basis, std::move(v));
  }
  std::vector<Bits> out;
  for (auto& b : basis) out.push_back(std::move(b.second));
  return out;
}

// Location by labels in the model's basis, judged against the rule that
// holds in every basis: each bit plane of the stripe gives one syndrome
// vector, and only a single distinct non-zero syndrome fixes the failing set.
void CheckJob::locate(Attempt& a, const std::vector<Bits>& values, uint32_t words) {
  const ResidualInfo& res = a.res;
  const uint32_t rows = res.count;
  uint32_t target = 0;
  for (uint32_t r = 0; r < rows; r++) {
    bool fails = false;
    for (uint64_t x : values[r]) fails |= x != 0;
    if (fails) target ^= check_label(res.rows[r].check);
  }
  std::vector<uint32_t> matches;
  for (uint32_t j = 0; j < code_.n; j++) {
    if (res.detectable[j]) a.candidates.push_back(j);
    if (target != 0 && res.detectable[j] && res.mu[j] == target) matches.push_back(j);
  }
  a.located = matches.size() == 1 ? int32_t(matches[0]) : -1;

  std::set<Bits> syndromes;
  const uint32_t row_words = (rows + 63) / 64;
  for (uint32_t byte = 0; byte < words * 8; byte++) {
    for (uint32_t t = 0; t < 8; t++) {
      Bits s(row_words, 0);
      bool any = false;
      for (uint32_t r = 0; r < rows; r++) {
        if ((values[r][byte / 8] >> (8 * (byte % 8) + t)) & 1u) {
          flip(s, r);
          any = true;
        }
      }
      if (any) syndromes.insert(std::move(s));
    }
  }
  if (syndromes.size() != 1) {
    a.location_exact = false;
    a.why = "errors of different values in one stripe, so the failing set depends on the basis of H'";
    return;
  }
  const Bits& s = *syndromes.begin();
  std::vector<uint32_t> column;
  for (uint32_t r = 0; r < rows; r++) {
    if (bit(s, r)) column.push_back(r);
  }
  int32_t same = -1;
  uint32_t count = 0;
  for (uint32_t j = 0; j < code_.n; j++) {
    if (res.detectable[j] && res.columns[j] == column) {
      same = int32_t(j);
      count++;
    }
  }
  int32_t basis_free = count == 1 ? same : -1;
  if (basis_free != a.located) {
    a.location_exact = false;
    a.why = "labels collide in the model's basis";
  }
}

Commit CheckJob::commit(const std::vector<uint8_t>& erased, const std::vector<uint32_t>& written,
                        bool by_rank) {
  Commit c;
  c.values.assign(written.size(), std::vector<uint8_t>(d_.seg_size, 0));
  c.correct.assign(written.size(), 1);
  if (written.empty()) return c;
  std::vector<std::vector<uint8_t>> truth(written.size(), std::vector<uint8_t>(d_.seg_size, 0));
  if (by_rank) {
    binary_values_ml(job_, erased, written, c.values);
    binary_values_ml(clean_job_, erased, written, truth);
  } else {
    binary_values_peel(job_, erased, written, c.values);
    binary_values_peel(clean_job_, erased, written, truth);
  }
  for (size_t i = 0; i < written.size(); i++) c.correct[i] = c.values[i] == truth[i];
  return c;
}

// ============================================================================
// Bounds over the locations the engine may make
// ============================================================================

constexpr uint32_t BRANCH_BUDGET = 400;

struct Bounds {
  std::set<uint8_t>  outcomes;
  std::set<uint32_t> may_write;
  bool wrong = false;
};

class BranchSearch {
 public:
  explicit BranchSearch(CheckJob& job) : job_(job) {}

  bool bounded = true;

  Bounds explore(const std::vector<uint8_t>& erased, uint32_t attempt) {
    auto key = std::make_pair(erased, attempt);
    auto hit = memo_.find(key);
    if (hit != memo_.end()) return hit->second;
    Bounds out;
    if (job_.evaluations() >= BRANCH_BUDGET) {
      bounded = false;
      return out;
    }
    const Attempt& a = job_.attempt(erased);
    const Descriptor& d = job_.d_;
    auto next = [&](const std::vector<uint32_t>& add) {
      std::vector<uint8_t> more = erased;
      for (uint32_t j : add) more[j] = 1;
      Bounds b = explore(more, attempt + 1);
      out.outcomes.insert(b.outcomes.begin(), b.outcomes.end());
      out.may_write.insert(b.may_write.begin(), b.may_write.end());
      out.wrong |= b.wrong;
    };
    if (a.need > d.scratch_slots) {
      out.outcomes.insert(OUT_SCRATCH_TOO_SMALL);
    } else if (a.bus_error) {
      out.outcomes.insert(OUT_BUS_ERROR);
    } else {
      if (a.bus_error_late) out.outcomes.insert(OUT_BUS_ERROR);
      if (!a.crc_failed.empty()) {
        if (attempt >= d.retry_limit) {
          out.outcomes.insert(OUT_CRC_ERROR);
        } else {
          next(a.crc_failed);
        }
      } else if (a.failing_stripe < 0) {
        commit(erased, a, out);
      } else if (attempt >= d.retry_limit) {
        out.outcomes.insert(OUT_ERRORS_DETECTED);
      } else if (a.location_exact) {
        if (a.located < 0) {
          out.outcomes.insert(OUT_ERRORS_DETECTED);
        } else {
          next({uint32_t(a.located)});
        }
      } else {
        out.outcomes.insert(OUT_ERRORS_DETECTED);
        for (uint32_t j : a.candidates) next({j});
      }
    }
    memo_[key] = out;
    return out;
  }

 private:
  CheckJob& job_;
  std::map<std::pair<std::vector<uint8_t>, uint32_t>, Bounds> memo_;

  void commit(const std::vector<uint8_t>& erased, const Attempt& a, Bounds& out) {
    Commit c = job_.commit(erased, a.written, a.by_rank);
    bool write_error = false;
    for (uint32_t j : a.written) {
      uint64_t addr = job_.d_.block_base + uint64_t(j) * job_.d_.stride;
      uint64_t size = job_.d_.seg_size + (job_.d_.trailers ? BEAT_BYTES : 0);
      write_error |= any_overlap(job_.faults_.write_errors, {addr, size});
    }
    write_error |= any_overlap(job_.faults_.write_errors,
                               {job_.d_.unrec_addr, bitmap_bytes(job_.code_.k)});
    out.outcomes.insert(write_error ? OUT_BUS_ERROR : (a.complete ? OUT_COMPLETE : OUT_PARTIAL));
    out.may_write.insert(a.written.begin(), a.written.end());
    for (uint8_t ok : c.correct) out.wrong |= !ok;
  }
};

// Bounds without visiting the branches, from the first attempt whose
// location depends on the basis of H'. Erasing a set S of received segments
// leaves the errors undetected exactly when every syndrome of the block lies
// in the span of the columns of S, so a wrong commit needs such an S of at
// most the remaining retries that does not hold every wrong segment. The
// rule holds below capacity only, so a job that may reach a capacity limit
// on the way gets no bound on wrong writes.
constexpr uint64_t SUBSET_BUDGET = 300000;

void closed_bounds(CheckJob& run, const std::vector<uint8_t>& erased, uint32_t attempt,
                   const Prediction& p, CheckPrediction& chk) {
  const Descriptor& d = run.d_;
  const Code& code = run.code_;
  const Attempt& a = run.attempt(erased);
  const uint32_t left = d.retry_limit > attempt ? d.retry_limit - attempt : 0;
  std::set<uint8_t> outcomes = {p.record.outcome, OUT_ERRORS_DETECTED};
  std::set<uint32_t> may;
  for (uint32_t i = 0; i < code.n; i++) {
    bool requested = i < code.k || d.restore_parity;
    if (requested && (erased[i] || a.res.detectable[i])) may.insert(i);
  }
  for (uint32_t i : p.written) may.insert(i);
  std::vector<uint32_t> wrong_segments;
  for (const SegmentError& e : run.faults_.segment_errors) {
    bool any = std::any_of(e.pattern.begin(), e.pattern.end(), [](uint8_t x) { return x != 0; });
    if (any && !erased[e.segment]) wrong_segments.push_back(e.segment);
  }
  std::sort(wrong_segments.begin(), wrong_segments.end());
  wrong_segments.erase(std::unique(wrong_segments.begin(), wrong_segments.end()), wrong_segments.end());
  if (wrong_segments.size() <= left) {
    outcomes.insert(OUT_COMPLETE);
    outcomes.insert(OUT_PARTIAL);
  }
  if (d.scratch_slots < a.erased.size() + left + INACT_MAX) outcomes.insert(OUT_SCRATCH_TOO_SMALL);
  for (uint32_t j = 0; j < code.n; j++) {
    if (a.res.read[j] && any_overlap(run.faults_.read_errors, run.job_range(j))) outcomes.insert(OUT_BUS_ERROR);
  }
  if (!run.faults_.write_errors.empty()) outcomes.insert(OUT_BUS_ERROR);

  // Search for a set that hides the errors
  bool known = !a.res.capacity && a.erased.size() + left <= ERASED_MAX &&
               a.inactivations + 4 * left <= INACT_MAX;
  bool wrong = false;
  if (known) {
    std::vector<Bits> syndromes = run.syndrome_basis(a.res);
    const uint32_t row_words = (a.res.count + 63) / 64;
    std::vector<uint32_t> candidates;
    std::vector<Bits> column;
    for (uint32_t j = 0; j < code.n; j++) {
      if (!a.res.detectable[j]) continue;
      candidates.push_back(j);
      Bits c(row_words, 0);
      for (uint32_t r : a.res.columns[j]) flip(c, r);
      column.push_back(std::move(c));
    }
    const uint32_t total = uint32_t(candidates.size());
    uint64_t spent = 0;
    std::vector<uint32_t> pick;
    std::function<bool(uint32_t, uint32_t)> search = [&](uint32_t from, uint32_t size) -> bool {
      if (pick.size() == size) {
        if (++spent > SUBSET_BUDGET) return false;
        bool holds_all = std::all_of(wrong_segments.begin(), wrong_segments.end(), [&](uint32_t z) {
          return std::any_of(pick.begin(), pick.end(), [&](uint32_t i) { return candidates[i] == z; });
        });
        if (holds_all) return false;
        std::vector<std::pair<uint32_t, Bits>> basis;
        for (uint32_t i : pick) reduce_into(basis, column[i]);
        for (const Bits& v : syndromes) {
          if (!in_span(basis, v)) return false;
        }
        return true;
      }
      for (uint32_t i = from; i < total && spent <= SUBSET_BUDGET; i++) {
        pick.push_back(i);
        bool found = search(i + 1, size);
        pick.pop_back();
        if (found) return true;
      }
      return false;
    };
    uint32_t smallest = std::max<uint32_t>(1, uint32_t(syndromes.size()));
    for (uint32_t size = smallest; size <= left && !wrong && spent <= SUBSET_BUDGET; size++) {
      wrong = search(0, size);
    }
    known = spent <= SUBSET_BUDGET;
  }
  if (wrong) {
    outcomes.insert(OUT_COMPLETE);
    outcomes.insert(OUT_PARTIAL);
  }
  chk.outcomes.assign(outcomes.begin(), outcomes.end());
  chk.may_write.assign(may.begin(), may.end());
  chk.wrong_write_possible = wrong || !known;
  if (!known) chk.why += "; no bound on wrong writes";
}

uint32_t popcount(const std::vector<uint8_t>& bytes) {
  uint32_t c = 0;
  for (uint8_t b : bytes) c += uint32_t(__builtin_popcount(b));
  return c;
}

}  // namespace

// ============================================================================
// DECODE with CHECK
// ============================================================================

Prediction predict_check(const Descriptor& desc, const Code& code, const MemView& mem,
                         const Faults& faults) {
  Prediction p;
  Record& rec = p.record;
  const uint32_t n = code.n;
  const uint32_t k = code.k;
  CheckPrediction& chk = p.check;
  chk.enabled = true;
  JobMemory job{desc, code, mem};

  p.scratch = {desc.scratch_base, uint64_t(desc.scratch_slots) * desc.stride};
  p.has_bitmap = true;
  p.bitmap_addr = desc.unrec_addr;
  p.bitmap.assign(bitmap_bytes(k), 0);

  auto bitmap_of = [&](const std::vector<uint8_t>& erased) {
    std::vector<uint8_t> bm(bitmap_bytes(k), 0);
    for (uint32_t i = 0; i < k; i++) {
      if (erased[i]) bm[i / 8] |= uint8_t(1u << (i % 8));
    }
    return bm;
  };
  auto list_of = [&](const std::vector<uint8_t>& erased) {
    std::vector<uint32_t> list;
    for (uint32_t i = 0; i < n; i++) {
      if (erased[i]) list.push_back(i);
    }
    return list;
  };

  // Erasure intake
  std::vector<uint8_t> erased(n, 0);
  Range bm{desc.erasure_addr, uint64_t((n + 127) / 128) * BEAT_BYTES};
  p.meta_reads.push_back(bm);
  if (any_overlap(faults.read_errors, bm)) {
    std::fill(erased.begin(), erased.begin() + k, 1);
    rec.attempts = 1;
    rec.outcome = OUT_BUS_ERROR;
    p.bitmap = bitmap_of(erased);
    p.erased = list_of(erased);
    p.writes.push_back({desc.unrec_addr, W_BITMAP, 0, p.bitmap});
    rec.unrecovered = uint16_t(popcount(p.bitmap));
    p.bitmap_stopped = p.bitmap;
    p.record_stopped = rec;
    p.record_stopped.outcome = OUT_ABORTED;
    chk.outcomes = {OUT_BUS_ERROR};
    for (const SegmentError& e : faults.segment_errors) chk.errors.push_back({e.segment, false, EF_OPEN});
    return p;
  }
  for (uint32_t i = 0; i < n; i++) erased[i] = (mem.read(desc.erasure_addr + i / 8) >> (i % 8)) & 1u;
  const std::vector<uint8_t> initial = erased;

  for (const SegmentError& e : faults.segment_errors) {
    if (e.segment >= n) throw std::runtime_error("segment error beyond the block");
  }

  // Attempts along the model's own locations
  CheckJob run(desc, code, mem, faults);
  std::vector<uint32_t> written;
  std::vector<uint32_t> crc_failed;
  std::vector<uint8_t> crc_of(n, 0);
  bool writes = false;
  bool exact = true;
  bool late_bus = false;
  std::vector<uint8_t> inexact_erased;
  uint32_t inexact_attempt = 0;
  for (uint32_t attempt = 0;; attempt++) {
    const Attempt& a = run.attempt(erased);
    rec.attempts = uint8_t(attempt + 1);
    rec.cap_erasures = a.cap_erasures;
    rec.cap_inact = a.cap_inact;
    rec.inactivations = uint8_t(a.inactivations);
    rec.rank = uint8_t(a.rank);
    rec.residual = uint16_t(a.res.count);
    p.erased = a.erased;
    p.determined = a.determined;
    p.data_reads = a.reads;

    AttemptTrace trace;
    trace.erased = a.erased;
    trace.residual = a.res.count;
    trace.failing_stripe = a.failing_stripe;

    auto fail = [&](uint8_t outcome) {
      rec.outcome = outcome;
      rec.recovered = 0;
      rec.restored = 0;
      p.bitmap = bitmap_of(erased);
      written.clear();
    };

    if (a.need > desc.scratch_slots) {
      chk.attempts.push_back(trace);
      fail(OUT_SCRATCH_TOO_SMALL);
      break;
    }
    // Decoded values sit in scratch until the commit, so a read error
    // writes no segment
    if (a.bus_error) {
      chk.attempts.push_back(trace);
      fail(OUT_BUS_ERROR);
      break;
    }
    late_bus |= a.bus_error_late;
    if (!a.crc_failed.empty()) {
      trace.crc_failed = a.crc_failed;
      chk.attempts.push_back(trace);
      for (uint32_t j : a.crc_failed) {
        crc_failed.push_back(j);
        crc_of[j] = 1;
        erased[j] = 1;
      }
      rec.crc_failures = uint16_t(rec.crc_failures + a.crc_failed.size());
      if (attempt >= desc.retry_limit) {
        p.erased = list_of(erased);
        fail(OUT_CRC_ERROR);
        break;
      }
      continue;
    }
    if (a.failing_stripe < 0) {
      chk.attempts.push_back(trace);
      rec.outcome = a.complete ? OUT_COMPLETE : OUT_PARTIAL;
      written = a.written;
      writes = true;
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
    if (attempt >= desc.retry_limit) {
      chk.attempts.push_back(trace);
      fail(OUT_ERRORS_DETECTED);
      break;
    }
    trace.located = a.located;
    trace.location_exact = a.location_exact;
    chk.attempts.push_back(trace);
    if (!a.location_exact && exact) {
      exact = false;
      chk.why = a.why;
      inexact_erased = erased;
      inexact_attempt = attempt;
    }
    if (a.located < 0) {
      fail(OUT_ERRORS_DETECTED);
      break;
    }
    chk.located.push_back(uint32_t(a.located));
    rec.located = uint8_t(rec.located + 1);
    rec.last_located = uint16_t(a.located);
    erased[uint32_t(a.located)] = 1;
  }

  // Writes and their values
  std::vector<uint8_t> correct;
  if (writes) {
    Commit c = run.commit(erased, written, run.attempt(erased).by_rank);
    correct = c.correct;
    for (uint32_t w = 0; w < written.size(); w++) {
      uint32_t i = written[w];
      p.writes.push_back({job.segment_addr(i), W_PAYLOAD, i, c.values[w], c.correct[w] != 0});
      if (desc.trailers) {
        std::vector<uint8_t> t(BEAT_BYTES, 0);
        uint32_t crc = crc32(c.values[w].data(), c.values[w].size());
        t[0] = uint8_t(crc >> 24);
        t[1] = uint8_t(crc >> 16);
        t[2] = uint8_t(crc >> 8);
        t[3] = uint8_t(crc);
        p.writes.push_back({job.segment_addr(i) + desc.seg_size, W_TRAILER, i, t, c.correct[w] != 0});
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
      rec.outcome = OUT_BUS_ERROR;
      rec.recovered = 0;
      rec.restored = 0;
      p.bitmap = bitmap_of(erased);
      clean = false;
    } else if (any_overlap(faults.write_errors, {desc.unrec_addr, p.bitmap.size()})) {
      rec.outcome = OUT_BUS_ERROR;
      rec.recovered = 0;
      rec.restored = 0;
      clean = false;
    }
  }
  p.writes_required = clean;
  p.written = clean ? written : std::vector<uint32_t>();
  p.crc_failed = crc_failed;
  p.writes.push_back({desc.unrec_addr, W_BITMAP, 0, p.bitmap});
  rec.unrecovered = uint16_t(popcount(p.bitmap));
  for (uint32_t w = 0; w < written.size(); w++) {
    if (!correct[w]) chk.wrong.push_back(written[w]);
  }

  // Injected errors
  std::vector<uint8_t> located_of(n, 0);
  for (uint32_t j : chk.located) located_of[j] = 1;
  const Attempt& first = run.attempt(initial);
  for (const SegmentError& e : faults.segment_errors) {
    ErrorClass c;
    c.segment = e.segment;
    c.detectable = !initial[e.segment] && first.res.detectable[e.segment];
    if (initial[e.segment]) {
      c.fate = EF_ERASED;
    } else if (crc_of[e.segment]) {
      c.fate = EF_CRC;
    } else if (!exact) {
      c.fate = EF_OPEN;
    } else if (located_of[e.segment]) {
      c.fate = EF_LOCATED;
    } else if (rec.outcome == OUT_COMPLETE || rec.outcome == OUT_PARTIAL) {
      c.fate = EF_UNSEEN;
    } else if (rec.outcome == OUT_ERRORS_DETECTED) {
      c.fate = EF_DETECTED;
    }
    chk.errors.push_back(c);
  }

  // Bounds
  if (late_bus && exact) {
    exact = false;
    chk.why = "a read error after the failing stripe may or may not be met";
  }
  chk.exact = exact;
  if (exact) {
    chk.outcomes = {rec.outcome};
    chk.may_write = clean ? written : std::vector<uint32_t>();
    chk.wrong_write_possible = clean && !chk.wrong.empty();
  } else {
    BranchSearch search(run);
    Bounds b = search.explore(initial, 0);
    chk.bounded = search.bounded;
    if (search.bounded) {
      chk.outcomes.assign(b.outcomes.begin(), b.outcomes.end());
      chk.may_write.assign(b.may_write.begin(), b.may_write.end());
      chk.wrong_write_possible = b.wrong;
    } else if (!inexact_erased.empty()) {
      closed_bounds(run, inexact_erased, inexact_attempt, p, chk);
    } else {
      chk.outcomes = {OUT_COMPLETE, OUT_PARTIAL, OUT_CRC_ERROR, OUT_BUS_ERROR, OUT_SCRATCH_TOO_SMALL,
                      OUT_ERRORS_DETECTED};
      for (uint32_t i = 0; i < n; i++) chk.may_write.push_back(i);
      chk.wrong_write_possible = true;
      chk.why += "; no bound on wrong writes";
    }
  }

  p.bitmap_stopped = bitmap_of(erased);
  p.record_stopped = rec;
  p.record_stopped.outcome = OUT_ABORTED;
  p.record_stopped.recovered = 0;
  p.record_stopped.restored = 0;
  p.record_stopped.unrecovered = uint16_t(popcount(p.bitmap_stopped));
  return p;
}

// ============================================================================
// DECODE with CHECK on an RS profile
// ============================================================================

namespace {

struct RsAttempt {
  // Structure phase
  RsStructure  st;
  ResidualInfo res;
  std::vector<uint32_t> erased;
  std::vector<uint32_t> determined;
  std::vector<uint32_t> written;
  bool     complete       = true;

  // Data phase
  bool     data_phase     = false;
  uint32_t need           = 0;
  std::vector<uint32_t> read_segments;
  std::vector<Range>    reads;          // certain
  bool     bus_error      = false;
  bool     bus_error_late = false;      // only after the failing stripe
  std::vector<uint32_t> crc_failed;
  int32_t  failing_stripe = -1;
  int32_t  failing_byte   = -1;
  std::vector<uint8_t>  syndrome;
  int32_t  located        = -1;         // by proportionality, any basis
};

class RsCheckJob {
 public:
  RsCheckJob(const Descriptor& desc, const Code& code, const MemView& mem, const Faults& faults)
      : d_(desc),
        code_(code),
        faults_(faults),
        clean_(mem, desc, faults.segment_errors),
        job_{desc, code, mem},
        clean_job_{desc, code, clean_} {}

  RsAttempt attempt(const std::vector<uint8_t>& erased);
  Commit commit(const RsAttempt& a);

 private:
  const Descriptor& d_;
  const Code& code_;
  const Faults& faults_;
  CleanView clean_;
  JobMemory job_;
  JobMemory clean_job_;
  std::vector<std::vector<uint8_t>> payload_;

  const std::vector<uint8_t>& payload(uint32_t j);
  void stripes(RsAttempt& a, const std::vector<uint8_t>& erased);
};

const std::vector<uint8_t>& RsCheckJob::payload(uint32_t j) {
  if (payload_.empty()) payload_.resize(code_.n);
  if (payload_[j].empty()) payload_[j] = job_.payload(j);
  return payload_[j];
}

RsAttempt RsCheckJob::attempt(const std::vector<uint8_t>& erased) {
  RsAttempt a;
  const uint32_t n = code_.n;
  const uint32_t k = code_.k;

  // Structure phase
  a.st = rs_structure(code_, erased);
  a.res = rs_residual_info(code_, erased);
  bool source_erased = false;
  for (uint32_t i = 0; i < n; i++) {
    if (!erased[i]) continue;
    a.erased.push_back(i);
    source_erased |= i < k;
    bool requested = i < k || d_.restore_parity;
    if (a.st.determined) {
      a.determined.push_back(i);
      if (requested) a.written.push_back(i);
    } else if (requested) {
      a.complete = false;
    }
  }

  // A residual check keeps the data phase, whatever section 7.3 says
  a.data_phase = a.res.count > 0 || (!a.determined.empty() && (d_.restore_parity || source_erased));
  if (!a.data_phase) return a;
  a.need = uint32_t(a.erased.size());
  for (uint32_t j = 0; j < n; j++) {
    if (a.res.read[j]) a.read_segments.push_back(j);
  }

  if (a.res.count > 0) stripes(a, erased);

  // Reads: an attempt without trailers stops at the end of its failing stripe
  for (uint32_t j : a.read_segments) {
    Range whole = job_.read_range(j);
    Range sure = whole;
    if (!d_.trailers && a.failing_stripe >= 0) {
      sure.size = std::min<uint64_t>(d_.seg_size, uint64_t(a.failing_stripe + 1) * STRIPE_BYTES);
    }
    a.reads.push_back(sure);
    if (any_overlap(faults_.read_errors, sure)) {
      a.bus_error = true;
    } else if (any_overlap(faults_.read_errors, whole)) {
      a.bus_error_late = true;
    }
  }

  if (d_.trailers) {
    for (uint32_t j : a.read_segments) {
      if (!job_.crc_ok(j)) a.crc_failed.push_back(j);
    }
  }
  return a;
}

// Residual values stripe by stripe, up to the first non-zero byte
void RsCheckJob::stripes(RsAttempt& a, const std::vector<uint8_t>& erased) {
  const uint32_t t = d_.seg_size;
  const uint32_t s = a.res.count;
  for (uint32_t first = 0; first < t; first += STRIPE_BYTES) {
    uint32_t length = std::min(STRIPE_BYTES, t - first);
    std::vector<std::vector<uint8_t>> value(s, std::vector<uint8_t>(length, 0));
    for (uint32_t j : a.read_segments) {
      if (!a.res.detectable[j]) continue;
      const std::vector<uint8_t>& x = payload(j);
      for (uint32_t q = 0; q < s; q++) {
        uint8_t f = a.res.gf_rows[q][j];
        if (f == 0) continue;
        for (uint32_t b = 0; b < length; b++) value[q][b] ^= gf_mul(f, x[first + b]);
      }
    }
    for (uint32_t b = 0; b < length; b++) {
      bool failing = false;
      for (uint32_t q = 0; q < s; q++) failing |= value[q][b] != 0;
      if (!failing) continue;
      a.failing_stripe = int32_t(first / STRIPE_BYTES);
      a.failing_byte = int32_t(first + b);
      for (uint32_t q = 0; q < s; q++) a.syndrome.push_back(value[q][b]);
      a.located = rs_locate(a.res, a.syndrome, erased);
      return;
    }
  }
}

// Values of the written segments, from memory and from memory without the
// injected errors
Commit RsCheckJob::commit(const RsAttempt& a) {
  Commit c;
  const uint32_t t = d_.seg_size;
  c.values.assign(a.written.size(), std::vector<uint8_t>(t, 0));
  c.correct.assign(a.written.size(), 1);
  if (a.written.empty()) return c;
  std::vector<std::vector<uint8_t>> truth(a.written.size(), std::vector<uint8_t>(t, 0));
  std::vector<int32_t> row(code_.n, -1);
  for (uint32_t i = 0; i < a.st.erased.size(); i++) row[a.st.erased[i]] = int32_t(i);
  for (size_t r = 0; r < a.st.received.size(); r++) {
    uint32_t j = a.st.received[r];
    const std::vector<uint8_t>& x = payload(j);
    std::vector<uint8_t> y = clean_job_.payload(j);
    for (uint32_t w = 0; w < a.written.size(); w++) {
      uint8_t f = a.st.recovery[uint32_t(row[a.written[w]])][r];
      if (f == 0) continue;
      for (uint32_t b = 0; b < t; b++) {
        c.values[w][b] ^= gf_mul(f, x[b]);
        truth[w][b] ^= gf_mul(f, y[b]);
      }
    }
  }
  for (size_t w = 0; w < a.written.size(); w++) c.correct[w] = c.values[w] == truth[w];
  return c;
}

}  // namespace

Prediction predict_rs_check(const Descriptor& desc, const Code& code, const MemView& mem,
                            const Faults& faults) {
  Prediction p;
  Record& rec = p.record;
  const uint32_t n = code.n;
  const uint32_t k = code.k;
  CheckPrediction& chk = p.check;
  chk.enabled = true;
  JobMemory job{desc, code, mem};

  p.scratch = {desc.scratch_base, uint64_t(desc.scratch_slots) * desc.stride};
  p.has_bitmap = true;
  p.bitmap_addr = desc.unrec_addr;
  p.bitmap.assign(bitmap_bytes(k), 0);

  auto bitmap_of = [&](const std::vector<uint8_t>& erased) {
    std::vector<uint8_t> bm(bitmap_bytes(k), 0);
    for (uint32_t i = 0; i < k; i++) {
      if (erased[i]) bm[i / 8] |= uint8_t(1u << (i % 8));
    }
    return bm;
  };
  auto list_of = [&](const std::vector<uint8_t>& erased) {
    std::vector<uint32_t> list;
    for (uint32_t i = 0; i < n; i++) {
      if (erased[i]) list.push_back(i);
    }
    return list;
  };

  // Erasure intake
  std::vector<uint8_t> erased(n, 0);
  Range bm{desc.erasure_addr, uint64_t((n + 127) / 128) * BEAT_BYTES};
  p.meta_reads.push_back(bm);
  if (any_overlap(faults.read_errors, bm)) {
    std::fill(erased.begin(), erased.begin() + k, 1);
    rec.attempts = 1;
    rec.outcome = OUT_BUS_ERROR;
    p.bitmap = bitmap_of(erased);
    p.erased = list_of(erased);
    p.writes.push_back({desc.unrec_addr, W_BITMAP, 0, p.bitmap});
    rec.unrecovered = uint16_t(popcount(p.bitmap));
    p.bitmap_stopped = p.bitmap;
    p.record_stopped = rec;
    p.record_stopped.outcome = OUT_ABORTED;
    chk.outcomes = {OUT_BUS_ERROR};
    for (const SegmentError& e : faults.segment_errors) chk.errors.push_back({e.segment, false, EF_OPEN});
    return p;
  }
  for (uint32_t i = 0; i < n; i++) erased[i] = (mem.read(desc.erasure_addr + i / 8) >> (i % 8)) & 1u;
  const std::vector<uint8_t> initial = erased;
  for (const SegmentError& e : faults.segment_errors) {
    if (e.segment >= n) throw std::runtime_error("segment error beyond the block");
  }

  // Attempts. Location by proportionality holds in every basis of H', so
  // the run is the engine's own.
  RsCheckJob run(desc, code, mem, faults);
  RsAttempt last;
  std::vector<uint8_t> crc_of(n, 0);
  bool writes = false;
  bool late_bus = false;
  std::vector<uint8_t> first_detectable;
  for (uint32_t attempt = 0;; attempt++) {
    last = run.attempt(erased);
    const RsAttempt& a = last;
    if (attempt == 0) first_detectable = a.res.detectable;
    rec.attempts = uint8_t(attempt + 1);
    rec.residual = uint16_t(a.res.count);
    p.erased = a.erased;
    p.determined = a.determined;
    p.data_reads = a.reads;

    AttemptTrace trace;
    trace.erased = a.erased;
    trace.residual = a.res.count;
    trace.failing_stripe = a.failing_stripe;
    trace.failing_byte = a.failing_byte;
    trace.syndrome = a.syndrome;

    auto fail = [&](uint8_t outcome) {
      rec.outcome = outcome;
      rec.recovered = 0;
      rec.restored = 0;
      p.bitmap = bitmap_of(erased);
    };

    if (a.need > desc.scratch_slots) {
      chk.attempts.push_back(trace);
      fail(OUT_SCRATCH_TOO_SMALL);
      break;
    }
    if (a.bus_error) {
      chk.attempts.push_back(trace);
      fail(OUT_BUS_ERROR);
      break;
    }
    late_bus |= a.bus_error_late;
    if (!a.crc_failed.empty()) {
      trace.crc_failed = a.crc_failed;
      chk.attempts.push_back(trace);
      for (uint32_t j : a.crc_failed) {
        p.crc_failed.push_back(j);
        crc_of[j] = 1;
        erased[j] = 1;
      }
      rec.crc_failures = uint16_t(rec.crc_failures + a.crc_failed.size());
      if (attempt >= desc.retry_limit) {
        p.erased = list_of(erased);
        fail(OUT_CRC_ERROR);
        break;
      }
      continue;
    }
    if (a.failing_stripe < 0) {
      chk.attempts.push_back(trace);
      rec.outcome = a.complete ? OUT_COMPLETE : OUT_PARTIAL;
      writes = true;
      for (uint32_t i : a.written) {
        if (i < k) {
          rec.recovered++;
        } else {
          rec.restored++;
        }
      }
      for (uint32_t i = 0; i < k; i++) {
        if (erased[i] && !std::binary_search(a.written.begin(), a.written.end(), i)) {
          p.bitmap[i / 8] |= uint8_t(1u << (i % 8));
        }
      }
      break;
    }

    // A failing check at the retry limit, or with fewer than three residual
    // checks, ends the job without location
    if (attempt >= desc.retry_limit || a.res.count < 3) {
      chk.attempts.push_back(trace);
      fail(OUT_ERRORS_DETECTED);
      break;
    }
    trace.located = a.located;
    chk.attempts.push_back(trace);
    if (a.located < 0) {
      fail(OUT_ERRORS_DETECTED);
      break;
    }
    chk.located.push_back(uint32_t(a.located));
    rec.located = uint8_t(rec.located + 1);
    rec.last_located = uint16_t(a.located);
    erased[uint32_t(a.located)] = 1;
  }

  // Writes and their values
  std::vector<uint32_t> written;
  std::vector<uint8_t> correct;
  if (writes) {
    written = last.written;
    Commit c = run.commit(last);
    correct = c.correct;
    for (uint32_t w = 0; w < written.size(); w++) {
      uint32_t i = written[w];
      p.writes.push_back({job.segment_addr(i), W_PAYLOAD, i, c.values[w], c.correct[w] != 0});
      if (desc.trailers) {
        std::vector<uint8_t> t(BEAT_BYTES, 0);
        uint32_t crc = crc32(c.values[w].data(), c.values[w].size());
        t[0] = uint8_t(crc >> 24);
        t[1] = uint8_t(crc >> 16);
        t[2] = uint8_t(crc >> 8);
        t[3] = uint8_t(crc);
        p.writes.push_back({job.segment_addr(i) + desc.seg_size, W_TRAILER, i, t, c.correct[w] != 0});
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
      rec.outcome = OUT_BUS_ERROR;
      rec.recovered = 0;
      rec.restored = 0;
      p.bitmap = bitmap_of(erased);
      clean = false;
    } else if (any_overlap(faults.write_errors, {desc.unrec_addr, p.bitmap.size()})) {
      rec.outcome = OUT_BUS_ERROR;
      rec.recovered = 0;
      rec.restored = 0;
      clean = false;
    }
  }
  p.writes_required = clean;
  p.written = clean ? written : std::vector<uint32_t>();
  p.writes.push_back({desc.unrec_addr, W_BITMAP, 0, p.bitmap});
  rec.unrecovered = uint16_t(popcount(p.bitmap));
  for (uint32_t w = 0; w < written.size(); w++) {
    if (!correct[w]) chk.wrong.push_back(written[w]);
  }

  // Injected errors
  std::vector<uint8_t> located_of(n, 0);
  for (uint32_t j : chk.located) located_of[j] = 1;
  for (const SegmentError& e : faults.segment_errors) {
    ErrorClass c;
    c.segment = e.segment;
    c.detectable = !initial[e.segment] && !first_detectable.empty() && first_detectable[e.segment];
    if (initial[e.segment]) {
      c.fate = EF_ERASED;
    } else if (crc_of[e.segment]) {
      c.fate = EF_CRC;
    } else if (located_of[e.segment]) {
      c.fate = EF_LOCATED;
    } else if (rec.outcome == OUT_COMPLETE || rec.outcome == OUT_PARTIAL) {
      c.fate = EF_UNSEEN;
    } else if (rec.outcome == OUT_ERRORS_DETECTED) {
      c.fate = EF_DETECTED;
    }
    chk.errors.push_back(c);
  }

  // Bounds. A read error beyond the failing stripe of an attempt without
  // trailers is met or not, depending on how far the reads ran ahead.
  chk.exact = !late_bus;
  chk.outcomes = {rec.outcome};
  if (late_bus) {
    chk.why = "a read error after the failing stripe may or may not be met";
    if (rec.outcome != OUT_BUS_ERROR) chk.outcomes.push_back(OUT_BUS_ERROR);
    std::sort(chk.outcomes.begin(), chk.outcomes.end());
  }
  chk.may_write = clean ? written : std::vector<uint32_t>();
  chk.wrong_write_possible = clean && !chk.wrong.empty();

  p.bitmap_stopped = bitmap_of(erased);
  p.record_stopped = rec;
  p.record_stopped.outcome = OUT_ABORTED;
  p.record_stopped.recovered = 0;
  p.record_stopped.restored = 0;
  p.record_stopped.unrecovered = uint16_t(popcount(p.bitmap_stopped));
  return p;
}

}  // namespace pen
