// ============================================================================
// tb_scrub.cpp : testbench of the profile RAM scrubber
// ============================================================================

#include <verilated.h>
#if VM_COVERAGE
#include <verilated_cov.h>
#endif

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "Vtb_scrub.h"

namespace {

// ============================================================================
// Layout of the unit specification
// ============================================================================

constexpr int SLOTS     = 4;
constexpr int POOLS     = 3;
constexpr int COL       = 0;
constexpr int ROW       = 1;
constexpr int PTR       = 2;
constexpr int EDGE_SIZE = 1 << 16;
constexpr int PTR_SIZE  = 1 << 15;

const char* const POOL_NAME[POOLS] = {"column", "row", "pointer"};

// One RAM word: its value, and a pending single (1) or double (2) error
struct Word {
  uint32_t value = 0;
  int      error = 0;
};

struct Slot {
  bool     valid     = false;
  bool     binary    = true;
  uint32_t n         = 0;
  uint32_t m         = 0;
  uint32_t edges     = 0;
  uint32_t edge_base = 0;
  uint32_t ptr_base  = 0;

  uint32_t base(int pool) const { return pool == PTR ? ptr_base : edge_base; }
  uint32_t size(int pool) const {
    if (pool == COL) return edges;
    if (!binary) return 0;
    return pool == ROW ? edges : n + m + 2;
  }
  bool holds(int pool, uint32_t addr) const {
    return addr >= base(pool) && addr < base(pool) + size(pool);
  }
};

// A scrub read between its grant and its write-back
struct Op {
  bool     live  = false;
  int      pool  = 0;
  uint32_t addr  = 0;
  int      slot  = 0;
  uint32_t value = 0;
  int      error = 0;
  bool     hit   = false;  // loader write to the word after the read
  long     due   = 0;      // cycle of the read return
  bool     write = false;  // corrected, write-back expected unless dropped
};

class Rng {
 public:
  explicit Rng(uint64_t seed) : state_(seed * 0x9E3779B97F4A7C15ull + 7) {}
  uint64_t next() {
    uint64_t x = (state_ += 0x9E3779B97F4A7C15ull);
    x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
    x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
    return x ^ (x >> 31);
  }
  uint32_t below(uint32_t n) { return n ? static_cast<uint32_t>(next() % n) : 0; }
  bool     chance(double p) { return (next() >> 11) * (1.0 / 9007199254740992.0) < p; }

 private:
  uint64_t state_;
};

// ============================================================================
// Bench
// ============================================================================

struct LoaderWrite {
  bool     active = false;
  int      pool   = 0;
  uint32_t addr   = 0;
};

class Bench {
 public:
  Bench(const std::string& name, uint64_t seed, int argc, char** argv)
      : name_(name), rng_(seed), ctx_(new VerilatedContext) {
    ctx_->commandArgs(argc, argv);
    top_.reset(new Vtb_scrub{ctx_.get()});
    for (int pool = 0; pool < POOLS; ++pool) {
      ram_[pool].resize(pool == PTR ? PTR_SIZE : EDGE_SIZE);
    }
  }

  ~Bench() { top_->final(); }

  // ---- settings of a case ----
  double busy       = 0.0;    // chance that a lookup holds a RAM port
  bool   hold_ports = false;  // every port held by lookups
  double load_rate  = 0.0;    // chance of a loader write in a loading cycle

  // Slot table change, seen by the scrubber from the next cycle
  void set_slot(int index, const Slot& slot) { pending_slots_.push_back({index, slot}); }

  void set_interval(uint32_t interval) {
    interval_ = interval;
    top_->i_interval = interval;
  }

  void reset(int cycles) {
    top_->i_rst_n = 0;
    for (int i = 0; i < cycles; ++i) cycle(LoaderWrite{});
    top_->i_rst_n = 1;
    for (Slot& slot : table_) slot = Slot{};
    op_ = Op{};
    last_read_ = -1;
  }

  // Fills a slot's words with fresh values, as a load would, and marks it valid
  void fill(int index, const Slot& slot) {
    for (int pool = 0; pool < POOLS; ++pool) {
      for (uint32_t i = 0; i < slot.size(pool); ++i) {
        Word& word = ram_[pool][slot.base(pool) + i];
        word.value = fresh(pool);
        word.error = 0;
      }
    }
    Slot valid = slot;
    valid.valid = true;
    set_slot(index, valid);
  }

