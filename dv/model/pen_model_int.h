// ============================================================================
// pen_model_int.h : internal structures of the reference model
// ============================================================================

#ifndef PEN_MODEL_INT_H
#define PEN_MODEL_INT_H

#include <cstdint>
#include <utility>
#include <vector>

#include "pen_model.h"

namespace pen {

// Gauss-Jordan over GF(2) of H restricted to the erased columns. The row
// operations are kept so that right-hand sides can be replayed later.
struct Gf2Solve {
  uint32_t columns = 0;
  uint32_t rank    = 0;
  std::vector<uint32_t> variable;      // column -> variable
  std::vector<uint32_t> check;         // row -> check
  std::vector<int32_t>  pivot_row;     // column -> row, -1 when free
  std::vector<uint8_t>  determined;    // column
  std::vector<std::pair<uint32_t, uint32_t>> ops;   // row first ^= row second
};

Gf2Solve gf2_solve(const Code& code, const std::vector<uint8_t>& erased);

// Peeling with inactivation as the specification describes it
struct PeelEntry {
  uint32_t variable;
  uint32_t check;
};

struct PeelRun {
  std::vector<PeelEntry> record;
  uint32_t before_first_inact = 0;   // record entries before any inactivation
  std::vector<uint32_t> inactive;    // variables in inactivation order
  bool     stalled   = false;        // ripple empty and no inactivation allowed
  bool     cap_inact = false;
  std::vector<uint8_t> resolved;     // per variable, resolved or inactive
};

PeelRun peel(const Code& code, const std::vector<uint8_t>& erased, bool allow_inactivation);

}  // namespace pen

#endif  // PEN_MODEL_INT_H
