// ============================================================================
// tb_edac.cpp : SEC-DED RAM wrapper test with bit-flip injection
// ============================================================================

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vpen_edac_tb.h"
#include "pen_ram_flip.h"
#include "verilated.h"

namespace {

// ============================================================================
// Wrappers under test
// ============================================================================

struct Config {
  const char* name;
  const char* path;  // part of the RAM wrapper's hierarchical path
  bool        two_port;
  int         index;
  int         depth;
  int         width;
};

const Config CONFIGS[] = {
    {"sp flops 64x40", "g_sp[0].u_ecc.u_ram", false, 0, 64, 40},
    {"sp macro rows 16384x16", "g_sp[1].u_ecc.u_ram", false, 1, 16384, 16},
    {"sp macro columns 600x64", "g_sp[2].u_ecc.u_ram", false, 2, 600, 64},
    {"tp flops 32x56", "g_tp[0].u_ecc.u_ram", true, 0, 32, 56},
    {"tp macro 2040x32", "g_tp[1].u_ecc.u_ram", true, 1, 2040, 32},
};
constexpr int DUTS = sizeof(CONFIGS) / sizeof(CONFIGS[0]);

struct Expect {
  uint64_t due;  // cycle whose outputs carry the read
  uint64_t data;
  int      flips;
};

struct Word {
  bool          written    = false;
  uint64_t      data       = 0;
  uint64_t      written_at = 0;
  std::set<int> flipped;
};

struct Dut {
  const Config*      config;
  int                array = -1;
  int                code_width = 0;
  std::vector<Word>  words;
  std::vector<int>   written_list;
  std::deque<Expect> expected;
  int                last_write = -1;
  long               reads = 0, corrected = 0, uncorrectable = 0, flips = 0;
};

Vpen_edac_tb*  top;
uint64_t       cycle = 0;
long           errors = 0;
bool           first_failure = false;
std::mt19937_64 rng;

uint64_t mask(int width) { return width >= 64 ? ~0ULL : ((1ULL << width) - 1); }

void error(const Dut& dut, const std::string& text) {
  if (errors < 20) {
    std::printf("ERROR cycle %llu %s: %s\n", static_cast<unsigned long long>(cycle),
                dut.config->name, text.c_str());
  }
  errors++;

  // Stop at the first error, for runs that only need a verdict
  if (first_failure) {
    std::printf("stopped at the first failure\n");
    std::exit(1);
  }
}

// ============================================================================
// Port access
// ============================================================================

void idle_inputs() {
  top->i_sp_req = 0;
  top->i_sp_we  = 0;
  top->i_tp_we  = 0;
  top->i_tp_re  = 0;
}

void drive_read(Dut& dut, int addr) {
  const Config& c = *dut.config;
  if (c.two_port) {
    top->i_tp_re |= 1u << c.index;
    top->i_tp_raddr[c.index] = addr;
  } else {
    top->i_sp_req |= 1u << c.index;
    top->i_sp_we &= ~(1u << c.index);
    top->i_sp_addr[c.index] = addr;
  }
  const Word& word = dut.words[addr];
  dut.expected.push_back({cycle + 2, word.data, static_cast<int>(word.flipped.size())});
}

void drive_write(Dut& dut, int addr, uint64_t data) {
  const Config& c = *dut.config;
  if (c.two_port) {
    top->i_tp_we |= 1u << c.index;
    top->i_tp_waddr[c.index] = addr;
    top->i_tp_wdata[c.index] = data;
  } else {
    top->i_sp_req |= 1u << c.index;
    top->i_sp_we |= 1u << c.index;
    top->i_sp_addr[c.index] = addr;
    top->i_sp_wdata[c.index] = data;
  }
}

// Model update after the reads of the cycle have been sampled
void commit_write(Dut& dut, int addr, uint64_t data) {
  Word& word = dut.words[addr];
  if (!word.written) dut.written_list.push_back(addr);
  word.written    = true;
  word.data       = data;
  word.written_at = cycle;
  word.flipped.clear();
}

void check_outputs(Dut& dut) {
  const Config& c   = *dut.config;
  const int     bit = c.index;
  bool     rvalid = c.two_port ? (top->o_tp_rvalid >> bit) & 1 : (top->o_sp_rvalid >> bit) & 1;
  bool     ce     = c.two_port ? (top->o_tp_ce >> bit) & 1 : (top->o_sp_ce >> bit) & 1;
  bool     ue     = c.two_port ? (top->o_tp_ue >> bit) & 1 : (top->o_sp_ue >> bit) & 1;
  uint64_t rdata  = (c.two_port ? top->o_tp_rdata[bit] : top->o_sp_rdata[bit]) & mask(c.width);

  bool due = !dut.expected.empty() && dut.expected.front().due == cycle;
  if (!due) {
    if (rvalid) error(dut, "read data without a read");
    if (ce || ue) error(dut, "ce or ue without read data");
    return;
  }
  Expect e = dut.expected.front();
  dut.expected.pop_front();
  dut.reads++;
  if (!rvalid) {
    error(dut, "read data missing two cycles after the request");
    return;
  }
  if (e.flips == 0) {
    if (ce || ue) error(dut, "error flagged on a clean word");
    if (rdata != e.data) error(dut, "data mismatch on a clean word");
  } else if (e.flips == 1) {
    dut.corrected += ce;
    if (!ce || ue) error(dut, "single flip not flagged as corrected");
    if (rdata != e.data) error(dut, "single flip not corrected");
  } else {
    dut.uncorrectable += ue;
    if (!ue || ce) error(dut, "double flip not flagged as uncorrectable");
  }
}

void flip(Dut& dut, int addr, int bit) {
  int before = pen_ram_peek(dut.array, addr, bit);
  pen_ram_flip(dut.array, addr, bit);
  if (pen_ram_peek(dut.array, addr, bit) == before) error(dut, "flip did not change the bit");
  Word& word = dut.words[addr];
  if (!word.flipped.erase(bit)) word.flipped.insert(bit);
  dut.flips++;
}

// ============================================================================
// Clock
// ============================================================================

std::vector<Dut> duts;

// Inputs settle in their own time step, so that assertions sample them at the
// edge that follows
void step() {
  top->eval();
  Verilated::timeInc(5);
  top->i_clk = 1;
  top->eval();
  cycle++;
  for (Dut& dut : duts) check_outputs(dut);
  Verilated::timeInc(5);
  top->i_clk = 0;
  top->eval();
}

void reset(int cycles) {
  top->i_rst_n = 0;
  idle_inputs();
  for (int i = 0; i < cycles; i++) {
    for (Dut& dut : duts) dut.expected.clear();
    step();
  }
  top->i_rst_n = 1;
}

// A flip may target a word whose last write has reached the array
bool flippable(const Dut& dut, int addr) {
  const Word& word = dut.words[addr];
  return word.written && cycle >= word.written_at + 2;
}

// ============================================================================
// Directed sweep: every single bit and a set of bit pairs of one word
// ============================================================================

void run_sweep(Dut& dut) {
  const int addr = static_cast<int>(rng() % dut.config->depth);
  const uint64_t data = rng() & mask(dut.config->width);
  idle_inputs();
  drive_write(dut, addr, data);
  step();
  commit_write(dut, addr, data);
  idle_inputs();
  for (int i = 0; i < 3; i++) step();

  for (int bit = 0; bit < dut.code_width; bit++) {
    flip(dut, addr, bit);
    idle_inputs();
    drive_read(dut, addr);
    step();
    idle_inputs();
    flip(dut, addr, bit);
    step();
    step();
  }
  for (int pair = 0; pair < 4 * dut.code_width; pair++) {
    int first  = static_cast<int>(rng() % dut.code_width);
    int second = static_cast<int>(rng() % (dut.code_width - 1));
    if (second >= first) second++;
    flip(dut, addr, first);
    flip(dut, addr, second);
    idle_inputs();
    drive_read(dut, addr);
    step();
    idle_inputs();
    flip(dut, addr, first);
    flip(dut, addr, second);
    step();
    step();
  }
}

// ============================================================================
// Random traffic with flips
// ============================================================================

void random_cycle(Dut& dut) {
  const Config& c = *dut.config;
  auto random_written = [&]() { return dut.written_list[rng() % dut.written_list.size()]; };

  // flips between cycles
  if (!dut.written_list.empty() && rng() % 100 < 4) {
    int addr = random_written();
    if (flippable(dut, addr) && dut.words[addr].flipped.size() < 2) {
      int bit;
      do {
        bit = static_cast<int>(rng() % dut.code_width);
      } while (dut.words[addr].flipped.count(bit));
      flip(dut, addr, bit);
    }
  }

  int  write_addr = -1;
  bool do_read = false, do_write = false;
  int  read_addr = 0;
  unsigned choice = rng() % 100;
  if (c.two_port) {
    do_write = choice < 45;
    do_read  = !dut.written_list.empty() && rng() % 100 < 60;
  } else if (!dut.written_list.empty() && choice < 55) {
    do_read = true;
  } else if (choice < 90) {
    do_write = true;
  }
  if (do_read) read_addr = random_written();
  // read of the word written in the previous cycle
  if (c.two_port && do_read && dut.last_write >= 0 && rng() % 100 < 15) {
    read_addr = dut.last_write;
  }
  if (do_write) {
    write_addr = static_cast<int>(rng() % c.depth);
    // same-cycle and back-to-back hits on the read address
    if (c.two_port && do_read && rng() % 100 < 15) write_addr = read_addr;
  }
  uint64_t write_data = rng() & mask(c.width);
  if (do_read) drive_read(dut, read_addr);
  if (do_write) drive_write(dut, write_addr, write_data);
  if (do_write) commit_write(dut, write_addr, write_data);
  dut.last_write = write_addr;
}

}  // namespace

