// ============================================================================
// pen_model.h : transaction-level reference model of the codec
// ============================================================================

#ifndef PEN_MODEL_H
#define PEN_MODEL_H

#include <array>
#include <bitset>
#include <cstddef>
#include <cstdint>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <unordered_map>
#include <vector>

namespace pen {

// ============================================================================
// Limits and codes
// ============================================================================

constexpr uint32_t SEG_MAX          = 16384;
constexpr uint32_t CHK_MAX          = 16384;
constexpr uint32_t EDGE_POOL        = 65536;
constexpr uint32_t PTR_POOL         = 32768;
constexpr uint32_t ERASED_MAX       = 4096;
constexpr uint32_t INACT_MAX        = 128;
constexpr uint32_t RS_N_MAX         = 255;
constexpr uint32_t RS_PARITY_MAX    = 32;
constexpr uint32_t SLOTS            = 4;
constexpr uint32_t CONTEXTS         = 8;
constexpr uint32_t DESC_BYTES       = 64;
constexpr uint32_t RECORD_BYTES     = 32;
constexpr uint32_t BEAT_BYTES       = 16;
constexpr uint32_t STRIPE_BYTES     = 256;
constexpr uint32_t IMAGE_HDR_BYTES  = 32;
constexpr uint32_t CRC_POLY         = 0x00A00805u;
constexpr uint32_t CRC_INIT         = 0xFFFFFFFFu;
constexpr uint32_t STATE_MAGIC      = 0x50454E53u;
constexpr uint32_t STATE_VERSION    = 1;
constexpr uint32_t STATE_HDR_BYTES  = 64;
constexpr uint32_t STATE_AREA_BYTES = 86096;    // largest image
constexpr uint32_t STATE_BODY_MAX   = 5121;     // beats
constexpr uint32_t STATE_BEATS_MAX  = 5381;

enum Opcode : uint8_t {
  OP_NONE         = 0,
  OP_LOAD_PROFILE = 1,
  OP_DECODE       = 2,
  OP_ENCODE       = 3,
  OP_ABORT        = 4,
  OP_RESUME       = 5
};

enum Outcome : uint8_t {
  OUT_COMPLETE          = 0x00,
  OUT_PARTIAL           = 0x01,
  OUT_CRC_ERROR         = 0x02,
  OUT_BUS_ERROR         = 0x03,
  OUT_ECC_ERROR         = 0x04,
  OUT_ABORTED           = 0x05,
  OUT_BAD_DESCRIPTOR    = 0x06,
  OUT_PROFILE_INVALID   = 0x07,
  OUT_SCRATCH_TOO_SMALL = 0x08,
  OUT_POOL_CONFLICT     = 0x09,
  OUT_NOT_FOUND         = 0x0A,
  OUT_ERRORS_DETECTED   = 0x0B,
  OUT_BAD_STATE         = 0x0C
};

enum ProfileKind : uint8_t {
  KIND_NONE   = 0,
  KIND_BINARY = 1,
  KIND_RS     = 2
};

const char* outcome_name(uint8_t outcome);
const char* opcode_name(uint8_t opcode);

// ============================================================================
// Address ranges
// ============================================================================

struct Range {
  uint64_t base = 0;
  uint64_t size = 0;

  uint64_t end() const { return base + size; }
  bool contains(uint64_t addr) const { return addr >= base && addr < base + size; }
  bool overlaps(const Range& other) const {
    return size != 0 && other.size != 0 && base < other.end() && other.base < end();
  }
};

bool any_overlap(const std::vector<Range>& ranges, const Range& range);

// ============================================================================
// Descriptor and record
// ============================================================================

struct Descriptor {
  uint8_t  opcode         = 0;
  uint8_t  profile        = 0;      // slot 0 to 3
  uint16_t tag            = 0;
  bool     trailers       = false;
  bool     restore_parity = false;
  bool     irq            = false;
  bool     check          = false;  // CHECK, DECODE only
  bool     keep           = false;  // KEEP, DECODE and RESUME
  uint8_t  retry_limit    = 0;      // 0 to 15
  uint32_t seg_size       = 0;      // T, 17 bits
  uint32_t stride         = 0;      // 24 bits
  uint64_t block_base     = 0;
  uint64_t erasure_addr   = 0;
  uint64_t unrec_addr     = 0;
  uint64_t scratch_base   = 0;
  uint16_t scratch_slots  = 0;
  uint16_t edge_offset    = 0;      // LOAD_PROFILE
  uint16_t ptr_offset     = 0;      // LOAD_PROFILE, 15 bits
  uint64_t image_addr     = 0;      // LOAD_PROFILE
  uint16_t target_seq     = 0;      // ABORT
  uint64_t state_in       = 0;      // RESUME
  uint64_t state_out      = 0;      // KEEP

