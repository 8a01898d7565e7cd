// ============================================================================
// pen_model_struct.cpp : structure phase of binary and RS codes
// ============================================================================

#include <algorithm>
#include <bitset>
#include <deque>
#include <stdexcept>

#include "pen_model_int.h"

namespace pen {

// ============================================================================
// GF(2) elimination on the erased columns
// ============================================================================

Gf2Solve gf2_solve(const Code& code, const std::vector<uint8_t>& erased) {
  Gf2Solve s;
  std::vector<int32_t> ordinal(code.n, -1);
  for (uint32_t v = 0; v < code.n; v++) {
    if (erased[v]) {
      ordinal[v] = int32_t(s.variable.size());
      s.variable.push_back(v);
    }
  }
  s.columns = uint32_t(s.variable.size());
  uint32_t words = (s.columns + 63) / 64;

  // Rows of checks that hold an erased variable
  std::vector<uint64_t> bits;
  for (uint32_t c = 0; c < code.m; c++) {
    bool any = false;
    for (uint16_t v : code.rows[c]) any |= erased[v] != 0;
    if (!any) continue;
    size_t at = bits.size();
    bits.resize(at + words, 0);
    for (uint16_t v : code.rows[c]) {
      if (erased[v]) bits[at + ordinal[v] / 64] ^= uint64_t(1) << (ordinal[v] % 64);
    }
    s.check.push_back(c);
  }
  uint32_t rows = uint32_t(s.check.size());
  std::vector<uint8_t> is_pivot(rows, 0);
  s.pivot_row.assign(s.columns, -1);

  for (uint32_t j = 0; j < s.columns; j++) {
    uint32_t w = j / 64;
    uint64_t mask = uint64_t(1) << (j % 64);
    int32_t p = -1;
    for (uint32_t r = 0; r < rows; r++) {
      if (!is_pivot[r] && (bits[size_t(r) * words + w] & mask)) {
        p = int32_t(r);
        break;
      }
    }
    if (p < 0) continue;
    is_pivot[p] = 1;
    s.pivot_row[j] = p;
    s.rank++;
    const uint64_t* src = &bits[size_t(p) * words];
    for (uint32_t r = 0; r < rows; r++) {
      if (r == uint32_t(p)) continue;
      uint64_t* dst = &bits[size_t(r) * words];
      if (!(dst[w] & mask)) continue;
      for (uint32_t i = w; i < words; i++) dst[i] ^= src[i];
      s.ops.emplace_back(r, uint32_t(p));
    }
  }

  // A pivot column is fixed when its reduced row has no free column
  std::vector<uint64_t> free_mask(words, 0);
  for (uint32_t j = 0; j < s.columns; j++) {
    if (s.pivot_row[j] < 0) free_mask[j / 64] |= uint64_t(1) << (j % 64);
  }
  s.determined.assign(s.columns, 0);
  for (uint32_t j = 0; j < s.columns; j++) {
    if (s.pivot_row[j] < 0) continue;
    const uint64_t* row = &bits[size_t(s.pivot_row[j]) * words];
    bool clean = true;
    for (uint32_t i = 0; i < words && clean; i++) clean = (row[i] & free_mask[i]) == 0;
    s.determined[j] = clean;
  }
  return s;
}

// ============================================================================
// Peeling with inactivation
// ============================================================================

PeelRun peel(const Code& code, const std::vector<uint8_t>& erased, bool allow_inactivation) {
  PeelRun run;
  std::vector<uint32_t> count(code.m, 0);
  std::vector<uint32_t> xored(code.m, 0);
  std::vector<uint8_t> pivot(code.m, 0);
  run.resolved.assign(code.n, 0);

  // Check build
  uint32_t unresolved = 0;
  for (uint32_t v = 0; v < code.n; v++) {
    if (!erased[v]) continue;
    unresolved++;
    for (uint16_t c : code.cols[v]) {
      count[c]++;
      xored[c] ^= v;
    }
  }

  // Initial ripple in check order
  std::deque<uint32_t> ripple;
  for (uint32_t c = 0; c < code.m; c++) {
    if (count[c] == 1) ripple.push_back(c);
  }

  auto remove = [&](uint32_t v, int64_t skip) {
    for (uint16_t c : code.cols[v]) {
      if (int64_t(c) == skip) continue;
      count[c]--;
      xored[c] ^= v;
      if (count[c] == 1) ripple.push_back(c);
    }
  };

  uint32_t cursor = 0;
  while (unresolved > 0) {
    while (!ripple.empty()) {
      uint32_t c = ripple.front();
      ripple.pop_front();
      if (count[c] != 1) continue;
      uint32_t v = xored[c];
      run.record.push_back({v, c});
      run.resolved[v] = 1;
      unresolved--;
      count[c] = 0;
      xored[c] = 0;
      pivot[c] = 1;
      remove(v, c);
    }
    if (run.inactive.empty()) run.before_first_inact = uint32_t(run.record.size());
    if (unresolved == 0) break;
    if (!allow_inactivation) {
      run.stalled = true;
      break;
    }
    if (run.inactive.size() == INACT_MAX) {
      run.cap_inact = true;
      break;
    }
    while (!(erased[cursor] && !run.resolved[cursor])) cursor++;
    run.inactive.push_back(cursor);
    run.resolved[cursor] = 1;
    unresolved--;
    remove(cursor, -1);
  }
  return run;
}

// ============================================================================
// Binary structure phase
// ============================================================================

BinaryStructure binary_structure(const Code& code, const std::vector<uint8_t>& erased) {
  if (code.kind != KIND_BINARY) throw std::runtime_error("binary_structure on an RS code");
  BinaryStructure b;
  for (uint32_t v = 0; v < code.n; v++) b.erased_count += erased[v] ? 1u : 0u;
  b.cap_erasures = b.erased_count > ERASED_MAX;
  b.state.assign(code.n, VS_RECEIVED);
  b.iter_state.assign(code.n, VS_RECEIVED);
  b.ml_state.assign(code.n, VS_RECEIVED);
  for (uint32_t v = 0; v < code.n; v++) {
    if (erased[v]) b.state[v] = b.iter_state[v] = b.ml_state[v] = VS_UNKNOWN;
  }

  PeelRun run = peel(code, erased, !b.cap_erasures);
  for (uint32_t i = 0; i < run.before_first_inact; i++) {
    b.iter_state[run.record[i].variable] = VS_DETERMINED;
  }
  b.cap_inact = run.cap_inact;

  if (b.cap_erasures || b.cap_inact) {
    b.inactivations = b.cap_inact ? INACT_MAX : 0;
    b.rank = 0;
    b.peeled = run.before_first_inact;
    b.state = b.iter_state;
    for (uint32_t i = 0; i < run.before_first_inact; i++) {
      b.record_checks.push_back(run.record[i].check);
    }
  } else {
    b.inactivations = uint32_t(run.inactive.size());
    b.peeled = uint32_t(run.record.size());
    for (const PeelEntry& e : run.record) b.record_checks.push_back(e.check);

    // Coefficient vectors over the inactive set
    using Vec = std::bitset<INACT_MAX>;
    std::vector<Vec> vec(code.n);
    for (uint32_t j = 0; j < run.inactive.size(); j++) vec[run.inactive[j]].set(j);
    std::vector<uint8_t> done(code.n, 0);
    for (uint32_t v : run.inactive) done[v] = 1;
    // Record entries resolve in order, and every other erased variable of
    // the check was resolved or inactivated before the entry.
    std::vector<uint8_t> record_check(code.m, 0);
    for (const PeelEntry& e : run.record) {
      Vec x;
      for (uint16_t u : code.rows[e.check]) {
        if (u != e.variable && erased[u]) x ^= vec[u];
      }
      vec[e.variable] = x;
      done[e.variable] = 1;
      record_check[e.check] = 1;
    }

    // Leftover rows in check order
    DenseElim dense;
    dense.start();
    for (uint32_t v : run.inactive) dense.add_column(v);
    for (uint32_t c = 0; c < code.m; c++) {
      if (record_check[c]) continue;
      bool any = false;
      Vec x;
      for (uint16_t u : code.rows[c]) {
        if (erased[u]) {
          any = true;
          x ^= vec[u];
        }
      }
      if (any && dense.add_row(x, c)) b.pivot_checks.push_back(c);
    }
    b.rank = dense.rank();
    for (uint32_t v = 0; v < code.n; v++) {
      if (erased[v]) b.state[v] = dense.determined(vec[v]) ? VS_DETERMINED : VS_UNKNOWN;
    }
  }

  // Determined set by rank alone
  if (!b.cap_erasures) {
    Gf2Solve s = gf2_solve(code, erased);
    b.ml_rank = s.rank;
    for (uint32_t j = 0; j < s.columns; j++) {
      b.ml_state[s.variable[j]] = s.determined[j] ? VS_DETERMINED : VS_UNKNOWN;
    }
    if (!b.cap_inact) {
      b.consistent = b.ml_state == b.state && b.ml_rank == b.peeled + b.rank;
    }
  }
  return b;
}

// ============================================================================
// RS structure phase
// ============================================================================

RsStructure rs_structure(const Code& code, const std::vector<uint8_t>& erased) {
  if (code.kind != KIND_RS) throw std::runtime_error("rs_structure on a binary code");
  RsStructure r;
  for (uint32_t j = 0; j < code.n; j++) (erased[j] ? r.erased : r.received).push_back(j);
  r.erased_count = uint32_t(r.erased.size());
  uint32_t e = r.erased_count;
  uint32_t rows = code.n - code.k;
  if (e == 0) {
    r.determined = true;
    return r;
  }
  if (e > rows) return r;

  // Gauss-Jordan on the whole table, pivots on the erased columns
  std::vector<std::vector<uint8_t>> a = code.h;
  std::vector<uint8_t> used(rows, 0);
  std::vector<uint32_t> pivot(e);
  for (uint32_t j = 0; j < e; j++) {
    uint32_t col = r.erased[j];
    uint32_t p = rows;
    for (uint32_t i = 0; i < rows; i++) {
      if (!used[i] && a[i][col] != 0) {
        p = i;
        break;
      }
    }
    if (p == rows) return r;
    used[p] = 1;
    pivot[j] = p;
    uint8_t inv = gf_inv(a[p][col]);
    for (uint8_t& x : a[p]) x = gf_mul(x, inv);
    for (uint32_t i = 0; i < rows; i++) {
      if (i == p || a[i][col] == 0) continue;
      uint8_t f = a[i][col];
      for (uint32_t t = 0; t < code.n; t++) a[i][t] ^= gf_mul(f, a[p][t]);
    }
  }
  r.determined = true;
  r.recovery.assign(e, std::vector<uint8_t>(r.received.size()));
  for (uint32_t j = 0; j < e; j++) {
    for (size_t t = 0; t < r.received.size(); t++) r.recovery[j][t] = a[pivot[j]][r.received[t]];
  }
  return r;
}

bool rs_inverts(const Code& code, const std::vector<uint8_t>& erased, bool restore_parity) {
  bool any = false;
  for (uint32_t j = 0; j < code.n; j++) {
    if (!erased[j]) continue;
    if (j < code.k) return true;
    any = true;
  }
  return any && restore_parity;
}

bool rs_image_determined(const Code& code, const std::vector<uint8_t>& erased, bool restore_parity) {
  return rs_inverts(code, erased, restore_parity) && rs_structure(code, erased).determined;
}

}  // namespace pen

