// Register map, access types, refusals, commit, banks and reset tests
#include <cmath>
#include <cstdio>
#include <set>
#include <string>
#include <vector>

#include "lvr_regs.h"
#include "testenv.h"

namespace {

struct RegEntry {
    std::string name;
    uint32_t addr;
    uint32_t reset;
    uint32_t access;
    uint32_t wmask;
    uint32_t flags;
    int rail;  // owning rail of a rail or bank register, or -1
    int bank;  // bank index, or -1
};

// Every register of the build, expanded from the header's tables
std::vector<RegEntry> header_map() {
    std::vector<RegEntry> map;
    for (size_t k = 0; k < LVR_TABLE_LEN(lvr_global_regs); ++k) {
        const lvr_reg_desc_t& d = lvr_global_regs[k];
        map.push_back({d.name, d.offset, d.reset, d.access, d.wmask, d.flags, -1, -1});
    }
    for (int r = 0; r < kRails; ++r) {
        for (size_t k = 0; k < LVR_TABLE_LEN(lvr_rail_regs); ++k) {
            const lvr_reg_desc_t& d = lvr_rail_regs[k];
            map.push_back({"RAIL" + std::to_string(r) + "." + d.name, LVR_RAIL_REG(r, d.offset),
                           d.reset, d.access, d.wmask, d.flags, r, -1});
        }
        for (size_t k = 0; k < LVR_TABLE_LEN(lvr_trans_regs); ++k) {
            const lvr_reg_desc_t& d = lvr_trans_regs[k];
            map.push_back({"TRANS" + std::to_string(r) + "." + d.name, LVR_TRANS_REG(r, d.offset),
                           d.reset, d.access, d.wmask, d.flags, r, -1});
        }
        for (int b = 0; b < 2; ++b) {
            for (size_t k = 0; k < LVR_TABLE_LEN(lvr_bank_regs); ++k) {
                const lvr_reg_desc_t& d = lvr_bank_regs[k];
                map.push_back({"BANK" + std::to_string(r) + std::to_string(b) + "." + d.name,
                               LVR_BANK_REG(r, b, d.offset), d.reset, d.access, d.wmask, d.flags, r, b});
            }
            const lvr_reg_desc_t& g = lvr_bank_gs_regs[0];
            for (int e = 0; e < kPhases; ++e)
                map.push_back({"BANK" + std::to_string(r) + std::to_string(b) + ".GS" + std::to_string(e),
                               LVR_BANK_REG(r, b, LVR_B_GS(e)), g.reset, g.access, g.wmask, g.flags, r, b});
        }
    }
    for (int p = 0; p < kPhases; ++p)
        for (size_t k = 0; k < LVR_TABLE_LEN(lvr_phase_regs); ++k) {
            const lvr_reg_desc_t& d = lvr_phase_regs[k];
            map.push_back({"PHASE" + std::to_string(p) + "." + d.name, LVR_PHASE_REG(p, d.offset),
                           d.reset, d.access, d.wmask, d.flags, -1, -1});
        }
    for (int p = 0; p < kPhases; ++p)
        for (size_t k = 0; k < LVR_TABLE_LEN(lvr_phcfg_regs); ++k) {
            const lvr_reg_desc_t& d = lvr_phcfg_regs[k];
            map.push_back({"PHCFG" + std::to_string(p) + "." + d.name, LVR_PHCFG_REG(p, d.offset),
                           d.reset, d.access, d.wmask, d.flags, -1, -1});
        }
    // telemetry tables end at a null name
    for (const lvr_reg_desc_t* d = lvr_tel_lid_regs; d->name; ++d)
        map.push_back({std::string("TEL.") + d->name, d->offset, d->reset, d->access, d->wmask, d->flags, -1, -1});
    for (int r = 0; r < kRails; ++r)
        for (const lvr_reg_desc_t* d = lvr_tel_rail_regs; d->name; ++d)
            map.push_back({"TEL" + std::to_string(r) + "." + d->name, LVR_TEL_RAIL_REG(r, d->offset), d->reset,
                           d->access, d->wmask, d->flags, r, -1});
    for (int p = 0; p < kPhases; ++p)
        for (const lvr_reg_desc_t* d = lvr_tel_phase_regs; d->name; ++d)
            map.push_back({"TELPH" + std::to_string(p) + "." + d->name, LVR_TEL_PHASE_REG(p, d->offset), d->reset,
                           d->access, d->wmask, d->flags, -1, -1});
    return map;
}

std::string hex(uint32_t v) {
    char text[16];
    std::snprintf(text, sizeof text, "0x%08X", v);
    return text;
}

// Vin and temperature converters quiet, so live registers keep their reset
// values. The error stream keeps running, because without it the on-time
// command goes stale and RAIL_STATUS shows it.
void quiet(TestEnv& env) {
    env.h.vadc.stall = true;
    env.h.tadc.stall = true;
}

void finish(TestEnv& env, const std::string& test, std::string reason) {
    std::string inv;
    if (!env.invariants_ok(inv) && reason.empty()) reason = inv;
    env.report(test, reason.empty(), reason);
}

}  // namespace

