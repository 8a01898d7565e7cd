// ============================================================================
// tb_harq.h : checks of KEEP and RESUME jobs at the top level
// ============================================================================

#ifndef TB_HARQ_H
#define TB_HARQ_H

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "tb_host.h"

namespace tb {

// ============================================================================
// Descriptors
// ============================================================================

// A state area of the largest image size
uint64_t state_area(Host& host);

// DECODE with KEEP of a block, its image at state_out
pen::Descriptor keep_descriptor(Host& host, uint32_t slot, const Block& block, uint16_t scratch_slots,
                                uint64_t state_out, bool restore = false);

// RESUME of the chain that prev belongs to: the arrived segments are written
// into the block with their codeword values, the arrival bitmap and an
// unrecovered bitmap are allocated, and the block, flags and scratch base
// are taken from prev
pen::Descriptor resume_descriptor(Host& host, const Job& prev, const Block& block,
                                  const std::vector<uint32_t>& arrivals, uint64_t state_in, uint64_t state_out,
                                  bool keep);

// ============================================================================
// Image and write checks
// ============================================================================

// The image and generation word that a job with KEEP wrote, against the
// documented part the model predicts. Run once the record is read. A job
// whose prediction keeps no state is skipped.
void check_state(Env& env, const Job& job);

// Memory of a RESUME before it runs, for the write-set check
struct ResumeSnapshot {
  std::vector<uint8_t> block;
  std::vector<uint8_t> state_in;
  std::vector<uint8_t> word;
};
ResumeSnapshot snapshot(Env& env, const Job& job, const Block& block);

// First invariant of a RESUME once its record is read: the segments the
// model writes hold its values and the codeword, every other segment and
// state-in are as before, and a failed job leaves the generation word as it
// was. Writes outside the permitted regions are judged as they happen by
// the host.
// Segments in altered are expected with the given payload and its trailer
// instead of the codeword, as after a corrupted partial value.
ResumeSnapshot snapshot(Env& env, const pen::Descriptor& desc, const Block& block);
void check_resume_writes(Env& env, const Job& job, const Block& block, const ResumeSnapshot& before,
                         const std::map<uint32_t, std::vector<uint8_t>>& altered = {});

// Second invariant after a chain: the segments with a valid value are those
// that a decode of everything received determines (a chain of ELIM images),
// or those that the jobs of the chain wrote (a chain with an ERASURES
// image), and the last bitmap lists the rest
void check_chain(Env& env, const Block& block, const std::vector<const Job*>& chain);

// STAT_RESUME, STAT_KEPT and STAT_OUT_* of BAD_STATE against the records
void check_harq_counters(Env& env, const Host& host);

// ============================================================================
// Write order and work slots
// ============================================================================

// Watches the writes of KEEP and RESUME jobs as they are issued:
// - a DECODE with KEEP first clears the generation word to zeros and writes
//   nothing else until its response;
// - the image goes out after the bitmap, in three steps (bitmaps and body,
//   header, generation word), each after the responses of the one before;
// - no write touches state-in;
// - a RESUME from an ELIM image writes at most one of the two work slots of
//   an ordinal, only for open variables where the numbering is known, and
//   never the slot that the RESUME before it in the chain wrote for a
//   variable still open, which state-in names.
// A DECODE may write both slots of a variable and names none for a zero
// partial value, so the slot it leaves named is not inferred. The monitor
// must live as long as the jobs it watches.
class HarqMonitor : public WriteJudge {
 public:
  explicit HarqMonitor(Host& host);
  ~HarqMonitor() override;

  // Registers a job right after its post; its checks run at its record
  void watch(Job& job);

  void on_ar(uint64_t addr, uint32_t beats, const uint8_t* data) override;
  void on_aw(uint64_t addr, uint32_t beats) override;
  void on_write(uint64_t addr, const uint8_t* data, uint16_t strobes) override;
  void on_b(uint64_t addr, uint32_t beats, uint8_t resp) override;