  void flip(int pool, uint32_t addr, int error) { ram_[pool][addr].error = error; }
  int  error_at(int pool, uint32_t addr) const { return ram_[pool][addr].error; }

  // One clock cycle, with an optional loader write
  void cycle(const LoaderWrite& load) {
    const bool in_reset = !top_->i_rst_n;

    // slot table write
    top_->i_slot_we = 0;
    int slot_write = -1;
    Slot slot_value;
    if (!pending_slots_.empty()) {
      slot_write = pending_slots_.front().first;
      slot_value = pending_slots_.front().second;
      pending_slots_.pop_front();
      top_->i_slot_we = 1;
      top_->i_slot = slot_write;
      top_->i_slot_valid = slot_value.valid;
      top_->i_slot_binary = slot_value.binary;
      top_->i_slot_n = slot_value.n;
      top_->i_slot_m = slot_value.m;
      top_->i_slot_edges = slot_value.edges;
      top_->i_slot_edge_base = slot_value.edge_base;
      top_->i_slot_ptr_base = slot_value.ptr_base;
    }

    // loader write and read return
    top_->i_load_col_write = load.active && load.pool == COL;
    top_->i_load_row_write = load.active && load.pool == ROW;
    top_->i_load_ptr_write = load.active && load.pool == PTR;
    top_->i_load_edge_addr = load.pool == PTR ? 0 : load.addr;
    top_->i_load_ptr_addr = load.pool == PTR ? load.addr : 0;

    const bool returning = !in_reset && op_.live && op_.due == now_;
    drive_return(returning);

    top_->i_clk = 0;
    top_->eval();

    // grants: lookups and the loader come first
    const bool req[POOLS] = {bool(top_->o_col_req), bool(top_->o_row_req), bool(top_->o_ptr_req)};
    bool gnt[POOLS];
    for (int pool = 0; pool < POOLS; ++pool) {
      const bool taken = hold_ports || rng_.chance(busy) || (load.active && load.pool == pool);
      gnt[pool] = req[pool] && !taken;
    }
    top_->i_col_gnt = gnt[COL];
    top_->i_row_gnt = gnt[ROW];
    top_->i_ptr_gnt = gnt[PTR];
    top_->eval();

    if (!in_reset) observe(load, req, gnt, returning);

    top_->i_clk = 1;
    top_->eval();
    ++now_;

    if (slot_write >= 0 && !in_reset) table_[slot_write] = slot_value;
    if (lost_slot_ >= 0) {
      // the profile memory clears the slot's valid bit on a lost word
      Slot cleared = table_[lost_slot_];
      cleared.valid = false;
      set_slot(lost_slot_, cleared);
      lost_slot_ = -1;
    }
  }

  void run(long cycles) {
    for (long i = 0; i < cycles; ++i) cycle(LoaderWrite{});
  }

  // A load of a slot: invalid, words written at the loader rate, valid again
  void load(int index, const Slot& slot) {
    Slot invalid = table_[index];
    invalid.valid = false;
    set_slot(index, invalid);
    cycle(LoaderWrite{});
    for (int pool = 0; pool < POOLS; ++pool) {
      for (uint32_t i = 0; i < slot.size(pool);) {
        LoaderWrite write;
        if (rng_.chance(load_rate)) {
          write.active = true;
          write.pool = pool;
          write.addr = slot.base(pool) + i;
          ++i;
        }
        cycle(write);
      }
    }
    Slot valid = slot;
    valid.valid = true;
    set_slot(index, valid);
    cycle(LoaderWrite{});
  }

  // ---- checks at the end of a case ----

  // Every single error inside a valid slot has been written back
  void expect_corrected() {
    for (int index = 0; index < SLOTS; ++index) {
      const Slot& slot = table_[index];
      if (!slot.valid) continue;
      for (int pool = 0; pool < POOLS; ++pool) {
        for (uint32_t i = 0; i < slot.size(pool); ++i) {
          if (ram_[pool][slot.base(pool) + i].error == 1) {
            fail(std::string("single error left in the ") + POOL_NAME[pool] + " pool at " +
                 std::to_string(slot.base(pool) + i));
            return;
          }
        }
      }
    }
  }