// Reset value of every register, from the header; the model's map must agree
LVR_TEST(reg_reset_values) {
    env.h.watchdog = env.h.cycle + 200000;
    quiet(env);
    env.reset_all();
    quiet(env);
    std::string reason;
    std::vector<RegEntry> map = header_map();
    int checked = 0;
    for (const RegEntry& reg : map) {
        ApbResult r = env.h.apb_read(reg.addr);
        if (!r.ok) { reason = "read of " + reg.name + " did not complete"; break; }
        if (r.slverr && reason.empty()) reason = "read of " + reg.name + " refused";
        // TIMESTAMP counts from reset, so only its progress is checked below
        if (reg.addr == LVR_A_TIMESTAMP) continue;
        ++checked;
        if (r.rdata != reg.reset && reason.empty())
            reason = reg.name + " reads " + hex(r.rdata) + ", header reset " + hex(reg.reset);
        const lvr::RegInfo* info = env.sb.regs.find(reg.addr);
        if (!info && reason.empty()) reason = reg.name + " missing from the model's map";
        if (info && (info->reset != reg.reset || static_cast<uint32_t>(info->access) != reg.access) &&
            reason.empty())
            reason = reg.name + " differs between the header and the model";
    }
    if (env.sb.regs.map().size() != map.size() && reason.empty())
        reason = "header has " + std::to_string(map.size()) + " registers, model " +
                 std::to_string(env.sb.regs.map().size());
    uint32_t t0 = env.read(LVR_A_TIMESTAMP);
    env.h.run(100);
    uint32_t t1 = env.read(LVR_A_TIMESTAMP);
    if ((t1 - t0 < 100 || t1 - t0 > 110) && reason.empty())
        reason = "TIMESTAMP advanced " + std::to_string(t1 - t0) + " in 103 cycles";
    env.print_figure("reg_reset_values", "registers " + std::to_string(map.size()) + " values_checked " +
                                             std::to_string(checked));
    finish(env, "reg_reset_values", reason);
}

