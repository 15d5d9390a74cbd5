`default_nettype none

module lvr_reg #(
    parameter integer NUM_RAILS  = 1,
    parameter integer NUM_PHASES = 6
) (
    clk,
    rst_n,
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
    irq,
    eadc_ok,
    eadc_chan,
    iadc_ok,
    iadc_data,
    iadc_chan,
    tadc_ok,
    tadc_data,
    tadc_chan,
    cvt_drop,
    efe_valid,
    efe_rail,
    efe_sat,
    efe_outlier,
    ref_dac,
    ref_state,
    ref_prebias,
    ref_de,
    comp_boundary,
    comp_swap_ready,
    comp_swap_taken,
    comp_valid,
    comp_rail,
    comp_u,
    comp_run,
    comp_clamp_hi,
    comp_clamp_lo,
    comp_overrun,
    comp_dsat,
    ff_valid,
    ff_rail,
    ff_ton,
    ff_run,
    ff_vin,
    phm_active,
    phm_offset,
    phm_ramping,
    pwm_ph_ton_valid,
    pwm_ph_ton,
    pwm_de,
    pwm_stale,
    prot_state,
    prot_run,
    prot_phase_fault,
    prot_fault_status,
    prot_first_fault,
    prot_lost,
    prot_cap_value,
    prot_cap_time,
    prot_retry_count,
    reg_cfg_ref,
    reg_cfg_efe,
    reg_cfg_ff,
    reg_cfg_pwm,
    reg_cfg_phm,
    reg_cfg_prot,
    reg_bank,
    reg_bank_gs,
    reg_active_bank,
    reg_swap_pending,
    reg_commit_armed,
    reg_rail_en,
    reg_phase_map,
    reg_phase_en,
    reg_fault_clr,
    reg_timestamp
);

  // Shared include files define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "lvr_params.vh"
  `include "lvr_cfg.vh"
  `include "lvr_states.vh"
  `include "lvr_regmap.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer R = NUM_RAILS;
  localparam integer N = NUM_PHASES;
  localparam integer CAP_W = LVR_NCLASS * LVR_TS_W;

  input wire clk;
  input wire rst_n;

  // APB4 slave
  input wire [LVR_APB_AW-1:0] paddr;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [LVR_APB_DW-1:0] pwdata;
  input wire [LVR_APB_DW/8-1:0] pstrb;
  input wire [2:0] pprot;
  output wire [LVR_APB_DW-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;

  // Converter ports after the channel gates
  input wire eadc_ok;
  input wire [LVR_RAIL_CH_W-1:0] eadc_chan;
  input wire iadc_ok;
  input wire [LVR_IADC_W-1:0] iadc_data;
  input wire [LVR_PH_CH_W-1:0] iadc_chan;
  input wire tadc_ok;
  input wire [LVR_TADC_W-1:0] tadc_data;
  input wire [LVR_PH_CH_W-1:0] tadc_chan;
  input wire [3:0] cvt_drop;

  // Loop status
  input wire efe_valid;
  input wire [LVR_RAIL_CH_W-1:0] efe_rail;
  input wire efe_sat;
  input wire efe_outlier;
  input wire [R*LVR_DAC_W-1:0] ref_dac;
  input wire [R*LVR_REF_ST_W-1:0] ref_state;
  input wire [R-1:0] ref_prebias;
  input wire [R-1:0] ref_de;
  input wire [R-1:0] comp_boundary;
  input wire [R-1:0] comp_swap_ready;
  input wire [R-1:0] comp_swap_taken;
  input wire comp_valid;
  input wire [LVR_RAIL_CH_W-1:0] comp_rail;
  input wire [LVR_U_W-1:0] comp_u;
  input wire comp_run;
  input wire [R-1:0] comp_clamp_hi;
  input wire [R-1:0] comp_clamp_lo;
  input wire [R-1:0] comp_overrun;
  input wire [R-1:0] comp_dsat;
  input wire ff_valid;
  input wire [LVR_RAIL_CH_W-1:0] ff_rail;
  input wire [LVR_TON_W-1:0] ff_ton;
  input wire ff_run;
  input wire [R*LVR_VIN_W-1:0] ff_vin;

  // Phase status
  input wire [N-1:0] phm_active;
  input wire [N*LVR_PER_W-1:0] phm_offset;
  input wire [N-1:0] phm_ramping;
  input wire [N-1:0] pwm_ph_ton_valid;
  input wire [N*LVR_TON_W-1:0] pwm_ph_ton;
  input wire [N-1:0] pwm_de;
  input wire [R-1:0] pwm_stale;

  // Protection status
  input wire [R*LVR_RAIL_ST_W-1:0] prot_state;
  input wire [R-1:0] prot_run;
  input wire [N-1:0] prot_phase_fault;
  input wire [R*LVR_NCLASS-1:0] prot_fault_status;
  input wire [R*LVR_NCLASS-1:0] prot_first_fault;
  input wire [R*LVR_NCLASS*LVR_LOST_W-1:0] prot_lost;
  input wire [R*CAP_W-1:0] prot_cap_value;
  input wire [R*CAP_W-1:0] prot_cap_time;
  input wire [R*LVR_RETRY_W-1:0] prot_retry_count;

  // Committed configuration and banks
  output wire [R*LVR_CREF_W-1:0] reg_cfg_ref;
  output wire [R*LVR_CEFE_W-1:0] reg_cfg_efe;
  output wire [R*LVR_CFF_W-1:0] reg_cfg_ff;
  output wire [R*LVR_CPWM_W-1:0] reg_cfg_pwm;
  output wire [R*LVR_CPHM_W-1:0] reg_cfg_phm;
  output wire [R*LVR_CPROT_W-1:0] reg_cfg_prot;
  output wire [2*R*LVR_BANK_W-1:0] reg_bank;
  output wire [2*R*N*LVR_GS_W-1:0] reg_bank_gs;
  output wire [R-1:0] reg_active_bank;
  output wire [R-1:0] reg_swap_pending;
  output wire [R-1:0] reg_commit_armed;
  output wire [R-1:0] reg_rail_en;
  output wire [N-1:0] reg_phase_map;
  output wire [N-1:0] reg_phase_en;
  output wire [R*LVR_NCLASS-1:0] reg_fault_clr;
  output wire [LVR_TS_W-1:0] reg_timestamp;

  assign prdata = {LVR_APB_DW{1'b0}};
  assign pready = rst_n;
  assign pslverr = 1'b0;
  assign irq = 1'b0;
  assign reg_cfg_ref = {R * LVR_CREF_W{1'b0}};
  assign reg_cfg_efe = {R * LVR_CEFE_W{1'b0}};
  assign reg_cfg_ff = {R * LVR_CFF_W{1'b0}};
  assign reg_cfg_pwm = {R * LVR_CPWM_W{1'b0}};
  assign reg_cfg_phm = {R * LVR_CPHM_W{1'b0}};
  assign reg_cfg_prot = {R * LVR_CPROT_W{1'b0}};
  assign reg_bank = {2 * R * LVR_BANK_W{1'b0}};
  assign reg_bank_gs = {2 * R * N * LVR_GS_W{1'b0}};
  assign reg_active_bank = {R{1'b0}};
  assign reg_swap_pending = {R{1'b0}};
  assign reg_commit_armed = {R{1'b0}};
  assign reg_rail_en = {R{1'b0}};
  assign reg_phase_map = {N{1'b0}};
  assign reg_phase_en = {N{1'b1}};
  assign reg_fault_clr = {R * LVR_NCLASS{1'b0}};
  assign reg_timestamp = {LVR_TS_W{1'b0}};

endmodule

`default_nettype wire
