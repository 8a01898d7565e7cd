// ============================================================================
// tb_env.cpp : clock, reset, APB master and AXI memory model
// ============================================================================

#include "tb_env.h"

#include <algorithm>
#include <cstdio>
#include <cstring>

namespace tb {

// ============================================================================
// Random numbers and failures
// ============================================================================

uint64_t Rng::next() {
  state_ += 0x9E3779B97F4A7C15ull;
  uint64_t z = state_;
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

uint64_t scramble_seed(uint64_t seed) {
  uint64_t z = seed + 0x9E3779B97F4A7C15ull;
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

uint64_t pattern_seed(uint64_t seed, uint32_t stream, uint32_t index) {
  return scramble_seed(scramble_seed(scramble_seed(seed) + stream) + index);
}

Checker& checker() {
  static Checker instance;
  return instance;
}

void Checker::fail(const std::string& message) {
  if (capturing_) {
    if (++captured_ <= 3) std::printf("  caught as intended: %s\n", message.c_str());
    return;
  }
  failures_++;
  if (failures_ <= 100) std::printf("  FAIL: %s\n", message.c_str());
  if (failures_ == 101) std::printf("  (further failures not printed)\n");
  std::fflush(stdout);
}

// A failed assertion stops the simulation without flushing stdout, so notes
// are flushed as they are printed to keep the lines before it
void Checker::note(const std::string& message) {
  std::printf("  %s\n", message.c_str());
  std::fflush(stdout);
}

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

// ============================================================================
// AXI memory model
// ============================================================================

namespace {

constexpr uint64_t BEAT = 16;
constexpr uint32_t READS_MAX = 16;
constexpr uint32_t WRITES_MAX = 8;
constexpr uint32_t WRITE_ID_MAX = 8;

bool crosses_4k(uint64_t addr, uint32_t beats) {
  return (addr & 0xFFF) + beats * BEAT > 4096;
}

bool overlap(uint64_t a, uint64_t a_bytes, uint64_t b, uint64_t b_bytes) {
  return a < b + b_bytes && b < a + a_bytes;
}

void get_wide(const VlWide<4>& wide, uint8_t* out) {
  for (int w = 0; w < 4; w++)
    for (int b = 0; b < 4; b++) out[w * 4 + b] = static_cast<uint8_t>(wide[w] >> (8 * b));
}

void set_wide(VlWide<4>& wide, const uint8_t* in) {
  for (int w = 0; w < 4; w++) {
    uint32_t word = 0;
    for (int b = 0; b < 4; b++) word |= static_cast<uint32_t>(in[w * 4 + b]) << (8 * b);
    wide[w] = word;
  }
}

}  // namespace

uint8_t AxiMem::error_for(bool write, uint64_t addr, uint32_t bytes) {
  for (ErrorRule& rule : errors) {
    if (rule.write != write) continue;
    if (rule.range.size && !overlap(addr, bytes, rule.range.base, rule.range.size)) continue;
    rule.matched++;
    if (rule.matched <= rule.skip) continue;
    if (rule.count >= 0 && rule.injected >= static_cast<uint32_t>(rule.count)) continue;
    rule.injected++;
    if (rule.corrupt) return 0xFF;
    return rule.resp;
  }
  return 0;
}

void AxiMem::reset() {
  rbursts_.clear();
  r_current_ = -1;
  r_hold_ = false;
  aw_queue_.clear();
  w_beats_.clear();
  bqueue_.clear();
  b_current_ = -1;
  b_hold_ = false;
  outstanding_.clear();
  ar_wait_ = aw_wait_ = w_wait_ = false;
}

void AxiMem::drive(Vpen_top& dut, uint64_t cycle, bool in_reset) {
  if (in_reset) {
    dut.i_arready = 0;
    dut.i_awready = 0;
    dut.i_wready = 0;
    dut.i_rvalid = 0;
    dut.i_bvalid = 0;
    arready_ = awready_ = wready_ = false;
    return;
  }
  arready_ = rng_.chance(config.ar_ready);
  awready_ = rng_.chance(config.aw_ready);
  wready_ = rng_.chance(config.w_ready);
  dut.i_arready = arready_;
  dut.i_awready = awready_;
  dut.i_wready = wready_;

  // read data: pick a burst whose data is due
  if (!r_hold_) {
    std::vector<int> eligible;
    int oldest = -1;
    for (size_t i = 0; i < rbursts_.size(); i++) {
      const RBurst& burst = rbursts_[i];
      if (burst.ready > cycle) continue;
      bool first_of_id = true;
      for (const RBurst& other : rbursts_)
        if (other.id == burst.id && other.order < burst.order) first_of_id = false;
      if (!first_of_id) continue;
      eligible.push_back(static_cast<int>(i));
      if (oldest < 0 || burst.order < rbursts_[oldest].order) oldest = static_cast<int>(i);
    }
    bool busy = r_current_ >= 0 && rbursts_[r_current_].sent > 0;
    if (rng_.chance(config.r_valid)) {
      if (busy && !config.interleave) {
        r_hold_ = true;
      } else if (!eligible.empty()) {
        r_current_ = config.reorder ? eligible[rng_.below(static_cast<uint32_t>(eligible.size()))]
                                    : oldest;
        r_hold_ = true;
      }
    }
  }
  if (r_hold_) {
    const RBurst& burst = rbursts_[r_current_];
    dut.i_rvalid = 1;
    dut.i_rid = burst.id;
    set_wide(dut.i_rdata, &burst.data[burst.sent * BEAT]);
    dut.i_rresp = burst.resp[burst.sent];
    dut.i_rlast = burst.sent + 1 == burst.beats;
  } else {
    dut.i_rvalid = 0;
    dut.i_rid = rng_.below(16);
    dut.i_rlast = rng_.below(2);
  }

  // write responses
  if (!b_hold_) {
    std::vector<int> eligible;
    for (size_t i = 0; i < bqueue_.size(); i++)
      if (bqueue_[i].ready <= cycle && !b_hold.overlaps({bqueue_[i].addr, bqueue_[i].beats * 16ull}))
        eligible.push_back(static_cast<int>(i));
    if (!eligible.empty() && rng_.chance(config.b_valid)) {
      b_current_ = eligible[rng_.below(static_cast<uint32_t>(eligible.size()))];
      b_hold_ = true;
    }
  }
  if (b_hold_) {
    dut.i_bvalid = 1;
    dut.i_bid = bqueue_[b_current_].id;
    dut.i_bresp = bqueue_[b_current_].resp;
  } else {
    dut.i_bvalid = 0;
  }
}

void AxiMem::accept_ar(Vpen_top& dut, uint64_t cycle) {
  uint8_t id = dut.o_arid;
  uint64_t addr = dut.o_araddr;
  uint32_t beats = dut.o_arlen + 1u;
  Checker& c = checker();
  c.check(dut.o_arsize == 4, "AR size " + std::to_string(dut.o_arsize) + " is not 16 bytes");
  c.check(dut.o_arburst == 1, "AR burst type is not INCR");
  c.check(dut.o_arcache == 3, "AR cache is not 0011");
  c.check(dut.o_arprot == 0, "AR prot is not 000");
  c.check((addr & 0xF) == 0, "AR address " + hex(addr) + " not 16-byte aligned");
  c.check(beats <= 16, "AR burst of " + std::to_string(beats) + " beats exceeds 16");
  c.check(!crosses_4k(addr, beats), "AR " + hex(addr) + " x" + std::to_string(beats) +
                                        " crosses 4 KiB");
  c.check(rbursts_.size() < READS_MAX, "more than 16 reads outstanding");
  for (const RBurst& burst : rbursts_)
    c.check(burst.id != id, "AR ID " + std::to_string(id) + " reused while outstanding");
  for (const OutstandingWrite& write : outstanding_)
    c.check(!overlap(addr, beats * BEAT, write.addr, write.beats * BEAT),
            "read " + hex(addr) + " overlaps outstanding write " + hex(write.addr));

  RBurst burst;
  burst.id = id;
  burst.addr = addr;
  burst.beats = beats;
  burst.sent = 0;
  burst.ready = cycle + config.read_latency + (config.read_jitter ? rng_.below(config.read_jitter + 1) : 0);
  for (const SlowRule& slow : slow_reads)
    if (slow.range.overlaps({addr, beats * BEAT})) burst.ready += slow.extra;
  burst.order = read_order_++;
  burst.data.resize(beats * BEAT);
  memory.read_block(addr, burst.data.data(), burst.data.size());
  uint8_t resp = error_for(false, addr, beats * BEAT);
  if (resp == 0xFF) {
    burst.data[rng_.below(static_cast<uint32_t>(burst.data.size()))] ^= 0x10;
    resp = 0;
  }
  burst.resp.assign(beats, resp);
  if (resp) error_responses++;
  if (judge) judge->on_ar(addr, beats, burst.data.data());
  rbursts_.push_back(std::move(burst));
  max_reads_seen = std::max<uint32_t>(max_reads_seen, static_cast<uint32_t>(rbursts_.size()));
  reads.push_back({cycle, id, addr, beats, resp});
}

void AxiMem::accept_aw(Vpen_top& dut, uint64_t cycle) {
  (void)cycle;
  uint8_t id = dut.o_awid;
  uint64_t addr = dut.o_awaddr;
  uint32_t beats = dut.o_awlen + 1u;
  Checker& c = checker();
  c.check(dut.o_awsize == 4, "AW size is not 16 bytes");
  c.check(dut.o_awburst == 1, "AW burst type is not INCR");
  c.check(dut.o_awcache == 3, "AW cache is not 0011");
  c.check(dut.o_awprot == 0, "AW prot is not 000");
  c.check((addr & 0xF) == 0, "AW address " + hex(addr) + " not 16-byte aligned");
  c.check(beats <= 64, "AW burst of " + std::to_string(beats) + " beats exceeds 64");
  c.check(!crosses_4k(addr, beats), "AW " + hex(addr) + " x" + std::to_string(beats) +
                                        " crosses 4 KiB");
  c.check(id < WRITE_ID_MAX, "AW ID " + std::to_string(id) + " outside 0 to 7");
  c.check(outstanding_.size() < WRITES_MAX, "more than 8 writes outstanding");
  for (const OutstandingWrite& write : outstanding_) {
    c.check(write.id != id, "AW ID " + std::to_string(id) + " reused while outstanding");
    c.check(!overlap(addr, beats * BEAT, write.addr, write.beats * BEAT),
            "write " + hex(addr) + " overlaps outstanding write " + hex(write.addr));
  }
  if (judge) judge->on_aw(addr, beats);
  uint8_t resp = error_for(true, addr, beats * BEAT);
  if (resp == 0xFF) resp = 0;
  if (resp) error_responses++;
  aw_queue_.push_back({id, addr, beats, resp});
  outstanding_.push_back({id, addr, beats});
  max_writes_seen = std::max<uint32_t>(max_writes_seen, static_cast<uint32_t>(outstanding_.size()));
}

void AxiMem::accept_w(Vpen_top& dut) {
  WBeat beat;
  get_wide(dut.o_wdata, beat.data);
  beat.strobes = dut.o_wstrb;
  beat.last = dut.o_wlast;
  w_beats_.push_back(beat);
  write_beats++;

  // data may lead its address by at most one burst
  size_t unmatched = w_beats_.size();
  size_t needed = 0;
  for (const AwEntry& aw : aw_queue_) needed += aw.beats;
  if (unmatched > needed) {
    size_t ahead = unmatched - needed;
    size_t lasts = 0;
    for (size_t i = w_beats_.size() - ahead; i < w_beats_.size(); i++) lasts += w_beats_[i].last;
    checker().check(ahead <= 64 && (lasts == 0 || (lasts == 1 && w_beats_.back().last)),
                    "write data leads its address by more than one burst");
  }
}

void AxiMem::complete_writes(uint64_t cycle) {
  while (!aw_queue_.empty() && w_beats_.size() >= aw_queue_.front().beats) {
    AwEntry aw = aw_queue_.front();
    aw_queue_.pop_front();
    for (uint32_t i = 0; i < aw.beats; i++) {
      WBeat& beat = w_beats_.front();
      checker().check(beat.last == (i + 1 == aw.beats),
                      "WLAST wrong on beat " + std::to_string(i) + " of write " + hex(aw.addr));
      uint64_t addr = aw.addr + i * BEAT;
      if (aw.resp == 0) {
        if (judge && beat.strobes) judge->on_write(addr, beat.data, beat.strobes);
        for (int b = 0; b < 16; b++)
          if (beat.strobes >> b & 1) memory.write(addr + b, beat.data[b]);
      }
      w_beats_.pop_front();
    }
    uint64_t ready = cycle + config.write_latency +
                     (config.write_jitter ? rng_.below(config.write_jitter + 1) : 0);
    bqueue_.push_back({aw.id, aw.addr, aw.beats, aw.resp, ready});
  }
}

void AxiMem::sample(Vpen_top& dut, uint64_t cycle, bool in_reset, bool check_ready) {
  Checker& c = checker();
  if (in_reset) return;
  if (check_ready) {
    c.check(dut.o_rready == 1, "RREADY low out of reset");
    c.check(dut.o_bready == 1, "BREADY low out of reset");
  }

  // valid and payload stable until the handshake
  uint64_t ar_now[4] = {dut.o_araddr, dut.o_arid, dut.o_arlen,
                        static_cast<uint64_t>(dut.o_arsize) | dut.o_arburst << 4};
  uint64_t aw_now[4] = {dut.o_awaddr, dut.o_awid, dut.o_awlen,
                        static_cast<uint64_t>(dut.o_awsize) | dut.o_awburst << 4};
  uint64_t w_now[6] = {dut.o_wdata[0], dut.o_wdata[1], dut.o_wdata[2], dut.o_wdata[3],
                       dut.o_wstrb, dut.o_wlast};
  if (ar_wait_) {
    c.check(dut.o_arvalid, "ARVALID dropped before ARREADY");
    c.check(std::equal(ar_now, ar_now + 4, ar_last_), "AR payload changed while waiting");
  }
  if (aw_wait_) {
    c.check(dut.o_awvalid, "AWVALID dropped before AWREADY");
    c.check(std::equal(aw_now, aw_now + 4, aw_last_), "AW payload changed while waiting");
  }
  if (w_wait_) {
    c.check(dut.o_wvalid, "WVALID dropped before WREADY");
    c.check(std::equal(w_now, w_now + 6, w_last_), "W payload changed while waiting");
  }
  ar_wait_ = dut.o_arvalid && !arready_;
  aw_wait_ = dut.o_awvalid && !awready_;
  w_wait_ = dut.o_wvalid && !wready_;
  std::copy(ar_now, ar_now + 4, ar_last_);
  std::copy(aw_now, aw_now + 4, aw_last_);
  std::copy(w_now, w_now + 6, w_last_);

  if (dut.o_arvalid && arready_) accept_ar(dut, cycle);
  if (dut.o_awvalid && awready_) accept_aw(dut, cycle);
  if (dut.o_wvalid && wready_) accept_w(dut);
  complete_writes(cycle);

  if (r_hold_ && dut.o_rready) {
    RBurst& burst = rbursts_[r_current_];
    burst.sent++;
    read_beats++;
    if (burst.sent == burst.beats) {
      returned.push_back({cycle, burst.id, burst.addr, burst.beats, burst.resp[0]});
      rbursts_.erase(rbursts_.begin() + r_current_);
      r_current_ = -1;
    }
    r_hold_ = false;
  }
  if (b_hold_ && dut.o_bready) {
    BEntry entry = bqueue_[b_current_];
    bqueue_.erase(bqueue_.begin() + b_current_);
    b_hold_ = false;
    b_current_ = -1;
    for (size_t i = 0; i < outstanding_.size(); i++)
      if (outstanding_[i].id == entry.id) {
        outstanding_.erase(outstanding_.begin() + static_cast<long>(i));
        break;
      }
    if (judge) judge->on_b(entry.addr, entry.beats, entry.resp);
  }
}

// ============================================================================
// Environment
// ============================================================================

Env::Env(uint64_t seed, int argc, char** argv)
    : context(new VerilatedContext), axi(scramble_seed(seed)), rng(scramble_seed(seed)) {
  context->commandArgs(argc, argv);
  context->randSeed(static_cast<int>(scramble_seed(seed) & 0x7FFFFFFF));
  dut.reset(new Vpen_top(context.get(), "pen_top"));
  dut->i_clk = 0;
  dut->i_rst_n = 0;
  dut->i_psel = 0;
  dut->i_penable = 0;
  dut->i_pwrite = 0;
  dut->i_paddr = 0;
  dut->i_pwdata = 0;
  dut->i_pstrb = 0;
  dut->i_pprot = 0;
  dut->eval();
}

Env::~Env() { dut->final(); }

// Sampled before the clock edge, so the cycle in which i_rst_n falls is
// checked as well
void Env::check_reset_outputs() {
  if (!in_reset_) return;
  reset_cycles_checked++;
  struct Output {
    const char* name;
    bool        high;
  };
  const Output outputs[] = {
      {"o_pready",  dut->o_pready != 0},
      {"o_arvalid", dut->o_arvalid != 0},
      {"o_awvalid", dut->o_awvalid != 0},
      {"o_wvalid",  dut->o_wvalid != 0},
      {"o_rready",  dut->o_rready != 0},
      {"o_bready",  dut->o_bready != 0},
      {"o_irq",     dut->o_irq != 0},
  };
  std::string high;
  for (const Output& output : outputs)
    if (output.high) high += std::string(" ") + output.name;
  checker().check(high.empty(), "high in reset cycle " + std::to_string(reset_cycles_ + 1) + " (cycle " +
                                    std::to_string(cycle) + "):" + high);
}

void Env::tick() {
  dut->i_clk = 0;
  dut->i_rst_n = in_reset_ ? 0 : 1;
  axi.drive(*dut, cycle, in_reset_);
  if (in_reset_ && reset_stimulus) reset_stimulus(*dut, reset_cycles_);
  dut->eval();
  context->timeInc(1);

  check_reset_outputs();
  apb_ready_seen_ = dut->o_pready;
  apb_rdata_seen_ = dut->o_prdata;
  apb_err_seen_ = dut->o_pslverr;
  axi.sample(*dut, cycle, in_reset_, !in_reset_ && since_reset_ >= 1);

  dut->i_clk = 1;
  dut->eval();
  context->timeInc(1);
  cycle++;
  if (in_reset_)
    reset_cycles_++;
  else
    since_reset_++;
  if (axi.on_cycle) axi.on_cycle(cycle);
  if (cycle > watchdog)
    throw TestAbort("cycle watchdog expired at cycle " + std::to_string(cycle));
  if (context->gotFinish()) throw TestAbort("the design called $finish or an assertion failed");
}

void Env::reset(uint32_t cycles) {
  dut->i_psel = 0;
  dut->i_penable = 0;
  in_reset_ = true;
  reset_cycles_ = 0;
  axi.reset();
  for (uint32_t i = 0; i < cycles; i++) tick();
  in_reset_ = false;
  since_reset_ = 0;
}

uint32_t Env::apb_access(bool write, uint32_t addr, uint32_t data, uint8_t strobes, bool* slverr) {
  if (apb_gaps && !apb_first_cycle && rng.chance(0.3)) run(1 + rng.below(3));
  apb_first_cycle = false;
  dut->i_psel = 1;
  dut->i_penable = 0;
  dut->i_pwrite = write;
  dut->i_paddr = addr;
  dut->i_pwdata = write ? data : static_cast<uint32_t>(rng.next());
  dut->i_pstrb = write ? strobes : 0;
  dut->i_pprot = rng.below(8);
  tick();
  dut->i_penable = 1;
  uint32_t waits = 0;
  for (;;) {
    tick();
    if (apb_ready_seen_) break;
    if (++waits == 1) checker().fail("APB access to " + hex(addr) + " took a wait state");
    if (waits > 32) throw TestAbort("APB access to " + hex(addr) + " never completed");
  }
  dut->i_psel = 0;
  dut->i_penable = 0;
  if (slverr) *slverr = apb_err_seen_;
  return apb_rdata_seen_;
}

uint32_t Env::apb_complete(bool* slverr) {
  uint32_t waits = 0;
  for (;;) {
    tick();
    if (apb_ready_seen_) break;
    if (++waits > 32) throw TestAbort("held APB access never completed");
  }
  dut->i_psel = 0;
  dut->i_penable = 0;
  if (slverr) *slverr = apb_err_seen_;
  return apb_rdata_seen_;
}

uint32_t Env::apb_read(uint32_t addr, bool* slverr) {
  return apb_access(false, addr, 0, 0, slverr);
}

bool Env::apb_write(uint32_t addr, uint32_t data, uint8_t strobes) {
  bool slverr = false;
  apb_access(true, addr, data, strobes, &slverr);
  return slverr;
}

}  // namespace tb