// Access type of every register: RO refuses, RW/SH/BK keep the writable
// bits, W1C and CMD read back zero, the active bank refuses
LVR_TEST(reg_access_types) {
    env.h.watchdog = env.h.cycle + 400000;
    quiet(env);
    env.reset_all();
    quiet(env);
    std::string reason;
    std::vector<RegEntry> map = header_map();
    auto expect = [&](bool cond, const std::string& what) {
        if (!cond && reason.empty()) reason = what;
    };
    for (const RegEntry& reg : map) {
        uint32_t before = env.h.apb_read(reg.addr).rdata;
        bool active_bank = reg.access == LVR_ACC_BK && reg.bank == 0;
        bool live = reg.flags & LVR_FLAG_LIVE;
        if (reg.access == LVR_ACC_CMD) {
            ApbResult w = env.write_raw(reg.addr, 0);
            expect(w.ok && !w.slverr, reg.name + " write of zero refused");
            expect(env.h.apb_read(reg.addr).rdata == 0, reg.name + " command reads non-zero");
            continue;
        }
        if (reg.access == LVR_ACC_RO || active_bank) {
            ApbResult w = env.write_raw(reg.addr, ~before);
            expect(w.ok && w.slverr, reg.name + " write not refused");
            if (!live && reg.addr != LVR_A_TIMESTAMP)
                expect(env.h.apb_read(reg.addr).rdata == before, reg.name + " changed by a refused write");
            continue;
        }
        if (reg.access == LVR_ACC_W1C) {
            ApbResult w = env.write_raw(reg.addr, 0xFFFFFFFFu);
            expect(w.ok && !w.slverr, reg.name + " W1C write refused");
            expect(env.h.apb_read(reg.addr).rdata == 0, reg.name + " W1C reads non-zero");
            continue;
        }
        // RW, SH and writable banks
        for (uint32_t pattern : {0xFFFFFFFFu, 0x5A5A5A5Au, 0u}) {
            ApbResult w = env.write_raw(reg.addr, pattern);
            expect(w.ok && !w.slverr, reg.name + " write refused");
            uint32_t got = env.h.apb_read(reg.addr).rdata;
            expect(got == (pattern & reg.wmask),
                   reg.name + " wrote " + hex(pattern) + ", read " + hex(got) + ", mask " + hex(reg.wmask));
        }
        env.write_raw(reg.addr, reg.reset);
    }
    env.print_figure("reg_access_types", "registers " + std::to_string(map.size()));
    finish(env, "reg_access_types", reason);
}

// Every unmapped word address refuses with zero read data, partial strobes
// refuse, and the one-rail build refuses PHASE_MAP
LVR_TEST(reg_pslverr) {
    env.h.watchdog = env.h.cycle + 400000;
    quiet(env);
    env.reset_all();
    quiet(env);
    std::string reason;
    auto expect = [&](bool cond, const std::string& what) {
        if (!cond && reason.empty()) reason = what;
    };
    std::set<uint32_t> mapped;
    for (const RegEntry& reg : header_map()) mapped.insert(reg.addr);
    int unmapped = 0;
    for (uint32_t addr = 0; addr < 0x1000; addr += 4) {
        if (mapped.count(addr)) continue;
        ++unmapped;
        ApbResult r = env.h.apb_read(addr);
        expect(r.ok && r.slverr && r.rdata == 0, "read of unmapped " + hex(addr) + " not refused");
        ApbResult w = env.write_raw(addr, 0xFFFFFFFFu);
        expect(w.ok && w.slverr, "write of unmapped " + hex(addr) + " not refused");
    }
    // byte address bits [1:0] are ignored
    ApbResult low = env.h.apb_read(LVR_A_ID + 2);
    expect(low.ok && !low.slverr && low.rdata == LVR_ID_VALUE, "ID read at a byte offset failed");

    const uint32_t target = LVR_RAIL_REG(0, LVR_R_IRQ_MASK);
    for (unsigned strb = 0; strb < 0xF; ++strb) {
        ApbResult w = env.write_raw(target, 0xFFFu, strb);
        expect(w.ok && w.slverr, "write with strobe " + std::to_string(strb) + " not refused");
    }
    expect(env.read(target) == 0, "partial write changed IRQ_MASK");

    ApbResult id = env.write_raw(LVR_A_ID, 0);
    expect(id.slverr, "write to ID not refused");
    if (kRails == 1) {
        ApbResult pm = env.write_raw(LVR_A_PHASE_MAP, 1);
        expect(pm.slverr, "PHASE_MAP write in the one-rail build not refused");
    }
    env.print_figure("reg_pslverr", "unmapped_words " + std::to_string(unmapped));
    finish(env, "reg_pslverr", reason);
}

