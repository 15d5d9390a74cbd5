`default_nettype none

// Core of the controller for one or two rails. Each error sample runs
// through the front end, compensator, feed-forward and PWM of its rail, while
// the reference generator, phase manager, transient response and protection
// steer that chain and the register block holds every committed setting. Apart from the reset
// synchronizer and the converter channel checks, this module only wires the
// units together.
module lvr_top #(
    parameter integer NUM_RAILS  = 1,
    parameter integer NUM_PHASES = 6
) (
    clk,
    rst_n,
    irq,
    paddr,
    psel,
    penable,
    pwrite,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    eadc_valid,
    eadc_data,
    eadc_chan,
    dac_code,
    iadc_valid,
    iadc_data,
    iadc_chan,
    istrobe,
    vadc_valid,
    vadc_data,
    vadc_chan,
    tadc_valid,
    tadc_data,
    tadc_chan,
    pwm_level,
    pwm_drive,
    stage_en,
    fine_code
);

  // Every unit takes the whole include files and uses part of them
  /* verilator lint_off UNUSEDPARAM */
  `include "lvr_params.vh"
  `include "lvr_cfg.vh"
  `include "lvr_states.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer APB_STRB_W = LVR_APB_DW / 8;
  localparam integer APB_PROT_W = 3;

  // Clock, reset and interrupt
  input wire clk;
  input wire rst_n;
  output wire irq;

  // APB
  input wire [LVR_APB_AW-1:0] paddr;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [LVR_APB_DW-1:0] pwdata;
  input wire [APB_STRB_W-1:0] pstrb;
  input wire [APB_PROT_W-1:0] pprot;
  output wire [LVR_APB_DW-1:0] prdata;
  output wire pready;
  output wire pslverr;

  // Error ADC and reference DAC
  input wire eadc_valid;
  input wire [LVR_EADC_W-1:0] eadc_data;
  input wire [LVR_RAIL_CH_W-1:0] eadc_chan;
  output wire [NUM_RAILS*LVR_DAC_W-1:0] dac_code;

  // Current, Vin and temperature ADCs
  input wire iadc_valid;
  input wire [LVR_IADC_W-1:0] iadc_data;
  input wire [LVR_PH_CH_W-1:0] iadc_chan;
  output wire [NUM_PHASES-1:0] istrobe;
  input wire vadc_valid;
  input wire [LVR_VIN_W-1:0] vadc_data;
  input wire [LVR_RAIL_CH_W-1:0] vadc_chan;
  input wire tadc_valid;
  input wire [LVR_TADC_W-1:0] tadc_data;
  input wire [LVR_PH_CH_W-1:0] tadc_chan;

  // Power stages
  output wire [NUM_PHASES-1:0] pwm_level;
  output wire [NUM_PHASES-1:0] pwm_drive;
  output wire [NUM_PHASES-1:0] stage_en;
  output wire [NUM_PHASES*LVR_FINE_W-1:0] fine_code;

  localparam integer NUM_BANKS = 2;
  localparam integer CVT_NUM = 4;
  localparam integer CVT_EADC = 0;
  localparam integer CVT_IADC = 1;
  localparam integer CVT_VADC = 2;
  localparam integer CVT_TADC = 3;

  // Capture registers are whole APB words
  localparam integer CAP_W = LVR_APB_DW;

  localparam integer RAIL_DAC_W = NUM_RAILS * LVR_DAC_W;
  localparam integer RAIL_CLASS_W = NUM_RAILS * LVR_NCLASS;
  localparam integer BANK_ALL_W = NUM_BANKS * NUM_RAILS * LVR_BANK_W;
  localparam integer GS_ALL_W = NUM_BANKS * NUM_RAILS * NUM_PHASES * LVR_GS_W;
  localparam integer CAL_ALL_W = NUM_PHASES * LVR_ISN_CAL_W;

  // Internal reset
  wire rst_sync_n;

  lvr_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // Converter channel checks
  wire               eadc_ok;
  wire               iadc_ok;
  wire               vadc_ok;
  wire               tadc_ok;
  wire [CVT_NUM-1:0] cvt_drop;

  lvr_cvt_gate #(
      .CH_W  (LVR_RAIL_CH_W),
      .NUM_CH(NUM_RAILS)
  ) u_eadc_gate (
      .valid(eadc_valid),
      .chan (eadc_chan),
      .ok   (eadc_ok),
      .drop (cvt_drop[CVT_EADC])
  );

  lvr_cvt_gate #(
      .CH_W  (LVR_PH_CH_W),
      .NUM_CH(NUM_PHASES)
  ) u_iadc_gate (
      .valid(iadc_valid),
      .chan (iadc_chan),
      .ok   (iadc_ok),
      .drop (cvt_drop[CVT_IADC])
  );

  lvr_cvt_gate #(
      .CH_W  (LVR_RAIL_CH_W),
      .NUM_CH(NUM_RAILS)
  ) u_vadc_gate (
      .valid(vadc_valid),
      .chan (vadc_chan),
      .ok   (vadc_ok),
      .drop (cvt_drop[CVT_VADC])
  );

  lvr_cvt_gate #(
      .CH_W  (LVR_PH_CH_W),
      .NUM_CH(NUM_PHASES)
  ) u_tadc_gate (
      .valid(tadc_valid),
      .chan (tadc_chan),
      .ok   (tadc_ok),
      .drop (cvt_drop[CVT_TADC])
  );

  // Register block outputs
  wire [   NUM_RAILS*LVR_CREF_W-1:0] reg_cfg_ref;
  wire [   NUM_RAILS*LVR_CEFE_W-1:0] reg_cfg_efe;
  wire [    NUM_RAILS*LVR_CFF_W-1:0] reg_cfg_ff;
  wire [   NUM_RAILS*LVR_CPWM_W-1:0] reg_cfg_pwm;
  wire [   NUM_RAILS*LVR_CPHM_W-1:0] reg_cfg_phm;
  wire [  NUM_RAILS*LVR_CPROT_W-1:0] reg_cfg_prot;
  wire [             BANK_ALL_W-1:0] reg_bank;
  wire [               GS_ALL_W-1:0] reg_bank_gs;
  wire [              NUM_RAILS-1:0] reg_active_bank;
  wire [              NUM_RAILS-1:0] reg_swap_pending;
  wire [              NUM_RAILS-1:0] reg_commit_armed;
  wire [              NUM_RAILS-1:0] reg_rail_en;
  wire [             NUM_PHASES-1:0] reg_phase_map;
  wire [             NUM_PHASES-1:0] reg_phase_en;
  wire [           RAIL_CLASS_W-1:0] reg_fault_clr;
  wire [               LVR_TS_W-1:0] reg_timestamp;
  wire [   NUM_RAILS*LVR_CISN_W-1:0] reg_cfg_isn;
  wire [   NUM_RAILS*LVR_CBAL_W-1:0] reg_cfg_bal;
  wire [   NUM_RAILS*LVR_CNLT_W-1:0] reg_cfg_nlt;
  wire [              CAL_ALL_W-1:0] reg_isn_cal;
  wire [   NUM_PHASES*LVR_IND_W-1:0] reg_ph_ind;
  wire [             LVR_APB_AW-1:0] reg_tel_addr;
  wire                               reg_tel_wr;
  wire [             LVR_APB_DW-1:0] reg_tel_wdata;

  // Error front end outputs
  wire                               efe_valid;
  wire [          LVR_RAIL_CH_W-1:0] efe_rail;
  wire [              LVR_ERR_W-1:0] efe_err;
  wire                               efe_sat;
  wire                               efe_outlier;

  // Reference generator outputs
  wire [             RAIL_DAC_W-1:0] ref_dac;
  wire [ NUM_RAILS*LVR_REF_ST_W-1:0] ref_state;
  wire [              NUM_RAILS-1:0] ref_prebias;
  wire [              NUM_RAILS-1:0] ref_de;
  wire [              NUM_RAILS-1:0] ref_down;
  wire [              NUM_RAILS-1:0] ref_ss_done;
  wire [              NUM_RAILS-1:0] ref_stop_done;
  wire [              NUM_RAILS-1:0] ref_abs_check;
  wire [              NUM_RAILS-1:0] ref_slew;
  wire [              NUM_RAILS-1:0] ref_ramp_end;

  // Compensator outputs
  wire [              NUM_RAILS-1:0] comp_boundary;
  wire [              NUM_RAILS-1:0] comp_swap_ready;
  wire [              NUM_RAILS-1:0] comp_swap_taken;
  wire                               comp_valid;
  wire [          LVR_RAIL_CH_W-1:0] comp_rail;
  wire [                LVR_U_W-1:0] comp_u;
  wire                               comp_commit;
  wire                               comp_swap;
  wire                               comp_run;
  wire                               comp_start;
  wire                               comp_fill;
  wire [              NUM_RAILS-1:0] dcm_light;
  wire [      NUM_RAILS*LVR_U_W-1:0] dcm_u;
  wire [      NUM_RAILS*LVR_U_W-1:0] dcm_load_u;
  wire [      NUM_RAILS*LVR_U_W-1:0] dcm_drop_u;
  wire [      NUM_RAILS*LVR_U_W-1:0] hand_fill_u;
  wire [  NUM_RAILS*LVR_SCALE_W-1:0] ff_scale;
  wire [    NUM_RAILS*LVR_PER_W-1:0] ff_period;
  wire [                LVR_U_W-1:0] comp_preset;
  wire [              NUM_RAILS-1:0] comp_clamp_hi;
  wire [              NUM_RAILS-1:0] comp_clamp_lo;
  wire [              NUM_RAILS-1:0] comp_dcm;
  wire [              NUM_RAILS-1:0] comp_overrun;
  wire [              NUM_RAILS-1:0] comp_dsat;

  // Feed-forward outputs
  wire                               ff_valid;
  wire [          LVR_RAIL_CH_W-1:0] ff_rail;
  wire [              LVR_TON_W-1:0] ff_ton;
  wire                               ff_commit;
  // No unit takes the swap flag after lvr_ff in this release, but the
  // testbench monitor reads it on this net
  /* verilator lint_off UNUSEDSIGNAL */
  wire                               ff_swap;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                               ff_run;
  wire [      NUM_RAILS*LVR_U_W-1:0] ff_ceiling;
  wire [    NUM_RAILS*LVR_VIN_W-1:0] ff_vin;
  wire [              NUM_RAILS-1:0] ff_vin_valid;
  wire [   NUM_RAILS*LVR_DACX_W-1:0] ff_droop;
  // Filtered command of the record on comp_valid, read by the testbench
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                LVR_U_W-1:0] ff_filt_u;
  /* verilator lint_on UNUSEDSIGNAL */

  // Phase manager outputs
  wire [             NUM_PHASES-1:0] phm_active;
  wire [    NUM_RAILS*LVR_CNT_W-1:0] phm_count;
  wire [   NUM_PHASES*LVR_PER_W-1:0] phm_offset;
  wire [             NUM_PHASES-1:0] phm_ramping;
  wire [  NUM_PHASES*LVR_RAMP_W-1:0] phm_ramp_scale;
  wire [              NUM_RAILS-1:0] phm_respace;
  wire [             NUM_PHASES-1:0] phm_track;
  wire [              NUM_RAILS-1:0] phm_fast;

  // PWM outputs
  wire [              NUM_RAILS-1:0] pwm_period_start;
  wire [    NUM_RAILS*LVR_PER_W-1:0] pwm_period;
  wire [             NUM_PHASES-1:0] pwm_ph_ton_valid;
  wire [   NUM_PHASES*LVR_TON_W-1:0] pwm_ph_ton;
  wire [             NUM_PHASES-1:0] pwm_de;
  wire [              NUM_RAILS-1:0] pwm_stale;
  wire [             NUM_PHASES-1:0] pwm_ph_skip;
  wire [              NUM_RAILS-1:0] pwm_skipping;
  // Capped phases per rail, for lvr_comp's anti-windup. lvr_comp does not
  // take it yet.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [              NUM_RAILS-1:0] pwm_capped;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [   NUM_PHASES*LVR_TON_W-1:0] pwm_strobe_ton;
  wire [             NUM_PHASES-1:0] pwm_strobe_de;

  // Protection outputs
  wire [NUM_RAILS*LVR_RAIL_ST_W-1:0] prot_state;
  wire [              NUM_RAILS-1:0] prot_start;
  wire [              NUM_RAILS-1:0] prot_run;
  wire [              NUM_RAILS-1:0] prot_shutdown;
  wire [              NUM_RAILS-1:0] prot_hold_low;
  wire [             NUM_PHASES-1:0] prot_phase_fault;
  wire [           RAIL_CLASS_W-1:0] prot_fault_status;
  wire [           RAIL_CLASS_W-1:0] prot_first_fault;
  wire [RAIL_CLASS_W*LVR_LOST_W-1:0] prot_lost;
  wire [     RAIL_CLASS_W*CAP_W-1:0] prot_cap_value;
  wire [  RAIL_CLASS_W*LVR_TS_W-1:0] prot_cap_time;
  wire [  NUM_RAILS*LVR_RETRY_W-1:0] prot_retry_count;
  wire [             NUM_PHASES-1:0] prot_oc_cut;

  // Current sense outputs
  wire                               isn_valid;
  wire [          LVR_RAIL_CH_W-1:0] isn_rail;
  wire [            LVR_PH_CH_W-1:0] isn_phase;
  wire                               isn_retire;
  wire [                LVR_I_W-1:0] isn_mid;
  wire [                LVR_I_W-1:0] isn_avg;
  wire [              LVR_TON_W-1:0] isn_ton;
  wire [            LVR_DUTYQ_W-1:0] isn_duty;
  wire                               isn_de;
  wire [     NUM_PHASES*LVR_I_W-1:0] isn_phase_i;
  wire [   NUM_RAILS*LVR_ITOT_W-1:0] isn_total;
  wire [   NUM_RAILS*LVR_ICNT_W-1:0] isn_count;
  wire [              NUM_RAILS-1:0] isn_total_valid;
  wire [              NUM_RAILS-1:0] isn_unexp;
  wire [              NUM_RAILS-1:0] isn_overrun;
  wire [              NUM_RAILS-1:0] isn_temp_err;
  wire [     NUM_PHASES*LVR_I_W-1:0] isn_est;
  wire [   NUM_RAILS*LVR_ITOT_W-1:0] isn_est_total;
  wire [   NUM_PHASES*LVR_CAP_W-1:0] isn_cap;

  // Balance outputs
  wire [  NUM_PHASES*LVR_TRIM_W-1:0] bal_trim;

  // Telemetry outputs
  wire [    NUM_RAILS*LVR_INJ_W-1:0] tel_inj;
  wire [             LVR_APB_DW-1:0] tel_rdata;
  wire                               tel_map;
  wire                               tel_wable;
  wire                               tel_irq;

  // Nonlinear transient response outputs
  wire [              NUM_RAILS-1:0] nlt_overlap;
  wire [              NUM_RAILS-1:0] nlt_blank;
  wire [              NUM_RAILS-1:0] nlt_hold;
  wire [              NUM_RAILS-1:0] nlt_fast_add;
  wire [              NUM_RAILS-1:0] nlt_event;
  wire [              NUM_RAILS-1:0] nlt_fill;
  wire [      NUM_RAILS*LVR_U_W-1:0] nlt_fill_u;
  wire [   NUM_RAILS*LVR_ITOT_W-1:0] nlt_load_est;
  wire [              NUM_RAILS-1:0] nlt_load_valid;

  // No unit takes the mode of the sampled pulse yet
  wire unused_ok;

  assign unused_ok = &{1'b0, isn_de};

  // No unit takes the per-phase estimates, only their total and caps
  wire unused_est;

  assign unused_est = &{1'b0, isn_est};

  assign dac_code  = ref_dac;

  // Registers and APB
  lvr_reg #(
      .NUM_RAILS (NUM_RAILS),
      .NUM_PHASES(NUM_PHASES)
  ) u_reg (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .rst_apb_n        (rst_n),
      .paddr            (paddr),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .irq              (irq),
      .eadc_ok          (eadc_ok),
      .eadc_chan        (eadc_chan),
      .iadc_ok          (iadc_ok),
      .iadc_data        (iadc_data),
      .iadc_chan        (iadc_chan),
      .tadc_ok          (tadc_ok),
      .tadc_data        (tadc_data),
      .tadc_chan        (tadc_chan),
      .cvt_drop         (cvt_drop),
      .efe_valid        (efe_valid),
      .efe_rail         (efe_rail),
      .efe_sat          (efe_sat),
      .efe_outlier      (efe_outlier),
      .ref_dac          (ref_dac),
      .ref_state        (ref_state),
      .ref_prebias      (ref_prebias),
      .ref_de           (ref_de),
      .comp_boundary    (comp_boundary),
      .comp_swap_ready  (comp_swap_ready),
      .comp_swap_taken  (comp_swap_taken),
      .comp_valid       (comp_valid),
      .comp_rail        (comp_rail),
      .comp_u           (comp_u),
      .comp_run         (comp_run),
      .comp_clamp_hi    (comp_clamp_hi),
      .comp_clamp_lo    (comp_clamp_lo),
      .comp_dcm         (comp_dcm),
      .comp_overrun     (comp_overrun),
      .comp_dsat        (comp_dsat),
      .ff_valid         (ff_valid),
      .ff_rail          (ff_rail),
      .ff_ton           (ff_ton),
      .ff_run           (ff_run),
      .ff_vin           (ff_vin),
      .phm_active       (phm_active),
      .phm_ramping      (phm_ramping),
      .phm_offset       (phm_offset),
      .phm_count        (phm_count),
      .phm_fast         (phm_fast),
      .pwm_ph_ton_valid (pwm_ph_ton_valid),
      .pwm_ph_ton       (pwm_ph_ton),
      .pwm_de           (pwm_de),
      .pwm_stale        (pwm_stale),
      .prot_state       (prot_state),
      .prot_run         (prot_run),
      .prot_phase_fault (prot_phase_fault),
      .prot_fault_status(prot_fault_status),
      .prot_first_fault (prot_first_fault),
      .prot_lost        (prot_lost),
      .prot_cap_value   (prot_cap_value),
      .prot_cap_time    (prot_cap_time),
      .prot_retry_count (prot_retry_count),
      .isn_valid        (isn_valid),
      .isn_phase        (isn_phase),
      .isn_mid          (isn_mid),
      .isn_phase_i      (isn_phase_i),
      .isn_total        (isn_total),
      .isn_count        (isn_count),
      .isn_unexp        (isn_unexp),
      .isn_overrun      (isn_overrun),
      .isn_temp_err     (isn_temp_err),
      .bal_trim         (bal_trim),
      .nlt_overlap      (nlt_overlap),
      .nlt_blank        (nlt_blank),
      .nlt_event        (nlt_event),
      .tel_rdata        (tel_rdata),
      .tel_map          (tel_map),
      .tel_wable        (tel_wable),
      .tel_irq          (tel_irq),
      .reg_cfg_ref      (reg_cfg_ref),
      .reg_cfg_efe      (reg_cfg_efe),
      .reg_cfg_ff       (reg_cfg_ff),
      .reg_cfg_pwm      (reg_cfg_pwm),
      .reg_cfg_phm      (reg_cfg_phm),
      .reg_cfg_prot     (reg_cfg_prot),
      .reg_cfg_isn      (reg_cfg_isn),
      .reg_cfg_bal      (reg_cfg_bal),
      .reg_cfg_nlt      (reg_cfg_nlt),
      .reg_isn_cal      (reg_isn_cal),
      .reg_ph_ind       (reg_ph_ind),
      .reg_bank         (reg_bank),
      .reg_bank_gs      (reg_bank_gs),
      .reg_active_bank  (reg_active_bank),
      .reg_swap_pending (reg_swap_pending),
      .reg_commit_armed (reg_commit_armed),
      .reg_rail_en      (reg_rail_en),
      .reg_phase_map    (reg_phase_map),
      .reg_phase_en     (reg_phase_en),
      .reg_fault_clr    (reg_fault_clr),
      .reg_timestamp    (reg_timestamp),
      .reg_tel_addr     (reg_tel_addr),
      .reg_tel_wr       (reg_tel_wr),
      .reg_tel_wdata    (reg_tel_wdata)
  );

  // Error front end
  lvr_efe #(
      .NUM_RAILS (NUM_RAILS),
      .NUM_PHASES(NUM_PHASES)
  ) u_efe (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .eadc_ok    (eadc_ok),
      .eadc_data  (eadc_data),
      .eadc_chan  (eadc_chan),
      .reg_cfg_efe(reg_cfg_efe),
      .efe_valid  (efe_valid),
      .efe_rail   (efe_rail),
      .efe_err    (efe_err),
      .efe_sat    (efe_sat),
      .efe_outlier(efe_outlier)
  );

  // Reference generator, one per rail
  genvar rail;
  generate
    for (rail = 0; rail < NUM_RAILS; rail = rail + 1) begin : g_ref
      lvr_ref #(
          .RAIL(rail)
      ) u_ref (
          .clk          (clk),
          .rst_n        (rst_sync_n),
          .efe_valid    (efe_valid),
          .efe_rail     (efe_rail),
          .efe_err      (efe_err),
          .efe_sat      (efe_sat),
          .reg_cfg_ref  (reg_cfg_ref[rail*LVR_CREF_W+:LVR_CREF_W]),
          .prot_state   (prot_state[rail*LVR_RAIL_ST_W+:LVR_RAIL_ST_W]),
          .prot_start   (prot_start[rail]),
          .ff_droop     (ff_droop[rail*LVR_DACX_W+:LVR_DACX_W]),
          .ref_dac      (ref_dac[rail*LVR_DAC_W+:LVR_DAC_W]),
          .ref_state    (ref_state[rail*LVR_REF_ST_W+:LVR_REF_ST_W]),
          .ref_prebias  (ref_prebias[rail]),
          .ref_de       (ref_de[rail]),
          .ref_down     (ref_down[rail]),
          .ref_slew     (ref_slew[rail]),
          .ref_ramp_end (ref_ramp_end[rail]),
          .ref_ss_done  (ref_ss_done[rail]),
          .ref_stop_done(ref_stop_done[rail]),
          .ref_abs_check(ref_abs_check[rail])
      );
    end
  endgenerate

  // Compensator
  lvr_comp #(
      .NUM_RAILS (NUM_RAILS),
      .NUM_PHASES(NUM_PHASES)
  ) u_comp (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .efe_valid       (efe_valid),
      .efe_rail        (efe_rail),
      .efe_err         (efe_err),
      .reg_bank        (reg_bank),
      .reg_bank_gs     (reg_bank_gs),
      .reg_active_bank (reg_active_bank),
      .reg_swap_pending(reg_swap_pending),
      .reg_commit_armed(reg_commit_armed),
      .phm_count       (phm_count),
      .nlt_hold        (nlt_hold),
      .nlt_fill        (nlt_fill),
      .nlt_fill_u      (hand_fill_u),
      .dcm_light       (dcm_light),
      .dcm_u           (dcm_u),
      .dcm_load_u      (dcm_load_u),
      .dcm_drop_u      (dcm_drop_u),
      .pwm_capped      (pwm_capped),
      .ff_ceiling      (ff_ceiling),
      .prot_run        (prot_run),
      .ref_prebias     (ref_prebias),
      .ref_dac         (ref_dac),
      .ref_de          (ref_de),
      .ref_down        (ref_down),
      .ref_ramp_end    (ref_ramp_end),
      .reg_cfg_pwm     (reg_cfg_pwm),
      .tel_inj         (tel_inj),
      .comp_boundary   (comp_boundary),
      .comp_swap_ready (comp_swap_ready),
      .comp_swap_taken (comp_swap_taken),
      .comp_valid      (comp_valid),
      .comp_rail       (comp_rail),
      .comp_u          (comp_u),
      .comp_commit     (comp_commit),
      .comp_swap       (comp_swap),
      .comp_run        (comp_run),
      .comp_start      (comp_start),
      .comp_fill       (comp_fill),
      .comp_preset     (comp_preset),
      .comp_clamp_hi   (comp_clamp_hi),
      .comp_clamp_lo   (comp_clamp_lo),
      .comp_dcm        (comp_dcm),
      .comp_overrun    (comp_overrun),
      .comp_dsat       (comp_dsat)
  );

  // Feed-forward
  lvr_ff #(
      .NUM_RAILS (NUM_RAILS),
      .NUM_PHASES(NUM_PHASES)
  ) u_ff (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .vadc_ok        (vadc_ok),
      .vadc_data      (vadc_data),
      .vadc_chan      (vadc_chan),
      .comp_valid     (comp_valid),
      .comp_rail      (comp_rail),
      .comp_u         (comp_u),
      .comp_commit    (comp_commit),
      .comp_swap      (comp_swap),
      .comp_run       (comp_run),
      .comp_start     (comp_start),
      .comp_fill      (comp_fill),
      .comp_preset    (comp_preset),
      .nlt_fill       (nlt_fill),
      .nlt_fill_u     (hand_fill_u),
      .isn_total      (isn_total),
      .isn_total_valid(isn_total_valid),
      .reg_cfg_ff     (reg_cfg_ff),
      .ff_valid       (ff_valid),
      .ff_rail        (ff_rail),
      .ff_ton         (ff_ton),
      .ff_commit      (ff_commit),
      .ff_swap        (ff_swap),
      .ff_run         (ff_run),
      .ff_ceiling     (ff_ceiling),
      .ff_vin         (ff_vin),
      .ff_vin_valid   (ff_vin_valid),
      .ff_filt_u      (ff_filt_u),
      .ff_scale       (ff_scale),
      .ff_period      (ff_period),
      .ff_droop       (ff_droop)
  );

  // Light-load mode and discontinuous-conduction command
  lvr_comp_dcm #(
      .NUM_RAILS (NUM_RAILS),
      .NUM_PHASES(NUM_PHASES)
  ) u_comp_dcm (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .dcm_boundary (comp_boundary),
      .dcm_ramp_end (ref_ramp_end),
      .isn_est_total(isn_est_total),
      .load_est     (nlt_load_est),
      .load_valid   (nlt_load_valid),
      .phm_count    (phm_count),
      .ff_vin       (ff_vin),
      .ff_scale     (ff_scale),
      .ff_period    (ff_period),
      .ff_valid     (ff_valid),
      .ff_rail      (ff_rail),
      .ff_ton       (ff_ton),
      .ff_commit    (ff_commit),
      .ff_run       (ff_run),
      .ref_dac      (ref_dac),
      .reg_cfg_isn  (reg_cfg_isn),
      .reg_cfg_pwm  (reg_cfg_pwm),
      .reg_cfg_nlt  (reg_cfg_nlt),
      .reg_ph_ind   (reg_ph_ind),
      .reg_phase_map(reg_phase_map),
      .dcm_light    (dcm_light),
      .dcm_u        (dcm_u),
      .dcm_load_u   (dcm_load_u),
      .dcm_drop_u   (dcm_drop_u)
  );

  // A hand-back in discontinuous conduction takes that mode's command
  genvar fill_rail;
  generate
    for (fill_rail = 0; fill_rail < NUM_RAILS; fill_rail = fill_rail + 1) begin : g_hand_fill
      assign hand_fill_u[fill_rail*LVR_U_W+:LVR_U_W] = comp_dcm[fill_rail] ?
          dcm_u[fill_rail*LVR_U_W+:LVR_U_W] : nlt_fill_u[fill_rail*LVR_U_W+:LVR_U_W];
    end
  endgenerate


  // PWM and pulse guard
  lvr_pwm #(
      .NUM_RAILS (NUM_RAILS),
      .NUM_PHASES(NUM_PHASES)
  ) u_pwm (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .ff_valid        (ff_valid),
      .ff_rail         (ff_rail),
      .ff_ton          (ff_ton),
      .ff_commit       (ff_commit),
      .ff_run          (ff_run),
      .reg_cfg_pwm     (reg_cfg_pwm),
      .reg_phase_map   (reg_phase_map),
      .bal_trim        (bal_trim),
      .phm_active      (phm_active),
      .phm_offset      (phm_offset),
      .phm_ramping     (phm_ramping),
      .phm_ramp_scale  (phm_ramp_scale),
      .phm_track       (phm_track),
      .nlt_overlap     (nlt_overlap),
      .nlt_blank       (nlt_blank),
      .nlt_fill        (nlt_fill),
      .isn_cap         (isn_cap),
      .ref_de          (ref_de),
      .ref_down        (ref_down),
      .ref_prebias     (ref_prebias),
      .prot_run        (prot_run),
      .prot_shutdown   (prot_shutdown),
      .prot_hold_low   (prot_hold_low),
      .prot_phase_fault(prot_phase_fault),
      .prot_oc_cut     (prot_oc_cut),
      .pwm_period_start(pwm_period_start),
      .pwm_period      (pwm_period),
      .pwm_ph_ton_valid(pwm_ph_ton_valid),
      .pwm_ph_ton      (pwm_ph_ton),
      .pwm_strobe_ton  (pwm_strobe_ton),
      .pwm_strobe_de   (pwm_strobe_de),
      .pwm_de          (pwm_de),
      .pwm_stale       (pwm_stale),
      .pwm_ph_skip     (pwm_ph_skip),
      .pwm_skipping    (pwm_skipping),
      .pwm_capped      (pwm_capped),
      .pwm_level       (pwm_level),
      .pwm_drive       (pwm_drive),
      .stage_en        (stage_en),
      .fine_code       (fine_code),
      .istrobe         (istrobe)
  );

  // Phase manager
  lvr_phm #(
      .NUM_RAILS (NUM_RAILS),
      .NUM_PHASES(NUM_PHASES)
  ) u_phm (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .reg_phase_map   (reg_phase_map),
      .reg_phase_en    (reg_phase_en),
      .reg_cfg_phm     (reg_cfg_phm),
      .pwm_period      (pwm_period),
      .pwm_period_start(pwm_period_start),
      .prot_run        (prot_run),
      .prot_state      (prot_state),
      .isn_total       (isn_total),
      .isn_total_valid (isn_total_valid),
      .nlt_fast_add    (nlt_fast_add),
      .phm_active      (phm_active),
      .phm_count       (phm_count),
      .phm_offset      (phm_offset),
      .phm_ramping     (phm_ramping),
      .phm_ramp_scale  (phm_ramp_scale),
      .phm_respace     (phm_respace),
      .phm_track       (phm_track),
      .phm_fast        (phm_fast)
  );

  // Nonlinear transient response
  lvr_nlt #(
      .NUM_RAILS(NUM_RAILS)
  ) u_nlt (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .efe_valid     (efe_valid),
      .efe_rail      (efe_rail),
      .efe_err       (efe_err),
      .efe_sat       (efe_sat),
      .ref_dac       (ref_dac),
      .ref_state     (ref_state),
      .ref_slew      (ref_slew),
      .ref_down      (ref_down),
      .ref_prebias   (ref_prebias),
      .prot_state    (prot_state),
      .prot_run      (prot_run),
      .prot_shutdown (prot_shutdown),
      .prot_hold_low (prot_hold_low),
      .reg_cfg_nlt   (reg_cfg_nlt),
      .isn_est_total (isn_est_total),
      .phm_fast      (phm_fast),
      .phm_count     (phm_count),
      .nlt_overlap   (nlt_overlap),
      .nlt_blank     (nlt_blank),
      .nlt_hold      (nlt_hold),
      .nlt_fast_add  (nlt_fast_add),
      .nlt_event     (nlt_event),
      .nlt_fill      (nlt_fill),
      .nlt_fill_u    (nlt_fill_u),
      .nlt_load_est  (nlt_load_est),
      .nlt_load_valid(nlt_load_valid)
  );

  // Protection and rail sequencing
  lvr_prot #(
      .NUM_RAILS (NUM_RAILS),
      .NUM_PHASES(NUM_PHASES)
  ) u_prot (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .efe_valid        (efe_valid),
      .efe_rail         (efe_rail),
      .efe_err          (efe_err),
      .efe_sat          (efe_sat),
      .ref_dac          (ref_dac),
      .ref_prebias      (ref_prebias),
      .ref_abs_check    (ref_abs_check),
      .ref_ss_done      (ref_ss_done),
      .ref_stop_done    (ref_stop_done),
      .ff_vin           (ff_vin),
      .ff_vin_valid     (ff_vin_valid),
      .tadc_ok          (tadc_ok),
      .tadc_data        (tadc_data),
      .tadc_chan        (tadc_chan),
      .reg_phase_map    (reg_phase_map),
      .reg_cfg_prot     (reg_cfg_prot),
      .reg_rail_en      (reg_rail_en),
      .reg_fault_clr    (reg_fault_clr),
      .reg_timestamp    (reg_timestamp),
      .isn_valid        (isn_valid),
      .isn_rail         (isn_rail),
      .isn_phase        (isn_phase),
      .isn_retire       (isn_retire),
      .isn_mid          (isn_mid),
      .isn_ton          (isn_ton),
      .isn_total        (isn_total),
      .isn_total_valid  (isn_total_valid),
      .reg_ph_ind       (reg_ph_ind),
      .prot_state       (prot_state),
      .prot_start       (prot_start),
      .prot_run         (prot_run),
      .prot_shutdown    (prot_shutdown),
      .prot_hold_low    (prot_hold_low),
      .prot_phase_fault (prot_phase_fault),
      .prot_fault_status(prot_fault_status),
      .prot_first_fault (prot_first_fault),
      .prot_lost        (prot_lost),
      .prot_cap_value   (prot_cap_value),
      .prot_cap_time    (prot_cap_time),
      .prot_retry_count (prot_retry_count),
      .prot_oc_cut      (prot_oc_cut)
  );

  // Current sense
  lvr_isn #(
      .NUM_RAILS (NUM_RAILS),
      .NUM_PHASES(NUM_PHASES)
  ) u_isn (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .iadc_ok         (iadc_ok),
      .iadc_data       (iadc_data),
      .iadc_chan       (iadc_chan),
      .tadc_ok         (tadc_ok),
      .tadc_data       (tadc_data),
      .tadc_chan       (tadc_chan),
      .istrobe         (istrobe),
      .pwm_strobe_ton  (pwm_strobe_ton),
      .pwm_strobe_de   (pwm_strobe_de),
      .pwm_period      (pwm_period),
      .pwm_period_start(pwm_period_start),
      .pwm_ph_skip     (pwm_ph_skip),
      .phm_active      (phm_active),
      .prot_phase_fault(prot_phase_fault),
      .prot_run        (prot_run),
      .pwm_level       (pwm_level),
      .pwm_drive       (pwm_drive),
      .reg_phase_map   (reg_phase_map),
      .reg_cfg_isn     (reg_cfg_isn),
      .reg_cfg_prot    (reg_cfg_prot),
      .reg_isn_cal     (reg_isn_cal),
      .reg_ph_ind      (reg_ph_ind),
      .ff_vin          (ff_vin),
      .ref_dac         (ref_dac),
      .isn_valid       (isn_valid),
      .isn_rail        (isn_rail),
      .isn_phase       (isn_phase),
      .isn_retire      (isn_retire),
      .isn_mid         (isn_mid),
      .isn_avg         (isn_avg),
      .isn_ton         (isn_ton),
      .isn_duty        (isn_duty),
      .isn_de          (isn_de),
      .isn_phase_i     (isn_phase_i),
      .isn_total       (isn_total),
      .isn_count       (isn_count),
      .isn_total_valid (isn_total_valid),
      .isn_unexp       (isn_unexp),
      .isn_overrun     (isn_overrun),
      .isn_temp_err    (isn_temp_err),
      .isn_est         (isn_est),
      .isn_est_total   (isn_est_total),
      .isn_cap         (isn_cap)
  );

  // Current balance
  lvr_bal #(
      .NUM_RAILS (NUM_RAILS),
      .NUM_PHASES(NUM_PHASES)
  ) u_bal (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .isn_valid    (isn_valid),
      .isn_rail     (isn_rail),
      .isn_phase    (isn_phase),
      .isn_retire   (isn_retire),
      .isn_avg      (isn_avg),
      .isn_total    (isn_total),
      .isn_count    (isn_count),
      .phm_active   (phm_active),
      .phm_ramping  (phm_ramping),
      .phm_respace  (phm_respace),
      .pwm_skipping (pwm_skipping),
      .nlt_hold     (nlt_hold),
      .prot_run     (prot_run),
      .reg_phase_map(reg_phase_map),
      .reg_cfg_bal  (reg_cfg_bal),
      .bal_trim     (bal_trim)
  );

  // Telemetry and loop identification
  lvr_tel #(
      .NUM_RAILS (NUM_RAILS),
      .NUM_PHASES(NUM_PHASES)
  ) u_tel (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .rst_apb_n        (rst_n),
      .efe_valid        (efe_valid),
      .efe_rail         (efe_rail),
      .efe_err          (efe_err),
      .ref_dac          (ref_dac),
      .ff_vin           (ff_vin),
      .ff_vin_valid     (ff_vin_valid),
      .isn_valid        (isn_valid),
      .isn_rail         (isn_rail),
      .isn_phase        (isn_phase),
      .isn_retire       (isn_retire),
      .isn_mid          (isn_mid),
      .isn_avg          (isn_avg),
      .isn_duty         (isn_duty),
      .isn_total        (isn_total),
      .isn_total_valid  (isn_total_valid),
      .isn_phase_i      (isn_phase_i),
      .pwm_period       (pwm_period),
      .prot_run         (prot_run),
      .prot_fault_status(prot_fault_status),
      .comp_swap_taken  (comp_swap_taken),
      .nlt_hold         (nlt_hold),
      .reg_timestamp    (reg_timestamp),
      .reg_tel_addr     (reg_tel_addr),
      .reg_tel_wr       (reg_tel_wr),
      .reg_tel_wdata    (reg_tel_wdata),
      .tel_inj          (tel_inj),
      .tel_rdata        (tel_rdata),
      .tel_map          (tel_map),
      .tel_wable        (tel_wable),
      .tel_irq          (tel_irq)
  );

endmodule

`default_nettype wire