  // LOAD_PROFILE places edge_offset, ptr_offset and image_addr in the words
  // that carry seg_size, stride and block_base for the other opcodes.
  void to_bytes(uint8_t out[DESC_BYTES]) const;
  static Descriptor from_bytes(const uint8_t in[DESC_BYTES]);
};

enum RecordField : uint32_t {
  F_SEQUENCE      = 1u << 0,
  F_TAG           = 1u << 1,
  F_OPCODE        = 1u << 2,
  F_OUTCOME       = 1u << 3,
  F_CAP_ERASURES  = 1u << 4,
  F_CAP_INACT     = 1u << 5,
  F_ATTEMPTS      = 1u << 6,
  F_RECOVERED     = 1u << 7,
  F_RESTORED      = 1u << 8,
  F_UNRECOVERED   = 1u << 9,
  F_CRC_FAILURES  = 1u << 10,
  F_INACTIVATIONS = 1u << 11,
  F_RANK          = 1u << 12,
  F_CYCLES        = 1u << 13,
  F_PHASE         = 1u << 14,
  F_LOCATED       = 1u << 15,
  F_LAST_LOCATED  = 1u << 16,
  F_RESIDUAL      = 1u << 17,
  F_NEW_PIVOTS    = 1u << 18,
  F_ARRIVALS_USED = 1u << 19,
  F_NEWLY_DETERMINED = 1u << 20,
  F_KEPT          = 1u << 21
};

// Fields that depend on timing when a job is stopped from outside
constexpr uint32_t F_TIMING = F_ATTEMPTS | F_CRC_FAILURES | F_INACTIVATIONS | F_RANK |
                              F_CAP_ERASURES | F_CAP_INACT | F_LOCATED | F_LAST_LOCATED |
                              F_RESIDUAL;

struct Record {
  uint16_t sequence      = 0;
  uint16_t tag           = 0;
  uint8_t  opcode        = 0;
  uint8_t  outcome       = 0;
  bool     cap_erasures  = false;
  bool     cap_inact     = false;
  uint8_t  attempts      = 0;
  uint16_t recovered     = 0;
  uint16_t restored      = 0;
  uint16_t unrecovered   = 0;
  uint16_t crc_failures  = 0;
  uint8_t  inactivations = 0;
  uint8_t  rank          = 0;
  uint8_t  located       = 0;      // summed over the attempts
  uint32_t cycles        = 0;
  uint16_t residual      = 0;      // residual checks of the last attempt
  uint16_t last_located  = 0;
  uint8_t  new_pivots    = 0;      // RESUME from an ELIM image
  uint16_t arrivals_used = 0;      // RESUME, 15 bits
  uint16_t newly_determined = 0;   // RESUME, 15 bits
  bool     kept          = false;  // state image and generation word written
  bool     phase         = false;

  void to_bytes(uint8_t out[RECORD_BYTES]) const;
  static Record from_bytes(const uint8_t in[RECORD_BYTES]);

  // Empty when equal outside the ignored fields, else the first difference
  // as "field: expected X, got Y" with this record as the expected one.
  std::string compare(const Record& actual, uint32_t ignore = F_CYCLES | F_PHASE) const;
  std::string to_string() const;
};

// ============================================================================
// CRC-32 of the segment trailer
// ============================================================================

uint32_t crc32(const uint8_t* data, size_t length, uint32_t state = CRC_INIT);

// ============================================================================
// GF(2^8) with polynomial 0x11D
// ============================================================================

uint8_t gf_mul(uint8_t a, uint8_t b);
uint8_t gf_inv(uint8_t a);
uint8_t gf_pow(uint8_t a, uint32_t e);

// ============================================================================
// Memory views
// ============================================================================

class MemView {
 public:
  virtual ~MemView() = default;
  virtual uint8_t read(uint64_t addr) const = 0;
  virtual void read_block(uint64_t addr, uint8_t* dst, size_t length) const;
};

class CallbackMemView : public MemView {
 public:
  explicit CallbackMemView(std::function<uint8_t(uint64_t)> fn) : fn_(std::move(fn)) {}
  uint8_t read(uint64_t addr) const override { return fn_(addr); }

