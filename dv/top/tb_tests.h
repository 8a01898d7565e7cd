// ============================================================================
// tb_tests.h : test registry of the top-level testbench
// ============================================================================

#ifndef TB_TESTS_H
#define TB_TESTS_H

#include <functional>
#include <map>
#include <deque>
#include <string>

#include "tb_host.h"

namespace tb {

struct TestArgs {
  uint64_t seed = 1;
  std::map<std::string, std::string> plusargs;
  long get(const std::string& key, long fallback) const;
};

using TestFn = std::function<void(Env&, Host&, const TestArgs&)>;

std::map<std::string, TestFn>& test_registry();

struct TestRegistrar {
  TestRegistrar(const char* name, TestFn fn) { test_registry()[name] = std::move(fn); }
};

#define TB_TEST(name)                                                  \
  static void test_##name(Env& env, Host& host, const TestArgs& args); \
  static TestRegistrar registrar_##name(#name, test_##name);           \
  static void test_##name(Env& env, Host& host, const TestArgs& args)

// Shared setup
void bring_up(Host& host, uint32_t sq_bits = 6, uint32_t cq_bits = 6, uint64_t cq_base = 0x200000);
void noisy_memory(Env& env);
std::vector<uint8_t> peelable_erasures(const pen::Code& code, uint32_t count, Rng& rng);
void wait_until(Env& env, Host& host, const std::function<bool()>& done, uint64_t max_cycles,
                const std::string& what);

// Outcome of one measured pattern, one PATTERN line each
void print_pattern(const std::string& label, uint32_t index, const Block& block, const Job& job);

// Blocks live as long as the test
struct Blocks {
  std::deque<Block> list;
  Block& add(Host& host, const pen::Code& code, uint32_t T, uint32_t stride, bool trailers,
             const std::vector<uint8_t>& erased) {
    list.emplace_back();
    Block& block = list.back();
    block.code = &code;
    block.T = T;
    block.stride = stride;
    block.trailers = trailers;
    block.erased = erased;
    block.base = host.alloc.take(static_cast<uint64_t>(code.n) * stride + 4096);
    make_block(block, host.env.axi.memory, host.env.rng);
    return block;
  }
};

Job& decode(Host& host, uint32_t slot, const Block& block, bool restore = false, int slots = -1,
            bool doorbell = true);
Job& encode(Host& host, uint32_t slot, const Block& block, bool doorbell = true);
std::vector<uint8_t> parity_erased(const pen::Code& code);
const pen::Code& small_ldpc();
const pen::Code& small_ira();
void expect_outcome(const Job& job, uint8_t outcome);
void stop_expected(Job& job, uint8_t outcome);
uint32_t read_received(const Job& job, const Block& block, Rng& rng);

// SRAM bit flips, for builds with the flip registry of dv/models
std::vector<int> arrays_of(const std::string& unit);
void flip_all(const std::vector<int>& arrays, int words, int bits, Rng& rng);
std::string& cases_dir();

// Invariant 2 from memory: written segments hold the codeword, the others
// are unchanged, and the unrecovered bitmap lists exactly the rest
std::vector<uint8_t> block_image(Env& env, const Block& block);
std::vector<uint32_t> expected_written(const Block& block, const pen::Descriptor& desc,
                                       const std::vector<uint8_t>& erased);
void check_recovered_set(Env& env, const Job& job, const Block& block, const std::vector<uint8_t>& before,
                         bool unknown = false);

// RS reads: each beat at most once an attempt, needed segments whole
void check_rs_reads(Env& env, const Job& job, const Block& block, uint32_t attempts = 1);
const pen::Code& case_code(const std::string& name);

}  // namespace tb

#endif  // TB_TESTS_H
