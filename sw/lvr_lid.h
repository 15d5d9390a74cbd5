/* Loire-VRC loop identification: loop gain from the correlator sums */
#ifndef LVR_LID_H
#define LVR_LID_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define LVR_LID_SAMPLE_RATE_HZ 25.0e6
#define LVR_LID_PHASE_BITS     24
#define LVR_LID_SINE_PEAK      32767

typedef struct {
  int64_t c_sin; /* CS: compensator input against the sine */
  int64_t c_cos; /* CC */
  int64_t e_sin; /* ES: measured error against the sine */
  int64_t e_cos; /* EC */
  uint32_t count; /* LID_COUNT */
} lvr_lid_sums_t;

typedef struct {
  double gain;      /* |L| */
  double gain_db;   /* 20 log10 |L| */
  double phase_deg; /* arg L, in (-180, 180] */
  double c_amp;     /* amplitude of c at the frequency, calibrated-error LSB */
  double e_amp;     /* amplitude of e */
} lvr_lid_result_t;

/* Signed 40-bit sum from its LO and HI words */
int64_t lvr_lid_sum40(uint32_t lo, uint32_t hi);

/* LID_FREQ for a frequency, rounded, 0 for one out of range */
uint32_t lvr_lid_increment(double frequency_hz, double sample_rate_hz);

/* Frequency of a LID_FREQ value */
double lvr_lid_frequency(uint32_t increment, double sample_rate_hz);

/* L = -E / C; returns 0, or -1 for a null pointer, a zero count or C = 0 */
int lvr_lid_solve(const lvr_lid_sums_t *sums, lvr_lid_result_t *result);

#ifdef __cplusplus
}
#endif

#endif /* LVR_LID_H */