 private:
  std::function<uint8_t(uint64_t)> fn_;
};

// Sparse byte memory in 4 KiB pages. Bytes never written read as fill.
class SparseMemory : public MemView {
 public:
  static constexpr uint64_t PAGE = 4096;

  explicit SparseMemory(uint8_t fill = 0) : fill_(fill) {}
  uint8_t read(uint64_t addr) const override;
  void read_block(uint64_t addr, uint8_t* dst, size_t length) const override;
  void write(uint64_t addr, uint8_t value);
  void write_block(uint64_t addr, const uint8_t* src, size_t length);
  void write_block(uint64_t addr, const std::vector<uint8_t>& src) {
    write_block(addr, src.data(), src.size());
  }
  void clear() { pages_.clear(); }

 private:
  uint8_t fill_;
  std::unordered_map<uint64_t, std::unique_ptr<std::array<uint8_t, PAGE>>> pages_;
};

// ============================================================================
// Codes and profile images
// ============================================================================

struct Code {
  uint8_t  kind = KIND_NONE;
  uint32_t n    = 0;
  uint32_t k    = 0;
  uint32_t m    = 0;                         // checks, n - k for RS
  std::vector<std::vector<uint16_t>> cols;   // binary: checks of each variable
  std::vector<std::vector<uint16_t>> rows;   // binary: variables of each check
  std::vector<std::vector<uint8_t>>  h;      // RS: (n - k) x n table

  uint32_t edges() const;                    // E of the image header
  uint32_t edge_words() const;               // edge pool words occupied
  uint32_t ptr_words() const;                // pointer pool words occupied
  void build_rows();                         // rows from cols, ascending
  void build_cols();                         // cols from rows, ascending

  // Exact image bytes, zero padded to 16-byte section boundaries
  std::vector<uint8_t> image() const;

