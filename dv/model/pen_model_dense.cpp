// ============================================================================
// pen_model_dense.cpp : dense GF(2) elimination of the leftover rows
// ============================================================================

#include <stdexcept>

#include "pen_model.h"

namespace pen {

void DenseElim::start() {
  has_row_.fill(false);
  variable_.clear();
  source_check_.clear();
}

void DenseElim::add_column(uint32_t variable) {
  if (variable_.size() == INACT_MAX) throw std::runtime_error("more than INACT_MAX columns");
  variable_.push_back(variable);
}

// Pivot rows are applied one after another. Every pivot row has no bit at
// another pivot column, so the order does not matter.
DenseElim::Vec DenseElim::reduce(Vec vector, Vec* transform) const {
  for (uint32_t c = 0; c < INACT_MAX; c++) {
    if (!has_row_[c] || !vector.test(c)) continue;
    vector ^= row_[c];
    if (transform) *transform ^= transform_[c];
  }
  return vector;
}

bool DenseElim::add_row(const Vec& row, uint32_t check) {
  for (size_t c = variable_.size(); c < INACT_MAX; c++) {
    if (row.test(c)) throw std::runtime_error("row bit beyond the registered columns");
  }
  Vec transform;
  if (rank() < INACT_MAX) transform.set(rank());
  Vec reduced = reduce(row, &transform);
  if (reduced.none()) return false;

  uint32_t lead = 0;
  while (!reduced.test(lead)) lead++;
  for (uint32_t c = 0; c < INACT_MAX; c++) {
    if (has_row_[c] && row_[c].test(lead)) {
      row_[c] ^= reduced;
      transform_[c] ^= transform;
    }
  }
  row_[lead] = reduced;
  transform_[lead] = transform;
  has_row_[lead] = true;
  source_check_.push_back(check);
  return true;
}

bool DenseElim::determined(const Vec& vector) const { return reduce(vector, nullptr).none(); }

// A pivot column is determined when its pivot row has no free column
bool DenseElim::column_determined(uint32_t column) const {
  if (!has_row_[column]) return false;
  for (uint32_t c = 0; c < columns(); c++) {
    if (!has_row_[c] && row_[column].test(c)) return false;
  }
  return true;
}

}  // namespace pen