  // Every word of the valid slots was read since the counts were cleared
  void expect_walked() {
    for (int index = 0; index < SLOTS; ++index) {
      const Slot& slot = table_[index];
      if (!slot.valid) continue;
      for (int pool = 0; pool < POOLS; ++pool) {
        for (uint32_t i = 0; i < slot.size(pool); ++i) {
          if (reads_[pool][slot.base(pool) + i] == 0) {
            fail(std::string("word never read in the ") + POOL_NAME[pool] + " pool");
            return;
          }
        }
      }
    }
  }

  void clear_counts() {
    for (auto& pool : reads_) pool.clear();
    reads_total_ = 0;
  }

  void fail(const std::string& text) {
    if (errors_ < 8) std::printf("  %s: cycle %ld: %s\n", name_.c_str(), now_, text.c_str());
    ++errors_;
  }

  // The word was granted to a scrub read in the cycle just run
  bool just_read(int pool, uint32_t addr) const {
    return op_.live && !op_.write && op_.pool == pool && op_.addr == addr && op_.due == now_ + 1;
  }

  bool        valid(int index) const { return table_[index].valid; }
  int         errors() const { return errors_; }
  long        reads() const { return reads_total_; }
  long        writes() const { return writes_; }
  long        drops() const { return drops_; }
  long        lost() const { return lost_total_; }
  long        now() const { return now_; }
  Rng&        rng() { return rng_; }
  const Slot& slot(int index) const { return table_[index]; }

  void write_coverage() {
#if VM_COVERAGE
    ctx_->coveragep()->write(("coverage_scrub_" + name_ + ".dat").c_str());
#endif
  }

 private:
  uint32_t fresh(int pool) {
    return static_cast<uint32_t>(rng_.next()) & (pool == PTR ? 0x1FFFFu : 0xFFFFu);
  }

  void drive_return(bool returning) {
    top_->i_col_rvalid = 0;
    top_->i_row_rvalid = 0;
    top_->i_ptr_rvalid = 0;
    top_->i_col_ce = top_->i_row_ce = top_->i_ptr_ce = 0;
    top_->i_col_ue = top_->i_row_ue = top_->i_ptr_ue = 0;
    top_->i_col_rdata = static_cast<uint16_t>(rng_.next());
    top_->i_row_rdata = static_cast<uint16_t>(rng_.next());
    top_->i_ptr_rdata = static_cast<uint32_t>(rng_.next()) & 0x1FFFFu;
    if (!returning) return;
    // a corrected word returns its value, an uncorrectable one garbage
    const uint32_t data = op_.error == 2 ? fresh(op_.pool) : op_.value;
    const bool ce = op_.error == 1;
    const bool ue = op_.error == 2;
    if (op_.pool == COL) {
      top_->i_col_rvalid = 1;
      top_->i_col_rdata = data;
      top_->i_col_ce = ce;
      top_->i_col_ue = ue;
    } else if (op_.pool == ROW) {
      top_->i_row_rvalid = 1;
      top_->i_row_rdata = data;
      top_->i_row_ce = ce;
      top_->i_row_ue = ue;
    } else {
      top_->i_ptr_rvalid = 1;
      top_->i_ptr_rdata = data;
      top_->i_ptr_ce = ce;
      top_->i_ptr_ue = ue;
    }
  }

  int slot_of(int pool, uint32_t addr) const {
    for (int index = 0; index < SLOTS; ++index) {
      if (table_[index].valid && table_[index].holds(pool, addr)) return index;
    }
    return -1;
  }