  // Case file of dv/tests/cases; throws std::runtime_error on a bad file
  static Code load(const std::string& path);
};

// Image parse of a LOAD_PROFILE with the checks of the profile loader.
// Returns OUT_COMPLETE, OUT_PROFILE_INVALID or OUT_POOL_CONFLICT and, on
// success, the code. reserved_edge and reserved_ptr hold the ranges of
// other slots. why explains a rejection.
struct ImageResult {
  uint8_t     outcome = OUT_PROFILE_INVALID;
  Code        code;
  Range       edge_range;                    // in pool words
  Range       ptr_range;                     // in pool words
  Range       read_range;                    // bytes of the image read
  std::string why;
};

ImageResult parse_image(const MemView& mem, uint64_t addr, uint32_t edge_offset,
                        uint32_t ptr_offset, const std::vector<Range>& reserved_edge,
                        const std::vector<Range>& reserved_ptr);

// ============================================================================
// Structure phase, independent of segment data
// ============================================================================

enum VarState : uint8_t {
  VS_RECEIVED   = 0,
  VS_DETERMINED = 1,   // erased and fixed by the received segments
  VS_UNKNOWN    = 2    // erased and not determined (or cut back)
};

struct BinaryStructure {
  uint32_t erased_count   = 0;
  bool     cap_erasures   = false;
  bool     cap_inact      = false;
  uint32_t inactivations  = 0;   // performed, at most INACT_MAX
  uint32_t rank           = 0;   // rank of the leftover rows
  uint32_t peeled         = 0;   // record entries
  uint32_t ml_rank        = 0;   // GF(2) rank of H on the erased columns
  std::vector<uint8_t>  state;       // VarState per variable, as the job ends
  std::vector<uint8_t>  ml_state;    // VarState by rank alone, no capacity
  std::vector<uint8_t>  iter_state;  // VarState of plain peeling
  std::vector<uint32_t> record_checks;  // checks of the record entries
  std::vector<uint32_t> pivot_checks;   // leftover rows that became pivots
  bool     consistent     = true;  // inactivation result equals the rank rule
};

// erased[v] != 0 marks an erased variable
BinaryStructure binary_structure(const Code& code, const std::vector<uint8_t>& erased);

struct RsStructure {
  uint32_t erased_count = 0;
  bool     determined   = false;              // every erased segment recovered
  std::vector<uint32_t> erased;                // positions, ascending
  std::vector<uint32_t> received;              // positions, ascending
  std::vector<std::vector<uint8_t>> recovery;  // erased x received, M = V^-1 H_R,K
};

RsStructure rs_structure(const Code& code, const std::vector<uint8_t>& erased);

// An RS attempt inverts the table when its erased set holds a source, or is
// not empty under RESTORE_PARITY. A state image counts the erased segments
// as determined, all together, only when that inversion finds their columns
// independent.
bool rs_inverts(const Code& code, const std::vector<uint8_t>& erased, bool restore_parity);
bool rs_image_determined(const Code& code, const std::vector<uint8_t>& erased, bool restore_parity);

// ============================================================================
// Residual checks of CHECK decoding
// ============================================================================

// Label of check c, a non-linear mix of its index
uint32_t check_label(uint32_t check);

// Residual parity-check matrix H' of a binary code and an erased set, from
// the model's own elimination of the erased columns. Row r stands for the
// check rows[r].check plus the model's pivot rows that cancel its erased
// variables, so a row is the model's basis and not the engine's. Whether an
// error is seen, where a single error is located and whether two columns
// are equal hold in every basis of the same row space.
struct ResidualRow {
  uint32_t              check = 0;   // check whose label the row carries
  std::vector<uint32_t> segments;    // received segments with a one, ascending
};

struct ResidualInfo {
  bool     capacity = false;         // capacity rule of the iterative result
  uint32_t count    = 0;             // residual checks: system rows minus rank
  uint32_t rank     = 0;             // rank of the erased columns of the system
  std::vector<ResidualRow>           rows;
  std::vector<std::vector<uint32_t>> columns;   // per segment: rows with a one
  std::vector<uint32_t> mu;          // label sum of each segment, 0 when erased
  std::vector<uint32_t> twin;        // lowest other received segment with an
                                     // equal non-zero column, or n
  std::vector<uint8_t>  detectable;  // single error seen: column not zero
  std::vector<uint8_t>  locatable;   // single error located: column not zero,
                                     // unique among received segments
  std::vector<uint8_t>  read;        // received segment read by the data phase
  bool     labels_unique = true;     // equal mu exactly where columns are equal
  // RS: row q holds h'(q, j) for every segment j, zero on the erased ones.
  // columns, detectable, locatable and twin then follow proportionality.
  std::vector<std::vector<uint8_t>> gf_rows;
};

// capacity selects the narrower rule for a job with a capacity flag. The
// second form takes the flags from the structure phase of the erased set.
// Both take RS codes too, where capacity is ignored.
ResidualInfo residual_info(const Code& code, const std::vector<uint8_t>& erased, bool capacity);
ResidualInfo residual_info(const Code& code, const std::vector<uint8_t>& erased);

// H' in the basis that a set of pivot checks fixes: every other check of the
// system plus the pivot rows that cancel its erased variables. Given the
// engine's pivots (its record checks and dense pivot sources, or the kept
// record checks under a capacity flag) the label sums are the engine's own.
// Throws when the pivots are not independent on the erased columns or do not
// span them.
ResidualInfo residual_info_pivots(const Code& code, const std::vector<uint8_t>& erased, bool capacity,
                                  const std::vector<uint32_t>& pivots);

// H' of an RS table: the s = n - k - e table rows left after the model's
// Gauss-Jordan elimination of the erased columns, none when e exceeds n - k
// or the erased columns are dependent. Any other basis of the left null
// space of the erased columns gives H' times an invertible matrix.
ResidualInfo rs_residual_info(const Code& code, const std::vector<uint8_t>& erased);

// Syndrome u is a multiple of column v: u[q] * v[a] == u[a] * v[q] for all q, a
bool gf_proportional(const std::vector<uint8_t>& u, const std::vector<uint8_t>& v);

// Column j of an RS H'
std::vector<uint8_t> rs_column(const ResidualInfo& res, uint32_t j);

// RS location: the one received segment with a non-zero column of which the
// syndrome is a multiple, or -1. Never locates with fewer than 3 residual
// checks.
int32_t rs_locate(const ResidualInfo& res, const std::vector<uint8_t>& syndrome,
                  const std::vector<uint8_t>& erased);

// An error injected into a received segment: pattern is XORed into the
// payload from offset on. With recompute_trailer the trailer is rewritten to
// the CRC of the corrupted payload, so the CRC does not catch it.
struct SegmentError {
  uint32_t             segment           = 0;
  uint32_t             offset            = 0;
  std::vector<uint8_t> pattern;
  bool                 recompute_trailer = true;
};

// Applies the errors to memory as a test injects them. Every trailer is
// taken as valid before the call. Throws when a pattern leaves the payload.
void inject_errors(SparseMemory& mem, const Descriptor& desc, const std::vector<SegmentError>& errors);

// ============================================================================
// Dense elimination over the inactive columns
// ============================================================================

// Rows arrive one at a time and are kept in reduced row echelon form. Source
// s is the row that raised the rank from s to s + 1, and the transform of a
// pivot column names the sources whose XOR is its pivot row.
class DenseElim {
 public:
  using Vec = std::bitset<INACT_MAX>;

