// ============================================================================
// pen_model_cer.cpp : codeword error rate against erasure probability
// ============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>
#include <vector>

#include "pen_model.h"

using namespace pen;

namespace {

// P(more than n - k of n segments erased), the bound of an MDS code
double singleton(uint32_t n, uint32_t k, double p) {
  double sum = 0.0;
  for (uint32_t e = n - k + 1; e <= n; e++) {
    double log_term = std::lgamma(n + 1.0) - std::lgamma(e + 1.0) - std::lgamma(n - e + 1.0) +
                      e * std::log(p) + (n - e) * std::log1p(-p);
    sum += std::exp(log_term);
  }
  return sum;
}

bool all_determined(const std::vector<uint8_t>& state) {
  for (uint8_t s : state) {
    if (s == VS_UNKNOWN) return false;
  }
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc < 2) {
    std::fprintf(stderr, "usage: %s CODE_FILE [TRIALS] [SEED]\n", argv[0]);
    return 2;
  }
  Code code = Code::load(argv[1]);
  int trials = argc > 2 ? std::atoi(argv[2]) : 300;
  uint32_t seed = argc > 3 ? uint32_t(std::atoi(argv[3])) : 1;
  if (code.kind != KIND_BINARY || trials <= 0) {
    std::fprintf(stderr, "need a binary code and a positive trial count\n");
    return 2;
  }

  std::printf("Code (%u, %u), %u edges, %d trials a point, seed %u\n", code.n, code.k, code.edges(),
              trials, seed);
  std::printf("A codeword error is an erased segment left undetermined.\n\n");
  std::printf("%8s  %10s  %10s  %10s  %10s  %12s\n", "epsilon", "iterative", "ML", "engine",
              "Singleton", "inact (mean)");

  const double points[] = {0.30, 0.35, 0.38, 0.40, 0.42, 0.44, 0.46, 0.48, 0.50};
  int inconsistent = 0;
  for (double eps : points) {
    std::mt19937_64 rng(seed * 1000003ull + uint64_t(eps * 1000));
    std::bernoulli_distribution coin(eps);
    int iter_fail = 0, ml_fail = 0, engine_fail = 0;
    double inact = 0;
    for (int t = 0; t < trials; t++) {
      std::vector<uint8_t> erased(code.n);
      for (auto& x : erased) x = coin(rng) ? 1 : 0;
      BinaryStructure s = binary_structure(code, erased);
      iter_fail += all_determined(s.iter_state) ? 0 : 1;
      ml_fail += all_determined(s.ml_state) ? 0 : 1;
      engine_fail += all_determined(s.state) ? 0 : 1;
      inact += s.inactivations;
      inconsistent += s.consistent ? 0 : 1;
    }
    std::printf("%8.2f  %10.4f  %10.4f  %10.4f  %10.2e  %12.1f\n", eps, double(iter_fail) / trials,
                double(ml_fail) / trials, double(engine_fail) / trials,
                singleton(code.n, code.k, eps), inact / trials);
  }
  std::printf("\nThe engine column applies the capacity of 4,096 erasures and 128 inactivations.\n");

  // CHECK decoding: residual checks and single errors that are seen and located
  int check_trials = std::max(1, trials / 15);
  std::printf("\nCHECK decoding, %d trials a point, fractions of the received segments.\n\n", check_trials);
  std::printf("%8s  %14s  %10s  %10s\n", "epsilon", "residual (mean)", "seen", "located");
  for (double eps : points) {
    std::mt19937_64 rng(seed * 7919ull + uint64_t(eps * 1000));
    std::bernoulli_distribution coin(eps);
    double residual = 0, seen = 0, located = 0, received = 0;
    for (int t = 0; t < check_trials; t++) {
      std::vector<uint8_t> erased(code.n);
      for (auto& x : erased) x = coin(rng) ? 1 : 0;
      ResidualInfo res = residual_info(code, erased);
      residual += res.count;
      for (uint32_t j = 0; j < code.n; j++) {
        if (erased[j]) continue;
        received += 1;
        seen += res.detectable[j];
        located += res.locatable[j];
      }
    }
    std::printf("%8.2f  %14.1f  %10.4f  %10.4f\n", eps, residual / check_trials, seen / received,
                located / received);
  }
  if (inconsistent) {
    std::printf("FAIL %d trials where inactivation and rank disagree\n", inconsistent);
    return 1;
  }
  return 0;
}
