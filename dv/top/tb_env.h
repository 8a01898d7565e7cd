// ============================================================================
// tb_env.h : top-level testbench environment of pen_top
// ============================================================================

#ifndef TB_ENV_H
#define TB_ENV_H

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vpen_top.h"
#include "pen_model.h"
#include "verilated.h"

namespace tb {

// ============================================================================
// Random numbers and failures
// ============================================================================

class Rng {
 public:
  explicit Rng(uint64_t seed = 1) : state_(seed * 0x9E3779B97F4A7C15ull + 0x632BE59BD9B4E019ull) {}
  uint64_t next();
  uint32_t below(uint32_t bound) { return bound ? static_cast<uint32_t>(next() % bound) : 0; }
  bool chance(double p) { return p >= 1.0 || (next() >> 11) * (1.0 / 9007199254740992.0) < p; }

 private:
  uint64_t state_;
};

// Scrambles a listed seed (splitmix64) before any generator starts from it,
// because Rng(s + 1) repeats the draws of Rng(s) one step later.
uint64_t scramble_seed(uint64_t seed);

// Seeds each pattern of a measurement on its own, so a shard that starts at
// pattern N draws the same patterns as one run from pattern 0.
uint64_t pattern_seed(uint64_t seed, uint32_t stream, uint32_t index);

// A fatal check unwinds the test
class TestAbort : public std::runtime_error {
 public:
  using std::runtime_error::runtime_error;
};

class Checker {
 public:
  void fail(const std::string& message);
  bool check(bool condition, const std::string& message) {
    if (!condition) fail(message);
    return condition;
  }
  int failures() const { return failures_; }
  void note(const std::string& message);

  // While capturing, failures are counted apart and not reported
  void capture(bool on) { capturing_ = on; }
  int captured() const { return captured_; }

 private:
  int failures_ = 0;
  int captured_ = 0;
  bool capturing_ = false;
};

Checker& checker();
std::string hex(uint64_t value);

// ============================================================================
// AXI memory model
// ============================================================================

struct AxiConfig {
  uint32_t read_latency  = 150;
  uint32_t read_jitter   = 0;
  bool     reorder       = true;   // bursts of different IDs in any order
  bool     interleave    = true;   // beats of different IDs interleaved
  uint32_t write_latency = 20;
  uint32_t write_jitter  = 0;
  double   ar_ready      = 1.0;    // probability per cycle
  double   r_valid       = 1.0;
  double   aw_ready      = 1.0;
  double   w_ready       = 1.0;
  double   b_valid       = 1.0;
};

struct ErrorRule {
  pen::Range range;              // size 0 matches every address
  bool       write    = false;
  uint8_t    resp     = 2;       // SLVERR 2, DECERR 3
  bool       corrupt  = false;   // read data changed under an OKAY response
  uint32_t   skip     = 0;       // matching bursts passed before the first error
  int32_t    count    = -1;      // errors injected, -1 without limit
  uint32_t   matched  = 0;
  uint32_t   injected = 0;
};

// Extra latency for reads that overlap a range
struct SlowRule {
  pen::Range range;
  uint32_t   extra = 0;
};

struct ReadLog {
  uint64_t cycle;
  uint8_t  id;
  uint64_t addr;
  uint32_t beats;
  uint8_t  resp;
};

struct OutstandingWrite {
  uint8_t  id;
  uint64_t addr;
  uint32_t beats;
};

// Judge of every write the block makes, and of every read burst it issues,
// provided by the processor model
class WriteJudge {
 public:
  virtual ~WriteJudge() = default;
  virtual void on_ar(uint64_t addr, uint32_t beats, const uint8_t* data) = 0;
  virtual void on_aw(uint64_t addr, uint32_t beats) = 0;
  virtual void on_write(uint64_t addr, const uint8_t* data, uint16_t strobes) = 0;
  virtual void on_b(uint64_t addr, uint32_t beats, uint8_t resp) = 0;
};

class AxiMem {
 public:
  explicit AxiMem(uint64_t seed) : rng_(seed ^ 0xA5A5A5A5ull) {}

  pen::SparseMemory      memory;
  AxiConfig              config;
  std::vector<ErrorRule> errors;
  std::vector<SlowRule>  slow_reads;
  pen::Range             b_hold;   // responses to writes overlapping it held, size 0 holds none
  std::vector<ReadLog>   reads;
  std::vector<ReadLog>   returned;   // cycle of the last beat handed over
  WriteJudge*            judge = nullptr;
  std::function<void(uint64_t cycle)> on_cycle;