  void start();
  void add_column(uint32_t variable);
  bool add_row(const Vec& row, uint32_t check);   // true when the rank rose
  bool determined(const Vec& vector) const;       // in the row space

  uint32_t columns() const { return uint32_t(variable_.size()); }
  uint32_t rank() const { return uint32_t(source_check_.size()); }
  bool pivot(uint32_t column) const { return has_row_[column]; }
  bool column_determined(uint32_t column) const;
  const Vec& pivot_row(uint32_t column) const { return row_[column]; }
  const Vec& transform(uint32_t column) const { return transform_[column]; }
  uint32_t variable(uint32_t column) const { return variable_[column]; }
  uint32_t source_check(uint32_t source) const { return source_check_[source]; }

 private:
  std::array<Vec, INACT_MAX>  row_{};
  std::array<Vec, INACT_MAX>  transform_{};
  std::array<bool, INACT_MAX> has_row_{};
  std::vector<uint32_t>       variable_;
  std::vector<uint32_t>       source_check_;
  Vec reduce(Vec vector, Vec* transform) const;
};

// ============================================================================
// State images of type-II hybrid ARQ
// ============================================================================

enum StateKind : uint8_t {
  STATE_ELIM     = 1,
  STATE_ERASURES = 2
};

// Checks of state-in, one bit each in StatePrediction::bad_state_checks
enum StateCheck : uint32_t {
  SC_MAGIC        = 1u << 0,
  SC_VERSION      = 1u << 1,
  SC_KIND         = 1u << 2,
  SC_ELIM_RS      = 1u << 3,
  SC_PROFILE      = 1u << 4,
  SC_IDENTITY     = 1u << 5,
  SC_N            = 1u << 6,
  SC_K            = 1u << 7,
  SC_SEG_SIZE     = 1u << 8,
  SC_STRIDE       = 1u << 9,
  SC_BLOCK_BASE   = 1u << 10,
  SC_SCRATCH_BASE = 1u << 11,
  SC_FLAGS        = 1u << 12,
  SC_BODY_BEATS   = 1u << 13,
  SC_GEN_WORD     = 1u << 14,
  SC_GEN_CRC      = 1u << 15,
  SC_GEN_ZERO     = 1u << 16,
  SC_IMAGE_CRC    = 1u << 17
};

// Documented part of a state image. The body is private to the engine and
// only its length is known.
struct StateImage {
  uint32_t magic          = STATE_MAGIC;
  uint8_t  version        = STATE_VERSION;
  uint8_t  kind           = STATE_ELIM;
  uint8_t  profile        = 0;
  bool     trailers       = false;
  bool     restore_parity = false;
  uint32_t generation     = 0;
  uint32_t identity       = 0;
  uint32_t n              = 0;
  uint32_t k              = 0;
  uint32_t seg_size       = 0;
  uint32_t stride         = 0;
  uint64_t block_base     = 0;
  uint64_t scratch_base   = 0;
  uint32_t erased         = 0;   // ELIM: X of the job that numbered the work slots
  uint32_t open_count     = 0;   // header fields as written or read
  uint32_t invalid_count  = 0;
  uint32_t inactivations  = 0;
  uint32_t free_columns   = 0;
  uint32_t body_beats     = 0;
  uint32_t crc            = 0;
  uint32_t reserved       = 0;   // reserved header bits found set (parse only)
  std::vector<uint8_t> invalid;  // one flag a segment
  std::vector<uint8_t> open;

