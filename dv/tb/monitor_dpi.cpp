#include "monitor.h"

#include "svdpi.h"

MonitorSink* g_monitor_sink = nullptr;
uint64_t g_monitor_cycle = 0;
CurrentSink* g_current_sink = nullptr;
TransientSink* g_transient_sink = nullptr;

extern "C" void lvr_mon_cvt(int eadc, int iadc, int vadc, int tadc, int drop) {
    if (!g_monitor_sink) return;
    CvtLevels c;
    c.eadc_ok = eadc;
    c.iadc_ok = iadc;
    c.vadc_ok = vadc;
    c.tadc_ok = tadc;
    c.drop = static_cast<uint32_t>(drop);
    g_monitor_sink->on_cvt(c);
}

extern "C" void lvr_mon_efe(int rail, int err, int sat, int outlier) {
    if (!g_monitor_sink) return;
    g_monitor_sink->on_efe({g_monitor_cycle, rail, err, sat != 0, outlier != 0});
}

extern "C" void lvr_mon_comp(int rail, int u, int commit, int swap, int run) {
    if (!g_monitor_sink) return;
    g_monitor_sink->on_comp(
        {g_monitor_cycle, rail, static_cast<uint32_t>(u), commit != 0, swap != 0, run != 0});
}

extern "C" void lvr_mon_ff(int rail, int ton, int commit, int swap, int run) {
    if (!g_monitor_sink) return;
    g_monitor_sink->on_ff(
        {g_monitor_cycle, rail, static_cast<uint32_t>(ton), commit != 0, swap != 0, run != 0});
}

extern "C" void lvr_mon_rail(int rail, int seq_state, int dac, int ref_st, int ref_flags,
                             int comp_flags, int prot_flags, int period, int ceiling, int vin,
                             int count, int faults) {
    if (!g_monitor_sink) return;
    RailLevels l;
    l.seq_state = seq_state;
    l.dac = static_cast<uint32_t>(dac);
    l.ref_state = ref_st;
    l.prebias = ref_flags & 1;
    l.de = (ref_flags >> 1) & 1;
    l.down = (ref_flags >> 2) & 1;
    l.ss_done = (ref_flags >> 3) & 1;
    l.stop_done = (ref_flags >> 4) & 1;
    l.abs_check = (ref_flags >> 5) & 1;
    l.de_en = (ref_flags >> 6) & 1;
    l.boundary = comp_flags & 1;
    l.swap_ready = (comp_flags >> 1) & 1;
    l.swap_taken = (comp_flags >> 2) & 1;
    l.clamp_hi = (comp_flags >> 3) & 1;
    l.clamp_lo = (comp_flags >> 4) & 1;
    l.overrun = (comp_flags >> 5) & 1;
    l.dsat = (comp_flags >> 6) & 1;
    l.dcm_light = (comp_flags >> 7) & 1;
    l.capped = (comp_flags >> 8) & 1;
    l.dcm_u = (static_cast<uint32_t>(comp_flags) >> 9) & 0x3FFFF;
    l.start = prot_flags & 1;
    l.run = (prot_flags >> 1) & 1;
    l.shutdown = (prot_flags >> 2) & 1;
    l.hold_low = (prot_flags >> 3) & 1;
    l.period_start = (prot_flags >> 4) & 1;
    l.stale = (prot_flags >> 5) & 1;
    l.active_bank = (prot_flags >> 6) & 1;
    l.swap_pending = (prot_flags >> 7) & 1;
    l.commit_armed = (prot_flags >> 8) & 1;
    l.rail_en = (prot_flags >> 9) & 1;
    l.period = static_cast<uint32_t>(period);
    l.ceiling = static_cast<uint32_t>(ceiling);
    l.vin = static_cast<uint32_t>(vin) & 0xFFF;
    l.vin_valid = (vin >> 12) & 1;
    l.count = static_cast<uint32_t>(count);
    l.fault_status = static_cast<uint32_t>(faults) & 0x7F;
    l.first_fault = (static_cast<uint32_t>(faults) >> 7) & 0x7F;
    g_monitor_sink->on_rail(rail, l);
}

extern "C" void lvr_mon_phase(int phase, int flags, int offset, int ramp_scale, int ton) {
    if (!g_monitor_sink) return;
    PhaseLevels l;
    l.active = flags & 1;
    l.ramping = (flags >> 2) & 1;
    l.fault = (flags >> 3) & 1;
    l.de = (flags >> 4) & 1;
    l.ton_valid = (flags >> 5) & 1;
    l.offset = static_cast<uint32_t>(offset);
    l.ramp_scale = static_cast<uint32_t>(ramp_scale);
    l.ton = static_cast<uint32_t>(ton);
    g_monitor_sink->on_phase(phase, l);
}

