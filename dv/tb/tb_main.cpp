// Top-level testbench entry: runs one named test on a fresh harness
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <sys/resource.h>

#include "testenv.h"
#include "verilated.h"

namespace {

double cpu_seconds() {
    rusage usage{};
    getrusage(RUSAGE_SELF, &usage);
    return usage.ru_utime.tv_sec + usage.ru_stime.tv_sec +
           1e-6 * (usage.ru_utime.tv_usec + usage.ru_stime.tv_usec);
}

void print_profile(const std::string& name, const TestEnv& env) {
    std::printf("PROFILE %s cycles %llu cpu %.1f\n", name.c_str(),
                static_cast<unsigned long long>(env.h.cycle), cpu_seconds());
}

}  // namespace

int main(int argc, char** argv) {
    Verilated::commandArgs(argc, argv);
    std::string test, coef = "dv/tests/cases/comp_coefficients.txt";
    std::string build = kRails == 1 ? "small" : "large";
    uint32_t seed = 1;
    bool list = false;
    std::string trace, coverage;
    double start_load = -1.0;
    for (int k = 1; k < argc; ++k) {
        if (!std::strcmp(argv[k], "--test") && k + 1 < argc) test = argv[++k];
        else if (!std::strcmp(argv[k], "--seed") && k + 1 < argc) seed = static_cast<uint32_t>(std::strtoul(argv[++k], nullptr, 0));
        else if (!std::strcmp(argv[k], "--coef") && k + 1 < argc) coef = argv[++k];
        else if (!std::strcmp(argv[k], "--list")) list = true;
        else if (!std::strcmp(argv[k], "--start-load") && k + 1 < argc) start_load = std::atof(argv[++k]);
        else if (!std::strcmp(argv[k], "--trace") && k + 1 < argc) trace = argv[++k];
        else if (!std::strcmp(argv[k], "--coverage") && k + 1 < argc) coverage = argv[++k];
    }
    if (list) {
        for (const auto& entry : test_registry()) std::printf("top_%s.%s\n", build.c_str(), entry.first.c_str());
        return 0;
    }
    auto it = test_registry().find(test);
    std::string name = "top_" + build + "." + test;
    if (it == test_registry().end()) {
        std::printf("RESULT %s FAIL no such test\n", name.c_str());
        return 1;
    }
    std::printf("TEST %s seed %u\n", name.c_str(), seed);
    TestEnv env(build, seed, coef);
    env.prefix = "top_" + build + ".";
    env.h.coverage_file = coverage;
    if (!trace.empty()) env.h.trace = std::fopen(trace.c_str(), "w");
    if (start_load >= 0.0) env.start_load = start_load;
    bool have_coef = false;
    for (int r = 0; r < kRails; ++r) have_coef = have_coef || env.coef[r].kd != 0;
    if (!have_coef) {
        std::printf("RESULT %s FAIL coefficient file %s not read\n", name.c_str(), coef.c_str());
        return 1;
    }
    try {
        it->second(env);
    } catch (const WatchdogExpired& e) {
        std::printf("RESULT %s FAIL %s at cycle %llu\n", name.c_str(), e.what(),
                    static_cast<unsigned long long>(env.h.cycle));
        print_profile(name, env);
        return 1;
    }
    if (env.h.trace) std::fclose(env.h.trace);
    print_profile(name, env);
    return 0;
}