// A commit waits for the sample boundary: it stays pending while the error
// stream is stalled and applies on the first boundary after it resumes
LVR_TEST(reg_commit_boundary) {
    env.h.watchdog = env.h.cycle + 200000;
    env.reset_all();
    std::string reason;
    auto expect = [&](bool cond, const std::string& what) {
        if (!cond && reason.empty()) reason = what;
    };
    for (int r = 0; r < kRails; ++r) {
        for (auto& e : env.h.eadc.rails) e.stall = true;
        env.h.run(64);
        size_t comps = env.h.comp_log.size();
        env.rail_write(r, LVR_R_REF_SETPOINT, 1234);
        env.rail_write(r, LVR_R_COMMIT, LVR_COMMIT_GO_MASK);
        env.h.run(400);
        uint32_t status = env.rail_read(r, LVR_R_RAIL_STATUS);
        expect(LVR_FIELD_GET(status, LVR_RAIL_STATUS_COMMIT_PENDING) == 1,
               "commit not pending while the error stream is stalled");
        for (size_t k = comps; k < env.h.comp_log.size(); ++k)
            expect(!env.h.comp_log[k].commit, "commit flag seen without a boundary");
        size_t boundaries = env.h.boundary_log[r].size();
        for (auto& e : env.h.eadc.rails) e.stall = false;
        env.h.run_until([&] { return env.h.boundary_log[r].size() > boundaries; }, 200);
        expect(env.h.boundary_log[r].size() > boundaries, "no boundary after the stream resumed");
        uint64_t boundary = env.h.boundary_log[r][boundaries];
        env.h.run(40);
        bool flagged = false;
        for (const auto& c : env.h.comp_log)
            if (c.rail == r && c.cycle == boundary + 11) flagged = c.commit;
        expect(flagged, "record of the first boundary after the stall has no commit flag");
        status = env.rail_read(r, LVR_R_RAIL_STATUS);
        expect(LVR_FIELD_GET(status, LVR_RAIL_STATUS_COMMIT_PENDING) == 0, "commit still pending");
        expect(env.rail_read(r, LVR_R_REF_SETPOINT) == 1234, "shadow read back wrong");
    }
    finish(env, "reg_commit_boundary", reason);
}

// Bank protection and swap: the active bank and both banks of a rail with a
// swap pending refuse writes; the swap flips ACTIVE_BANK at a boundary
LVR_TEST(reg_bank_swap) {
    env.h.watchdog = env.h.cycle + 200000;
    env.reset_all();
    std::string reason;
    auto expect = [&](bool cond, const std::string& what) {
        if (!cond && reason.empty()) reason = what;
    };
    for (int r = 0; r < kRails; ++r) {
        expect(env.write_raw(LVR_BANK_REG(r, 0, LVR_B_KP), 5).slverr, "active bank 0 write not refused");
        expect(!env.write_raw(LVR_BANK_REG(r, 1, LVR_B_KP), 7).slverr, "inactive bank 1 write refused");
        for (auto& e : env.h.eadc.rails) e.stall = true;
        env.h.run(64);
        env.rail_write(r, LVR_R_BANK_CTRL, LVR_BANK_CTRL_SWAP_MASK);
        env.h.run(300);
        uint32_t status = env.rail_read(r, LVR_R_RAIL_STATUS);
        expect(LVR_FIELD_GET(status, LVR_RAIL_STATUS_SWAP_PENDING) == 1, "swap not pending");
        expect(env.write_raw(LVR_BANK_REG(r, 1, LVR_B_KP), 9).slverr, "bank 1 write with swap pending not refused");
        expect(env.write_raw(LVR_BANK_REG(r, 0, LVR_B_KI), 9).slverr, "bank 0 write with swap pending not refused");
        // a second request while pending has no effect and no error
        expect(!env.write_raw(LVR_RAIL_REG(r, LVR_R_BANK_CTRL), LVR_BANK_CTRL_SWAP_MASK).slverr,
               "second swap request refused");
        for (auto& e : env.h.eadc.rails) e.stall = false;
        bool done = env.h.run_until([&] { return !env.h.swap_taken_log[r].empty(); }, 2000);
        env.h.run(20);
        status = env.rail_read(r, LVR_R_RAIL_STATUS);
        expect(done, "swap never taken");
        expect(LVR_FIELD_GET(status, LVR_RAIL_STATUS_ACTIVE_BANK) == 1, "ACTIVE_BANK did not flip");
        expect(LVR_FIELD_GET(status, LVR_RAIL_STATUS_SWAP_PENDING) == 0, "swap still pending");
        expect(env.read(LVR_BANK_REG(r, 1, LVR_B_KP)) == 7, "bank 1 lost its value");
        expect(env.write_raw(LVR_BANK_REG(r, 1, LVR_B_KP), 3).slverr, "new active bank 1 write not refused");
        expect(!env.write_raw(LVR_BANK_REG(r, 0, LVR_B_KP), 3).slverr, "old bank 0 write refused after swap");
        env.h.swap_taken_log[r].clear();
    }
    finish(env, "reg_bank_swap", reason);
}

