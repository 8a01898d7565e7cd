// ============================================================================
// tb_peel_resid.cpp : residual parity-check matrix by Gaussian elimination
// ============================================================================

#include "tb_peel_resid.h"

#include <deque>

namespace peel_resid {

namespace {

// ============================================================================
// GF(2) rows over all n variables
// ============================================================================

struct Bits {
  std::vector<uint64_t> w;
  explicit Bits(int n = 0) : w((n + 63) / 64, 0) {}
  bool get(int i) const { return (w[i / 64] >> (i % 64)) & 1; }
  void flip(int i) { w[i / 64] ^= 1ull << (i % 64); }
  void add(const Bits &o) {
    for (size_t i = 0; i < w.size(); ++i) w[i] ^= o.w[i];
  }
  // Lowest set bit inside the mask, or -1
  int lead(const Bits &mask) const {
    for (size_t i = 0; i < w.size(); ++i) {
      uint64_t x = w[i] & mask.w[i];
      if (x) return static_cast<int>(i * 64 + __builtin_ctzll(x));
    }
    return -1;
  }
};

// Echelon rows, each reduced by the rows inserted before it. Reducing a
// vector by the rows in insertion order clears every lead bit.
struct Echelon {
  Bits mask;
  std::vector<Bits> rows;
  std::vector<int> leads;
  explicit Echelon(const Bits &m) : mask(m) {}
  void reduce(Bits &x) const {
    for (size_t i = 0; i < rows.size(); ++i)
      if (x.get(leads[i])) x.add(rows[i]);
  }
  bool insert(Bits x) {
    reduce(x);
    int p = x.lead(mask);
    if (p < 0) return false;
    rows.push_back(x);
    leads.push_back(p);
    return true;
  }
};

Bits row_bits(int n, const std::vector<int> &vars) {
  Bits b(n);
  for (int v : vars) b.flip(v);
  return b;
}

Bits erased_mask(int n, const std::vector<uint8_t> &erased) {
  Bits m(n);
  for (int v = 0; v < n; ++v)
    if (erased[v]) m.flip(v);
  return m;
}

}  // namespace

// ============================================================================
// Labels, rank and closure
// ============================================================================

uint32_t label_of(uint32_t check) {
  uint32_t x = 0x9E370000u | check;
  x ^= x >> 16;
  x *= 0x7FEB352Du;
  x ^= x >> 15;
  x *= 0x846CA68Bu;
  x ^= x >> 16;
  return x;
}

int erased_rank(int n, const Rows &rows, const std::vector<uint8_t> &erased) {
  Echelon e(erased_mask(n, erased));
  int rank = 0;
  for (const auto &r : rows) {
    Bits b(n);
    for (int v : r)
      if (erased[v]) b.flip(v);
    rank += e.insert(b);
  }
  return rank;
}

std::vector<uint8_t> peel_closure(int n, const Rows &rows, const std::vector<uint8_t> &erased) {
  std::vector<std::vector<int>> cols(n);
  for (size_t c = 0; c < rows.size(); ++c)
    for (int v : rows[c]) cols[v].push_back(static_cast<int>(c));
  std::vector<int> count(rows.size(), 0);
  for (size_t c = 0; c < rows.size(); ++c)
    for (int v : rows[c]) count[c] += erased[v];
  std::vector<uint8_t> done(n, 0);
  std::deque<int> ready;
  for (size_t c = 0; c < rows.size(); ++c)
    if (count[c] == 1) ready.push_back(static_cast<int>(c));
  while (!ready.empty()) {
    int c = ready.front();
    ready.pop_front();
    int v = -1;
    for (int u : rows[c])
      if (erased[u] && !done[u]) v = u;
    if (v < 0) continue;
    done[v] = 1;
    for (int d : cols[v])
      if (--count[d] == 1) ready.push_back(d);
  }
  return done;
}

// ============================================================================
// Residual matrix
// ============================================================================

Residual residual_matrix(int n, const Rows &rows, const std::vector<uint8_t> &erased,
                         const std::vector<int> &pivots, const std::vector<int> &residuals) {
  Residual res;
  Echelon e(erased_mask(n, erased));
  for (int c : pivots) res.pivot_rank += e.insert(row_bits(n, rows[c]));
  res.support.resize(residuals.size());
  res.column.assign(n, {});
  res.mu.assign(n, 0);
  for (size_t r = 0; r < residuals.size(); ++r) {
    Bits x = row_bits(n, rows[residuals[r]]);
    e.reduce(x);
    if (x.lead(e.mask) >= 0) {
      res.ok = false;
      res.fault = "residual check " + std::to_string(residuals[r]) + " is not in the span of the pivots";
      continue;
    }
    uint32_t label = label_of(static_cast<uint32_t>(residuals[r]));
    for (int j = 0; j < n; ++j) {
      if (erased[j] || !x.get(j)) continue;
      res.support[r].push_back(j);
      res.column[j].push_back(static_cast<int>(r));
      res.mu[j] ^= label;
    }
  }
  return res;
}

}  // namespace peel_resid