 private:
  struct Watched {
    Job*     job;
    uint32_t bitmap_beats = 0;        // beats issued, and still without a response
    uint32_t bitmap_open = 0;
    uint32_t rest_beats = 0;          // image bitmaps and body
    uint32_t rest_open = 0;
    uint32_t header_beats = 0;
    uint32_t header_open = 0;
    uint32_t word_beats = 0;
    uint32_t clear_beats = 0;         // the clear of a DECODE with KEEP
    uint32_t clear_open = 0;
    bool     clear_checked = false;
    bool     failed = false;          // one report a job
    std::map<uint32_t, uint8_t> pairs;   // ordinal -> work slot members written
  };
  struct Burst {
    uint64_t addr;
    uint32_t beats;
    Watched* owner;
    uint8_t  region;
  };

  Host& host_;
  std::vector<Watched*> watched_;
  std::vector<Burst> bursts_;
  // Members written for each ordinal by the last RESUME of each chain,
  // by scratch base
  std::map<uint64_t, std::map<uint32_t, uint8_t>> last_pairs_;

  Watched* owner(uint64_t addr, uint32_t beats, uint8_t& region);
  void fail(Watched& w, const std::string& message);
  void finish(Watched& w);
};

// ============================================================================
// Chains
// ============================================================================

// Erased set of a binary code whose DECODE with KEEP keeps an ELIM image
struct KeepPattern {
  std::vector<uint8_t>  erased;
  pen::BinaryStructure  structure;
  std::vector<uint32_t> inactive;   // in inactivation order
  std::vector<uint32_t> open;       // erased and not determined
  bool free_inactive(uint32_t v) const;
};
KeepPattern keep_pattern(const pen::Code& code, Rng& rng, double p,
                         const std::function<bool(const KeepPattern&)>& wants, const std::string& what);

std::vector<uint32_t> members(const std::vector<uint8_t>& flags);

// At least four open segments, sources and parity among them
KeepPattern open_pattern(const pen::Code& code, Rng& rng, double p = 0.5);

// Work slots for every DECODE with KEEP and RESUME of a code up to 32,000 segments
uint16_t wide_slots(const pen::Code& code);

// Open parity, then open sources, each in index order
std::vector<uint32_t> parity_first(const pen::Code& code, const pen::StateImage& image);

// Candidates taken in order until the erased set left determines every
// requested segment; throws when they never do
std::vector<uint32_t> completing(const pen::Code& code, const std::vector<uint8_t>& invalid,
                                 const std::vector<uint32_t>& candidates, bool restore);

// Invalid set of the image that a DECODE with KEEP of the pattern writes
std::vector<uint8_t> kept_invalid(const pen::Code& code, const KeepPattern& pattern, bool restore);

// The jobs of one chain, two state areas in turn. A job is posted with its
// snapshot and watched, and settled once its record is read: its writes and
// image are checked and, with KEPT, its image becomes the live one.
class HarqChain {
 public:
  HarqChain(Host& host, HarqMonitor& monitor, const Block& block);

  Host&        host;
  HarqMonitor& monitor;
  const Block& block;
  uint64_t     area[2];
  uint64_t     live = 0;              // area of the live image
  Job*         head = nullptr;        // job that wrote it
  std::vector<const Job*> steps;      // COMPLETE or PARTIAL jobs, in order
  std::map<uint16_t, ResumeSnapshot> before;

  uint64_t other() const { return live == area[0] ? area[1] : area[0]; }
  const pen::StateImage& image() const;

  Job& start(uint32_t slot, uint16_t slots, bool restore = false);
  pen::Descriptor next(const std::vector<uint32_t>& arrivals, bool keep = true);
  Job& post(const pen::Descriptor& desc, bool doorbell = true);
  void settle(Job& job, const std::map<uint32_t, std::vector<uint8_t>>& altered = {});
  Job& resume(const std::vector<uint32_t>& arrivals, bool keep = true,
              const std::function<void(pen::Descriptor&)>& edit = {});
  void check_end();

  // Takes over the chain of another, whose jobs are copied into store, so
  // that the chain outlives a reset that drops the host's jobs
  void adopt(const HarqChain& from, std::deque<Job>& store);
};

}  // namespace tb

#endif  // TB_HARQ_H