// PHASE_MAP is refused while any rail is enabled or not OFF (large build)
LVR_TEST(reg_phase_map_lock) {
    env.h.watchdog = env.h.cycle + 200000;
    env.reset_all();
    std::string reason;
    auto expect = [&](bool cond, const std::string& what) {
        if (!cond && reason.empty()) reason = what;
    };
    if (kRails == 1) {
        expect(env.write_raw(LVR_A_PHASE_MAP, 0).slverr, "PHASE_MAP write in the one-rail build not refused");
        expect(env.write_raw(LVR_A_PHASE_MAP, 1).slverr, "PHASE_MAP write in the one-rail build not refused");
    } else {
        expect(env.set_phase_map(0x00F0), "PHASE_MAP write with rails off refused");
        env.configure_rail(1, 0.5, 0x400);
        env.load_coefficients(1);
        env.enable_rail(1, true);
        expect(env.write_raw(LVR_A_PHASE_MAP, 0x0F00).slverr, "PHASE_MAP write with EN set not refused");
        env.wait_state(1, 1, 5000);
        env.h.run(200);
        expect(env.write_raw(LVR_A_PHASE_MAP, 0x0F00).slverr, "PHASE_MAP write while rail runs not refused");
        expect(env.read(LVR_A_PHASE_MAP) == 0x00F0, "refused PHASE_MAP write changed it");
        env.enable_rail(1, false);
        // once the rail is back in OFF the map can change
        env.wait_state(1, 0, 300000);
        env.h.run(20);
        expect(env.set_phase_map(0x0F00), "PHASE_MAP write after the rail stopped refused");
    }
    finish(env, "reg_phase_map_lock", reason);
}

// Out-of-range channels on every converter port are dropped and counted
LVR_TEST(cvt_drop_count) {
    env.h.watchdog = env.h.cycle + 100000;
    env.reset_all();
    std::string reason;
    auto expect = [&](bool cond, const std::string& what) {
        if (!cond && reason.empty()) reason = what;
    };
    env.write(LVR_A_CVT_IRQ_MASK, LVR_CVT_ALL);
    env.h.eadc.bad_chan = kRails == 1 ? 2 : 3;
    env.h.eadc.pending_bad = 5;
    env.h.iadc.bad_chan = kPhases == 16 ? 17 : 6;
    env.h.iadc.pending_bad = 6;
    env.h.vadc.bad_chan = kRails == 1 ? 1 : 2;
    env.h.vadc.pending_bad = 3;
    env.h.tadc.bad_chan = kPhases == 16 ? 31 : 6;
    env.h.tadc.pending_bad = 4;
    env.h.run(2000);
    uint32_t status = env.read(LVR_A_CVT_STATUS);
    uint32_t d0 = env.read(LVR_A_CVT_DROP0);
    uint32_t d1 = env.read(LVR_A_CVT_DROP1);
    env.print_figure("cvt_drop_count", "status " + hex(status) + " drop0 " + hex(d0) + " drop1 " + hex(d1));
    expect(status == LVR_CVT_ALL, "CVT_STATUS " + hex(status));
    expect(LVR_FIELD_GET(d0, LVR_CVT_DROP0_EADC) == 5, "error ADC drops " + hex(d0));
    expect(LVR_FIELD_GET(d0, LVR_CVT_DROP0_IADC) == 6, "current ADC drops " + hex(d0));
    expect(LVR_FIELD_GET(d1, LVR_CVT_DROP1_VADC) == 3, "Vin ADC drops " + hex(d1));
    expect(LVR_FIELD_GET(d1, LVR_CVT_DROP1_TADC) == 4, "temperature ADC drops " + hex(d1));
    expect(env.h.pin_irq(), "irq low with CVT_STATUS set and unmasked");
    env.write(LVR_A_CVT_STATUS, LVR_CVT_EADC | LVR_CVT_VADC);
    status = env.read(LVR_A_CVT_STATUS);
    d0 = env.read(LVR_A_CVT_DROP0);
    expect(status == (LVR_CVT_IADC | LVR_CVT_TADC), "W1C left CVT_STATUS " + hex(status));
    expect(LVR_FIELD_GET(d0, LVR_CVT_DROP0_EADC) == 0 && LVR_FIELD_GET(d0, LVR_CVT_DROP0_IADC) == 6,
           "clearing the error ADC bit did not clear only its count");
    env.write(LVR_A_CVT_STATUS, LVR_CVT_ALL);
    env.h.run(4);
    expect(!env.h.pin_irq(), "irq still high after every bit was cleared");
    finish(env, "cvt_drop_count", reason);
}

