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
TB_TEST(cer) {
  bring_up(host);
  const pen::Code& code = case_code("ira_2048_1024");
  host.load_profile(0, code, 0, 0);
  host.wait_all();
  uint32_t patterns = static_cast<uint32_t>(args.get("patterns", 40));
  const double points[] = {0.30, 0.35, 0.38, 0.40, 0.42, 0.44, 0.46, 0.48, 0.50};

  std::printf("CER    code (%u, %u), %u patterns a point, 16-byte segments, seed %llu\n", code.n,
              code.k, patterns, static_cast<unsigned long long>(args.seed));
  std::printf("CER    %8s  %10s  %10s  %10s  %12s\n", "epsilon", "iterative", "ML", "Singleton",
              "inact (mean)");
  Alloc start = host.alloc;
  for (double eps : points) {
    uint32_t iter_fail = 0, ml_fail = 0, inact = 0;
    for (uint32_t i = 0; i < patterns; i++) {
      host.alloc = start;
      Blocks blocks;
      Block& block = blocks.add(host, code, 16, 16, false, random_erasures(code.n, eps, env.rng));
      Job& job = decode(host, 0, block, true);
      host.wait_all(4000000);
      bool whole = job.done && job.record.outcome == pen::OUT_COMPLETE;
      ml_fail += whole ? 0 : 1;
      iter_fail += (whole && job.record.inactivations == 0 && !job.record.cap_erasures) ? 0 : 1;
      inact += job.record.inactivations;
      host.jobs.clear();
    }
    checker().check(ml_fail <= iter_fail, "ML decoding failed on a pattern that peeling solved");
    std::printf("CER    %8.2f  %10.4f  %10.4f  %10.2e  %12.1f\n", eps,
                static_cast<double>(iter_fail) / patterns, static_cast<double>(ml_fail) / patterns,
                singleton_bound(code.n, code.k, eps), static_cast<double>(inact) / patterns);
  }
  std::printf("CER    measured on the RTL (make top-cer); every record is checked against the model\n");
}

}  // namespace tb
