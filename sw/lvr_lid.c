/* Loire-VRC loop identification: loop gain from the correlator sums */
#include "lvr_lid.h"

#include <math.h>

#define LVR_LID_PI 3.14159265358979323846

int64_t lvr_lid_sum40(uint32_t lo, uint32_t hi)
{
  uint64_t bits = ((uint64_t)(hi & 0xFFu) << 32) | lo;

  /* sign bit 39 */
  if (bits & (UINT64_C(1) << 39)) {
    bits |= ~((UINT64_C(1) << 40) - 1u);
  }
  return (int64_t)bits;
}

uint32_t lvr_lid_increment(double frequency_hz, double sample_rate_hz)
{
  double steps;

  if (!(sample_rate_hz > 0.0) || !(frequency_hz >= 0.0)) {
    return 0u;
  }
  steps = floor(frequency_hz / sample_rate_hz * (double)(1u << LVR_LID_PHASE_BITS) + 0.5);
  if (steps >= (double)(1u << LVR_LID_PHASE_BITS)) {
    return 0u;
  }
  return (uint32_t)steps;
}

double lvr_lid_frequency(uint32_t increment, double sample_rate_hz)
{
  uint32_t inc = increment & ((1u << LVR_LID_PHASE_BITS) - 1u);

  return (double)inc * sample_rate_hz / (double)(1u << LVR_LID_PHASE_BITS);
}

int lvr_lid_solve(const lvr_lid_sums_t *sums, lvr_lid_result_t *result)
{
  double cr, ci, er, ei, den, lr, li, scale;

  if (sums == 0 || result == 0 || sums->count == 0u) {
    return -1;
  }
  cr = (double)sums->c_sin;
  ci = (double)sums->c_cos;
  er = (double)sums->e_sin;
  ei = (double)sums->e_cos;
  den = cr * cr + ci * ci;
  if (den == 0.0) {
    return -1;
  }

  /* L = -E / C */
  lr = -(er * cr + ei * ci) / den;
  li = -(ei * cr - er * ci) / den;
  result->gain = sqrt(lr * lr + li * li);
  result->gain_db = (result->gain > 0.0) ? 20.0 * log10(result->gain) : -HUGE_VAL;
  result->phase_deg = atan2(li, lr) * 180.0 / LVR_LID_PI;
  if (result->phase_deg <= -180.0) {
    result->phase_deg += 360.0;
  }

  /* Over whole periods a sum is M/2 times the amplitude times the table peak */
  scale = 2.0 * 32768.0 / ((double)LVR_LID_SINE_PEAK * (double)sums->count);
  result->c_amp = sqrt(den) * scale;
  result->e_amp = sqrt(er * er + ei * ei) * scale;
  return 0;
}
