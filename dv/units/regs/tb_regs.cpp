// ============================================================================
// tb_regs.cpp : statistics counter testbench of pen_regs
// ============================================================================

#include <verilated.h>
#if VM_COVERAGE
#include <verilated_cov.h>
#endif

#include <array>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Vtb_regs.h"
#include "Vtb_regs___024root.h"

namespace {

// ============================================================================
// Counters of the interface specification, section 3.3
// ============================================================================

constexpr int      SOURCES  = 7;
constexpr int      OUTCOMES = 13;
constexpr uint32_t FULL     = 0xFFFFFFFFu;

constexpr int OUT_COMPLETE  = 0x00;
constexpr int OUT_PARTIAL   = 0x01;
constexpr int OUT_BAD_STATE = 0x0C;

// Inputs of one cycle
struct Event {
  bool     done         = false;
  int      outcome      = 0;
  uint32_t recovered    = 0;
  uint32_t restored     = 0;
  uint32_t unrecovered  = 0;
  uint32_t crc_failures = 0;
  uint32_t attempts     = 0;
  uint32_t located      = 0;
  bool     resume       = false;
  bool     kept         = false;
  bool     irq          = false;
  uint32_t bus_err      = 0;
  std::array<uint32_t, SOURCES> ce{};
  std::array<uint32_t, SOURCES> ue{};
};

struct Counter {
  uint32_t                              addr;
  std::string                           name;
  std::function<uint64_t(const Event&)> inc;
};

std::vector<Counter> counters() {
  std::vector<Counter> list;
  auto sum = [](const std::array<uint32_t, SOURCES>& v) {
    uint64_t total = 0;
    for (uint32_t x : v) total += x;
    return total;
  };

  list.push_back({0x080, "STAT_JOBS", [](const Event& e) { return e.done ? 1 : 0; }});
  list.push_back({0x084, "STAT_FAILED", [](const Event& e) {
                    return e.done && e.outcome != OUT_COMPLETE && e.outcome != OUT_PARTIAL ? 1 : 0;
                  }});
  list.push_back({0x088, "STAT_RECOVERED", [](const Event& e) {
                    return e.done ? uint64_t(e.recovered) + e.restored : 0;
                  }});
  list.push_back({0x08C, "STAT_UNRECOV", [](const Event& e) { return e.done ? e.unrecovered : 0; }});
  list.push_back({0x090, "STAT_CRC_FAIL", [](const Event& e) { return e.done ? e.crc_failures : 0; }});
  list.push_back({0x094, "STAT_BUS_ERR", [](const Event& e) { return uint64_t(e.bus_err); }});
  list.push_back({0x098, "STAT_ECC_CE", [sum](const Event& e) { return sum(e.ce); }});
  list.push_back({0x09C, "STAT_ECC_UE", [sum](const Event& e) { return sum(e.ue); }});
  for (int code = 0; code < OUTCOMES; ++code) {
    list.push_back({uint32_t(0x0A0 + 4 * code), "STAT_OUT_" + std::to_string(code),
                    [code](const Event& e) { return e.done && e.outcome == code ? 1 : 0; }});
  }
  list.push_back({0x0E0, "STAT_RECOV_SRC", [](const Event& e) { return e.done ? e.recovered : 0; }});
  list.push_back({0x0E4, "STAT_RESTORED", [](const Event& e) { return e.done ? e.restored : 0; }});
  list.push_back({0x0E8, "STAT_RETRIES", [](const Event& e) {
                    return e.done && e.attempts > 1 ? e.attempts - 1 : 0;
                  }});
  list.push_back({0x0EC, "STAT_LOCATED", [](const Event& e) { return e.done ? e.located : 0; }});
  list.push_back({0x0F0, "STAT_RESUME", [](const Event& e) { return e.done && e.resume ? 1 : 0; }});
  list.push_back({0x0F4, "STAT_KEPT", [](const Event& e) { return e.done && e.kept ? 1 : 0; }});
  for (int source = 0; source < SOURCES; ++source) {
    list.push_back({uint32_t(0x100 + 8 * source), "STAT_CE_" + std::to_string(source),
                    [source](const Event& e) { return uint64_t(e.ce[source]); }});
    list.push_back({uint32_t(0x104 + 8 * source), "STAT_UE_" + std::to_string(source),
                    [source](const Event& e) { return uint64_t(e.ue[source]); }});
  }
  return list;
}

// Addresses between and after the counters, not mapped
const std::vector<uint32_t> UNMAPPED = {0x064, 0x07C, 0x0D4, 0x0D8, 0x0DC, 0x0F8,
                                        0x0FC, 0x138, 0x13C, 0x140, 0x200, 0xFFC};

// ============================================================================
// Random numbers
// ============================================================================

class Rng {
 public:
  explicit Rng(uint64_t seed) : state_(seed * 0x9E3779B97F4A7C15ull + 1) {}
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

class Bench {
 public:
  Bench(int argc, char** argv) : ctx_(new VerilatedContext), list_(counters()) {
    ctx_->commandArgs(argc, argv);
    top_.reset(new Vtb_regs{ctx_.get()});
    for (const Counter& counter : list_) model_[counter.addr] = 0;
  }

