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

// Segments of a coding job in memory
struct JobMemory {
  const Descriptor& d;
  const Code& code;
  const MemView& mem;

  uint64_t segment_addr(uint32_t i) const { return d.block_base + uint64_t(i) * d.stride; }

  std::vector<uint8_t> payload(uint32_t i) const {
    std::vector<uint8_t> b(d.seg_size);
    mem.read_block(segment_addr(i), b.data(), b.size());
    return b;
  }

  bool crc_ok(uint32_t i) const {
    std::vector<uint8_t> b = payload(i);
    uint8_t t[4];
    mem.read_block(segment_addr(i) + d.seg_size, t, 4);
    uint32_t stored = (uint32_t(t[0]) << 24) | (uint32_t(t[1]) << 16) | (uint32_t(t[2]) << 8) | t[3];
    return crc32(b.data(), b.size()) == stored;
  }

  Range read_range(uint32_t i) const {
    return {segment_addr(i), uint64_t(d.seg_size) + (d.trailers ? BEAT_BYTES : 0)};
  }
};

// Values of written binary segments, by the rank rule and by plain peeling
void binary_values_ml(const JobMemory& job, const std::vector<uint8_t>& erased,
                      const std::vector<uint32_t>& wanted,
                      std::vector<std::vector<uint8_t>>& values);
void binary_values_peel(const JobMemory& job, const std::vector<uint8_t>& erased,
                        const std::vector<uint32_t>& wanted,
                        std::vector<std::vector<uint8_t>>& values);

// DECODE with CHECK on a binary profile
Prediction predict_check(const Descriptor& desc, const Code& code, const MemView& mem,
                         const Faults& faults);

// DECODE with CHECK on an RS profile
Prediction predict_rs_check(const Descriptor& desc, const Code& code, const MemView& mem,
                            const Faults& faults);

// ============================================================================
// Coding jobs
// ============================================================================

// Result of the decoding attempts of one erased set
struct DecodeRun {
  std::vector<uint8_t>  state;            // VarState per variable, last attempt
  bool                  by_rank = false;  // binary without a capacity flag
  std::vector<uint32_t> written;          // segments written, ascending
  std::vector<std::vector<uint8_t>> values;
  bool                  segment_writes = false;
  uint32_t              crc_total = 0;
  std::vector<uint32_t> crc_failed;
};

// Source bits of a flag vector as an unrecovered bitmap
std::vector<uint8_t> source_bitmap(uint32_t k, const std::vector<uint8_t>& flags);

// Attempts of a DECODE of the erased set, which grows by the segments that
// fail their CRC. keep applies the data phase and scratch rules of KEEP.
// Sets the outcome, counts and bitmap of the record.
void decode_attempts(const Descriptor& desc, const Code& code, const MemView& mem, const Faults& faults,
                     std::vector<uint8_t>& erased, bool keep, Prediction& p, DecodeRun& run);

// Writes of a coding job once its outcome is decided, write errors
// included, and the stopped variants of the record
void finish_coding(const Descriptor& desc, const Code& code, const MemView& mem, const Faults& faults,
                   const std::vector<uint8_t>& erased, DecodeRun& run, Prediction& p);

// Documented part of the image of a DECODE, or of a RESUME from an ERASURES
// image, from the erased set of its last attempt
void decode_image(const Descriptor& desc, const Code& code, const Slot& slot, const std::vector<uint8_t>& erased,
                  const DecodeRun& run, const Record& rec, uint32_t generation, StatePrediction& st);

// The overlap rule of section 5 for a DECODE with KEEP and a RESUME
bool state_areas_overlap(const Descriptor& desc, const Code& code);

// Null space of H on the erased columns: one vector a free column, each a
// list of the erased variables where it is one
std::vector<std::vector<uint32_t>> gf2_null_space(const Code& code, const std::vector<uint8_t>& erased);

}  // namespace pen

#endif  // PEN_MODEL_INT_H
