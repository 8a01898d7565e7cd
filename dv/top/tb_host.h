// ============================================================================
// tb_host.h : processor model, rings, blocks and codes
// ============================================================================

#ifndef TB_HOST_H
#define TB_HOST_H

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "pen_model.h"
#include "tb_env.h"

namespace tb {

// ============================================================================
// Register map, typed from the interface specification
// ============================================================================

enum Reg : uint32_t {
  R_ID             = 0x000,
  R_VERSION        = 0x004,
  R_CTRL           = 0x008,
  R_STATUS         = 0x00C,
  R_IRQ_STATUS     = 0x010,
  R_IRQ_ENABLE     = 0x014,
  R_SQ_BASE_LO     = 0x020,
  R_SQ_BASE_HI     = 0x024,
  R_SQ_SIZE        = 0x028,
  R_SQ_TAIL        = 0x02C,
  R_SQ_HEAD        = 0x030,
  R_CQ_BASE_LO     = 0x040,
  R_CQ_BASE_HI     = 0x044,
  R_CQ_SIZE        = 0x048,
  R_CQ_HEAD        = 0x04C,
  R_CQ_TAIL        = 0x050,
  R_SCRUB_INTERVAL = 0x060,
  R_JOB_STATUS     = 0x070,
  R_STAT_JOBS      = 0x080,
  R_STAT_FAILED    = 0x084,
  R_STAT_RECOVERED = 0x088,
  R_STAT_UNRECOV   = 0x08C,
  R_STAT_CRC_FAIL  = 0x090,
  R_STAT_BUS_ERR   = 0x094,
  R_STAT_ECC_CE    = 0x098,
  R_STAT_ECC_UE    = 0x09C,
  R_STAT_OUTCOME   = 0x0A0,   // one counter a record outcome code
  R_STAT_RECOV_SRC = 0x0E0,
  R_STAT_RESTORED  = 0x0E4,
  R_STAT_RETRIES   = 0x0E8,
  R_STAT_LOCATED   = 0x0EC,
  R_STAT_RESUME    = 0x0F0,
  R_STAT_KEPT      = 0x0F4,
  R_STAT_ECC_SRC   = 0x100    // corrected, then uncorrectable, a SEC-DED source
};

constexpr uint32_t STAT_OUTCOMES = 13;
constexpr uint32_t ECC_SOURCES   = 7;
inline uint32_t stat_outcome(uint32_t code) { return R_STAT_OUTCOME + 4 * code; }
inline uint32_t stat_ecc_ce(uint32_t source) { return R_STAT_ECC_SRC + 8 * source; }
inline uint32_t stat_ecc_ue(uint32_t source) { return R_STAT_ECC_SRC + 8 * source + 4; }

enum RegAccess { ACC_RO, ACC_RW, ACC_W1C, ACC_WC };

struct RegInfo {
  const char* name;
  uint32_t    offset;
  RegAccess   access;
  uint32_t    reset;
  uint32_t    mask;   // implemented bits
};

const std::vector<RegInfo>& register_table();

constexpr uint32_t STATUS_BUSY       = 1u << 0;
constexpr uint32_t STATUS_IDLE       = 1u << 1;
constexpr uint32_t STATUS_RING_ERROR = 1u << 2;
constexpr uint32_t IRQ_DONE          = 1u << 0;
constexpr uint32_t IRQ_RING_ERROR    = 1u << 1;
constexpr uint32_t IRQ_ECC_UE        = 1u << 2;
constexpr uint32_t IRQ_ECC_CE        = 1u << 3;

// ============================================================================
// Codes and blocks
// ============================================================================

enum CodeShape {
  SHAPE_IRA,        // staircase parity
  SHAPE_TRIANGULAR  // lower-triangular random parity
};

// Source columns of the given degree, parity by shape
pen::Code make_code(CodeShape shape, uint32_t n, uint32_t k, uint64_t seed, uint32_t degree = 3);

struct Block {
  const pen::Code* code = nullptr;
  uint32_t T = 0;
  uint32_t stride = 0;
  bool     trailers = false;
  uint64_t base = 0;
  std::vector<std::vector<uint8_t>> data;   // codeword payloads
  std::vector<uint8_t> erased;
  bool     codeword = true;   // data satisfies every check
  uint64_t bytes() const { return static_cast<uint64_t>(code->n) * stride; }
  uint64_t segment(uint32_t i) const { return base + static_cast<uint64_t>(i) * stride; }
};

// Fills a codeword (source random, parity encoded) and writes it to memory:
// received segments with valid trailers, erased ones with garbage.
void make_block(Block& block, pen::SparseMemory& mem, Rng& rng);
void write_block(const Block& block, pen::SparseMemory& mem, Rng& rng);
std::vector<uint8_t> bitmap_of(const std::vector<uint8_t>& flags);
std::vector<uint8_t> random_erasures(uint32_t n, double p, Rng& rng);

// Bump allocator for test regions
class Alloc {
 public:
  explicit Alloc(uint64_t base) : next_(base) {}
  uint64_t take(uint64_t bytes, uint64_t align = 4096);

