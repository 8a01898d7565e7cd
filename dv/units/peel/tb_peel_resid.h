// ============================================================================
// tb_peel_resid.h : residual parity-check matrix by Gaussian elimination
// ============================================================================

#ifndef TB_PEEL_RESID_H
#define TB_PEEL_RESID_H

#include <cstdint>
#include <string>
#include <vector>

namespace peel_resid {

using Rows = std::vector<std::vector<int>>;  // variables of each check

// Check label of the interface specification
uint32_t label_of(uint32_t check);

// Rank over GF(2) of the erased columns of H
int erased_rank(int n, const Rows &rows, const std::vector<uint8_t> &erased);

// Erased variables that peeling alone resolves, whatever the ripple order
std::vector<uint8_t> peel_closure(int n, const Rows &rows, const std::vector<uint8_t> &erased);

// Rows of H' = P H_K, one for each residual check, found by eliminating the
// erased columns of the residual row with the pivot rows.
struct Residual {
  bool ok = true;
  std::string fault;
  int pivot_rank = 0;                       // rank of the pivot rows on the erased columns
  std::vector<std::vector<int>> support;    // received columns of each residual row
  std::vector<std::vector<int>> column;     // residual rows with a one in column j
  std::vector<uint32_t> mu;                 // label sum of each variable (received only)
};

Residual residual_matrix(int n, const Rows &rows, const std::vector<uint8_t> &erased,
                         const std::vector<int> &pivots, const std::vector<int> &residuals);

}  // namespace peel_resid

#endif
