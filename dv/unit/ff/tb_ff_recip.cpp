// Reciprocal of every Vin code
#include <cstdint>
#include <cstdio>
#include <deque>
#include <string>

#include "Vlvr_ff_recip.h"
#include "ff_ref.h"
#include "verilated.h"

namespace {

const int kLatency = 6;
const int kVinCodes = 4096;
const long kWatchdog = 20000;

struct Out {
  long cycle;
  unsigned rail;
  uint64_t recip;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Vlvr_ff_recip dut;
  const char* seed_arg = Verilated::commandArgsPlusMatch("verilator+seed+");
  std::printf("codes 0 to 4095 in order, initial state %s\n", seed_arg[0] ? seed_arg : "zero");

  dut.clk = 0;
  dut.rst_n = 0;
  dut.in_valid = 0;
  dut.in_rail = 0;
  dut.in_vin = 0;
  dut.eval();
  dut.clk = 1;
  dut.eval();
  dut.clk = 0;
  dut.rst_n = 1;
  dut.eval();

  // One code per cycle, back to back, rails alternating
  std::deque<Out> outs;
  long cycle = 0;
  while ((long)outs.size() < kVinCodes && cycle < kWatchdog) {
    const bool drive = cycle < kVinCodes;
    dut.in_valid = drive;
    dut.in_vin = drive ? unsigned(cycle) : 0;
    dut.in_rail = drive ? unsigned(cycle & 1) : 0;
    dut.clk = 1;
    dut.eval();
    dut.clk = 0;
    dut.eval();
    cycle++;
    if (dut.out_valid) outs.push_back({cycle, dut.out_rail, dut.out_recip});
  }

  std::string exact_fail;
  std::string bound_fail;
  double worst = 0.0;
  unsigned worst_code = 0;
  long latency = -1;
  if ((long)outs.size() != kVinCodes) {
    exact_fail = "watchdog: " + std::to_string(outs.size()) + " of 4096 results";
    bound_fail = exact_fail;
  } else {
    for (unsigned code = 0; code < kVinCodes; code++) {
      const Out& o = outs[code];
      const uint64_t r = o.recip;
      const long lat = o.cycle - long(code);
      if (latency < 0) latency = lat;
      if (exact_fail.empty()) {
        const uint64_t want = ffref::recip(code);
        if (r != want || o.rail != (code & 1) || lat != kLatency) {
          char buf[160];
          std::snprintf(buf, sizeof buf, "code %u: R %llu rail %u latency %ld, expected %llu rail %u latency %d",
                        code, (unsigned long long)r, o.rail, lat, (unsigned long long)want, code & 1, kLatency);
          exact_fail = buf;
        }
      }
      // (1 - 2^-14) 2^30 / v' <= R <= 2^30 / v', cross-multiplied
      const uint64_t v = code < 256 ? 256 : code;
      const unsigned __int128 lhs = (unsigned __int128)((uint64_t(1) << 14) - 1) << 30;
      const unsigned __int128 mid = (unsigned __int128)r * v << 14;
      const unsigned __int128 top = (unsigned __int128)1 << 30;
      if (bound_fail.empty() && !(lhs <= mid && (unsigned __int128)r * v <= top)) {
        char buf[120];
        std::snprintf(buf, sizeof buf, "code %u: R %llu outside the bound", code, (unsigned long long)r);
        bound_fail = buf;
      }
      const double exact = double(uint64_t(1) << 30) / double(v);
      const double rel = (exact - double(r)) / exact;
      if (rel > worst) {
        worst = rel;
        worst_code = code;
      }
    }
  }

  std::printf("reciprocal latency %ld cycles, worst relative error %.6e (%.2f ppm) at code %u, bound %.6e\n",
              latency, worst, worst * 1e6, worst_code, 1.0 / 16384.0);
  if (exact_fail.empty())
    std::printf("RESULT ff_recip_exact PASS\n");
  else
    std::printf("RESULT ff_recip_exact FAIL %s\n", exact_fail.c_str());
  if (bound_fail.empty())
    std::printf("RESULT ff_recip_bound PASS\n");
  else
    std::printf("RESULT ff_recip_bound FAIL %s\n", bound_fail.c_str());
  dut.final();
  return 0;
}
