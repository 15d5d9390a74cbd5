// Loire-VRC reference model: register file
#include <algorithm>

#include "lvr_model.h"

#undef LVR_NUM_RAILS
#undef LVR_NUM_PHASES
#define LVR_NUM_RAILS 2
#define LVR_NUM_PHASES 16
#include "../../sw/lvr_regs.h"

namespace lvr {

static constexpr uint32_t kRailBase = LVR_A_RAIL_BASE;
static constexpr uint32_t kRailStride = LVR_A_RAIL_STRIDE;
static constexpr uint32_t kBankBase = LVR_A_BANK_BASE;
static constexpr uint32_t kBankStride = LVR_A_BANK_STRIDE;
static constexpr uint32_t kPhaseBase = LVR_A_PHASE_BASE;
static constexpr uint32_t kRailStatus = LVR_R_RAIL_STATUS;
static constexpr uint32_t kCommit = LVR_R_COMMIT;
static constexpr uint32_t kBankCtrl = LVR_R_BANK_CTRL;
static constexpr uint32_t kRailCtrl = LVR_R_RAIL_CTRL;
static constexpr uint32_t kPhaseMap = LVR_A_PHASE_MAP;
static constexpr uint32_t kStatus = LVR_R_STATUS;
static constexpr uint32_t kTransBase = LVR_A_TRANS_BASE;
static constexpr uint32_t kTransStride = LVR_A_TRANS_STRIDE;

RegModel::RegModel(int rails, int phases) : rails_n_(rails), phases_n_(phases) {
  auto add = [this](uint32_t addr, const std::string& name, const lvr_reg_desc_t& desc) {
    RegInfo info;
    info.addr = addr;
    info.name = name;
    info.access = Access(desc.access);
    info.reset = desc.reset;
    info.mask = desc.wmask;
    map_.push_back(info);
  };
  const uint32_t phase_bits = phases >= 32 ? ~0u : ((1u << phases) - 1);

  // The header is read for the large build; the entries that depend on the
  // build are set again below for this model's size.
  for (const auto& desc : lvr_global_regs) {
    add(desc.offset, desc.name, desc);
    RegInfo& info = map_.back();
    if (desc.offset == LVR_A_BUILD) info.reset = uint32_t(phases) << 16 | uint32_t(rails) << 8 | LVR_VERSION;
    if (desc.offset == LVR_A_PHASE_EN) {
      info.reset = phase_bits;
      info.mask = phase_bits;
    }
    if (desc.offset == LVR_A_PHASE_MAP) {
      info.access = rails > 1 ? ACC_RW : ACC_RO;
      info.mask = rails > 1 ? phase_bits : 0;
    }
  }
  for (int r = 0; r < rails; r++)
    for (const auto& desc : lvr_rail_regs)
      add(LVR_RAIL_REG(r, desc.offset), "RAIL" + std::to_string(r) + "." + desc.name, desc);
  for (int r = 0; r < rails; r++)
    for (int b = 0; b < 2; b++) {
      const std::string pre = "BANK" + std::to_string(r) + std::to_string(b) + ".";
      for (const auto& desc : lvr_bank_regs) add(LVR_BANK_REG(r, b, desc.offset), pre + desc.name, desc);
      for (int k = 0; k < phases; k++)
        for (const auto& desc : lvr_bank_gs_regs)
          add(LVR_BANK_REG(r, b, LVR_B_GS(k)), pre + desc.name + std::to_string(k), desc);
    }
  for (int r = 0; r < rails; r++)
    for (const auto& desc : lvr_trans_regs)
      add(LVR_TRANS_REG(r, desc.offset), "TRANS" + std::to_string(r) + "." + desc.name, desc);
  for (int p = 0; p < phases; p++)
    for (const auto& desc : lvr_phase_regs)
      add(LVR_PHASE_REG(p, desc.offset), "PHASE" + std::to_string(p) + "." + desc.name, desc);
  for (int p = 0; p < phases; p++)
    for (const auto& desc : lvr_phcfg_regs)
      add(LVR_PHCFG_REG(p, desc.offset), "PHCFG" + std::to_string(p) + "." + desc.name, desc);
  // telemetry tables end at a null name
  for (const lvr_reg_desc_t* d = lvr_tel_lid_regs; d->name; d++) add(d->offset, std::string("TEL.") + d->name, *d);
  for (int r = 0; r < rails; r++)
    for (const lvr_reg_desc_t* d = lvr_tel_rail_regs; d->name; d++)
      add(LVR_TEL_RAIL_REG(r, d->offset), "TEL" + std::to_string(r) + "." + d->name, *d);
  for (int p = 0; p < phases; p++)
    for (const lvr_reg_desc_t* d = lvr_tel_phase_regs; d->name; d++)
      add(LVR_TEL_PHASE_REG(p, d->offset), "TELPH" + std::to_string(p) + "." + d->name, *d);
  reset();
}

void RegModel::reset() {
  value_.resize(map_.size());
  committed_.resize(map_.size());
  for (size_t i = 0; i < map_.size(); i++) {
    value_[i] = map_[i].reset;
    committed_[i] = map_[i].reset;
  }
  active_bank_.assign(rails_n_, 0);
  swap_pending_.assign(rails_n_, false);
  swap_ready_.assign(rails_n_, false);
  commit_pending_.assign(rails_n_, false);
  commit_block_.assign(rails_n_, false);
  commit_block_count_.assign(rails_n_, 0);
  rail_off_.assign(rails_n_, true);
}

const RegInfo* RegModel::find(uint32_t addr) const {
  addr &= 0xFFC;
  for (const auto& info : map_)
    if (info.addr == addr) return &info;
  return nullptr;
}

// Bank index of a bank register, or -1
int RegModel::bank_of(uint32_t addr, int& rail) const {
  if (addr < kBankBase || addr >= kPhaseBase) return -1;
  rail = int((addr - kBankBase) / kRailStride);
  return int(((addr - kBankBase) % kRailStride) / kBankStride);
}

ApbResult RegModel::write(uint32_t addr, uint32_t data, unsigned strb) {
  ApbResult res;
  addr &= 0xFFC;
  const RegInfo* info = find(addr);
  if (!info || strb != 0xF || info->access == ACC_RO) {
    res.slverr = true;
    return res;
  }
  const size_t idx = size_t(info - map_.data());

  if (addr == kPhaseMap) {
    for (int r = 0; r < rails_n_; r++) {
      const RegInfo* ctrl = find(kRailBase + kRailStride * r + kRailCtrl);
      if ((value_[size_t(ctrl - map_.data())] & 1) || !rail_off_[r]) {
        res.slverr = true;
        return res;
      }
    }
  }

  switch (info->access) {
    case ACC_BK: {
      int rail = 0;
      const int bank = bank_of(addr, rail);
      if (swap_pending_[rail] || bank == active_bank_[rail]) {
        res.slverr = true;
        return res;
      }
      value_[idx] = data & info->mask;
      break;
    }
    case ACC_W1C:
      value_[idx] &= ~(data & info->mask);
      break;
    case ACC_CMD: {
      if (addr < kRailBase || addr >= kBankBase) break;
      const int rail = int((addr - kRailBase) / kRailStride);
      const uint32_t offset = (addr - kRailBase) % kRailStride;
      if (data & 1) {
        if (offset == kCommit) commit_pending_[rail] = true;
        if (offset == kBankCtrl && !swap_pending_[rail]) {
          swap_pending_[rail] = true;
          swap_ready_[rail] = false;
        }
      }
      break;
    }
    default:
      value_[idx] = data & info->mask;
      break;
  }
  return res;
}

ApbResult RegModel::read(uint32_t addr) const {
  ApbResult res;
  addr &= 0xFFC;
  const RegInfo* info = find(addr);
  if (!info) {
    res.slverr = true;
    return res;
  }
  if (info->access == ACC_CMD) return res;
  res.rdata = value_[size_t(info - map_.data())];
  if (addr >= kRailBase && addr < kBankBase && (addr - kRailBase) % kRailStride == kRailStatus) {
    const int rail = int((addr - kRailBase) / kRailStride);
    res.rdata &= ~0xF00u;
    res.rdata |= (commit_pending_[rail] ? 1u : 0u) << 8;
    res.rdata |= (swap_pending_[rail] ? 1u : 0u) << 9;
    res.rdata |= uint32_t(active_bank_[rail]) << 10;
    res.rdata |= (swap_ready_[rail] ? 1u : 0u) << 11;
  }
  return res;
}

bool RegModel::boundary(int rail) {
  if (commit_block_count_[rail] > 0) {
    commit_block_count_[rail]--;
    return false;
  }
  if (!commit_pending_[rail]) return false;
  const uint32_t lo = kRailBase + kRailStride * rail;
  const uint32_t trans = kTransBase + kTransStride * rail;
  for (size_t i = 0; i < map_.size(); i++) {
    const uint32_t a = map_[i].addr;
    if (map_[i].access == ACC_SH && ((a >= lo && a < lo + kRailStride) || (a >= trans && a < trans + kTransStride)))
      committed_[i] = value_[i];
  }
  commit_pending_[rail] = false;
  commit_block_count_[rail] = 1;
  return true;
}

void RegModel::swap_taken(int rail) {
  active_bank_[rail] ^= 1;
  swap_pending_[rail] = false;
  swap_ready_[rail] = false;
}

void RegModel::set_ro(uint32_t addr, uint32_t value) {
  const RegInfo* info = find(addr);
  if (info) value_[size_t(info - map_.data())] = value & info->mask;
}

void RegModel::raise_status(int rail, uint32_t bits) {
  const RegInfo* info = find(kRailBase + kRailStride * rail + kStatus);
  value_[size_t(info - map_.data())] |= bits & info->mask;
}

uint32_t RegModel::shadow(uint32_t addr) const {
  const RegInfo* info = find(addr);
  return info ? value_[size_t(info - map_.data())] : 0;
}

uint32_t RegModel::committed(uint32_t addr) const {
  const RegInfo* info = find(addr);
  return info ? committed_[size_t(info - map_.data())] : 0;
}

}  // namespace lvr