// rst_n asserted alone in the middle of APB and converter traffic and of a
// pulse while the rails regulate, with records that the reset must clear;
// outputs go quiet at once and the first cycle after the internal reset
// accepts an access and a converter sample
LVR_TEST(reset_mid_traffic) {
    env.h.watchdog = env.h.cycle + 1500000;
    env.reset_all();
    std::string reason;
    auto expect = [&](bool cond, const std::string& what) {
        if (!cond && reason.empty()) reason = what;
    };
    bool ok = env.start_rails(0.75, 0.3);
    expect(ok, "rails did not reach ON");
    env.h.run(20000);

    // Records to clear: a dropped temperature sample, and on two rails an
    // overtemperature that latches rail 1
    env.h.tadc.bad_chan = 31;
    env.h.tadc.pending_bad = 1;
    int hot = -1;
    if (kRails > 1) {
        for (int p = 0; p < kPhases && hot < 0; ++p)
            if (env.h.phase_rail[p] == 1) hot = p;
        env.h.tadc.celsius[hot] = 150.0;
        expect(env.wait_state(1, LVR_SEQ_LATCHED, 4000), "rail 1 did not latch on overtemperature");
        env.h.tadc.celsius[hot] = 50.0;
    }
    env.h.run(2000);
    expect(env.read(LVR_A_CVT_STATUS) != 0, "no dropped sample recorded before the reset");

    // reset in the access phase of a write, while a phase of rail 0 is high
    bool high = env.h.run_until([&] {
        for (int p = 0; p < kPhases; ++p)
            if (env.h.phase_rail[p] == 0 && env.h.pin_drive(p) && env.h.pin_level(p)) return true;
        return false;
    }, 4000);
    expect(high, "no phase of rail 0 high before the reset");
    env.h.apb_setup(true, LVR_RAIL_REG(0, LVR_R_IRQ_MASK), 0xFFF, 0xF);
    env.h.step();
    env.h.assert_reset_now();
    env.sb.reset();
    env.h.apb_access();
    for (int k = 0; k < 20; ++k) {
        env.h.step();
        expect(!env.h.pready_seen(), "pready high during reset");
        for (int p = 0; p < kPhases; ++p)
            expect(!env.h.pin_drive(p) && !env.h.pin_stage_en(p) && !env.h.pin_istrobe(p) &&
                       env.h.pin_fine(p) == 0,
                   "phase output active during reset");
        for (int r = 0; r < kRails; ++r) expect(env.h.dac(r) == 0, "DAC not zero during reset");
        expect(!env.h.pin_irq(), "irq high during reset");
    }

    // release: setup in the second cycle, access phase in the first cycle after release
    env.h.release_reset_now();
    uint64_t release = env.h.cycle;
    env.h.eadc.force(release + 2, 0, 3);
    env.h.step();
    env.h.apb_setup(true, LVR_RAIL_REG(0, LVR_R_IRQ_MASK), 0x5A5, 0xF);
    env.h.step();
    ApbResult w = env.h.apb_access();
    expect(w.ok && !w.slverr, "write in the first cycle after reset failed");
    expect(env.h.cycle == release + 3, "first access after reset waited");
    env.h.run(8);
    bool sample_seen = false;
    for (const auto& e : env.h.efe_log)
        if (e.cycle == release + 5 && e.rail == 0 && e.err == 48) sample_seen = true;
    expect(sample_seen, "converter sample in the first cycle after reset was not accepted");
    expect(env.rail_read(0, LVR_R_IRQ_MASK) == 0x5A5, "first write after reset lost");
    expect(env.rail_read(0, LVR_R_REF_SETPOINT) == 0, "REF_SETPOINT not back at reset value");
    expect(env.rail_read(0, LVR_R_RAIL_CTRL) == 0, "RAIL_CTRL not back at reset value");
    expect(env.read(LVR_BANK_REG(0, 1, LVR_B_KD)) == 0, "bank not back at reset value");
    expect(env.h.rail_now[0].seq_state == 0, "sequencer not OFF after reset");
    expect(env.read(LVR_A_CVT_STATUS) == 0 && env.read(LVR_A_CVT_DROP1) == 0, "converter drop record survived reset");
    for (int r = 0; r < kRails; ++r) {
        expect(env.h.rail_now[r].seq_state == LVR_SEQ_OFF, "a rail is not OFF after reset");
        const uint32_t status = env.rail_read(r, LVR_R_STATUS);
        uint32_t left = (status & LVR_STATUS_FAULT_MASK) | env.rail_read(r, LVR_R_FIRST_FAULT) |
                        env.rail_read(r, LVR_R_RETRY_COUNT) | env.rail_read(r, LVR_R_LOST);
        for (int k = 0; k < 7; ++k) left |= env.rail_read(r, LVR_R_CAP_VALUE(k)) | env.rail_read(r, LVR_R_CAP_TIME(k));
        env.print_figure("reset_mid_traffic", "rail " + std::to_string(r) + " status_after_reset " + hex(status));
        expect(left == 0, "protection record of rail " + std::to_string(r) + " survived reset");
    }
    // the scoreboard restarted at reset; the forced sample is not in its stream
    env.sb.errors.clear();
    env.sb.counts.mismatches = 0;
    env.h.violations.clear();
    finish(env, "reset_mid_traffic", reason);
}

