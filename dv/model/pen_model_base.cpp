// ============================================================================
// pen_model_base.cpp : formats, CRC, GF(2^8), memory and code files
// ============================================================================

#include <algorithm>
#include <cstring>
#include <fstream>
#include <sstream>
#include <stdexcept>

#include "pen_model.h"

namespace pen {

namespace {

uint32_t get32(const uint8_t* p) {
  return uint32_t(p[0]) | (uint32_t(p[1]) << 8) | (uint32_t(p[2]) << 16) | (uint32_t(p[3]) << 24);
}

void put32(uint8_t* p, uint32_t v) {
  p[0] = uint8_t(v);
  p[1] = uint8_t(v >> 8);
  p[2] = uint8_t(v >> 16);
  p[3] = uint8_t(v >> 24);
}

uint64_t get40(const uint8_t* p) {
  return uint64_t(get32(p)) | (uint64_t(p[4]) << 32);
}

void put40(uint8_t* p, uint64_t v) {
  put32(p, uint32_t(v));
  p[4] = uint8_t(v >> 32);
}

}  // namespace

// ============================================================================
// Names
// ============================================================================

const char* outcome_name(uint8_t outcome) {
  static const char* const names[] = {"COMPLETE",       "PARTIAL",         "CRC_ERROR",
                                      "BUS_ERROR",      "ECC_ERROR",       "ABORTED",
                                      "BAD_DESCRIPTOR", "PROFILE_INVALID", "SCRATCH_TOO_SMALL",
                                      "POOL_CONFLICT",  "NOT_FOUND",       "ERRORS_DETECTED",
                                      "BAD_STATE"};
  return outcome <= OUT_BAD_STATE ? names[outcome] : "UNKNOWN";
}

const char* opcode_name(uint8_t opcode) {
  static const char* const names[] = {"NONE", "LOAD_PROFILE", "DECODE", "ENCODE", "ABORT", "RESUME"};
  return opcode <= OP_RESUME ? names[opcode] : "BAD";
}

bool any_overlap(const std::vector<Range>& ranges, const Range& range) {
  for (const Range& r : ranges) {
    if (r.overlaps(range)) return true;
  }
  return false;
}

// ============================================================================
// Descriptor
// ============================================================================

void Descriptor::to_bytes(uint8_t out[DESC_BYTES]) const {
  std::memset(out, 0, DESC_BYTES);
  put32(out + 0x00, uint32_t(opcode) | (uint32_t(profile & 3u) << 8) | (uint32_t(tag) << 16));
  put32(out + 0x04, (trailers ? 1u : 0u) | (restore_parity ? 2u : 0u) | (irq ? 4u : 0u) |
                        (check ? 8u : 0u) | (keep ? 16u : 0u) | (uint32_t(retry_limit & 0xFu) << 8));
  if (opcode == OP_LOAD_PROFILE) {
    put32(out + 0x08, edge_offset);
    put32(out + 0x0C, ptr_offset & 0x7FFFu);
    put40(out + 0x10, image_addr);
  } else {
    put32(out + 0x08, seg_size & 0x1FFFFu);
    put32(out + 0x0C, stride & 0xFFFFFFu);
    put40(out + 0x10, block_base);
  }
  put40(out + 0x18, erasure_addr);
  put40(out + 0x20, unrec_addr);
  put40(out + 0x28, scratch_base);
  put32(out + 0x30, scratch_slots);
  put32(out + 0x34, uint32_t(target_seq) | (uint32_t((state_in >> 32) & 0xFFu) << 16) |
                        (uint32_t((state_out >> 32) & 0xFFu) << 24));
  put32(out + 0x38, uint32_t(state_in));
  put32(out + 0x3C, uint32_t(state_out));
}

Descriptor Descriptor::from_bytes(const uint8_t in[DESC_BYTES]) {
  Descriptor d;
  uint32_t w0 = get32(in + 0x00);
  uint32_t w1 = get32(in + 0x04);
  d.opcode = uint8_t(w0);
  d.profile = uint8_t((w0 >> 8) & 3u);
  d.tag = uint16_t(w0 >> 16);
  d.trailers = (w1 & 1u) != 0;
  d.restore_parity = (w1 & 2u) != 0;
  d.irq = (w1 & 4u) != 0;
  d.check = (w1 & 8u) != 0;
  d.keep = (w1 & 16u) != 0;
  d.retry_limit = uint8_t((w1 >> 8) & 0xFu);
  d.seg_size = get32(in + 0x08) & 0x1FFFFu;
  d.edge_offset = uint16_t(get32(in + 0x08));
  d.stride = get32(in + 0x0C) & 0xFFFFFFu;
  d.ptr_offset = uint16_t(get32(in + 0x0C) & 0x7FFFu);
  d.block_base = get40(in + 0x10);
  d.image_addr = d.block_base;
  d.erasure_addr = get40(in + 0x18);
  d.unrec_addr = get40(in + 0x20);
  d.scratch_base = get40(in + 0x28);
  d.scratch_slots = uint16_t(get32(in + 0x30));
  uint32_t w13 = get32(in + 0x34);
  d.target_seq = uint16_t(w13);
  d.state_in = uint64_t(get32(in + 0x38)) | (uint64_t((w13 >> 16) & 0xFFu) << 32);
  d.state_out = uint64_t(get32(in + 0x3C)) | (uint64_t(w13 >> 24) << 32);
  return d;
}

bool descriptor_bad(const Descriptor& d) {
  if (d.opcode < OP_LOAD_PROFILE || d.opcode > OP_RESUME) return true;
  if (d.opcode == OP_LOAD_PROFILE) return (d.image_addr & 15u) != 0;
  if (d.opcode == OP_ABORT) return false;
  if (d.seg_size == 0 || d.seg_size > 65536 || (d.seg_size & 15u) != 0) return true;
  if ((d.stride & 15u) != 0 || d.stride < d.seg_size) return true;
  if (d.trailers && d.stride < d.seg_size + BEAT_BYTES) return true;
  if ((d.block_base & 15u) != 0 || (d.unrec_addr & 15u) != 0 || (d.scratch_base & 15u) != 0) {
    return true;
  }
  bool resume = d.opcode == OP_RESUME;
  if ((d.opcode == OP_DECODE || resume) && (d.erasure_addr & 15u) != 0) return true;
  if (d.opcode == OP_ENCODE && (d.check || d.keep)) return true;
  if (resume && d.check) return true;
  if (d.opcode == OP_DECODE && d.check && d.keep) return true;

  // State areas
  bool keep = d.keep && (d.opcode == OP_DECODE || resume);
  if (resume && (d.state_in & 15u) != 0) return true;
  if (keep && (d.state_out & 15u) != 0) return true;
  if ((resume || keep) && d.scratch_slots == 0) return true;
  return false;
}

// ============================================================================
// Record
// ============================================================================

void Record::to_bytes(uint8_t out[RECORD_BYTES]) const {
  std::memset(out, 0, RECORD_BYTES);
  put32(out + 0x00, uint32_t(sequence) | (uint32_t(tag) << 16));
  put32(out + 0x04, uint32_t(opcode) | (uint32_t(outcome) << 8) | (cap_erasures ? 1u << 16 : 0u) |
                        (cap_inact ? 1u << 17 : 0u) | (uint32_t(attempts) << 24));
  put32(out + 0x08, uint32_t(recovered) | (uint32_t(restored) << 16));
  put32(out + 0x0C, uint32_t(unrecovered) | (uint32_t(crc_failures) << 16));
  put32(out + 0x10, uint32_t(inactivations) | (uint32_t(rank) << 8) | (uint32_t(located) << 16) |
                        (uint32_t(new_pivots) << 24));
  put32(out + 0x14, cycles);
  put32(out + 0x18, uint32_t(residual) | (uint32_t(last_located) << 16));
  put32(out + 0x1C, (uint32_t(arrivals_used) & 0x7FFFu) | ((uint32_t(newly_determined) & 0x7FFFu) << 15) |
                        (kept ? 1u << 30 : 0u) | (phase ? 1u << 31 : 0u));
}

Record Record::from_bytes(const uint8_t in[RECORD_BYTES]) {
  Record r;
  uint32_t w0 = get32(in + 0x00);
  uint32_t w1 = get32(in + 0x04);
  uint32_t w2 = get32(in + 0x08);
  uint32_t w3 = get32(in + 0x0C);
  uint32_t w4 = get32(in + 0x10);
  r.sequence = uint16_t(w0);
  r.tag = uint16_t(w0 >> 16);
  r.opcode = uint8_t(w1);
  r.outcome = uint8_t(w1 >> 8);
  r.cap_erasures = (w1 >> 16) & 1u;
  r.cap_inact = (w1 >> 17) & 1u;
  r.attempts = uint8_t(w1 >> 24);
  r.recovered = uint16_t(w2);
  r.restored = uint16_t(w2 >> 16);
  r.unrecovered = uint16_t(w3);
  r.crc_failures = uint16_t(w3 >> 16);
  r.inactivations = uint8_t(w4);
  r.rank = uint8_t(w4 >> 8);
  r.located = uint8_t(w4 >> 16);
  r.new_pivots = uint8_t(w4 >> 24);
  r.cycles = get32(in + 0x14);
  r.residual = uint16_t(get32(in + 0x18));
  r.last_located = uint16_t(get32(in + 0x18) >> 16);
  uint32_t w7 = get32(in + 0x1C);
  r.arrivals_used = uint16_t(w7 & 0x7FFFu);
  r.newly_determined = uint16_t((w7 >> 15) & 0x7FFFu);
  r.kept = (w7 >> 30) & 1u;
  r.phase = (w7 >> 31) & 1u;
  return r;
}

std::string Record::compare(const Record& a, uint32_t ignore) const {
  std::ostringstream s;
  auto check = [&](uint32_t field, const char* name, uint64_t want, uint64_t got) {
    if ((ignore & field) || want == got || !s.str().empty()) return;
    s << name << ": expected " << want << ", got " << got;
  };
  check(F_SEQUENCE, "sequence", sequence, a.sequence);
  check(F_TAG, "tag", tag, a.tag);
  check(F_OPCODE, "opcode", opcode, a.opcode);
  if (!(ignore & F_OUTCOME) && outcome != a.outcome && s.str().empty()) {
    s << "outcome: expected " << outcome_name(outcome) << ", got " << outcome_name(a.outcome);
  }
  check(F_CAP_ERASURES, "cap_erasures", cap_erasures, a.cap_erasures);
  check(F_CAP_INACT, "cap_inact", cap_inact, a.cap_inact);
  check(F_ATTEMPTS, "attempts", attempts, a.attempts);
  check(F_RECOVERED, "recovered", recovered, a.recovered);
  check(F_RESTORED, "restored", restored, a.restored);
  check(F_UNRECOVERED, "unrecovered", unrecovered, a.unrecovered);
  check(F_CRC_FAILURES, "crc_failures", crc_failures, a.crc_failures);
  check(F_INACTIVATIONS, "inactivations", inactivations, a.inactivations);
  check(F_RANK, "rank", rank, a.rank);
  check(F_LOCATED, "located", located, a.located);
  check(F_LAST_LOCATED, "last_located", last_located, a.last_located);
  check(F_RESIDUAL, "residual", residual, a.residual);
  check(F_NEW_PIVOTS, "new_pivots", new_pivots, a.new_pivots);
  check(F_ARRIVALS_USED, "arrivals_used", arrivals_used, a.arrivals_used);
  check(F_NEWLY_DETERMINED, "newly_determined", newly_determined, a.newly_determined);
  check(F_KEPT, "kept", kept, a.kept);
  check(F_CYCLES, "cycles", cycles, a.cycles);
  check(F_PHASE, "phase", phase, a.phase);
  return s.str();
}

std::string Record::to_string() const {
  std::ostringstream s;
  s << "seq " << sequence << " tag " << tag << " " << opcode_name(opcode) << " "
    << outcome_name(outcome) << (cap_erasures ? " CAP_ERASURES" : "") << (cap_inact ? " CAP_INACT" : "")
    << " attempts " << unsigned(attempts) << " recovered " << recovered << " restored " << restored
    << " unrecovered " << unrecovered << " crc " << crc_failures << " inact "
    << unsigned(inactivations) << " rank " << unsigned(rank);
  if (located || residual || last_located) {
    s << " located " << unsigned(located) << " last " << last_located << " residual " << residual;
  }
  if (opcode == OP_RESUME) {
    s << " pivots " << unsigned(new_pivots) << " arrivals " << arrivals_used << " newly " << newly_determined;
  }
  if (kept) s << " KEPT";
  return s.str();
}

// ============================================================================
// CRC-32, most significant bit first
// ============================================================================

uint32_t crc32(const uint8_t* data, size_t length, uint32_t state) {
  static uint32_t table[256];
  static bool ready = false;
  if (!ready) {
    for (uint32_t i = 0; i < 256; i++) {
      uint32_t c = i << 24;
      for (int b = 0; b < 8; b++) c = (c & 0x80000000u) ? (c << 1) ^ CRC_POLY : (c << 1);
      table[i] = c;
    }
    ready = true;
  }
  for (size_t i = 0; i < length; i++) state = (state << 8) ^ table[(state >> 24) ^ data[i]];
  return state;
}

// ============================================================================
// GF(2^8)
// ============================================================================

namespace {

struct GfTables {
  uint8_t exp[512];
  uint8_t log[256];
  GfTables() {
    uint32_t x = 1;
    for (int i = 0; i < 255; i++) {
      exp[i] = uint8_t(x);
      log[x] = uint8_t(i);
      x <<= 1;
      if (x & 0x100u) x ^= 0x11Du;
    }
    for (int i = 255; i < 512; i++) exp[i] = exp[i - 255];
    log[0] = 0;
  }
};

const GfTables& gf() {
  static GfTables t;
  return t;
}

}  // namespace

uint8_t gf_mul(uint8_t a, uint8_t b) {
  if (a == 0 || b == 0) return 0;
  const GfTables& t = gf();
  return t.exp[t.log[a] + t.log[b]];
}

uint8_t gf_inv(uint8_t a) {
  if (a == 0) throw std::runtime_error("gf_inv of zero");
  const GfTables& t = gf();
  return t.exp[255 - t.log[a]];
}

uint8_t gf_pow(uint8_t a, uint32_t e) {
  if (e == 0) return 1;
  if (a == 0) return 0;
  const GfTables& t = gf();
  return t.exp[(uint64_t(t.log[a]) * e) % 255u];
}

// ============================================================================
// Memory views
// ============================================================================

void MemView::read_block(uint64_t addr, uint8_t* dst, size_t length) const {
  for (size_t i = 0; i < length; i++) dst[i] = read(addr + i);
}

uint8_t SparseMemory::read(uint64_t addr) const {
  auto it = pages_.find(addr / PAGE);
  return it == pages_.end() ? fill_ : (*it->second)[addr % PAGE];
}

void SparseMemory::read_block(uint64_t addr, uint8_t* dst, size_t length) const {
  while (length > 0) {
    uint64_t offset = addr % PAGE;
    size_t part = std::min<size_t>(length, PAGE - offset);
    auto it = pages_.find(addr / PAGE);
    if (it == pages_.end()) {
      std::memset(dst, fill_, part);
    } else {
      std::memcpy(dst, it->second->data() + offset, part);
    }
    addr += part;
    dst += part;
    length -= part;
  }
}

void SparseMemory::write(uint64_t addr, uint8_t value) { write_block(addr, &value, 1); }

void SparseMemory::write_block(uint64_t addr, const uint8_t* src, size_t length) {
  while (length > 0) {
    uint64_t offset = addr % PAGE;
    size_t part = std::min<size_t>(length, PAGE - offset);
    auto& page = pages_[addr / PAGE];
    if (!page) {
      page.reset(new std::array<uint8_t, PAGE>);
      page->fill(fill_);
    }
    std::memcpy(page->data() + offset, src, part);
    addr += part;
    src += part;
    length -= part;
  }
}

// ============================================================================
// Codes
// ============================================================================

uint32_t Code::edges() const {
  if (kind != KIND_BINARY) return 0;
  uint32_t e = 0;
  for (const auto& c : cols) e += uint32_t(c.size());
  return e;
}

uint32_t Code::edge_words() const {
  return kind == KIND_RS ? (n - k) * ((n + 1) / 2) : edges();
}

uint32_t Code::ptr_words() const { return kind == KIND_BINARY ? n + m + 2 : 0; }

void Code::build_rows() {
  rows.assign(m, {});
  for (uint32_t v = 0; v < n; v++) {
    for (uint16_t c : cols[v]) rows.at(c).push_back(uint16_t(v));
  }
}

void Code::build_cols() {
  cols.assign(n, {});
  for (uint32_t c = 0; c < m; c++) {
    for (uint16_t v : rows[c]) cols.at(v).push_back(uint16_t(c));
  }
}

namespace {

uint32_t align16(uint32_t x) { return (x + 15u) & ~15u; }

}  // namespace

std::vector<uint8_t> Code::image() const {
  std::vector<uint8_t> img(IMAGE_HDR_BYTES, 0);
  put32(&img[0x00], kind);
  put32(&img[0x04], (n & 0xFFFFu) | (k << 16));
  put32(&img[0x08], m & 0xFFFFu);
  if (kind == KIND_RS) {
    uint32_t row_bytes = align16(n);
    img.resize(IMAGE_HDR_BYTES + (n - k) * row_bytes, 0);
    for (uint32_t i = 0; i < n - k; i++) {
      std::copy(h[i].begin(), h[i].end(), img.begin() + IMAGE_HDR_BYTES + i * row_bytes);
    }
    return img;
  }
  uint32_t e = edges();
  put32(&img[0x0C], e);
  auto section = [&](size_t bytes) {
    size_t at = img.size();
    img.resize(at + align16(uint32_t(bytes)), 0);
    return at;
  };
  size_t at = section(4 * (n + 1));
  uint32_t ptr = 0;
  for (uint32_t v = 0; v <= n; v++) {
    put32(&img[at + 4 * v], ptr);
    if (v < n) ptr += uint32_t(cols[v].size());
  }
  at = section(2 * e);
  for (uint32_t v = 0, i = 0; v < n; v++) {
    for (uint16_t c : cols[v]) {
      img[at + 2 * i] = uint8_t(c);
      img[at + 2 * i + 1] = uint8_t(c >> 8);
      i++;
    }
  }
  at = section(4 * (m + 1));
  ptr = 0;
  for (uint32_t c = 0; c <= m; c++) {
    put32(&img[at + 4 * c], ptr);
    if (c < m) ptr += uint32_t(rows[c].size());
  }
  at = section(2 * e);
  for (uint32_t c = 0, i = 0; c < m; c++) {
    for (uint16_t v : rows[c]) {
      img[at + 2 * i] = uint8_t(v);
      img[at + 2 * i + 1] = uint8_t(v >> 8);
      i++;
    }
  }
  return img;
}

Code Code::load(const std::string& path) {
  std::ifstream in(path);
  if (!in) throw std::runtime_error("cannot open " + path);
  Code code;
  std::string line;
  uint32_t line_no = 0;
  auto fail = [&](const std::string& why) {
    throw std::runtime_error(path + ":" + std::to_string(line_no) + ": " + why);
  };
  bool header = false;
  while (std::getline(in, line)) {
    line_no++;
    if (line.empty() || line[0] == '#') continue;
    std::istringstream s(line);
    std::string word;
    s >> word;
    if (word == "code") {
      std::string kind, key;
      uint32_t value;
      s >> kind;
      if (kind == "binary") {
        code.kind = KIND_BINARY;
      } else if (kind == "rs") {
        code.kind = KIND_RS;
      } else {
        fail("unknown code kind " + kind);
      }
      while (s >> key >> value) {
        if (key == "n") {
          code.n = value;
        } else if (key == "k") {
          code.k = value;
        } else if (key == "m") {
          code.m = value;
        } else {
          fail("unknown key " + key);
        }
      }
      if (code.kind == KIND_RS) code.m = code.n - code.k;
      if (code.n == 0 || code.k == 0 || code.k >= code.n || code.m == 0) fail("bad shape");
      header = true;
    } else if (word == "col" && header && code.kind == KIND_BINARY) {
      uint32_t v, c;
      if (!(s >> v) || v != code.cols.size() || v >= code.n) fail("column out of order");
      code.cols.emplace_back();
      while (s >> c) {
        if (c >= code.m) fail("check index out of range");
        code.cols.back().push_back(uint16_t(c));
      }
    } else if (word == "row" && header && code.kind == KIND_RS) {
      uint32_t i;
      std::string hex;
      if (!(s >> i) || i != code.h.size() || i >= code.m) fail("row out of order");
      code.h.emplace_back();
      while (s >> hex) code.h.back().push_back(uint8_t(std::stoul(hex, nullptr, 16)));
      if (code.h.back().size() != code.n) fail("row length");
    } else {
      fail("unexpected line");
    }
  }
  if (!header) fail("no code line");
  if (code.kind == KIND_BINARY) {
    if (code.cols.size() != code.n) fail("missing columns");
    code.build_rows();
  } else if (code.h.size() != code.m) {
    fail("missing rows");
  }
  return code;
}

// ============================================================================
// Profile image checks
// ============================================================================

ImageResult parse_image(const MemView& mem, uint64_t addr, uint32_t edge_offset,
                        uint32_t ptr_offset, const std::vector<Range>& reserved_edge,
                        const std::vector<Range>& reserved_ptr) {
  ImageResult r;
  uint8_t hdr[IMAGE_HDR_BYTES];
  mem.read_block(addr, hdr, IMAGE_HDR_BYTES);
  r.read_range = {addr, IMAGE_HDR_BYTES};
  uint32_t kind = get32(hdr) & 0xFFu;
  uint32_t n = get32(hdr + 4) & 0xFFFFu;
  uint32_t k = get32(hdr + 4) >> 16;
  uint32_t m = get32(hdr + 8) & 0xFFFFu;
  uint32_t e = get32(hdr + 12) & 0x1FFFFu;
  auto reject = [&](const std::string& why) {
    r.outcome = OUT_PROFILE_INVALID;
    r.why = why;
    return r;
  };

  // Header fields
  if (kind != KIND_BINARY && kind != KIND_RS) return reject("kind");
  if (kind == KIND_BINARY) {
    if (n < 32 || n > SEG_MAX) return reject("n");
    if (k == 0 || k >= n) return reject("k");
    if (m < 1 || m > CHK_MAX) return reject("m");
    if (e == 0 || e > EDGE_POOL) return reject("E");
    r.edge_range = {edge_offset, e};
    r.ptr_range = {ptr_offset, uint64_t(n) + m + 2};
  } else {
    if (n > RS_N_MAX) return reject("n");
    if (k == 0 || k >= n || n - k > RS_PARITY_MAX) return reject("n - k");
    if (m != n - k) return reject("m");
    r.edge_range = {edge_offset, uint64_t(n - k) * ((n + 1) / 2)};
    r.ptr_range = {ptr_offset, 0};
  }

  // Pools and reservations
  if (r.edge_range.end() > EDGE_POOL || r.ptr_range.end() > PTR_POOL) return reject("pool bounds");
  if (any_overlap(reserved_edge, r.edge_range) || any_overlap(reserved_ptr, r.ptr_range)) {
    r.outcome = OUT_POOL_CONFLICT;
    r.why = "reserved range";
    return r;
  }

  Code& code = r.code;
  code.kind = uint8_t(kind);
  code.n = n;
  code.k = k;
  code.m = m;
  if (kind == KIND_RS) {
    uint32_t row_bytes = align16(n);
    r.read_range.size = IMAGE_HDR_BYTES + uint64_t(m) * row_bytes;
    code.h.assign(m, std::vector<uint8_t>(n));
    for (uint32_t i = 0; i < m; i++) {
      mem.read_block(addr + IMAGE_HDR_BYTES + uint64_t(i) * row_bytes, code.h[i].data(), n);
    }
    r.outcome = OUT_COMPLETE;
    return r;
  }

  // Binary body
  uint64_t colptr_at = addr + IMAGE_HDR_BYTES;
  uint64_t colent_at = colptr_at + align16(4 * (n + 1));
  uint64_t rowptr_at = colent_at + align16(2 * e);
  uint64_t rowent_at = rowptr_at + align16(4 * (m + 1));
  r.read_range.size = rowent_at + align16(2 * e) - addr;
  auto word = [&](uint64_t at) {
    uint8_t b[4];
    mem.read_block(at, b, 4);
    return get32(b);
  };
  auto half = [&](uint64_t at) { return uint32_t(mem.read(at)) | (uint32_t(mem.read(at + 1)) << 8); };
  std::vector<uint32_t> colptr(n + 1), rowptr(m + 1);
  for (uint32_t v = 0; v <= n; v++) colptr[v] = word(colptr_at + 4 * v) & 0x1FFFFu;
  for (uint32_t c = 0; c <= m; c++) rowptr[c] = word(rowptr_at + 4 * c) & 0x1FFFFu;
  auto pointers_bad = [&](const std::vector<uint32_t>& p) {
    if (p.front() != 0 || p.back() != e) return true;
    for (size_t i = 1; i < p.size(); i++) {
      if (p[i] < p[i - 1]) return true;
    }
    return false;
  };
  if (pointers_bad(colptr) || pointers_bad(rowptr)) return reject("pointers");
  code.cols.assign(n, {});
  code.rows.assign(m, {});
  uint32_t s1_col = 0, s2_col = 0, s1_row = 0, s2_row = 0;
  for (uint32_t v = 0; v < n; v++) {
    for (uint32_t i = colptr[v]; i < colptr[v + 1]; i++) {
      uint32_t c = half(colent_at + 2 * uint64_t(i));
      if (c >= m) return reject("column entry");
      code.cols[v].push_back(uint16_t(c));
      s1_col += v * 65536u + c;
      s2_col += (v + 1) * (c + 1);
    }
  }
  for (uint32_t c = 0; c < m; c++) {
    for (uint32_t i = rowptr[c]; i < rowptr[c + 1]; i++) {
      uint32_t v = half(rowent_at + 2 * uint64_t(i));
      if (v >= n) return reject("row entry");
      code.rows[c].push_back(uint16_t(v));
      s1_row += v * 65536u + c;
      s2_row += (v + 1) * (c + 1);
    }
  }
  if (s1_col != s1_row || s2_col != s2_row) return reject("orders disagree");
  r.outcome = OUT_COMPLETE;
  return r;
}

}  // namespace pen
