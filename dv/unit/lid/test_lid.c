/* Checks of the loop identification routine against sines of known gain and phase */
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "lvr_lid.h"

#define PI 3.14159265358979323846

static void report(const char *name, int ok, const char *why)
{
  if (ok) {
    printf("RESULT %s PASS\n", name);
  } else {
    printf("RESULT %s FAIL %s\n", name, why);
  }
}

/* Phase difference folded into (-180, 180] */
static double phase_error(double a, double b)
{
  double d = fmod(a - b + 540.0, 360.0) - 180.0;
  return fabs(d);
}

/* Quarter-wave table and sine of the specification, written out again here */
static int32_t table[256];

static void build_table(void)
{
  int i;

  for (i = 0; i < 256; ++i) {
    table[i] = (int32_t)floor(32767.0 * sin(2.0 * PI * (i + 0.5) / 1024.0) + 0.5);
  }
}

static int32_t table_sine(uint32_t k)
{
  uint32_t q = (k >> 8) & 3u;
  uint32_t i = k & 255u;
  int32_t t = (q & 1u) ? table[255u - i] : table[i];

  return (q & 2u) ? -t : t;
}

static int64_t term(int32_t x, int32_t s)
{
  int64_t p = (int64_t)x * s + 16384;

  /* arithmetic shift, rounding towards minus infinity */
  return (p >= 0) ? (p >> 15) : -((-p + 32767) >> 15);
}

/* Sums as the hardware forms them, for c = A sin(theta + phi) and
   e = -g A sin(theta + phi + angle), rounded to whole LSB, over whole
   periods of an increment that divides 2^24 */
static lvr_lid_sums_t hardware_sums(uint32_t inc, uint32_t periods, double amp, double gain,
                                    double angle_deg, double phi)
{
  lvr_lid_sums_t s;
  uint32_t ph = 0, wraps = 0;

  memset(&s, 0, sizeof s);
  while (wraps < periods) {
    uint32_t k = ph >> 14;
    double theta = 2.0 * PI * (double)ph / 16777216.0;
    int32_t c = (int32_t)floor(amp * sin(theta + phi) + 0.5);
    int32_t e = (int32_t)floor(-gain * amp * sin(theta + phi + angle_deg * PI / 180.0) + 0.5);

    s.c_sin += term(c, table_sine(k));
    s.c_cos += term(c, table_sine(k + 256u));
    s.e_sin += term(e, table_sine(k));
    s.e_cos += term(e, table_sine(k + 256u));
    ++s.count;
    ph += inc;
    if (ph >= 16777216u) {
      ph -= 16777216u;
      ++wraps;
    }
  }
  return s;
}

static void test_sum40(void)
{
  int ok = 1;

  ok &= lvr_lid_sum40(1u, 0u) == 1;
  ok &= lvr_lid_sum40(0xFFFFFFFFu, 0xFFFFFFFFu) == -1;
  ok &= lvr_lid_sum40(0u, 0x80u) == -((int64_t)1 << 39);
  ok &= lvr_lid_sum40(0xFFFFFFFFu, 0x7Fu) == ((int64_t)1 << 39) - 1;
  ok &= lvr_lid_sum40(0x12345678u, 0xFFFFFF9Au) == (int64_t)0xFFFFFF9A12345678ull;
  report("lid_sum40", ok, "sign extension of the 40-bit sums");
}

static void test_increment(void)
{
  int ok = 1;
  uint32_t inc;

  ok &= lvr_lid_increment(97656.25, LVR_LID_SAMPLE_RATE_HZ) == 0x10000u;
  ok &= lvr_lid_frequency(0x10000u, LVR_LID_SAMPLE_RATE_HZ) == 97656.25;
  inc = lvr_lid_increment(50.0e3, LVR_LID_SAMPLE_RATE_HZ);
  ok &= fabs(lvr_lid_frequency(inc, LVR_LID_SAMPLE_RATE_HZ) - 50.0e3) <= 0.5 * 25.0e6 / 16777216.0;
  ok &= lvr_lid_increment(25.0e6, LVR_LID_SAMPLE_RATE_HZ) == 0u;
  ok &= lvr_lid_increment(-1.0, LVR_LID_SAMPLE_RATE_HZ) == 0u;
  report("lid_increment", ok, "increment and frequency conversions");
}