  uint32_t bitmap_beats() const { return (n + 127) / 128; }
  uint64_t bytes() const { return STATE_HDR_BYTES + 32ull * bitmap_beats() + 16ull * body_beats; }
  // Header with the CRC field zero, then both bitmaps
  std::vector<uint8_t> documented() const;
  // Header fields from 64 bytes; false when the magic, version or kind is wrong
  static bool parse_header(const uint8_t* header, StateImage& image);
  // Bitmaps from the bytes that follow the header
  void parse_bitmaps(const uint8_t* bitmaps);
};

// Body length of an ELIM image with u open segments
inline uint32_t elim_body_beats(uint32_t open) { return 1 + open + (open + 3) / 4; }

// CRC-32 of an image: bitmaps and body, then the header with the CRC field
// at 0x3C taken as zero
uint32_t state_crc(const uint8_t* image, size_t length);

// Whole image with its CRC, from the documented part and a body
std::vector<uint8_t> assemble_state(const StateImage& image, const std::vector<uint8_t>& body);

// The generation word: generation, CRC of the live image, eight zero bytes
std::vector<uint8_t> generation_word(uint32_t generation, uint32_t crc);

// Failures of an image written by the engine, read from memory, against the
// documented part the model predicts: header, reserved bits, bitmaps, body
// length and size bound, CRC and the generation word at gen_addr. Empty when
// every check passes.
std::vector<std::string> check_state_image(const MemView& mem, uint64_t addr, uint64_t gen_addr,
                                           const StateImage& expected);

// Identity of a profile image in memory: the CRC over its header beats and
// the body beats that the loader reads
uint32_t profile_identity(const MemView& mem, uint64_t addr);

// Statistics counters of type-II hybrid ARQ implied by records
struct HarqCounters {
  uint32_t resume    = 0;   // STAT_RESUME
  uint32_t kept      = 0;   // STAT_KEPT
  uint32_t bad_state = 0;   // STAT_OUT_* of BAD_STATE
  void add(const Record& record);
};

// ============================================================================
// Predictions
// ============================================================================

enum WriteKind : uint8_t {
  W_PAYLOAD = 0,
  W_TRAILER = 1,
  W_BITMAP  = 2,
  W_STATE   = 3    // documented part of a state image
};

struct WriteChunk {
  uint64_t             addr    = 0;
  uint8_t              kind    = W_PAYLOAD;
  uint32_t             segment = 0;       // W_PAYLOAD and W_TRAILER
  std::vector<uint8_t> bytes;
  bool                 correct = true;    // equals the decode without segment errors
};

// Faults the test injects and tells the model about
struct Faults {
  std::vector<Range> read_errors;    // error response on any read overlapping
  std::vector<Range> write_errors;   // error response on any write overlapping
  // Errors already in memory (inject_errors). The model decodes memory as it
  // is and removes these only to judge whether a written value is correct.
  std::vector<SegmentError> segment_errors;
};

// ============================================================================
// CHECK decoding results
// ============================================================================

enum ErrorFate : uint8_t {
  EF_ERASED   = 0,   // segment erased in every attempt, never read
  EF_CRC      = 1,   // failed its CRC and was erased
  EF_LOCATED  = 2,   // located and erased
  EF_UNSEEN   = 3,   // still received when the job committed: undetected
  EF_DETECTED = 4,   // still received when the job ended ERRORS_DETECTED
  EF_OPEN     = 5    // job ended otherwise, or the prediction is not exact
};

struct ErrorClass {
  uint32_t segment    = 0;
  bool     detectable = false;   // its column of H' is not zero in the first attempt
  uint8_t  fate       = EF_OPEN;
};

struct AttemptTrace {
  std::vector<uint32_t> erased;            // erased set of the attempt
  uint32_t              residual = 0;
  int32_t               failing_stripe = -1;
  std::vector<uint32_t> crc_failed;        // new in this attempt
  int32_t               located = -1;
  bool                  location_exact = true;
  // RS: byte offset in the segment and residual values S(q) there, the
  // first non-zero byte of the failing stripe
  int32_t               failing_byte = -1;
  std::vector<uint8_t>  syndrome;
};

struct CheckPrediction {
  bool        enabled = false;     // a DECODE with CHECK that was dispatched
  // exact: the record, bitmap and writes hold whatever basis of H' the
  // engine uses. Otherwise only the bounds below are firm, and record,
  // bitmap and writes show one possible run.
  bool        exact   = true;
  std::string why;                 // reason when not exact
  std::vector<AttemptTrace> attempts;
  std::vector<uint32_t>     located;   // in attempt order
  std::vector<ErrorClass>   errors;    // one per injected error
  std::vector<uint32_t>     wrong;     // written segments whose value is not correct

