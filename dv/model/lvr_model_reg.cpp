// Loire-VRC reference model: register file
#include <algorithm>

#include "lvr_model.h"

namespace lvr {

static constexpr uint32_t kRailBase = 0x100;
static constexpr uint32_t kRailStride = 0x100;
static constexpr uint32_t kBankBase = 0x400;
static constexpr uint32_t kBankStride = 0x80;
static constexpr uint32_t kPhaseBase = 0x800;
static constexpr uint32_t kPhaseStride = 0x10;
static constexpr uint32_t kRailStatus = 0x8C;
static constexpr uint32_t kCommit = 0x84;
static constexpr uint32_t kBankCtrl = 0x88;
static constexpr uint32_t kRailCtrl = 0x80;
static constexpr uint32_t kPhaseMap = 0x010;

RegModel::RegModel(int rails, int phases) : rails_n_(rails), phases_n_(phases) {
  auto add = [this](uint32_t addr, const std::string& name, Access access, uint32_t reset, uint32_t mask) {
    RegInfo info;
    info.addr = addr;
    info.name = name;
    info.access = access;
    info.reset = reset;
    info.mask = mask;
    map_.push_back(info);
  };
  const uint32_t phase_mask = phases >= 32 ? ~0u : ((1u << phases) - 1);

  // Global block
  add(0x000, "ID", ACC_RO, 0x4C565243, ~0u);
  add(0x004, "BUILD", ACC_RO, 1u | uint32_t(rails) << 8 | uint32_t(phases) << 16, 0x001F030F);
  add(0x008, "IRQ_SUMMARY", ACC_RO, 0, 0x103);
  add(kPhaseMap, "PHASE_MAP", rails > 1 ? ACC_RW : ACC_RO, 0, rails > 1 ? phase_mask : 0);
  add(0x014, "PHASE_EN", ACC_RW, phase_mask, phase_mask);
  add(0x018, "TIMESTAMP", ACC_RO, 0, ~0u);
  add(0x020, "CVT_STATUS", ACC_W1C, 0, 0xF);
  add(0x024, "CVT_IRQ_MASK", ACC_RW, 0, 0xF);
  add(0x028, "CVT_DROP0", ACC_RO, 0, ~0u);
  add(0x02C, "CVT_DROP1", ACC_RO, 0, ~0u);

  for (int r = 0; r < rails; r++) {
    const uint32_t base = kRailBase + kRailStride * r;
    const std::string pre = "RAIL" + std::to_string(r) + ".";
    add(base + 0x00, pre + "REF_SETPOINT", ACC_SH, 0, 0x1FFF);
    add(base + 0x04, pre + "REF_SLEW", ACC_SH, 0x100, 0xFFFF);
    add(base + 0x08, pre + "REF_SS_SLEW", ACC_SH, 0x40, 0xFFFF);
    add(base + 0x0C, pre + "REF_MARGIN", ACC_SH, 0, 0x03FF03FF);
    add(base + 0x10, pre + "REF_TRIM", ACC_SH, 0x40000, 0x000F0FFF);
    add(base + 0x14, pre + "REF_CTRL", ACC_SH, 0, 0x3);
    add(base + 0x18, pre + "EFE_CAL", ACC_SH, 0x4000000, 0x07FF01FF);
    add(base + 0x1C, pre + "EFE_OUTLIER", ACC_SH, 0, 0x000F01FF);
    add(base + 0x20, pre + "FF_CTRL", ACC_SH, 1, 0x1);
    add(base + 0x24, pre + "FF_RECIP", ACC_SH, 0x6D3A0, 0x7FFFFF);
    add(base + 0x28, pre + "PWM_PERIOD", ACC_SH, 400, 0x7FF);
    add(base + 0x2C, pre + "PWM_MIN_ON", ACC_SH, 128, 0xFFF);
    add(base + 0x30, pre + "PWM_MIN_OFF", ACC_SH, 128, 0xFFF);
    add(base + 0x34, pre + "PWM_MAX_DUTY", ACC_SH, 922, 0x3FF);
    add(base + 0x38, pre + "PWM_CTRL", ACC_SH, 0x40, 0xF1);
    add(base + 0x3C, pre + "PHM_CTRL", ACC_SH, 0x1008, 0xFFFF);
    add(base + 0x40, pre + "PROT_VOUT", ACC_SH, 0x641464, 0xFFFFFF);
    add(base + 0x44, pre + "PROT_OV_ABS", ACC_SH, 6000, 0x1FFF);
    add(base + 0x48, pre + "PROT_VIN", ACC_SH, 0x7080640, 0x0FFF0FFF);
    add(base + 0x4C, pre + "PROT_LOF", ACC_SH, 64, 0xFFFF);
    add(base + 0x50, pre + "PROT_RESP", ACC_SH, 0, 0x3FFF);
    add(base + 0x54, pre + "PROT_RETRY", ACC_SH, 0x30064, 0xFFFFFF);
    add(base + 0x58, pre + "PROT_OT", ACC_SH, 0x2A402F4, 0x03FF03FF);
    add(base + kRailCtrl, pre + "RAIL_CTRL", ACC_RW, 0, 0x1);
    add(base + kCommit, pre + "COMMIT", ACC_CMD, 0, 0x1);
    add(base + kBankCtrl, pre + "BANK_CTRL", ACC_CMD, 0, 0x1);
    add(base + kRailStatus, pre + "RAIL_STATUS", ACC_RO, 0, 0xFFFF);
    add(base + 0x90, pre + "STATUS", ACC_W1C, 0, 0xF7F);
    add(base + 0x94, pre + "IRQ_MASK", ACC_RW, 0, 0xFFF);
    add(base + 0x98, pre + "FIRST_FAULT", ACC_RO, 0, 0x7F);
    add(base + 0x9C, pre + "REF_STATUS", ACC_RO, 0, 0x1FFF);
    add(base + 0xA0, pre + "COUNTS", ACC_RO, 0, ~0u);
    add(base + 0xA4, pre + "RETRY_COUNT", ACC_RO, 0, 0xFF);
    add(base + 0xA8, pre + "LOST", ACC_RO, 0, 0x0FFFFFFF);
    add(base + 0xAC, pre + "LAST_U", ACC_RO, 0, 0x3FFFF);
    add(base + 0xB0, pre + "LAST_TON", ACC_RO, 0, 0xFFFFF);
    add(base + 0xB4, pre + "VIN", ACC_RO, 0, 0xFFF);
    for (int c = 0; c < kClasses; c++) {
      add(base + 0xC0 + 8 * c, pre + "CAP_VALUE" + std::to_string(c), ACC_RO, 0, 0x801FFFFF);
      add(base + 0xC4 + 8 * c, pre + "CAP_TIME" + std::to_string(c), ACC_RO, 0, ~0u);
    }
  }

  for (int r = 0; r < rails; r++) {
    for (int b = 0; b < 2; b++) {
      const uint32_t base = kBankBase + kRailStride * r + kBankStride * b;
      const std::string pre = "BANK" + std::to_string(r) + std::to_string(b) + ".";
      add(base + 0x00, pre + "KP", ACC_BK, 0, 0x3FFFF);
      add(base + 0x04, pre + "KI", ACC_BK, 0, 0x3FFFF);
      add(base + 0x08, pre + "KD", ACC_BK, 0, 0x3FFFF);
      add(base + 0x0C, pre + "POLE", ACC_BK, 0, 0x3FFFF);
      add(base + 0x10, pre + "INT_MAX", ACC_BK, 0x7FFFF, 0xFFFFF);
      add(base + 0x14, pre + "INT_MIN", ACC_BK, 0x80000, 0xFFFFF);
      add(base + 0x18, pre + "U_MAX", ACC_BK, 0x3FFFF, 0x3FFFF);
      add(base + 0x1C, pre + "U_MIN", ACC_BK, 0, 0x3FFFF);
      for (int k = 0; k < phases; k++) add(base + 0x20 + 4 * k, pre + "GS" + std::to_string(k), ACC_BK, 0x400, 0xFFF);
    }
  }

  for (int p = 0; p < phases; p++) {
    const uint32_t base = kPhaseBase + kPhaseStride * p;
    const std::string pre = "PHASE" + std::to_string(p) + ".";
    add(base + 0x0, pre + "PH_STATUS", ACC_RO, 0, 0x1F);
    add(base + 0x4, pre + "PH_TON", ACC_RO, 0, 0xFFFFF);
    add(base + 0x8, pre + "PH_SAMPLE", ACC_RO, 0, 0x03FF03FF);
    add(base + 0xC, pre + "PH_OFFSET", ACC_RO, 0, 0x7FF);
  }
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
  for (size_t i = 0; i < map_.size(); i++)
    if (map_[i].access == ACC_SH && map_[i].addr >= lo && map_[i].addr < lo + kRailStride) committed_[i] = value_[i];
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
  const RegInfo* info = find(kRailBase + kRailStride * rail + 0x90);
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
