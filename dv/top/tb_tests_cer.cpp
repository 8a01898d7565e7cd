// ============================================================================
// tb_tests_cer.cpp : codeword error rate of the RTL
// ============================================================================

#include <cmath>
#include <cstdio>

#include "tb_tests.h"

namespace tb {

namespace {

// Probability that more than n - k of n segments are erased
double singleton_bound(uint32_t n, uint32_t k, double p) {
  double sum = 0.0;
  for (uint32_t e = n - k + 1; e <= n; e++) {
    double log_term = std::lgamma(n + 1.0) - std::lgamma(e + 1.0) - std::lgamma(n - e + 1.0) +
                      e * std::log(p) + (n - e) * std::log1p(-p);
    sum += std::exp(log_term);
  }
  return sum;
}

}  // namespace

// Each pattern is decoded with RESTORE_PARITY, so a COMPLETE record means that
// every erased segment was written. Peeling alone left a segment undetermined
// when the record reports an inactivation, CAP_ERASURES or an incomplete job.
// +pattern_first=N makes the run a shard of patterns N to N + patterns - 1 of
// every point, which prints SHARD lines for dv/top/sum_shards.py to sum.
TB_TEST(cer) {
  bring_up(host);
  const pen::Code& code = case_code("ira_2048_1024");
  host.load_profile(0, code, 0, 0);
  host.wait_all();
  bool shard = args.plusargs.count("pattern_first") != 0;
  uint32_t first = static_cast<uint32_t>(args.get("pattern_first", 0));
  uint32_t patterns = static_cast<uint32_t>(args.get("patterns", 40));
  const double points[] = {0.30, 0.35, 0.38, 0.40, 0.42, 0.44, 0.46, 0.48, 0.50};
  const uint32_t point_count = sizeof points / sizeof points[0];

  if (!shard) {
    std::printf("CER    code (%u, %u), %u patterns a point, 16-byte segments, seed %llu\n", code.n, code.k,
                patterns, static_cast<unsigned long long>(args.seed));
    std::printf("CER    %8s  %10s  %10s  %10s  %12s\n", "epsilon", "iterative", "ML", "Singleton",
                "inact (mean)");
  }
  Alloc start = host.alloc;
  for (uint32_t point = 0; point < point_count; point++) {
    double eps = points[point];
    char label[16];
    std::snprintf(label, sizeof label, "cer_%.2f", eps);
    uint32_t iter_fail = 0, ml_fail = 0, inact = 0;
    for (uint32_t i = first; i < first + patterns; i++) {
      host.alloc = start;
      env.rng = Rng(pattern_seed(args.seed, 1 + point, i));
      Blocks blocks;
      Block& block = blocks.add(host, code, 16, 16, false, random_erasures(code.n, eps, env.rng));
      Job& job = decode(host, 0, block, true);
      host.wait_all(4000000);
      print_pattern(label, i, block, job);
      bool whole = job.done && job.record.outcome == pen::OUT_COMPLETE;
      ml_fail += whole ? 0 : 1;
      iter_fail += (whole && job.record.inactivations == 0 && !job.record.cap_erasures) ? 0 : 1;
      inact += job.record.inactivations;
      host.jobs.clear();
    }
    if (shard) {
      std::printf("SHARD %s code=%u,%u first=%u patterns=%u iterative_failed=%u ml_failed=%u inactivations=%u "
                  "singleton=%.4e\n",
                  label, code.n, code.k, first, patterns, iter_fail, ml_fail, inact,
                  singleton_bound(code.n, code.k, eps));
      continue;
    }
    std::printf("CER    %8.2f  %10.4f  %10.4f  %10.2e  %12.1f\n", eps, static_cast<double>(iter_fail) / patterns,
                static_cast<double>(ml_fail) / patterns, singleton_bound(code.n, code.k, eps),
                static_cast<double>(inact) / patterns);
  }
  if (!shard) std::printf("CER    measured on the RTL (make top-cer); every record is checked against the model\n");
}

}  // namespace tb