  ~Bench() { top_->final(); }

  void write_coverage() {
#if VM_COVERAGE
    ctx_->coveragep()->write("coverage_regs.dat");
#endif
  }

  // One clock cycle with the given event and APB inputs already driven
  void tick(const Event& event) {
    drive(event);
    top_->i_clk = 0;
    top_->eval();
    top_->i_clk = 1;
    top_->eval();
    ++cycle_;
    if (in_reset_) return;
    if (access_write_) {
      // the write clears the addressed counter, the event still counts
      for (const Counter& counter : list_) {
        const bool clear = counter.addr == access_addr_;
        const uint64_t base = clear ? 0 : model_[counter.addr];
        model_[counter.addr] = saturate(base + counter.inc(event));
      }
    } else {
      for (const Counter& counter : list_) {
        model_[counter.addr] = saturate(model_[counter.addr] + counter.inc(event));
      }
    }
    access_write_ = false;
  }

  void idle(const Event& event = Event{}) {
    set_apb(false, false, false, 0, 0, 0);
    tick(event);
  }

  void reset(int cycles) {
    in_reset_ = true;
    top_->i_rst_n = 0;
    set_apb(false, false, false, 0, 0, 0);
    for (int i = 0; i < cycles; ++i) {
      tick(Event{});
      if (top_->o_pready) fail("PREADY high in reset");
    }
    top_->i_rst_n = 1;
    in_reset_ = false;
    for (auto& entry : model_) entry.second = 0;
  }

  // APB read with an event in the setup and in the access cycle
  uint32_t read(uint32_t addr, bool* slverr = nullptr, const Event& setup = Event{},
                const Event& access = Event{}) {
    set_apb(true, false, false, addr, 0, 0);
    tick(setup);
    set_apb(true, true, false, addr, 0, 0);
    drive(access);
    top_->i_clk = 0;
    top_->eval();
    if (!top_->o_pready) fail("read not ready");
    const uint32_t data = top_->o_prdata;
    if (slverr) *slverr = top_->o_pslverr;
    tick(access);
    set_apb(false, false, false, 0, 0, 0);
    return data;
  }

  // APB write; the event of the access cycle meets the clear
  bool write(uint32_t addr, uint32_t data, uint32_t strobes, const Event& setup = Event{},
             const Event& access = Event{}) {
    set_apb(true, false, true, addr, data, strobes);
    tick(setup);
    set_apb(true, true, true, addr, data, strobes);
    drive(access);
    top_->i_clk = 0;
    top_->eval();
    if (!top_->o_pready) fail("write not ready");
    const bool slverr = top_->o_pslverr;
    access_write_ = is_counter(addr);
    access_addr_ = addr;
    tick(access);
    set_apb(false, false, false, 0, 0, 0);
    return slverr;
  }

  // Reads every counter and compares with the model
  void check_all(const std::string& where) {
    for (const Counter& counter : list_) check(counter, where);
  }

  void check(const Counter& counter, const std::string& where) {
    const uint32_t expect = static_cast<uint32_t>(model_[counter.addr]);
    bool slverr = false;
    const uint32_t got = read(counter.addr, &slverr);
    if (slverr) fail(where + ": " + counter.name + " read with PSLVERR");
    if (got != expect) {
      char text[160];
      std::snprintf(text, sizeof text, "%s: %s reads 0x%08x, expected 0x%08x", where.c_str(),
                    counter.name.c_str(), got, expect);
      fail(text);
    }
    ++checks_;
  }

  // Counter flops of pen_regs, made public by preload.vlt
  auto& stat_flops() { return top_->rootp->tb_regs__DOT__u_regs__DOT__stat_r; }

