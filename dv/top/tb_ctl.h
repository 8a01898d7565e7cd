// ============================================================================
// tb_ctl.h : phase triggers, word flips and stopped-job expectations
// ============================================================================

#ifndef TB_CTL_H
#define TB_CTL_H

#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "tb_tests.h"

namespace tb {

// ============================================================================
// Port-visible events
// ============================================================================

// Scans the read log from where it last stopped
class ReadCursor {
 public:
  explicit ReadCursor(const Env& env) : env_(env), next_(env.axi.reads.size()) {}
  bool seen(const pen::Range& range);
  bool any_seen() const { return found_; }

 private:
  const Env& env_;
  size_t     next_;
  bool       found_ = false;
};

bool write_outstanding(const Env& env, const pen::Range& range);
pen::Range block_range(const Block& block);
pen::Range segment_range(const Block& block, uint32_t v);
uint32_t reads_after(const Env& env, const pen::Range& range, uint64_t cycle);

// ============================================================================
// Running job
// ============================================================================

// PHASE codes of JOB_STATUS
enum JobPhase : uint32_t {
  PHASE_NONE         = 0x0,
  PHASE_STRUCTURE    = 0x1,
  PHASE_INVERSION    = 0x2,
  PHASE_SCRATCH      = 0x3,
  PHASE_DATA         = 0x4,
  PHASE_LOCATION     = 0x5,
  PHASE_MARK         = 0x6,
  PHASE_COMMIT       = 0x7,
  PHASE_BITMAP_CHECK = 0x8,
  PHASE_BITMAP       = 0x9,
  PHASE_RECORD       = 0xA,
  PHASE_STATE_CLEAR  = 0xB,
  PHASE_STATE_LOAD   = 0xC,
  PHASE_STATE_SAVE   = 0xD
};

struct JobStatus {
  bool     valid = false;
  uint16_t seq = 0;
  uint32_t phase = PHASE_NONE;
  uint32_t attempt = 0;
  uint64_t cycle = 0;   // cycle of the access phase
  bool shows(const Job& job, uint32_t in_phase, uint32_t in_attempt) const {
    return valid && seq == job.seq && phase == in_phase && attempt == in_attempt;
  }
};

JobStatus read_job_status(Env& env);
const char* job_phase_name(uint32_t phase);

// Polls JOB_STATUS until it shows the job in the phase and attempt, and
// returns that read. A job that completes first aborts the test.
JobStatus wait_phase(Env& env, Host& host, const Job& job, uint32_t phase, uint32_t attempt, uint64_t max_cycles);

// Polls JOB_STATUS until the job leaves the phase it shows, and returns the
// first read that differs
JobStatus wait_phase_change(Env& env, Host& host, const Job& job, const JobStatus& from, uint64_t max_cycles);

// ============================================================================
// Word flips
// ============================================================================

// A flip of chosen bits of one RAM word. It is applied once when start
// holds. A sticky flip is applied again after every write of the word until
// stop holds, so that every read in that window sees it.
struct WordFlip {
  int                   array = -1;
  int                   word = 0;
  std::vector<int>      bits;
  bool                  sticky = false;
  std::function<bool()> start;
  std::function<bool()> stop;
  bool                  active = false;
  bool                  done = false;
  uint32_t              applied = 0;
  std::vector<uint8_t>  stored;
};

class Flipper {
 public:
  explicit Flipper(Env& env);
  ~Flipper();
  WordFlip& add(int array, int word, int bits, Rng& rng);
  void      step();
  // Ends every flip, for a reset that forgets the jobs the flips wait on
  void      cancel();
  const std::deque<WordFlip>& flips() const { return flips_; }

 private:
  Env&                  env_;
  std::deque<WordFlip>  flips_;
  void apply(WordFlip& flip);
  void snapshot(WordFlip& flip);
};

// Array whose path holds every given fragment, or a test abort naming all
int find_ram(const std::vector<std::string>& fragments);

// ============================================================================
// Stopped jobs
// ============================================================================

// The erased source segments are listed (failed)
void expect_stopped(Job& job, uint8_t outcome);
// All k bits are listed because the erasure set is not known
void expect_stopped_unknown(Job& job, uint8_t outcome);
// A CHECK job: the bits of sources that the model locates or sees fail
// their CRC are free, because the stop may come before that attempt. The
// erased sources must be listed and unrecovered must count the bits.
void expect_stopped_check(Env& env, Job& job, uint8_t outcome);

// Column and row pointers of a code as the image holds them
std::vector<uint32_t> column_pointers(const pen::Code& code);
std::vector<uint32_t> row_pointers(const pen::Code& code);

// Systematic RS codeword of an RS profile, parity from the model's recovery
// matrix, written to memory with the given erasures
Block& rs_block(Host& host, Blocks& blocks, const pen::Code& code, uint32_t T, uint32_t stride, bool trailers,
                const std::vector<uint8_t>& erased);
std::vector<uint8_t> random_count(uint32_t n, uint32_t count, Rng& rng);

// A decode of large segments that must reach 16 reads in flight
void check_full_read_depth(Env& env, Host& host, Blocks& blocks, uint32_t slot, const pen::Code& code);

}  // namespace tb

#endif  // TB_CTL_H