  void observe(const LoaderWrite& load, const bool req[POOLS], const bool gnt[POOLS],
               bool returning) {
    int requests = 0;
    int granted = -1;
    for (int pool = 0; pool < POOLS; ++pool) {
      requests += req[pool];
      if (gnt[pool]) granted = pool;
    }
    if (requests > 1) fail("more than one RAM requested");
    const uint32_t addr = top_->o_addr;

    // uncorrectable word of a valid slot, reported on its return
    bool expect_lost = false;
    if (returning) {
      const bool hit_now = load.active && load.pool == op_.pool && load.addr == op_.addr;
      expect_lost = op_.error == 2 && !op_.hit && !hit_now && table_[op_.slot].valid;
      op_.hit = op_.hit || hit_now;
      op_.write = op_.error == 1;
      if (!op_.write) op_.live = false;
    }
    if (bool(top_->o_lost_valid) != expect_lost) {
      fail(expect_lost ? "uncorrectable word of a valid slot not reported"
                       : "slot reported lost without an uncorrectable word");
    } else if (expect_lost) {
      if (int(top_->o_lost_slot) != op_.slot) fail("lost slot is not the slot read");
      lost_slot_ = op_.slot;
      ++lost_total_;
    }

    // loader write: new value, and a pending write-back of the word is stale
    if (load.active) {
      Word& word = ram_[load.pool][load.addr];
      word.value = fresh(load.pool);
      word.error = 0;
      if (op_.live && !returning && load.pool == op_.pool && load.addr == op_.addr) op_.hit = true;
    }

    if (granted < 0) {
      if (op_.live && op_.write && !returning && requests == 0) {
        // write-back given up: only for a loader write or an invalid slot
        if (!op_.hit && table_[op_.slot].valid) fail("corrected word not written back");
        ++drops_;
        op_.live = false;
      }
      return;
    }

    if (top_->o_we) {
      if (!op_.live || !op_.write || returning) {
        fail("write without a corrected read");
        return;
      }
      if (granted != op_.pool || addr != op_.addr) fail("write-back to another word");
      if (op_.hit) fail("write-back after a loader write to the word");
      if (!table_[op_.slot].valid) fail("write-back into a slot that is no longer valid");
      Word& word = ram_[granted][addr];
      if (top_->o_wdata != word.value) fail("write-back value is not the word's value");
      word.value = top_->o_wdata;
      if (word.error == 1) word.error = 0;
      ++writes_;
      op_.live = false;
      return;
    }

    // read: inside a valid slot, paced by the interval, one in flight
    const int slot = slot_of(granted, addr);
    if (slot < 0) fail(std::string("read outside the valid slots in the ") + POOL_NAME[granted] + " pool");
    if (op_.live) fail("read while another access is in flight");
    if (last_read_ >= 0 && interval_ > 0 && now_ - last_read_ < long(interval_)) {
      fail("reads closer than the interval");
    }
    if (interval_ == 0) fail("read with the scrubber stopped");
    last_read_ = now_;
    const Word& word = ram_[granted][addr];
    op_ = Op{true, granted, addr, slot < 0 ? 0 : slot, word.value, word.error, false, now_ + 2, false};
    ++reads_[granted][addr];
    ++reads_total_;
  }