  // Deposits a value into the counter flop behind an address, between edges
  void preload(uint32_t addr, uint32_t value) {
    auto found = index_.find(addr);
    if (found == index_.end()) {
      fail("no counter flop found for an address");
      return;
    }
    // Events reach the counters a cycle late, so one idle cycle lets them
    // land before the deposit. A full counter leaves full only through a
    // clear (a_stat_saturates), which also lands in the cycle after the write.
    idle();
    if (model_[addr] == FULL && value != FULL) {
      write(addr, 0, 0xF);
      idle();
    }
    stat_flops()[found->second] = value;
    top_->eval();
    model_[addr] = value;
  }

  // Finds which flop word holds each counter, from a distinct deposit in
  // every word, so the testbench assumes no order of the flops
  bool map_flops() {
    auto& flops = stat_flops();
    const int words = static_cast<int>(sizeof(flops) / sizeof(flops[0]));
    for (int word = 0; word < words; ++word) flops[word] = 0xFFFFF000u + word;
    top_->eval();
    index_.clear();
    std::map<int, uint32_t> seen;
    for (const Counter& counter : list_) {
      const uint32_t got = read(counter.addr);
      const int word = static_cast<int>(got - 0xFFFFF000u);
      if (got < 0xFFFFF000u || word >= words || seen.count(word)) {
        fail(counter.name + " does not read back a distinct flop word");
        return false;
      }
      seen[word] = counter.addr;
      index_[counter.addr] = word;
    }
    for (int word = 0; word < words; ++word) flops[word] = 0;
    top_->eval();
    for (auto& entry : model_) entry.second = 0;
    return true;
  }

  void fail(const std::string& text) {
    if (errors_ < 10) std::printf("  error at cycle %ld: %s\n", cycle_, text.c_str());
    ++errors_;
  }

  bool irq() const { return top_->o_irq; }

  int                         errors() const { return errors_; }
  long                        checks() const { return checks_; }
  const std::vector<Counter>& list() const { return list_; }
  uint64_t                    value(uint32_t addr) { return model_[addr]; }

  static bool is_counter_addr(const std::vector<Counter>& list, uint32_t addr) {
    for (const Counter& counter : list) {
      if (counter.addr == addr) return true;
    }
    return false;
  }

 private:
  static uint64_t saturate(uint64_t value) { return value > FULL ? FULL : value; }

  bool is_counter(uint32_t addr) const { return is_counter_addr(list_, addr); }

  void set_apb(bool sel, bool enable, bool write, uint32_t addr, uint32_t data, uint32_t strobes) {
    top_->i_psel = sel;
    top_->i_penable = enable;
    top_->i_pwrite = write;
    top_->i_paddr = addr;
    top_->i_pwdata = data;
    top_->i_pstrb = strobes;
  }

