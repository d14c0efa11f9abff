#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <string>

#include "bench.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);

  // the match is returned in a buffer that the next call overwrites
  std::string name = context->commandArgsPlusMatch("test=");
  name = name.empty() ? "" : name.substr(6);
  std::string seed_arg = context->commandArgsPlusMatch("seed=");
  uint64_t seed = seed_arg.empty() ? 1 : std::strtoull(seed_arg.c_str() + 6, nullptr, 0);

  if (name.empty() || name == "list") {
    for (auto &entry : bc::test_table()) std::printf("%s\n", entry.name);
    return name.empty() ? 2 : 0;
  }

  const bc::TestEntry *entry = nullptr;
  for (auto &candidate : bc::test_table())
    if (name == candidate.name) entry = &candidate;
  if (!entry) {
    std::fprintf(stderr, "unknown test %s\n", name.c_str());
    return 2;
  }

  std::printf("test %s seed %llu\n", name.c_str(), (unsigned long long)seed);
  bc::Bench bench(context.get(), seed, entry->cycle_limit);
  bench.trace = std::string(context->commandArgsPlusMatch("trace")) == "+trace";
  int status = 0;
  try {
    entry->body(bench);
  } catch (const bc::Hang &hang) {
    bench.check(false, "%s at cycle %llu", hang.what(), (unsigned long long)bench.cycle);
  }
  if (context->gotError()) bench.check(false, "simulation error (assertion or $error)");
  status = bench.finish();
#if VM_COVERAGE
  context->coveragep()->write(("coverage_" + name + "_" + std::to_string(seed) + ".dat").c_str());
#endif
  std::printf("%s %s\n", status ? "FAILED" : "PASSED", name.c_str());
  return status;
}