// ============================================================================
// Main
// ============================================================================

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  long     cycles = 200000;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed = std::stoull(arg.substr(6));
    if (arg.rfind("+cycles=", 0) == 0) cycles = std::stol(arg.substr(8));
    if (arg == "+first_failure") first_failure = true;
  }
  rng.seed(seed);

  top = new Vpen_edac_tb;
  top->i_clk   = 0;
  top->i_rst_n = 0;
  idle_inputs();
  top->eval();

  if (pen_ram_count() != DUTS) {
    std::printf("ERROR %d registered arrays, expected %d\n", pen_ram_count(), DUTS);
    return 1;
  }
  for (const Config& config : CONFIGS) {
    Dut dut;
    dut.config = &config;
    dut.array  = pen_ram_find(config.path);
    if (dut.array < 0) {
      std::printf("ERROR no registered array named like %s\n", config.path);
      return 1;
    }
    dut.code_width = pen_ram_width(dut.array);
    dut.words.resize(config.depth);
    if (pen_ram_depth(dut.array) != config.depth || dut.code_width <= config.width) {
      std::printf("ERROR %s registered as %dx%d\n", pen_ram_name(dut.array),
                  pen_ram_depth(dut.array), dut.code_width);
      return 1;
    }
    std::printf("array %d %s: %d x %d\n", dut.array, pen_ram_name(dut.array), config.depth,
                dut.code_width);
    duts.push_back(dut);
  }

  reset(4);
  for (Dut& dut : duts) run_sweep(dut);

  for (long i = 0; i < cycles; i++) {
    idle_inputs();
    for (Dut& dut : duts) random_cycle(dut);
    step();
    // reset in mid-traffic drops the reads in flight
    if (i == cycles / 2) reset(3);
  }
  idle_inputs();
  for (int i = 0; i < 4; i++) step();

  for (const Dut& dut : duts) {
    std::printf("%-26s reads %7ld flips %6ld corrected %6ld uncorrectable %6ld\n",
                dut.config->name, dut.reads, dut.flips, dut.corrected, dut.uncorrectable);
    if (dut.corrected == 0 || dut.uncorrectable == 0) {
      std::printf("ERROR %s saw no corrected or no uncorrectable read\n", dut.config->name);
      errors++;
    }
  }
  top->final();
  delete top;
  std::printf("%s: %ld errors\n", errors ? "FAIL" : "PASS", errors);
  // one test a RAM configuration; an error fails them all
  std::printf("%zu passed, %zu failed\n", errors ? 0 : duts.size(), errors ? duts.size() : 0);
  return errors ? 1 : 0;
}