  // Bounds over every location the engine may make. Exact predictions hold
  // their own outcome and writes here.
  std::vector<uint8_t>  outcomes;              // possible outcomes, ascending
  std::vector<uint32_t> may_write;             // segments possibly written
  bool                  wrong_write_possible = false;
  // Set when every branch was visited. Otherwise the bounds follow a wider
  // rule, and wrong_write_possible is also set where that rule gives none.
  bool                  bounded = true;
};

// KEEP and RESUME
struct StatePrediction {
  bool     keep      = false;
  bool     kept      = false;       // image and generation word written
  bool     word_open = false;       // a write error leaves the generation word open
  bool     clears    = false;       // a DECODE with KEEP clears the word first
  uint64_t addr      = 0;           // state-out
  uint64_t word_addr = 0;           // generation word, first beat of scratch slot 0
  StateImage image;                 // documented part of state-out, CRC 0
  std::vector<uint32_t> numbering;  // ELIM: X of the job that numbered the work slots

  bool     resume    = false;
  StateImage in;                    // state-in as the prediction took it
  bool     in_pending = false;      // from a job not yet done, not from memory
  std::vector<uint32_t> in_numbering;   // empty when not known
  std::vector<uint32_t> used;       // arrivals taken as received, last attempt
  std::vector<uint32_t> ignored;    // arrivals outside the invalid set
  std::vector<uint32_t> pivots;     // open arrivals that add a pivot (ELIM)
  std::vector<uint32_t> newly;      // open segments of state-in newly determined, counted
                                    // in the record for an ELIM image only
  uint32_t bad_state_cause = 0;     // 1-based index of the failed check, 0 when none
  uint32_t bad_state_checks = 0;    // every failed check of the header, or the image CRC
  bool     held_slots = false;      // BAD_DESCRIPTOR: fewer than 1 + 2E slots for an open ELIM chain
  // exact is false where the specification leaves the outcome open (a write
  // error on the generation word of the image read)
  bool        exact = true;
  std::string why;
};

struct Prediction {
  uint16_t sequence   = 0;
  uint8_t  opcode     = 0;
  Record   record;                    // the job undisturbed (or with Faults)

  // Every non-scratch byte the job may write, with its final value. When
  // writes_required is set every chunk must be present after the record.
  // Without it the chunks are permitted values only (for example after a
  // bus error in the data phase).
  std::vector<WriteChunk> writes;
  bool     writes_required = false;

  bool                 has_bitmap  = false;
  uint64_t             bitmap_addr = 0;
  std::vector<uint8_t> bitmap;        // ceil(k / 128) beats
  Range                scratch;       // writes and reads here are free
  std::vector<Range>   free_writes;   // also free: CRC field and body of state-out

  std::vector<uint32_t> erased;       // final attempt, ascending
  std::vector<uint32_t> determined;   // erased and determined, ascending
  std::vector<uint32_t> written;      // segments written, ascending
  std::vector<uint32_t> crc_failed;   // segments that failed their CRC
  // Block bytes read in the data phase of the final attempt. A CHECK attempt
  // without trailers that ends at a failing stripe lists its reads up to the
  // end of that stripe, and later stripes may be read or not.
  std::vector<Range>    data_reads;
  std::vector<Range>    meta_reads;   // erasure bitmap or profile image

  CheckPrediction       check;        // DECODE with CHECK
  StatePrediction       state;        // KEEP and RESUME