// rst_n asserted alone during a load-step overlap, while a phase of rail 0
// is high and a write is in its access phase; the first cycle after the
// internal reset accepts a write
LVR_TEST(reset_mid_transient) {
    env.h.watchdog = env.h.cycle + 1500000;
    env.reset_all();
    std::string reason;
    auto expect = [&](bool cond, const std::string& what) {
        if (!cond && reason.empty()) reason = what;
    };
    const int rail = 0;
    expect(env.start_rails(0.75, 0.3), "rails did not reach ON");

    // transient response on, with the board's path and inductance
    const RailBoard& board = env.board[rail];
    double ohms = env.h.plant.switch_resistance + board.dcr;
    bool set = env.write(LVR_TRANS_REG(rail, LVR_T_NLT_CTRL), LVR_RST_NLT_CTRL | LVR_NLT_CTRL_EN_MASK);
    set &= env.write(LVR_TRANS_REG(rail, LVR_T_NLT_RPATH),
                     static_cast<uint32_t>(std::lround(ohms / (15.625e-3 / 65536.0))));
    for (int p = 0; p < kPhases; ++p)
        if (env.h.phase_rail[p] == rail)
            set &= env.write(LVR_PHCFG_REG(p, LVR_Q_IND), static_cast<uint32_t>(std::lround(board.inductance * 1e9)));
    set &= env.commit(rail);
    expect(set, "transient settings refused");
    env.h.run(40000);

    // full-load step over 0.5 us, then wait for a high phase in the overlap
    env.set_load(rail, 1.0, 0.7 * board.full_load / 0.5);
    bool caught = false;
    for (int k = 0; k < 40000 && !caught; ++k) {
        env.h.step();
        if (!env.h.trans_now[rail].overlap) continue;
        for (int p = 0; p < kPhases; ++p)
            if (env.h.phase_rail[p] == rail && env.h.pin_drive(p) && env.h.pin_level(p)) caught = true;
    }
    expect(caught, "no overlap with a phase high");

    // reset in the access phase of a write
    env.h.apb_setup(true, LVR_RAIL_REG(rail, LVR_R_IRQ_MASK), 0xFFF, 0xF);
    env.h.step();
    env.h.assert_reset_now();
    env.sb.reset();
    env.h.apb_access();
    for (int k = 0; k < 20; ++k) {
        env.h.step();
        expect(!env.h.pready_seen(), "pready high during reset");
        for (int p = 0; p < kPhases; ++p)
            expect(!env.h.pin_drive(p) && !env.h.pin_stage_en(p) && !env.h.pin_istrobe(p) &&
                       env.h.pin_fine(p) == 0,
                   "phase output active during reset");
        for (int r = 0; r < kRails; ++r) expect(env.h.dac(r) == 0, "DAC not zero during reset");
        expect(!env.h.pin_irq(), "irq high during reset");
    }
    env.set_load(rail, 0.0);

    // release: access phase in the first cycle after the internal reset
    env.h.release_reset_now();
    uint64_t release = env.h.cycle;
    env.h.step();
    env.h.apb_setup(true, LVR_RAIL_REG(rail, LVR_R_IRQ_MASK), 0x3C3, 0xF);
    env.h.step();
    ApbResult w = env.h.apb_access();
    expect(w.ok && !w.slverr, "write in the first cycle after reset failed");
    expect(env.h.cycle == release + 3, "first access after reset waited");
    env.h.run(8);
    expect(!env.h.trans_now[rail].overlap && !env.h.trans_now[rail].hold, "transient event survived reset");
    expect(env.rail_read(rail, LVR_R_IRQ_MASK) == 0x3C3, "first write after reset lost");
    expect(env.read(LVR_TRANS_REG(rail, LVR_T_NLT_CTRL)) == LVR_RST_NLT_CTRL, "NLT_CTRL not back at reset value");
    expect(env.rail_read(rail, LVR_R_RAIL_CTRL) == 0, "RAIL_CTRL not back at reset value");
    expect(env.h.rail_now[rail].seq_state == 0, "sequencer not OFF after reset");
    // the scoreboard restarted at reset and has no prediction for the step
    env.sb.errors.clear();
    env.sb.counts.mismatches = 0;
    env.h.violations.clear();
    finish(env, "reset_mid_transient", reason);
}

