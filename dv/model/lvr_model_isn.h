// Loire-VRC reference model: cycle-by-cycle cap of the current estimate
#pragma once
#include <cstdint>

namespace lvr {

struct IsnCapInputs {
  uint32_t limit = 0;  // PROT_OC limit, current LSB
  int64_t i = 0;       // isn_est
  uint32_t ind = 0;    // PH_IND, nH
  uint32_t vin = 0;    // ff_vin code, 5 mV
  uint32_t dac = 0;    // ref_dac, 0.25 mV
};

// Exact min((I_lim - i) x l x 200 / v, 65535) in guard units, rounded down;
// 0 when i >= I_lim, 65535 when v <= 0 or l = 0
uint32_t isn_cap_exact(const IsnCapInputs& in);
// T through the reciprocal steps
uint32_t isn_cap(const IsnCapInputs& in);
// Lowest T the stated error bound allows
uint32_t isn_cap_lowest(const IsnCapInputs& in);

}  // namespace lvr