  std::string                              name_;
  Rng                                      rng_;
  std::unique_ptr<VerilatedContext>        ctx_;
  std::unique_ptr<Vtb_scrub>               top_;
  std::array<std::vector<Word>, POOLS>     ram_;
  struct Counts {
    std::vector<int> counts;
    int&             operator[](uint32_t addr) {
      if (counts.empty()) counts.assign(EDGE_SIZE, 0);
      return counts[addr];
    }
    void clear() { counts.clear(); }
  };
  std::array<Counts, POOLS>                reads_;
  std::array<Slot, SLOTS>                  table_;
  std::deque<std::pair<int, Slot>>         pending_slots_;
  Op                                       op_;
  uint32_t                                 interval_    = 0;
  long                                     now_         = 0;
  long                                     last_read_   = -1;
  long                                     reads_total_ = 0;
  long                                     writes_      = 0;
  long                                     drops_       = 0;
  long                                     lost_total_  = 0;
  int                                      lost_slot_   = -1;
  int                                      errors_      = 0;
};

// ============================================================================
// Slot layouts
// ============================================================================

Slot binary_slot(uint32_t n, uint32_t m, uint32_t edges, uint32_t edge_base, uint32_t ptr_base) {
  Slot slot;
  slot.binary = true;
  slot.n = n;
  slot.m = m;
  slot.edges = edges;
  slot.edge_base = edge_base;
  slot.ptr_base = ptr_base;
  return slot;
}

Slot rs_slot(uint32_t n, uint32_t m, uint32_t edges, uint32_t edge_base) {
  Slot slot;
  slot.binary = false;
  slot.n = n;
  slot.m = m;
  slot.edges = edges;
  slot.edge_base = edge_base;
  return slot;
}

// Three binary slots and one RS table, apart in both pools
void fill_four(Bench& bench) {
  bench.fill(0, binary_slot(40, 20, 120, 0, 0));
  bench.fill(1, binary_slot(64, 32, 200, 1000, 500));
  bench.fill(2, rs_slot(15, 4, 60, 3000));
  bench.fill(3, binary_slot(32, 16, 96, 65536 - 96, 32768 - 50));
}

// Walk cycles of the four slots: one read a word, two cycles of return, a
// write-back where needed, and the interval
long walk_cycles(const Bench& bench, uint32_t interval) {
  long words = 0;
  for (int index = 0; index < SLOTS; ++index) {
    const Slot& slot = bench.slot(index);
    for (int pool = 0; pool < POOLS; ++pool) words += slot.size(pool);
  }
  return (words + 3 * SLOTS) * (interval + 5);
}

// ============================================================================
// Cases
// ============================================================================

using Case = std::function<void(Bench&)>;

// Every word of every valid slot is read, none outside
void case_walk(Bench& bench) {
  bench.set_interval(1);
  fill_four(bench);
  bench.run(4);
  bench.clear_counts();
  bench.run(walk_cycles(bench, 1));
  bench.expect_walked();
  if (bench.writes() != 0) bench.fail("write-back without an error");
}

// Single errors are written back once each, under random port traffic
void case_single(Bench& bench) {
  bench.set_interval(2);
  bench.busy = 0.5;
  fill_four(bench);
  bench.run(4);
  long flips = 0;
  for (int index = 0; index < SLOTS; ++index) {
    const Slot& slot = bench.slot(index);
    for (int pool = 0; pool < POOLS; ++pool) {
      for (uint32_t i = 0; i < slot.size(pool); i += 1 + bench.rng().below(6)) {
        bench.flip(pool, slot.base(pool) + i, 1);
        ++flips;
      }
    }
  }
  bench.run(3 * walk_cycles(bench, 2));
  bench.expect_corrected();
  if (bench.writes() != flips) {
    bench.fail(std::to_string(bench.writes()) + " write-backs for " + std::to_string(flips) + " errors");
  }
}

// An uncorrectable word loses its slot, and the slot is not read again
void case_double(Bench& bench) {
  bench.set_interval(1);
  bench.busy = 0.2;
  fill_four(bench);
  bench.flip(COL, 1000 + 17, 2);
  bench.flip(PTR, 0 + 30, 2);
  bench.flip(COL, 3000 + 5, 1);
  bench.run(4);
  bench.run(walk_cycles(bench, 1));
  if (bench.lost() != 2 || bench.valid(0) || bench.valid(1)) bench.fail("slots 0 and 1 not both lost");
  if (!bench.valid(2) || !bench.valid(3)) bench.fail("a clean slot was lost");
  bench.expect_corrected();
  bench.clear_counts();
  bench.run(walk_cycles(bench, 1));
  bench.expect_walked();
}

// A load of the slot starts and ends between a scrub read and its return,
// writing the word read: the corrected value must not be written back
void case_load_between_read_and_write(Bench& bench) {
  bench.set_interval(1);
  const Slot slot = binary_slot(8, 4, 6, 200, 100);
  const uint32_t word = 200;
  bench.fill(0, slot);
  bench.flip(COL, word, 1);
  long guard = 0;
  while (!bench.just_read(COL, word)) {
    bench.cycle(LoaderWrite{});
    if (++guard > 200) {
      bench.fail("the word was never read");
      return;
    }
  }

  // one-word load of the slot in the two cycles of the read's return
  Slot invalid = slot;
  invalid.valid = false;
  bench.set_slot(0, invalid);
  bench.cycle(LoaderWrite{});
  Slot valid = slot;
  valid.valid = true;
  bench.set_slot(0, valid);
  bench.cycle(LoaderWrite{true, COL, word});
  bench.run(200);
  if (bench.drops() != 1) bench.fail("the stale write-back was not dropped");
}

// Loads of slots while the scrubber walks and corrects
void case_loads(Bench& bench) {
  bench.set_interval(1);
  bench.busy = 0.3;
  bench.load_rate = 0.7;
  fill_four(bench);
  for (int round = 0; round < 12; ++round) {
    for (int index = 0; index < SLOTS; ++index) {
      const Slot& slot = bench.slot(index);
      for (int pool = 0; pool < POOLS; ++pool) {
        for (uint32_t i = 0; i < slot.size(pool); i += 1 + bench.rng().below(12)) {
          bench.flip(pool, slot.base(pool) + i, 1);
        }
      }
    }
    const int index = bench.rng().below(SLOTS);
    bench.run(bench.rng().below(300));
    bench.load(index, bench.slot(index));
  }
  bench.busy = 0.0;
  bench.run(2 * walk_cycles(bench, 1));
  bench.expect_corrected();
}

// Ports held by lookups: the write-back waits, and is dropped if the slot goes
void case_held_ports(Bench& bench) {
  bench.set_interval(1);
  const Slot slot = binary_slot(8, 4, 10, 400, 300);
  bench.fill(1, slot);
  bench.flip(COL, 400, 1);
  bench.run(6);
  bench.hold_ports = true;
  bench.run(50);
  bench.hold_ports = false;
  bench.run(60);
  bench.expect_corrected();

  bench.flip(COL, 401, 1);
  long guard = 0;
  while (!bench.just_read(COL, 401) && ++guard < 400) bench.cycle(LoaderWrite{});
  if (guard >= 400) bench.fail("the word was never read");
  bench.hold_ports = true;
  bench.run(40);
  Slot invalid = slot;
  invalid.valid = false;
  bench.set_slot(1, invalid);
  bench.run(10);
  bench.hold_ports = false;
  bench.run(20);
  if (bench.drops() == 0) bench.fail("write-back into an invalid slot not dropped");
}

// The interval paces the reads, and 0 stops the scrubber
void case_interval(Bench& bench) {
  fill_four(bench);
  bench.set_interval(0);
  bench.run(500);
  if (bench.reads() != 0) bench.fail("reads with the scrubber stopped");
  for (uint32_t interval : {1u, 3u, 40u}) {
    bench.set_interval(interval);
    bench.run(2000);
  }
  if (bench.reads() == 0) bench.fail("no reads");
}

// The pace count runs on while the scrubber is stopped and wraps after 2**24
// cycles, so a later interval counts from the wrapped value
void case_interval_wrap(Bench& bench) {
  const long start = bench.now();
  fill_four(bench);
  bench.set_interval(0);
  bench.run((1L << 24) + 300);
  if (bench.reads() != 0) bench.fail("reads with the scrubber stopped");
  const long wrapped = (bench.now() - start) % (1L << 24);
  const long interval = 4000;
  bench.set_interval(interval);
  bench.run(interval - 1 - wrapped - 10);
  if (bench.reads() != 0) bench.fail("read before the wrapped count reached the interval");
  bench.run(100);
  if (bench.reads() == 0) bench.fail("no read once the wrapped count reached the interval");
}

// Reset with a write-back pending, then a clean walk
void case_reset(Bench& bench) {
  bench.set_interval(1);
  fill_four(bench);
  bench.flip(COL, 10, 1);
  bench.hold_ports = true;
  bench.run(30);
  bench.reset(3);
  bench.hold_ports = false;
  fill_four(bench);
  bench.run(4);
  bench.clear_counts();
  bench.run(walk_cycles(bench, 1));
  bench.expect_walked();
  bench.expect_corrected();
}

}  // namespace