extern "C" void lvr_mon_cur_rail(int rail, int total, int est_total, int count, int flags, int cfg_isn_lo,
                                 int cfg_isn_hi, int cfg_bal, int oc, int toc) {
    if (!g_current_sink) return;
    CurrentRailLevels l;
    l.total = total;
    l.est_total = est_total;
    l.est_present = (flags >> 7) & 1;
    l.count = static_cast<uint32_t>(count);
    l.total_valid = flags & 1;
    l.unexp = (flags >> 1) & 1;
    l.overrun = (flags >> 2) & 1;
    l.temp_err = (flags >> 3) & 1;
    l.respace = (flags >> 4) & 1;
    l.nlt_hold = (flags >> 5) & 1;
    l.skipping = (flags >> 6) & 1;
    uint64_t isn = static_cast<uint32_t>(cfg_isn_lo) | (static_cast<uint64_t>(static_cast<uint32_t>(cfg_isn_hi)) << 32);
    l.vf = static_cast<uint32_t>(isn & 0xFFF);
    l.retire = static_cast<uint32_t>((isn >> 12) & 0xF);
    l.tc = static_cast<uint32_t>((isn >> 16) & 0xFFF);
    l.tref = static_cast<uint32_t>((isn >> 28) & 0x3FF);
    uint32_t bal = static_cast<uint32_t>(cfg_bal);
    l.bal_en = bal & 1;
    l.kp = (bal >> 1) & 0xFF;
    l.ki = (bal >> 9) & 0xFF;
    l.bal_limit = (bal >> 17) & 0xFFF;
    l.oc_lim = static_cast<uint32_t>(oc) & 0x7FFF;
    l.oc_cnt = (static_cast<uint32_t>(oc) >> 15) & 0xF;
    l.toc_lim = static_cast<uint32_t>(toc) & 0xFFFFF;
    g_current_sink->on_current_rail(rail, l);
}

extern "C" void lvr_mon_cur_phase(int phase, int flags, int strobe_ton, int phase_i, int est, int cap, int trim,
                                  int cal, int ind) {
    if (!g_current_sink) return;
    CurrentPhaseLevels l;
    l.istrobe = flags & 1;
    l.strobe_de = (flags >> 1) & 1;
    l.oc_cut = (flags >> 2) & 1;
    l.skip = (flags >> 3) & 1;
    l.strobe_ton = static_cast<uint32_t>(strobe_ton);
    l.phase_i = phase_i;
    l.est = est;
    l.cap = static_cast<uint32_t>(cap);
    l.trim = trim;
    l.cal_offset = static_cast<uint32_t>(cal) & 0x3FF;
    l.cal_gain = (static_cast<uint32_t>(cal) >> 10) & 0x7FF;
    l.ind = static_cast<uint32_t>(ind);
    g_current_sink->on_current_phase(phase, l);
}

extern "C" void lvr_mon_isn(int rail, int phase, int retire, int mid, int avg, int ton, int duty, int de) {
    if (!g_current_sink) return;
    g_current_sink->on_isn({g_monitor_cycle, rail, phase, retire != 0, mid, avg, static_cast<uint32_t>(ton),
                            static_cast<uint32_t>(duty), de != 0});
}

extern "C" void lvr_mon_cur_inputs(int iadc, int tadc, int phase_map) {
    if (!g_current_sink) return;
    CurrentInputs in;
    in.iadc_data = static_cast<uint32_t>(iadc) & 0x3FF;
    in.iadc_chan = (static_cast<uint32_t>(iadc) >> 10) & 0x1F;
    in.iadc_ok = (iadc >> 15) & 1;
    in.tadc_data = static_cast<uint32_t>(tadc) & 0x3FF;
    in.tadc_chan = (static_cast<uint32_t>(tadc) >> 10) & 0x1F;
    in.tadc_ok = (tadc >> 15) & 1;
    in.phase_map = static_cast<uint32_t>(phase_map);
    g_current_sink->on_current_cycle(g_monitor_cycle, in);
}

extern "C" void lvr_mon_trans_rail(int rail, int flags, int fill_u, int droop, int load_est) {
    if (!g_transient_sink) return;
    TransientRailLevels l;
    l.overlap = flags & 1;
    l.blank = (flags >> 1) & 1;
    l.hold = (flags >> 2) & 1;
    l.fast_add = (flags >> 3) & 1;
    l.event = (flags >> 4) & 1;
    l.fill = (flags >> 5) & 1;
    l.ref_slew = (flags >> 6) & 1;
    l.phm_fast = (flags >> 7) & 1;
    l.load_valid = (flags >> 8) & 1;
    l.load_present = (flags >> 9) & 1;
    l.load_est = load_est;
    l.fill_u = static_cast<uint32_t>(fill_u);
    l.droop = droop;
    g_transient_sink->on_transient_rail(rail, l);
}

extern "C" void lvr_mon_trans_phase(int phase, int track) {
    if (!g_transient_sink) return;
    TransientPhaseLevels l;
    l.track = track != 0;
    g_transient_sink->on_transient_phase(phase, l);
}