 private:
  uint64_t next_;
};

// ============================================================================
// Processor model
// ============================================================================

struct Job {
  pen::Descriptor  desc;
  pen::Prediction  pred;
  uint16_t         seq = 0;
  bool             done = false;
  bool             discarded = false;   // no record expected (ring error)
  pen::Record      record;
  uint64_t         post_cycle = 0;
  uint64_t         done_cycle = 0;
  const Block*     block = nullptr;
  uint32_t         ignore = pen::F_CYCLES | pen::F_PHASE;
  pen::Record      expect;              // copied from the prediction at post
  bool             check_bitmap = true;
  bool             check_writes = true;
  std::function<void(Job&)> on_done;

  // Block reads of one attempt: a tracked beat (the trailer beat of a
  // binary segment, every beat of an RS segment) is read again only after
  // a trailer that fails its CRC has been read, which may start an attempt
  uint32_t         segments = 0;
  bool             rs = false;
  bool             bitmap_started = false;    // data phase over
  uint32_t         failing_trailers = 0;
  uint32_t         most_beat_reads = 0;
  uint32_t         rereads = 0;
  std::map<uint64_t, std::pair<uint32_t, uint32_t>> beat_reads;   // reads, failing trailers then
  std::vector<uint32_t> bitmap_writes;        // writes of each bitmap beat

  // CHECK decoding. A located segment also starts an attempt, which the
  // ports do not show, so such a job may read a trailer again at any time.
  std::vector<pen::SegmentError> segment_errors;
  std::set<uint32_t> wrong_allowed;           // written wrong within the limits of CHECK
  bool             multi_attempt = false;
  bool             bounds_only = false;       // prediction not exact, only its bounds hold
  std::vector<pen::Range> any_value;          // bounds only: wrong values permitted here
};

enum CompletionMode { BY_POLL, BY_IRQ, BY_BOTH };

class Host : public WriteJudge {
 public:
  explicit Host(Env& env);

  Env&        env;
  pen::Model  model;
  Alloc       alloc;
  std::deque<Job> jobs;
  pen::Faults faults;                 // passed to the model with each post
  CompletionMode mode = BY_POLL;
  bool        hold_release = false;   // software keeps records until release_all
  uint32_t    records_seen = 0;
  std::vector<WriteJudge*> monitors;  // also see every read burst and write

  // rings
  uint64_t sq_base = 0, cq_base = 0;
  uint32_t sq_log2 = 4, cq_log2 = 4;
  uint32_t sq_tail = 0;
  uint32_t cq_tail = 0;      // software release index
  bool     cq_phase = true;
  uint16_t next_seq = 0;

  void configure(uint64_t sq, uint32_t sq_bits, uint64_t cq, uint32_t cq_bits);

  // Writes the errors into memory and hands them to the next post
  void inject(const pen::Descriptor& desc, const std::vector<pen::SegmentError>& errors);
  void enable(bool on);
  void after_reset();

  // Posts a descriptor (prediction taken now) and optionally rings the bell
  Job& post(const pen::Descriptor& desc, bool doorbell = true, const Block* block = nullptr);
  void ring_doorbell();
  Job& load_profile(uint32_t slot, const pen::Code& code, uint32_t edge_offset,
                    uint32_t ptr_offset, bool doorbell = true);
  pen::Descriptor coding(uint8_t opcode, uint32_t slot, const Block& block,
                         uint16_t scratch_slots, bool restore = false);

  // Runs until every posted job has its record
  void wait_all(uint64_t max_cycles = 4000000);
  bool all_done() const;
  void service();
  void release_all();
  Job* job_by_seq(uint16_t seq);
  uint32_t cq_entries() const { return 1u << cq_log2; }

  // WriteJudge
  void on_ar(uint64_t addr, uint32_t beats, const uint8_t* data) override;
  void on_aw(uint64_t addr, uint32_t beats) override;
  void on_write(uint64_t addr, const uint8_t* data, uint16_t strobes) override;
  void on_b(uint64_t addr, uint32_t beats, uint8_t resp) override;

  uint64_t segment_reads(const Block& block) const;
  void     forget_entry(uint32_t entry) { entry_state_[entry % cq_entries()] = 0; }

 private:
  enum EntryState : uint8_t { E_FREE, E_BEAT0, E_BEAT0_DONE, E_BEAT1, E_FULL };
  std::vector<uint8_t> entry_state_;
  uint32_t occupied_ = 0;
  uint32_t consumed_ = 0;    // records read by software, not yet released

  bool in_cq(uint64_t addr) const;
  Job* data_phase_job();
  void judge_bitmap_write(uint64_t addr, uint32_t beats);
  void consume_record(uint32_t entry, const uint8_t* bytes);
  void check_job(Job& job);
  void judge_check(Job& job);
  void check_bounds(Job& job);
  void release(uint32_t count);
};

}  // namespace tb

#endif  // TB_HOST_H