// ============================================================================
// RS residual checks
// ============================================================================

namespace pen {

bool gf_proportional(const std::vector<uint8_t>& u, const std::vector<uint8_t>& v) {
  if (u.size() != v.size()) return false;
  for (size_t q = 0; q < u.size(); q++) {
    for (size_t a = q + 1; a < u.size(); a++) {
      if (gf_mul(u[q], v[a]) != gf_mul(u[a], v[q])) return false;
    }
  }
  return true;
}

std::vector<uint8_t> rs_column(const ResidualInfo& res, uint32_t j) {
  std::vector<uint8_t> column(res.count);
  for (uint32_t q = 0; q < res.count; q++) column[q] = res.gf_rows[q][j];
  return column;
}

int32_t rs_locate(const ResidualInfo& res, const std::vector<uint8_t>& syndrome,
                  const std::vector<uint8_t>& erased) {
  if (res.count < 3 || syndrome.size() != res.count) return -1;
  bool any = std::any_of(syndrome.begin(), syndrome.end(), [](uint8_t x) { return x != 0; });
  if (!any) return -1;
  int32_t found = -1;
  for (uint32_t j = 0; j < erased.size(); j++) {
    if (erased[j] || !res.detectable[j]) continue;
    if (!gf_proportional(syndrome, rs_column(res, j))) continue;
    if (found >= 0) return -1;
    found = int32_t(j);
  }
  return found;
}

ResidualInfo rs_residual_info(const Code& code, const std::vector<uint8_t>& erased) {
  if (code.kind != KIND_RS) throw std::runtime_error("rs_residual_info on a binary code");
  const uint32_t n = code.n;
  const uint32_t rows = code.n - code.k;
  ResidualInfo info;

  // Elimination of the erased columns from the rows not yet used
  std::vector<std::vector<uint8_t>> a = code.h;
  std::vector<uint8_t> used(rows, 0);
  bool independent = true;
  for (uint32_t col = 0; col < n; col++) {
    if (!erased[col]) continue;
    uint32_t p = rows;
    for (uint32_t i = 0; i < rows && p == rows; i++) {
      if (!used[i] && a[i][col] != 0) p = i;
    }
    if (p == rows) {
      independent = false;
      continue;
    }
    used[p] = 1;
    info.rank++;
    uint8_t inv = gf_inv(a[p][col]);
    for (uint8_t& x : a[p]) x = gf_mul(x, inv);
    for (uint32_t i = 0; i < rows; i++) {
      if (used[i] || a[i][col] == 0) continue;
      uint8_t f = a[i][col];
      for (uint32_t t = 0; t < n; t++) a[i][t] ^= gf_mul(f, a[p][t]);
    }
  }
  if (independent) {
    for (uint32_t i = 0; i < rows; i++) {
      if (!used[i]) info.gf_rows.push_back(a[i]);
    }
  }
  info.count = uint32_t(info.gf_rows.size());

  // Columns, proportional twins and reads
  for (uint32_t q = 0; q < info.count; q++) {
    ResidualRow r;
    r.check = q;
    for (uint32_t j = 0; j < n; j++) {
      if (erased[j] && info.gf_rows[q][j] != 0) throw std::logic_error("RS residual row on an erased column");
      if (info.gf_rows[q][j] != 0) r.segments.push_back(j);
    }
    info.rows.push_back(std::move(r));
  }
  info.columns.assign(n, {});
  for (uint32_t q = 0; q < info.count; q++) {
    for (uint32_t j : info.rows[q].segments) info.columns[j].push_back(q);
  }
  info.mu.assign(n, 0);
  info.detectable.assign(n, 0);
  info.locatable.assign(n, 0);
  info.twin.assign(n, n);
  info.read.assign(n, 0);
  for (uint32_t j = 0; j < n; j++) info.detectable[j] = !erased[j] && !info.columns[j].empty();
  for (uint32_t j = 0; j < n; j++) {
    if (!info.detectable[j]) continue;
    std::vector<uint8_t> column = rs_column(info, j);
    for (uint32_t i = 0; i < n && info.twin[j] == n; i++) {
      if (i != j && info.detectable[i] && gf_proportional(column, rs_column(info, i))) info.twin[j] = i;
    }
    info.locatable[j] = info.count >= 3 && info.twin[j] == n;
  }

  // A received segment is read when a recovery or residual coefficient of it
  // is not zero
  RsStructure st = rs_structure(code, erased);
  for (uint32_t t = 0; t < st.received.size(); t++) {
    uint32_t j = st.received[t];
    bool needed = info.detectable[j];
    for (const auto& row : st.recovery) needed |= row[t] != 0;
    info.read[j] = needed;
  }
  return info;
}

}  // namespace pen