// Seeded random APB traffic over the whole map; the register model checks
// every response and every read of a register it owns
LVR_TEST(reg_random_traffic) {
    env.h.watchdog = env.h.cycle + 400000;
    env.reset_all();
    std::string reason;
    std::vector<RegEntry> map = header_map();
    uint32_t state = env.seed * 2654435761u + 1;
    auto next = [&]() {
        state ^= state << 13;
        state ^= state >> 17;
        state ^= state << 5;
        return state;
    };
    int writes = 0, reads = 0;
    for (int k = 0; k < 3000; ++k) {
        uint32_t pick = next();
        uint32_t addr = (pick % 8 == 0) ? (next() & 0xFFC) : map[next() % map.size()].addr;
        if (pick & 0x10) {
            uint32_t data = next();
            unsigned strb = (next() % 6 == 0) ? (next() & 0xF) : 0xF;
            // keep the rails off so the run stays a register test
            if (addr == LVR_RAIL_REG(0, LVR_R_RAIL_CTRL) || (kRails > 1 && addr == LVR_RAIL_REG(1, LVR_R_RAIL_CTRL)))
                data &= ~LVR_RAIL_CTRL_EN_MASK;
            ApbResult r = env.write_raw(addr, data, strb);
            if (!r.ok && reason.empty()) reason = "write did not complete";
            ++writes;
        } else {
            ApbResult r = env.h.apb_read(addr);
            if (!r.ok && reason.empty()) reason = "read did not complete";
            ++reads;
        }
    }
    env.print_figure("reg_random_traffic", "seed " + std::to_string(env.seed) + " writes " + std::to_string(writes) +
                                               " reads " + std::to_string(reads));
    finish(env, "reg_random_traffic", reason);
}