  // Variants for a stop from outside (ABORT or an uncorrectable SRAM word)
  // after dispatch: outcome set by the caller, recovered and restored 0,
  // unrecovered and bitmap from the erased set. Compare with F_TIMING masked.
  Record               record_stopped;
  std::vector<uint8_t> bitmap_stopped;
  // Abort before dispatch: no bitmap, attempts 0
  Record               record_aborted_queued;

  // ABORT only: found_possible is false when the target cannot be found
  // (never fetched or more than seven jobs back). record holds COMPLETE
  // then, and record_not_found the NOT_FOUND alternative.
  bool     found_possible = false;
  Record   record_not_found;

  // Lookup of a predicted byte; false when the job never writes addr
  bool expected(uint64_t addr, uint8_t& value) const;
  bool in_scratch(uint64_t addr) const { return scratch.contains(addr); }
  bool free_write(uint64_t addr) const;
  std::string summary() const;

  // sorted index over writes, built by the model
  std::vector<std::pair<uint64_t, uint32_t>> index;
  void build_index();
};

// ============================================================================
// Model of the engine
// ============================================================================

struct Slot {
  bool     valid          = false;
  bool     keep_reserved  = false;   // invalidated with jobs still on it
  Code     code;
  Range    edge_range;
  Range    ptr_range;
  uint32_t identity       = 0;
};

class Model {
 public:
  Model();

  // Block reset: every slot invalid, sequence numbers from 0
  void reset();

  // Called in posting order when the descriptor is posted. The memory view
  // must show what the engine will read, segment errors included. A DECODE
  // with CHECK also fills Prediction::check.
  Prediction predict(const Descriptor& desc, uint16_t seq, const MemView& mem,
                     const Faults& faults = {});

  // A descriptor whose read failed: BUS_ERROR with opcode 0 and tag 0
  Prediction predict_fetch_error(uint16_t seq);

  // Harness hooks for events the model cannot time
  void apply_abort(uint16_t target_seq);            // a found ABORT of a load
  void invalidate_slot(uint32_t slot, bool keep_reserved);
  void release_slot(uint32_t slot);
  void install_profile(uint32_t slot, const Code& code, uint32_t edge_offset,
                       uint32_t ptr_offset);

  const Slot& slot(uint32_t index) const { return slots_[index]; }
  uint16_t next_seq() const { return next_seq_; }

  // A job's record was read. Images, generation words and segment values
  // that the job was predicted to write are read from memory from then on.
  // The harness calls it for every record, so that a failed or aborted
  // job's predicted image is never taken for the one in memory.
  void job_done(uint16_t seq);

 private:
  std::array<Slot, SLOTS> slots_;
  uint16_t next_seq_ = 0;
  struct Posted {
    uint16_t seq;
    uint8_t  opcode;
    uint8_t  profile;
  };
  std::vector<Posted> posted_;   // last CONTEXTS jobs

  // Writes of KEEP and RESUME jobs whose records have not been read, in
  // posting order, so that a RESUME posted behind them is predicted from
  // what they will have written
  struct PendingImage {
    uint16_t   seq;
    StateImage image;
    std::vector<uint32_t> numbering;
  };
  struct PendingWord {
    uint16_t seq;
    uint32_t generation;
    bool     unknown;    // a write error leaves the word open
  };
  std::map<uint64_t, PendingImage> images_;
  std::map<uint64_t, PendingWord>  words_;
  std::vector<std::pair<uint16_t, WriteChunk>> segments_;
  // Work-slot numbering of every ELIM image predicted, by address and generation
  std::map<std::pair<uint64_t, uint32_t>, std::vector<uint32_t>> numbering_;

  Prediction predict_load(const Descriptor& desc, const MemView& mem, const Faults& faults);
  Prediction predict_coding(const Descriptor& desc, const MemView& mem, const Faults& faults);
  Prediction predict_abort(const Descriptor& desc);
  void predict_resume(const Descriptor& desc, const Code& code, const MemView& mem, const Faults& faults,
                      Prediction& p);
  void remember_chain(const Descriptor& desc, uint16_t seq, const Prediction& p);
};

// Descriptor checks of section 5 of the interface: true when bad
bool descriptor_bad(const Descriptor& desc);

// Number of bitmap bytes written for k source segments
inline uint32_t bitmap_bytes(uint32_t k) { return ((k + 127) / 128) * BEAT_BYTES; }

}  // namespace pen

#endif  // PEN_MODEL_H