  void drive(Vpen_top& dut, uint64_t cycle, bool in_reset);
  void sample(Vpen_top& dut, uint64_t cycle, bool in_reset, bool check_ready);
  void reset();

  uint32_t reads_outstanding() const { return static_cast<uint32_t>(rbursts_.size()); }
  uint32_t writes_outstanding() const { return static_cast<uint32_t>(outstanding_.size()); }
  const std::vector<OutstandingWrite>& outstanding_writes() const { return outstanding_; }
  uint32_t max_reads_seen = 0;
  uint32_t max_writes_seen = 0;
  uint64_t read_beats = 0;
  uint64_t write_beats = 0;
  uint64_t error_responses = 0;

 private:
  struct RBurst {
    uint8_t  id;
    uint64_t addr;
    uint32_t beats;
    uint32_t sent;
    uint64_t ready;
    uint64_t order;
    std::vector<uint8_t> data;
    std::vector<uint8_t> resp;
  };
  struct AwEntry {
    uint8_t  id;
    uint64_t addr;
    uint32_t beats;
    uint8_t  resp;
  };
  struct WBeat {
    uint8_t  data[16];
    uint16_t strobes;
    bool     last;
  };
  struct BEntry {
    uint8_t  id;
    uint64_t addr;
    uint32_t beats;
    uint8_t  resp;
    uint64_t ready;
  };

  Rng rng_;
  std::vector<RBurst> rbursts_;
  uint64_t read_order_ = 0;
  int      r_current_  = -1;
  bool     r_hold_     = false;
  std::deque<AwEntry> aw_queue_;
  std::deque<WBeat>   w_beats_;
  std::vector<BEntry> bqueue_;
  int      b_current_  = -1;
  bool     b_hold_     = false;
  std::vector<OutstandingWrite> outstanding_;

  // handshake stability
  bool     ar_wait_ = false;
  bool     aw_wait_ = false;
  bool     w_wait_  = false;
  uint64_t ar_last_[4] = {};
  uint64_t aw_last_[4] = {};
  uint64_t w_last_[6]  = {};
  bool     arready_ = false;
  bool     awready_ = false;
  bool     wready_  = false;

  uint8_t error_for(bool write, uint64_t addr, uint32_t bytes);
  void    accept_ar(Vpen_top& dut, uint64_t cycle);
  void    accept_aw(Vpen_top& dut, uint64_t cycle);
  void    accept_w(Vpen_top& dut);
  void    complete_writes(uint64_t cycle);
};

// ============================================================================
// Environment: clock, reset, APB master, watchdog
// ============================================================================

class Env {
 public:
  Env(uint64_t seed, int argc, char** argv);
  ~Env();

  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vpen_top>         dut;
  AxiMem                            axi;
  Rng                               rng;
  uint64_t                          cycle = 0;
  uint64_t                          watchdog = 2000000;
  bool                              apb_gaps = true;

  // Drives inputs in every reset cycle, after the memory model
  std::function<void(Vpen_top&, uint32_t)> reset_stimulus;
  uint64_t                          reset_cycles_checked = 0;

  void tick();
  void run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; i++) tick();
  }
  void reset(uint32_t cycles = 8);
  void set_watchdog(uint64_t cycles) { watchdog = cycle + cycles; }

  // APB accesses, blocking
  uint32_t apb_read(uint32_t addr, bool* slverr = nullptr);
  bool     apb_write(uint32_t addr, uint32_t data, uint8_t strobes = 0xF);
  // starts the access in the very next cycle (no idle cycle)
  bool     apb_first_cycle = false;
  // completes an access phase already on the pins, such as one held across a reset
  uint32_t apb_complete(bool* slverr = nullptr);

 private:
  bool     in_reset_ = true;
  uint32_t reset_cycles_ = 0;
  uint32_t since_reset_ = 0;
  bool     apb_ready_seen_ = false;
  bool     apb_err_seen_ = false;
  uint32_t apb_rdata_seen_ = 0;

  uint32_t apb_access(bool write, uint32_t addr, uint32_t data, uint8_t strobes, bool* slverr);
  void     check_reset_outputs();
};

}  // namespace tb

#endif  // TB_ENV_H