  void drive(const Event& event) {
    top_->i_done = event.done;
    top_->i_done_irq = event.done && event.irq;
    top_->i_outcome = event.outcome;
    top_->i_recovered = event.recovered;
    top_->i_restored = event.restored;
    top_->i_unrecovered = event.unrecovered;
    top_->i_crc_failures = event.crc_failures;
    top_->i_attempts = event.attempts;
    top_->i_located = event.located;
    top_->i_resume = event.resume;
    top_->i_kept = event.kept;
    top_->i_bus_err_cnt = event.bus_err;
    uint32_t ce = 0;
    uint32_t ue = 0;
    for (int source = 0; source < SOURCES; ++source) {
      ce |= (event.ce[source] & 7u) << (3 * source);
      ue |= (event.ue[source] & 7u) << (3 * source);
    }
    top_->i_ecc_ce = ce;
    top_->i_ecc_ue = ue;
  }

  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vtb_regs>         top_;
  std::vector<Counter>              list_;
  std::map<uint32_t, uint64_t>      model_;
  std::map<uint32_t, int>           index_;
  long                              cycle_ = 0;
  long                              checks_ = 0;
  int                               errors_ = 0;
  bool                              in_reset_ = false;
  bool                              access_write_ = false;
  uint32_t                          access_addr_ = 0;
};

// ============================================================================
// Events
// ============================================================================

// An event that moves the given counter by about the given amount
Event event_for(const Counter& counter, uint32_t amount) {
  Event e;
  const uint32_t a = amount;
  const std::string& n = counter.name;
  if (n == "STAT_JOBS") {
    e.done = true;
  } else if (n == "STAT_FAILED") {
    e.done = true;
    e.outcome = 0x02;
  } else if (n == "STAT_RECOVERED" || n == "STAT_RECOV_SRC") {
    e.done = true;
    e.recovered = a & 0xFFFF;
  } else if (n == "STAT_RESTORED") {
    e.done = true;
    e.restored = a & 0xFFFF;
  } else if (n == "STAT_UNRECOV") {
    e.done = true;
    e.unrecovered = a & 0xFFFF;
  } else if (n == "STAT_CRC_FAIL") {
    e.done = true;
    e.crc_failures = a & 0xFFFF;
  } else if (n == "STAT_RETRIES") {
    e.done = true;
    e.attempts = (a + 1) & 0xFF;
  } else if (n == "STAT_LOCATED") {
    e.done = true;
    e.located = a & 0xFF;
  } else if (n == "STAT_RESUME") {
    e.done = true;
    e.resume = true;
  } else if (n == "STAT_KEPT") {
    e.done = true;
    e.kept = true;
  } else if (n == "STAT_BUS_ERR") {
    e.bus_err = a & 3;
  } else if (n == "STAT_ECC_CE") {
    e.ce[0] = a & 7;
  } else if (n == "STAT_ECC_UE") {
    e.ue[0] = a & 7;
  } else if (n.rfind("STAT_OUT_", 0) == 0) {
    e.done = true;
    e.outcome = std::stoi(n.substr(9));
  } else if (n.rfind("STAT_CE_", 0) == 0) {
    e.ce[std::stoi(n.substr(8))] = a & 7;
  } else if (n.rfind("STAT_UE_", 0) == 0) {
    e.ue[std::stoi(n.substr(8))] = a & 7;
  }
  return e;
}

Event random_event(Rng& rng, double p_done, double p_ecc) {
  Event e;
  if (rng.chance(p_done)) {
    e.done = true;
    e.outcome = rng.below(OUTCOMES);
    auto field = [&rng]() -> uint32_t {
      switch (rng.below(4)) {
        case 0: return 0;
        case 1: return rng.below(4);
        case 2: return 0xFFFF - rng.below(4);
        default: return rng.below(0x10000);
      }
    };
    e.recovered = field();
    e.restored = field();
    e.unrecovered = field();
    e.crc_failures = field();
    e.attempts = rng.chance(0.3) ? 0xFF - rng.below(3) : rng.below(4);
    e.located = rng.chance(0.3) ? 0xFF - rng.below(3) : rng.below(4);
  }
  // the flags also come without a record, where they must not count
  e.resume = rng.chance(0.4);
  e.kept = rng.chance(0.4);
  e.bus_err = rng.chance(0.2) ? rng.below(4) : 0;
  for (int source = 0; source < SOURCES; ++source) {
    if (rng.chance(p_ecc)) e.ce[source] = rng.below(8);
    if (rng.chance(p_ecc)) e.ue[source] = rng.below(8);
  }
  return e;
}

Event largest_event() {
  Event e;
  e.done = true;
  e.outcome = 0x03;
  e.recovered = 0xFFFF;
  e.restored = 0xFFFF;
  e.unrecovered = 0xFFFF;
  e.crc_failures = 0xFFFF;
  e.attempts = 0xFF;
  e.located = 0xFF;
  e.resume = true;
  e.kept = true;
  e.bus_err = 3;
  e.ce.fill(7);
  e.ue.fill(7);
  return e;
}

// ============================================================================
// Cases
// ============================================================================

using Case = std::function<void(Bench&, Rng&)>;

// Every counter zero after reset, the gaps unmapped, an access in the
// first cycle after reset
void case_reset(Bench& bench, Rng&) {
  bench.check_all("after reset");
  for (uint32_t addr : UNMAPPED) {
    bool slverr = false;
    const uint32_t data = bench.read(addr, &slverr);
    if (!slverr || data != 0) bench.fail("unmapped address reads without PSLVERR or not zero");
  }
}

// Each counter moves to 0xFFFFFFFF and stays there
void case_saturate_each(Bench& bench, Rng&) {
  for (const Counter& counter : bench.list()) {
    bench.preload(counter.addr, FULL - 2);
    bench.idle(event_for(counter, 1));
    bench.check(counter, "one below full");
    bench.idle(event_for(counter, 3));
    bench.check(counter, "saturated by an increment past full");
    if (bench.value(counter.addr) != FULL) bench.fail(counter.name + " did not reach full in the model");
    bench.idle(event_for(counter, 1));
    bench.idle(event_for(counter, 1));
    bench.check(counter, "held at full");
  }
  bench.check_all("after every counter saturated");
}

// The largest increment of every source in one cycle, from just below full
void case_largest_increment(Bench& bench, Rng&) {
  for (uint32_t below : {0u, 1u, 48u, 49u, 0x1FFFEu, 0x1FFFFu}) {
    for (const Counter& counter : bench.list()) bench.preload(counter.addr, FULL - below);
    bench.idle(largest_event());
    bench.check_all("largest increment from full minus " + std::to_string(below));
  }
}

// A clearing write in the same cycle as an event keeps the event
void case_clear_with_event(Bench& bench, Rng& rng) {
  for (const Counter& counter : bench.list()) {
    for (uint32_t strobes : {0xFu, 0x0u, 0x1u, 0x8u}) {
      bench.preload(counter.addr, rng.chance(0.5) ? FULL : FULL - 1 - rng.below(100));
      const uint32_t amount = 1 + rng.below(5);
      const bool slverr =
          bench.write(counter.addr, rng.next() & FULL, strobes, Event{}, event_for(counter, amount));
      if (slverr) bench.fail(counter.name + " write completed with PSLVERR");
      bench.check(counter, "clear with an event in the same cycle");
    }

    // event in the setup cycle is cleared, one in the next cycle is kept
    bench.preload(counter.addr, FULL);
    bench.write(counter.addr, 0, 0xF, event_for(counter, 2), Event{});
    bench.idle(event_for(counter, 1));
    bench.check(counter, "clear after a setup-cycle event, event after");

    // clear alone
    bench.preload(counter.addr, FULL);
    bench.write(counter.addr, 0xFFFFFFFFu, 0xF);
    bench.check(counter, "clear alone");
  }
  bench.check_all("after the clears");
}

// A clearing write meets the largest event of every source
void case_clear_largest(Bench& bench, Rng&) {
  for (const Counter& counter : bench.list()) {
    for (const Counter& other : bench.list()) bench.preload(other.addr, FULL);
    bench.write(counter.addr, 0, 0xF, Event{}, largest_event());
    bench.check_all("clear of " + counter.name + " with the largest event");
  }
}

// Random events every cycle, random reads, clears and near-full deposits
void case_random(Bench& bench, Rng& rng) {
  const std::vector<Counter>& list = bench.list();
  for (int step = 0; step < 6000; ++step) {
    const Counter& counter = list[rng.below(list.size())];
    const uint32_t choice = rng.below(10);
    if (choice == 0) {
      bench.preload(counter.addr, FULL - rng.below(rng.chance(0.5) ? 8 : 0x20000));
    } else if (choice <= 3) {
      bench.write(counter.addr, rng.next() & FULL, rng.below(16), random_event(rng, 0.4, 0.2),
                  random_event(rng, 0.4, 0.2));
    } else if (choice <= 7) {
      bench.check(counter, "random");
    } else {
      for (uint32_t i = rng.below(4); i > 0; --i) bench.idle(random_event(rng, 0.5, 0.3));
    }
  }
  bench.check_all("end of the random stream");
}

// Control, ring and interrupt registers of the interface specification,
// section 3, with the engine idle and its status fields at zero
void case_register_map(Bench& bench, Rng& rng) {
  struct Reg {
    uint32_t addr;
    uint32_t mask;
    uint32_t reset;
    bool     ring;
  };
  const std::vector<Reg> rw = {
      {0x008, 0x00000001, 0, false},         {0x014, 0x0000000F, 0, false},
      {0x020, 0xFFFFFFF0, 0, true},          {0x024, 0x000000FF, 0, true},
      {0x02C, 0x00000FFF, 0, false},         {0x040, 0xFFFFFFF0, 0, true},
      {0x044, 0x000000FF, 0, true},          {0x050, 0x00000FFF, 0, false},
      {0x060, 0x00FFFFFF, 0, false},
  };
  auto expect = [&](uint32_t addr, uint32_t value, bool slverr_expected, const std::string& what) {
    bool slverr = false;
    const uint32_t got = bench.read(addr, &slverr);
    if (got != value || slverr != slverr_expected) {
      char text[160];
      std::snprintf(text, sizeof text, "%s: 0x%03x reads 0x%08x%s, expected 0x%08x", what.c_str(), addr, got,
                    slverr ? " with PSLVERR" : "", value);
      bench.fail(text);
    }
  };

  // read-only registers
  expect(0x000, 0x50454E46, false, "ID");
  expect(0x004, 0x00010100, false, "VERSION");
  expect(0x00C, 0x00000002, false, "STATUS");
  expect(0x030, 0, false, "SQ_HEAD");
  expect(0x04C, 0, false, "CQ_HEAD");
  for (uint32_t addr : {0x000u, 0x004u, 0x00Cu, 0x030u, 0x04Cu}) {
    if (!bench.write(addr, 0xFFFFFFFFu, 0xF)) bench.fail("write to a read-only register without PSLVERR");
  }
  expect(0x000, 0x50454E46, false, "ID after a write");

  // reset values, then every byte strobe
  expect(0x028, 4, false, "SQ_SIZE");
  expect(0x048, 4, false, "CQ_SIZE");
  for (const Reg& reg : rw) expect(reg.addr, reg.reset, false, "reset value");
  for (const Reg& reg : rw) {
    if (reg.addr == 0x008) continue;
    uint32_t value = 0;
    for (int strobe = 0; strobe < 4; ++strobe) {
      const uint32_t data = static_cast<uint32_t>(rng.next());
      if (bench.write(reg.addr, data, 1u << strobe)) bench.fail("write to a RW register with PSLVERR");
      value = (value & ~(0xFFu << (8 * strobe))) | (data & (0xFFu << (8 * strobe)));
      expect(reg.addr, value & reg.mask, false, "byte strobe " + std::to_string(strobe));
    }
  }

  // a ring write resets the tail of its ring
  bench.write(0x02C, 0x123, 0xF);
  bench.write(0x050, 0x456, 0xF);
  bench.write(0x020, 0x1000, 0xF);
  expect(0x02C, 0, false, "SQ_TAIL after an SQ_BASE_LO write");
  expect(0x050, 0x456, false, "CQ_TAIL after an SQ_BASE_LO write");
  bench.write(0x048, 6, 0xF);
  expect(0x050, 0, false, "CQ_TAIL after a CQ_SIZE write");

  // ring sizes outside 4 to 12 are refused
  for (uint32_t size : {0u, 3u, 13u, 15u}) {
    if (!bench.write(0x028, size, 0xF)) bench.fail("SQ_SIZE write outside 4 to 12 without PSLVERR");
    if (!bench.write(0x048, size, 0xF)) bench.fail("CQ_SIZE write outside 4 to 12 without PSLVERR");
  }
  expect(0x048, 6, false, "CQ_SIZE after refused writes");
  for (uint32_t size : {4u, 12u}) {
    bench.write(0x028, size, 0xF);
    expect(0x028, size, false, "SQ_SIZE");
  }

  // ring registers are refused while enabled
  bench.write(0x008, 1, 0xF);
  expect(0x008, 1, false, "CTRL");
  for (uint32_t addr : {0x020u, 0x024u, 0x028u, 0x040u, 0x044u, 0x048u}) {
    if (!bench.write(addr, 0x50, 0xF)) bench.fail("ring register written while enabled");
  }
  expect(0x028, 12, false, "SQ_SIZE after a write while enabled");
  bench.write(0x008, 0, 0xF);

  // interrupt: set by events, cleared by a one, a set beside a clear wins
  Event done;
  done.done = true;
  done.irq = true;
  bench.write(0x014, 0x0, 0xF);
  bench.idle(done);
  expect(0x010, 0x1, false, "IRQ_STATUS after a record with IRQ");
  if (bench.irq()) bench.fail("interrupt raised while disabled");
  bench.write(0x014, 0x1, 0xF);
  bench.idle();
  if (!bench.irq()) bench.fail("interrupt not raised once enabled");
  bench.write(0x010, 0x1, 0xF, Event{}, done);
  expect(0x010, 0x1, false, "IRQ_STATUS when a set meets the clear");
  bench.write(0x010, 0x1, 0xF);
  expect(0x010, 0x0, false, "IRQ_STATUS after a clear");
  bench.idle();
  if (bench.irq()) bench.fail("interrupt still raised after the clear");
  Event ecc;
  ecc.ce[3] = 1;
  ecc.ue[5] = 2;
  bench.idle(ecc);
  expect(0x010, 0xC, false, "IRQ_STATUS after corrected and uncorrectable words");
  bench.write(0x010, 0xF, 0x0);
  expect(0x010, 0xC, false, "IRQ_STATUS after a write without strobes");
  bench.write(0x010, 0xF, 0x1);
  expect(0x010, 0x0, false, "IRQ_STATUS after a clear of every bit");
  bench.check_all("after the register map");
}

// Records of RESUME jobs and kept images beside the other counters: a
// RESUME that keeps its image, one without KEEP, a DECODE with KEEP and a
// RESUME that ends BAD_STATE
void case_arq_records(Bench& bench, Rng&) {
  struct Record {
    int  outcome;
    bool resume;
    bool kept;
  };
  const std::vector<Record> records = {
      {OUT_COMPLETE, true, true},   {OUT_PARTIAL, true, false}, {OUT_PARTIAL, false, true},
      {OUT_BAD_STATE, true, false}, {OUT_COMPLETE, false, false},
  };
  for (const Record& record : records) {
    Event e;
    e.done = true;
    e.outcome = record.outcome;
    e.resume = record.resume;
    e.kept = record.kept;
    e.attempts = 1;
    bench.idle(e);
  }
  Event flags_alone;
  flags_alone.resume = true;
  flags_alone.kept = true;
  bench.idle(flags_alone);
  bench.check_all("after the hybrid ARQ records");

  // expected counts written out, apart from the model's counter functions
  const std::vector<std::pair<uint32_t, uint32_t>> expected = {
      {0x080, 5}, {0x084, 1}, {0x0A0, 2}, {0x0A4, 2}, {0x0D0, 1}, {0x0F0, 3}, {0x0F4, 2},
  };
  for (const auto& [addr, count] : expected) {
    const uint32_t got = bench.read(addr);
    if (got != count) {
      char text[120];
      std::snprintf(text, sizeof text, "0x%03x reads %u after the records, expected %u", addr, got, count);
      bench.fail(text);
    }
  }

  // write-to-clear of both counters, with another RESUME record in the cycle
  Event again;
  again.done = true;
  again.resume = true;
  again.kept = true;
  if (bench.write(0x0F0, 0, 0x0, Event{}, again)) bench.fail("STAT_RESUME write with PSLVERR");
  if (bench.write(0x0F4, 0, 0xF)) bench.fail("STAT_KEPT write with PSLVERR");
  if (bench.read(0x0F0) != 1) bench.fail("STAT_RESUME does not keep the record beside its clear");
  if (bench.read(0x0F4) != 0) bench.fail("STAT_KEPT not cleared by a write");
  bench.check_all("after the clears of the hybrid ARQ counters");
}

// Reset with counters at full and in use clears them all
void case_reset_mid(Bench& bench, Rng& rng) {
  for (const Counter& counter : bench.list()) bench.preload(counter.addr, FULL - rng.below(3));
  for (int i = 0; i < 5; ++i) bench.idle(random_event(rng, 0.8, 0.5));
  bench.reset(3);
  const Counter& first = bench.list()[0];
  bench.check(first, "access in the first cycle after reset");
  bench.check_all("after a reset with full counters");
}

}  // namespace

// ============================================================================
// Test list
// ============================================================================

int main(int argc, char** argv) {
  const std::vector<std::pair<std::string, Case>> cases = {
      {"reset_values", case_reset},
      {"saturate_each", case_saturate_each},
      {"largest_increment", case_largest_increment},
      {"clear_with_event", case_clear_with_event},
      {"clear_largest", case_clear_largest},
      {"random_stream", case_random},
      {"reset_full", case_reset_mid},
      {"register_map", case_register_map},
      {"arq_records", case_arq_records},
  };

  Bench bench(argc, argv);
  bench.reset(4);
  if (!bench.map_flops()) {
    std::printf("FAIL flop_map\n0 passed, 1 failed\n");
    return 1;
  }

  int passed = 0;
  int failed = 0;
  uint64_t seed = 1;
  for (const auto& entry : cases) {
    Rng rng(seed++);
    const int errors_before = bench.errors();
    const long checks_before = bench.checks();
    bench.reset(2);
    entry.second(bench, rng);
    const bool ok = bench.errors() == errors_before && bench.checks() > checks_before;
    std::printf("%s %s (%ld reads checked)\n", ok ? "PASS" : "FAIL", entry.first.c_str(),
                bench.checks() - checks_before);
    ok ? ++passed : ++failed;
  }
  bench.write_coverage();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
