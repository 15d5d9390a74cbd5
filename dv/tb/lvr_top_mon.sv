// Stream monitor bound into lvr_top; hands every record to the C++ scoreboard

module lvr_top_mon #(
    parameter integer NUM_RAILS  = 1,
    parameter integer NUM_PHASES = 6
) (
    input wire                     clk,
    input wire                     eadc_ok,
    input wire                     iadc_ok,
    input wire                     vadc_ok,
    input wire                     tadc_ok,
    input wire [              3:0] cvt_drop,
    input wire                     efe_valid,
    input wire [              1:0] efe_rail,
    input wire [             17:0] efe_err,
    input wire                     efe_sat,
    input wire                     efe_outlier,
    input wire [ NUM_RAILS*13-1:0] ref_dac,
    input wire [  NUM_RAILS*3-1:0] ref_state,
    input wire [    NUM_RAILS-1:0] ref_prebias,
    input wire [    NUM_RAILS-1:0] ref_de,
    input wire [    NUM_RAILS-1:0] ref_down,
    input wire [    NUM_RAILS-1:0] ref_ss_done,
    input wire [    NUM_RAILS-1:0] ref_stop_done,
    input wire [    NUM_RAILS-1:0] ref_abs_check,
    input wire [    NUM_RAILS-1:0] comp_boundary,
    input wire [    NUM_RAILS-1:0] comp_swap_ready,
    input wire [    NUM_RAILS-1:0] comp_swap_taken,
    input wire                     comp_valid,
    input wire [              1:0] comp_rail,
    input wire [             17:0] comp_u,
    input wire                     comp_commit,
    input wire                     comp_swap,
    input wire                     comp_run,
    input wire [    NUM_RAILS-1:0] comp_clamp_hi,
    input wire [    NUM_RAILS-1:0] comp_clamp_lo,
    input wire [    NUM_RAILS-1:0] comp_overrun,
    input wire [    NUM_RAILS-1:0] comp_dsat,
    input wire [    NUM_RAILS-1:0] dcm_light,
    input wire [ NUM_RAILS*18-1:0] dcm_u,
    input wire [    NUM_RAILS-1:0] pwm_capped,
    input wire                     ff_valid,
    input wire [              1:0] ff_rail,
    input wire [             19:0] ff_ton,
    input wire                     ff_commit,
    input wire                     ff_swap,
    input wire                     ff_run,
    input wire [ NUM_RAILS*18-1:0] ff_ceiling,
    input wire [ NUM_RAILS*12-1:0] ff_vin,
    input wire [    NUM_RAILS-1:0] ff_vin_valid,
    input wire [   NUM_PHASES-1:0] phm_active,
    input wire [  NUM_RAILS*5-1:0] phm_count,
    input wire [NUM_PHASES*11-1:0] phm_offset,
    input wire [   NUM_PHASES-1:0] phm_ramping,
    input wire [ NUM_PHASES*5-1:0] phm_ramp_scale,
    input wire [    NUM_RAILS-1:0] pwm_period_start,
    input wire [ NUM_RAILS*11-1:0] pwm_period,
    input wire [   NUM_PHASES-1:0] pwm_ph_ton_valid,
    input wire [NUM_PHASES*20-1:0] pwm_ph_ton,
    input wire [   NUM_PHASES-1:0] pwm_de,
    input wire [    NUM_RAILS-1:0] pwm_stale,
    input wire [  NUM_RAILS*3-1:0] prot_state,
    input wire [    NUM_RAILS-1:0] prot_start,
    input wire [    NUM_RAILS-1:0] prot_run,
    input wire [    NUM_RAILS-1:0] prot_shutdown,
    input wire [    NUM_RAILS-1:0] prot_hold_low,
    input wire [   NUM_PHASES-1:0] prot_phase_fault,
    input wire [  NUM_RAILS*7-1:0] prot_fault_status,
    input wire [  NUM_RAILS*7-1:0] prot_first_fault,
    input wire [    NUM_RAILS-1:0] reg_active_bank,
    input wire [    NUM_RAILS-1:0] reg_swap_pending,
    input wire [    NUM_RAILS-1:0] reg_commit_armed,
    input wire [    NUM_RAILS-1:0] reg_rail_en,
    input wire [ NUM_RAILS*50-1:0] reg_cfg_pwm,
    input wire [              9:0] iadc_data,
    input wire [              4:0] iadc_chan,
    input wire [              9:0] tadc_data,
    input wire [              4:0] tadc_chan,
    input wire [   NUM_PHASES-1:0] istrobe,
    input wire [NUM_PHASES*20-1:0] pwm_strobe_ton,
    input wire [   NUM_PHASES-1:0] pwm_strobe_de,
    input wire [   NUM_PHASES-1:0] pwm_ph_skip,
    input wire [    NUM_RAILS-1:0] pwm_skipping,
    input wire                     isn_valid,
    input wire [              1:0] isn_rail,
    input wire [              4:0] isn_phase,
    input wire                     isn_retire,
    input wire [             15:0] isn_mid,
    input wire [             15:0] isn_avg,
    input wire [             19:0] isn_ton,
    input wire [             15:0] isn_duty,
    input wire                     isn_de,
    input wire [NUM_PHASES*16-1:0] isn_phase_i,
    input wire [NUM_PHASES*16-1:0] isn_est,
    input wire [NUM_PHASES*16-1:0] isn_cap,
    input wire [ NUM_RAILS*20-1:0] isn_est_total,
    input wire [             31:0] isn_est_bits,
    input wire [ NUM_RAILS*20-1:0] isn_total,
    input wire [  NUM_RAILS*5-1:0] isn_count,
    input wire [    NUM_RAILS-1:0] isn_total_valid,
    input wire [    NUM_RAILS-1:0] isn_unexp,
    input wire [    NUM_RAILS-1:0] isn_overrun,
    input wire [    NUM_RAILS-1:0] isn_temp_err,
    input wire [NUM_PHASES*12-1:0] bal_trim,
    input wire [    NUM_RAILS-1:0] phm_respace,
    input wire [    NUM_RAILS-1:0] nlt_hold,
    input wire [   NUM_PHASES-1:0] prot_oc_cut,
    input wire [   NUM_PHASES-1:0] reg_phase_map,
    input wire [NUM_PHASES*21-1:0] reg_isn_cal,
    input wire [NUM_PHASES*10-1:0] reg_ph_ind,
    input wire [ NUM_RAILS*38-1:0] reg_cfg_isn,
    input wire [ NUM_RAILS*29-1:0] reg_cfg_bal,
    input wire [NUM_RAILS*206-1:0] reg_cfg_prot,
    input wire [    NUM_RAILS-1:0] nlt_overlap,
    input wire [    NUM_RAILS-1:0] nlt_blank,
    input wire [    NUM_RAILS-1:0] nlt_fast_add,
    input wire [    NUM_RAILS-1:0] nlt_event,
    input wire [    NUM_RAILS-1:0] nlt_fill,
    input wire [ NUM_RAILS*18-1:0] nlt_fill_u,
    input wire [ NUM_RAILS*20-1:0] nlt_load_est,
    input wire [    NUM_RAILS-1:0] nlt_load_valid,
    input wire [             31:0] nlt_load_bits,
    input wire [   NUM_PHASES-1:0] phm_track,
    input wire [    NUM_RAILS-1:0] phm_fast,
    input wire [ NUM_RAILS*18-1:0] ff_droop,
    input wire [    NUM_RAILS-1:0] ref_slew
);

  `include "lvr_params.vh"
  `include "lvr_cfg.vh"

  import "DPI-C" function void lvr_mon_cvt(
    input int eadc,
    input int iadc,
    input int vadc,
    input int tadc,
    input int drop
  );
  import "DPI-C" function void lvr_mon_efe(
    input int rail,
    input int err,
    input int sat,
    input int outlier
  );
  import "DPI-C" function void lvr_mon_comp(
    input int rail,
    input int u,
    input int commit,
    input int swap,
    input int run
  );
  import "DPI-C" function void lvr_mon_ff(
    input int rail,
    input int ton,
    input int commit,
    input int swap,
    input int run
  );
  import "DPI-C" function void lvr_mon_rail(
    input int rail,
    input int seq_state,
    input int dac,
    input int ref_st,
    input int ref_flags,
    input int comp_flags,
    input int prot_flags,
    input int period,
    input int ceiling,
    input int vin,
    input int count,
    input int faults
  );
  import "DPI-C" function void lvr_mon_phase(
    input int phase,
    input int flags,
    input int offset,
    input int ramp_scale,
    input int ton
  );

  import "DPI-C" function void lvr_mon_cur_rail(
    input int rail,
    input int total,
    input int est_total,
    input int count,
    input int flags,
    input int cfg_isn_lo,
    input int cfg_isn_hi,
    input int cfg_bal,
    input int oc,
    input int toc
  );
  import "DPI-C" function void lvr_mon_cur_phase(
    input int phase,
    input int flags,
    input int strobe_ton,
    input int phase_i,
    input int est,
    input int cap,
    input int trim,
    input int cal,
    input int ind
  );
  import "DPI-C" function void lvr_mon_isn(
    input int rail,
    input int phase,
    input int retire,
    input int mid,
    input int avg,
    input int ton,
    input int duty,
    input int de
  );
  import "DPI-C" function void lvr_mon_cur_inputs(
    input int iadc,
    input int tadc,
    input int phase_map
  );

  import "DPI-C" function void lvr_mon_trans_rail(
    input int rail,
    input int flags,
    input int fill_u,
    input int droop,
    input int load_est
  );
  import "DPI-C" function void lvr_mon_trans_phase(
    input int phase,
    input int track
  );

  integer r;
  integer p;

  // The estimate and load nets are bound by name and are missing from an
  // lvr_top without the current estimate. The bind then makes one-bit
  // implicit nets that read zero, and the widths tell the harness so.
  wire est_present = isn_est_bits == NUM_PHASES * LVR_I_W;
  wire load_present = nlt_load_bits == NUM_RAILS * LVR_ITOT_W;

  always @(posedge clk) begin
    lvr_mon_cvt({31'd0, eadc_ok}, {31'd0, iadc_ok}, {31'd0, vadc_ok}, {31'd0, tadc_ok}, {
                28'd0, cvt_drop});

    if (efe_valid) begin
      lvr_mon_efe({30'd0, efe_rail}, {{14{efe_err[17]}}, efe_err}, {31'd0, efe_sat}, {
                  31'd0, efe_outlier});
    end

    if (comp_valid) begin
      lvr_mon_comp({30'd0, comp_rail}, {14'd0, comp_u}, {31'd0, comp_commit}, {31'd0, comp_swap}, {
                   31'd0, comp_run});
    end

    if (ff_valid) begin
      lvr_mon_ff({30'd0, ff_rail}, {12'd0, ff_ton}, {31'd0, ff_commit}, {31'd0, ff_swap}, {
                 31'd0, ff_run});
    end

    for (r = 0; r < NUM_RAILS; r = r + 1) begin
      lvr_mon_rail(r, {29'd0, prot_state[r*3+:3]}, {19'd0, ref_dac[r*13+:13]}, {
                   29'd0, ref_state[r*3+:3]}, {
                   25'd0,
                   reg_cfg_pwm[r*LVR_CPWM_W+LVR_CPWM_DE_EN],
                   ref_abs_check[r],
                   ref_stop_done[r],
                   ref_ss_done[r],
                   ref_down[r],
                   ref_de[r],
                   ref_prebias[r]
                   }, {
                   5'd0,
                   dcm_u[r*18+:18],
                   pwm_capped[r],
                   dcm_light[r],
                   comp_dsat[r],
                   comp_overrun[r],
                   comp_clamp_lo[r],
                   comp_clamp_hi[r],
                   comp_swap_taken[r],
                   comp_swap_ready[r],
                   comp_boundary[r]
                   }, {
                   22'd0,
                   reg_rail_en[r],
                   reg_commit_armed[r],
                   reg_swap_pending[r],
                   reg_active_bank[r],
                   pwm_stale[r],
                   pwm_period_start[r],
                   prot_hold_low[r],
                   prot_shutdown[r],
                   prot_run[r],
                   prot_start[r]
                   }, {21'd0, pwm_period[r*11+:11]}, {14'd0, ff_ceiling[r*18+:18]}, {
                   19'd0, ff_vin_valid[r], ff_vin[r*12+:12]}, {27'd0, phm_count[r*5+:5]}, {
                   18'd0, prot_first_fault[r*7+:7], prot_fault_status[r*7+:7]});
    end

    for (p = 0; p < NUM_PHASES; p = p + 1) begin
      lvr_mon_phase(p, {
                    26'd0,
                    pwm_ph_ton_valid[p],
                    pwm_de[p],
                    prot_phase_fault[p],
                    phm_ramping[p],
                    1'b0,
                    phm_active[p]
                    }, {21'd0, phm_offset[p*11+:11]}, {27'd0, phm_ramp_scale[p*5+:5]}, {
                    12'd0, pwm_ph_ton[p*20+:20]});
    end

    // Current path, after the rail and phase levels of the same edge
    for (r = 0; r < NUM_RAILS; r = r + 1) begin
      lvr_mon_cur_rail(r, {{12{isn_total[r*20+19]}}, isn_total[r*20+:20]}, {
                       {12{isn_est_total[r*20+19]}}, isn_est_total[r*20+:20]}, {27'd0, isn_count[r*5+:5]}, {
                       24'd0,
                       est_present,
                       pwm_skipping[r],
                       nlt_hold[r],
                       phm_respace[r],
                       isn_temp_err[r],
                       isn_overrun[r],
                       isn_unexp[r],
                       isn_total_valid[r]
                       }, reg_cfg_isn[r*38+:32], {26'd0, reg_cfg_isn[r*38+32+:6]}, {
                       3'd0, reg_cfg_bal[r*29+:29]}, {13'd0, reg_cfg_prot[r*206+135+:19]}, {
                       12'd0, reg_cfg_prot[r*206+154+:20]});
    end
    for (p = 0; p < NUM_PHASES; p = p + 1) begin
      lvr_mon_cur_phase(p, {28'd0, pwm_ph_skip[p], prot_oc_cut[p], pwm_strobe_de[p], istrobe[p]}, {
                        12'd0, pwm_strobe_ton[p*20+:20]}, {
                        {16{isn_phase_i[p*16+15]}}, isn_phase_i[p*16+:16]}, {
                        {16{isn_est[p*16+15]}}, isn_est[p*16+:16]}, {16'd0, isn_cap[p*16+:16]}, {
                        {20{bal_trim[p*12+11]}}, bal_trim[p*12+:12]}, {11'd0, reg_isn_cal[p*21+:21]}, {
                        22'd0, reg_ph_ind[p*10+:10]});
    end
    if (isn_valid) begin
      lvr_mon_isn({30'd0, isn_rail}, {27'd0, isn_phase}, {31'd0, isn_retire}, {
                  {16{isn_mid[15]}}, isn_mid}, {{16{isn_avg[15]}}, isn_avg}, {12'd0, isn_ton}, {
                  16'd0, isn_duty}, {31'd0, isn_de});
    end
    lvr_mon_cur_inputs({16'd0, iadc_ok, iadc_chan, iadc_data}, {16'd0, tadc_ok, tadc_chan, tadc_data}, {
                       {(32 - NUM_PHASES) {1'b0}}, reg_phase_map});

    // Transient response, tracking and load line
    for (r = 0; r < NUM_RAILS; r = r + 1) begin
      lvr_mon_trans_rail(r, {
                         22'd0,
                         load_present,
                         nlt_load_valid[r],
                         phm_fast[r],
                         ref_slew[r],
                         nlt_fill[r],
                         nlt_event[r],
                         nlt_fast_add[r],
                         nlt_hold[r],
                         nlt_blank[r],
                         nlt_overlap[r]
                         }, {14'd0, nlt_fill_u[r*18+:18]}, {
                         {14{ff_droop[r*18+17]}}, ff_droop[r*18+:18]}, {
                         {12{nlt_load_est[r*20+19]}}, nlt_load_est[r*20+:20]});
    end
    for (p = 0; p < NUM_PHASES; p = p + 1) begin
      lvr_mon_trans_phase(p, {31'd0, phm_track[p]});
    end
  end

endmodule

bind lvr_top lvr_top_mon #(
    .NUM_RAILS (NUM_RAILS),
    .NUM_PHASES(NUM_PHASES)
) u_harness_mon (
    .clk              (clk),
    .eadc_ok          (eadc_ok),
    .iadc_ok          (iadc_ok),
    .vadc_ok          (vadc_ok),
    .tadc_ok          (tadc_ok),
    .cvt_drop         (cvt_drop),
    .efe_valid        (efe_valid),
    .efe_rail         (efe_rail),
    .efe_err          (efe_err),
    .efe_sat          (efe_sat),
    .efe_outlier      (efe_outlier),
    .ref_dac          (ref_dac),
    .ref_state        (ref_state),
    .ref_prebias      (ref_prebias),
    .ref_de           (ref_de),
    .ref_down         (ref_down),
    .ref_ss_done      (ref_ss_done),
    .ref_stop_done    (ref_stop_done),
    .ref_abs_check    (ref_abs_check),
    .comp_boundary    (comp_boundary),
    .comp_swap_ready  (comp_swap_ready),
    .comp_swap_taken  (comp_swap_taken),
    .comp_valid       (comp_valid),
    .comp_rail        (comp_rail),
    .comp_u           (comp_u),
    .comp_commit      (comp_commit),
    .comp_swap        (comp_swap),
    .comp_run         (comp_run),
    .comp_clamp_hi    (comp_clamp_hi),
    .comp_clamp_lo    (comp_clamp_lo),
    .dcm_light        (dcm_light),
    .dcm_u            (dcm_u),
    .pwm_capped       (pwm_capped),
    .comp_overrun     (comp_overrun),
    .comp_dsat        (comp_dsat),
    .ff_valid         (ff_valid),
    .ff_rail          (ff_rail),
    .ff_ton           (ff_ton),
    .ff_commit        (ff_commit),
    .ff_swap          (ff_swap),
    .ff_run           (ff_run),
    .ff_ceiling       (ff_ceiling),
    .ff_vin           (ff_vin),
    .ff_vin_valid     (ff_vin_valid),
    .phm_active       (phm_active),
    .phm_count        (phm_count),
    .phm_offset       (phm_offset),
    .phm_ramping      (phm_ramping),
    .phm_ramp_scale   (phm_ramp_scale),
    .pwm_period_start (pwm_period_start),
    .pwm_period       (pwm_period),
    .pwm_ph_ton_valid (pwm_ph_ton_valid),
    .pwm_ph_ton       (pwm_ph_ton),
    .pwm_de           (pwm_de),
    .pwm_stale        (pwm_stale),
    .prot_state       (prot_state),
    .prot_start       (prot_start),
    .prot_run         (prot_run),
    .prot_shutdown    (prot_shutdown),
    .prot_hold_low    (prot_hold_low),
    .prot_phase_fault (prot_phase_fault),
    .prot_fault_status(prot_fault_status),
    .prot_first_fault (prot_first_fault),
    .reg_active_bank  (reg_active_bank),
    .reg_swap_pending (reg_swap_pending),
    .reg_commit_armed (reg_commit_armed),
    .reg_rail_en      (reg_rail_en),
    .reg_cfg_pwm      (reg_cfg_pwm),
    .iadc_data        (iadc_data),
    .iadc_chan        (iadc_chan),
    .tadc_data        (tadc_data),
    .tadc_chan        (tadc_chan),
    .istrobe          (istrobe),
    .pwm_strobe_ton   (pwm_strobe_ton),
    .pwm_strobe_de    (pwm_strobe_de),
    .pwm_ph_skip      (pwm_ph_skip),
    .pwm_skipping     (pwm_skipping),
    .isn_valid        (isn_valid),
    .isn_rail         (isn_rail),
    .isn_phase        (isn_phase),
    .isn_retire       (isn_retire),
    .isn_mid          (isn_mid),
    .isn_avg          (isn_avg),
    .isn_ton          (isn_ton),
    .isn_duty         (isn_duty),
    .isn_de           (isn_de),
    .isn_phase_i      (isn_phase_i),
    .isn_total        (isn_total),
    .isn_est          (isn_est),
    .isn_cap          (isn_cap),
    .isn_est_total    (isn_est_total),
    .isn_est_bits     ($bits(isn_est)),
    .isn_count        (isn_count),
    .isn_total_valid  (isn_total_valid),
    .isn_unexp        (isn_unexp),
    .isn_overrun      (isn_overrun),
    .isn_temp_err     (isn_temp_err),
    .bal_trim         (bal_trim),
    .phm_respace      (phm_respace),
    .nlt_hold         (nlt_hold),
    .prot_oc_cut      (prot_oc_cut),
    .reg_phase_map    (reg_phase_map),
    .reg_isn_cal      (reg_isn_cal),
    .reg_ph_ind       (reg_ph_ind),
    .reg_cfg_isn      (reg_cfg_isn),
    .reg_cfg_bal      (reg_cfg_bal),
    .reg_cfg_prot     (reg_cfg_prot),
    .nlt_overlap      (nlt_overlap),
    .nlt_blank        (nlt_blank),
    .nlt_fast_add     (nlt_fast_add),
    .nlt_event        (nlt_event),
    .nlt_fill         (nlt_fill),
    .nlt_fill_u       (nlt_fill_u),
    .nlt_load_est     (nlt_load_est),
    .nlt_load_valid   (nlt_load_valid),
    .nlt_load_bits    ($bits(nlt_load_est)),
    .phm_track        (phm_track),
    .phm_fast         (phm_fast),
    .ff_droop         (ff_droop),
    .ref_slew         (ref_slew)
);