/* Exact phasors: the sums of whole periods of exact sines */
static void test_solve_exact(void)
{
  static const double gains[] = {0.01, 0.5, 1.0, 3.7, 120.0};
  static const double angles[] = {-179.5, -135.0, -90.0, -10.0, 0.0, 45.0, 179.0, 180.0};
  int ok = 1;
  size_t g, a;
  char why[160] = "";

  for (g = 0; g < sizeof gains / sizeof gains[0]; ++g) {
    for (a = 0; a < sizeof angles / sizeof angles[0]; ++a) {
      const double m = 4096.0, amp = 1000.0, phi = 0.3;
      lvr_lid_sums_t s;
      lvr_lid_result_t res;
      double lphase = angles[a] * PI / 180.0;

      /* c = amp sin(x + phi), e = -g amp sin(x + phi + angle) */
      s.c_sin = (int64_t)llround(m / 2.0 * amp * cos(phi) * 1e6);
      s.c_cos = (int64_t)llround(m / 2.0 * amp * sin(phi) * 1e6);
      s.e_sin = (int64_t)llround(-m / 2.0 * gains[g] * amp * cos(phi + lphase) * 1e6);
      s.e_cos = (int64_t)llround(-m / 2.0 * gains[g] * amp * sin(phi + lphase) * 1e6);
      s.count = 4096u;
      if (lvr_lid_solve(&s, &res) != 0 || fabs(res.gain / gains[g] - 1.0) > 1e-6 ||
          phase_error(res.phase_deg, angles[a]) > 1e-6 || res.phase_deg <= -180.0 ||
          res.phase_deg > 180.0 || fabs(res.gain_db - 20.0 * log10(gains[g])) > 1e-5) {
        ok = 0;
        snprintf(why, sizeof why, "gain %g angle %g: got %g, %g deg", gains[g], angles[a], res.gain,
                 res.phase_deg);
      }
    }
  }
  report("lid_solve_exact", ok, why);
}

/* Sums from the hardware arithmetic; limits from the specification */
static void test_solve_hardware(void)
{
  static const uint32_t incs[] = {0x40000u, 0x10000u, 0x4000u, 0x1000u};
  static const double gains[] = {1.0, 0.25, 2.5};
  static const double angles[] = {-150.0, -60.0, 20.0};
  int ok = 1;
  size_t i, g, a;
  char why[160] = "";

  for (i = 0; i < sizeof incs / sizeof incs[0]; ++i) {
    for (g = 0; g < sizeof gains / sizeof gains[0]; ++g) {
      for (a = 0; a < sizeof angles / sizeof angles[0]; ++a) {
        /* both sines at least 1,000 LSB */
        double amp = gains[g] < 1.0 ? 1000.0 / gains[g] : 1000.0;
        lvr_lid_sums_t s = hardware_sums(incs[i], 3u, amp, gains[g], angles[a], 0.7);
        lvr_lid_result_t res;

        if (lvr_lid_solve(&s, &res) != 0 || fabs(res.gain / gains[g] - 1.0) > 1e-3 ||
            phase_error(res.phase_deg, angles[a]) > 0.1 || fabs(res.c_amp / amp - 1.0) > 1e-3) {
          ok = 0;
          snprintf(why, sizeof why, "inc %u gain %g angle %g: got %g, %g deg, c %g", (unsigned)incs[i],
                   gains[g], angles[a], res.gain, res.phase_deg, res.c_amp);
        }
      }
    }
  }
  report("lid_solve_hardware", ok, why);
}

static void test_solve_errors(void)
{
  lvr_lid_sums_t s;
  lvr_lid_result_t res;
  int ok = 1;

  memset(&s, 0, sizeof s);
  ok &= lvr_lid_solve(0, &res) == -1;
  ok &= lvr_lid_solve(&s, 0) == -1;
  s.c_sin = 5;
  ok &= lvr_lid_solve(&s, &res) == -1;
  s.count = 10u;
  s.c_sin = 0;
  s.e_sin = 7;
  ok &= lvr_lid_solve(&s, &res) == -1;
  report("lid_solve_errors", ok, "a zero count or C = 0 must be refused");
}

int main(void)
{
  build_table();
  test_sum40();
  test_increment();
  test_solve_exact();
  test_solve_hardware();
  test_solve_errors();
  return 0;
}