// ============================================================================
// Test list
// ============================================================================

int main(int argc, char** argv) {
  const std::vector<std::pair<std::string, Case>> cases = {
      {"walk", case_walk},
      {"single_errors", case_single},
      {"double_errors", case_double},
      {"load_between_read_and_write", case_load_between_read_and_write},
      {"loads", case_loads},
      {"held_ports", case_held_ports},
      {"interval", case_interval},
      {"interval_wrap", case_interval_wrap},
      {"reset_pending", case_reset},
  };

  // Stop at the first failing test, for runs that only need a verdict
  const bool first_failure = std::find(argv + 1, argv + argc, std::string("+first_failure")) != argv + argc;
  int passed = 0;
  int failed = 0;
  uint64_t seed = 1;
  for (const auto& entry : cases) {
    Bench bench(entry.first, seed++, argc, argv);
    bench.reset(3);
    entry.second(bench);
    const bool ok = bench.errors() == 0;
    std::printf("%s %s (%ld cycles, %ld reads, %ld write-backs, %ld dropped, %ld slots lost)\n",
                ok ? "PASS" : "FAIL", entry.first.c_str(), bench.now(), bench.reads(),
                bench.writes(), bench.drops(), bench.lost());
    ok ? ++passed : ++failed;
    if (!ok && first_failure) {
      std::printf("stopped at the first failure\n");
      std::exit(1);
    }
    bench.write_coverage();
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
