// csl_tb --test NAME [--seed N] [--threads N] [--cycles N]
#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>

#include "csl_tb.h"

namespace csl_tb {

std::vector<TestInfo> &tests() {
  static std::vector<TestInfo> list;
  return list;
}

}  // namespace csl_tb

namespace {

void usage() {
  std::printf("usage: csl_tb --test NAME [--seed N] [--threads N] [--cycles N] [--verbose] [+plusarg ...]\n");
  std::printf("       csl_tb --list\n");
}

}  // namespace

int main(int argc, char **argv) {
  csl_tb::Options options;
  bool list = false;

  for (int n = 1; n < argc; ++n) {
    const char *arg = argv[n];
    auto value = [&]() -> const char * {
      if (n + 1 >= argc) {
        usage();
        std::exit(2);
      }
      return argv[++n];
    };
    if (!std::strcmp(arg, "--test")) {
      options.test = value();
    } else if (!std::strcmp(arg, "--seed")) {
      options.seed = std::strtoull(value(), nullptr, 0);
    } else if (!std::strcmp(arg, "--threads")) {
      options.threads = std::atoi(value());
    } else if (!std::strcmp(arg, "--cycles")) {
      options.cycles = std::strtoull(value(), nullptr, 0);
    } else if (!std::strcmp(arg, "--verbose")) {
      options.verbose = true;
    } else if (!std::strcmp(arg, "--list")) {
      list = true;
    } else if (arg[0] == '+') {
      options.plusargs.emplace_back(arg);
    } else {
      std::printf("unknown argument %s\n", arg);
      usage();
      return 2;
    }
  }

  if (list) {
    for (const auto &test : csl_tb::tests()) std::printf("%s\n", test.name);
    return 0;
  }

  const csl_tb::TestInfo *chosen = nullptr;
  for (const auto &test : csl_tb::tests()) {
    if (options.test == test.name) chosen = &test;
  }
  if (!chosen) {
    std::printf("FAIL %s: no such test\n", options.test.c_str());
    usage();
    return 2;
  }

  const auto began = std::chrono::steady_clock::now();
  std::unique_ptr<csl_tb::Harness> built;
  try {
    built.reset(new csl_tb::Harness(options));
  } catch (const csl_tb::TestAbort &abort) {
    std::printf("FAIL %s: %s\n", chosen->name, abort.why.c_str());
    return 1;
  }
  csl_tb::Harness &harness = *built;
  harness.budget = options.cycles ? options.cycles : chosen->budget;
  std::string aborted;

  try {
    chosen->fn(harness);
  } catch (const csl_tb::TestAbort &abort) {
    aborted = abort.why;
  }

  std::printf("stats: %llu register reads compared; dump ring %llu records, %llu missing, DROP_COUNT %u; "
              "measurement ring %llu records, %llu missing, DROP_COUNT %u; %llu bursts, at most %d outstanding\n",
              static_cast<unsigned long long>(harness.reads_checked),
              static_cast<unsigned long long>(harness.dump.records), static_cast<unsigned long long>(harness.dump.gaps),
              harness.dump.drop_count, static_cast<unsigned long long>(harness.meas.records),
              static_cast<unsigned long long>(harness.meas.gaps), harness.meas.drop_count,
              static_cast<unsigned long long>(harness.mem.bursts), harness.mem.max_outstanding_seen);
  for (const auto &arg : options.plusargs) {
    if (arg.rfind("+coverage=", 0) == 0) harness.write_coverage(arg.substr(10));
  }
  if (const char *path = std::getenv("CSL_COVERAGE_FILE")) harness.write_coverage(path);
  const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - began).count();
  const bool pass = aborted.empty() && harness.errors() == 0;
  std::printf("%s %s seed %llu: %llu cycles, %llu samples, %.1f s, %d errors%s%s\n", pass ? "PASS" : "FAIL",
              chosen->name, static_cast<unsigned long long>(options.seed),
              static_cast<unsigned long long>(harness.cycle()), static_cast<unsigned long long>(harness.samples()),
              seconds, harness.errors(), aborted.empty() ? "" : ", stopped: ", aborted.c_str());
  return pass ? 0 : 1;
}
