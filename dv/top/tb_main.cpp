// ============================================================================
// tb_main.cpp : test selection and run of the top-level testbench
// ============================================================================

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "tb_tests.h"

using namespace tb;

long TestArgs::get(const std::string& key, long fallback) const {
  auto it = plusargs.find(key);
  return it == plusargs.end() ? fallback : std::strtol(it->second.c_str(), nullptr, 0);
}

std::map<std::string, TestFn>& tb::test_registry() {
  static std::map<std::string, TestFn> registry;
  return registry;
}

int main(int argc, char** argv) {
  TestArgs args;
  std::string name;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+verilator", 0) == 0 || arg[0] != '+') continue;
    size_t eq = arg.find('=');
    std::string key = arg.substr(1, eq == std::string::npos ? std::string::npos : eq - 1);
    std::string value = eq == std::string::npos ? "1" : arg.substr(eq + 1);
    args.plusargs[key] = value;
  }
  if (args.plusargs.count("list")) {
    for (const auto& entry : test_registry()) std::printf("%s\n", entry.first.c_str());
    return 0;
  }
  name = args.plusargs.count("test") ? args.plusargs["test"] : "";
  args.seed = static_cast<uint64_t>(args.get("seed", 1));
  if (args.plusargs.count("cases")) cases_dir() = args.plusargs["cases"];
  auto it = test_registry().find(name);
  if (it == test_registry().end()) {
    std::printf("FAIL %s seed=%llu: no such test\n", name.c_str(),
                static_cast<unsigned long long>(args.seed));
    return 2;
  }

  std::string aborted;
  uint64_t cycles = 0;
  {
    Env env(args.seed, argc, argv);
    Host host(env);
    env.watchdog = static_cast<uint64_t>(args.get("watchdog", 50000000));
    try {
      env.reset(4 + env.rng.below(8));
      host.after_reset();
      it->second(env, host, args);
    } catch (const TestAbort& error) {
      aborted = error.what();
    } catch (const std::exception& error) {
      aborted = std::string("exception: ") + error.what();
    }
    cycles = env.cycle;
  }
  if (!aborted.empty()) checker().fail(aborted);
  bool pass = checker().failures() == 0;
  std::printf("%s %s seed=%llu cycles=%llu failures=%d\n", pass ? "PASS" : "FAIL", name.c_str(),
              static_cast<unsigned long long>(args.seed), static_cast<unsigned long long>(cycles),
              checker().failures());
  return pass ? 0 : 1;
}
