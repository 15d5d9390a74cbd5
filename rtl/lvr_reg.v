`default_nettype none

// APB4 register file: per-rail shadows committed at sample boundaries, two
// coefficient banks per rail, status with write-one-to-clear, live phase
// settings, and read views of the other units. A transfer is decoded in its
// setup phase and answered from flops in its access phase. The read mux has
// two levels: every block picks its own word from the low address bits in
// parallel, then a single AND-OR over the block hits feeds the prdata flops.
// lvr_tel answers its windows from its own flops, merged at the port.
module lvr_reg #(
    parameter integer NUM_RAILS  = 1,
    parameter integer NUM_PHASES = 6
) (
    clk,
    rst_n,
    rst_apb_n,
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
    comp_dcm,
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
    phm_count,
    phm_fast,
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
    isn_valid,
    isn_phase,
    isn_mid,
    isn_phase_i,
    isn_total,
    isn_count,
    isn_unexp,
    isn_overrun,
    isn_temp_err,
    bal_trim,
    nlt_overlap,
    nlt_blank,
    nlt_event,
    tel_rdata,
    tel_map,
    tel_wable,
    tel_irq,
    reg_cfg_ref,
    reg_cfg_efe,
    reg_cfg_ff,
    reg_cfg_pwm,
    reg_cfg_phm,
    reg_cfg_prot,
    reg_cfg_isn,
    reg_cfg_bal,
    reg_cfg_nlt,
    reg_isn_cal,
    reg_ph_ind,
    reg_bank,
    reg_bank_gs,
    reg_active_bank,
    reg_swap_pending,
    reg_commit_armed,
    reg_rail_en,
    reg_phase_map,
    reg_phase_en,
    reg_fault_clr,
    reg_timestamp,
    reg_tel_addr,
    reg_tel_wr,
    reg_tel_wdata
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
  input wire rst_apb_n;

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
  input wire [R-1:0] comp_dcm;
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
  input wire [R*LVR_CNT_W-1:0] phm_count;
  input wire [R-1:0] phm_fast;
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

  // Current sense and balance
  input wire isn_valid;
  input wire [LVR_PH_CH_W-1:0] isn_phase;
  input wire [LVR_I_W-1:0] isn_mid;
  input wire [N*LVR_I_W-1:0] isn_phase_i;
  input wire [R*LVR_ITOT_W-1:0] isn_total;
  input wire [R*LVR_ICNT_W-1:0] isn_count;
  input wire [R-1:0] isn_unexp;
  input wire [R-1:0] isn_overrun;
  input wire [R-1:0] isn_temp_err;
  input wire [N*LVR_TRIM_W-1:0] bal_trim;

  // Nonlinear transient response
  input wire [R-1:0] nlt_overlap;
  input wire [R-1:0] nlt_blank;
  input wire [R-1:0] nlt_event;

  // Telemetry registers, decoded by lvr_tel
  input wire [LVR_APB_DW-1:0] tel_rdata;
  input wire tel_map;
  input wire tel_wable;
  input wire tel_irq;

  // Committed configuration and banks
  output wire [R*LVR_CREF_W-1:0] reg_cfg_ref;
  output wire [R*LVR_CEFE_W-1:0] reg_cfg_efe;
  output wire [R*LVR_CFF_W-1:0] reg_cfg_ff;
  output wire [R*LVR_CPWM_W-1:0] reg_cfg_pwm;
  output wire [R*LVR_CPHM_W-1:0] reg_cfg_phm;
  output wire [R*LVR_CPROT_W-1:0] reg_cfg_prot;
  output wire [R*LVR_CISN_W-1:0] reg_cfg_isn;
  output wire [R*LVR_CBAL_W-1:0] reg_cfg_bal;
  output wire [R*LVR_CNLT_W-1:0] reg_cfg_nlt;
  output wire [N*LVR_ISN_CAL_W-1:0] reg_isn_cal;
  output wire [N*LVR_IND_W-1:0] reg_ph_ind;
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
  output wire [LVR_APB_AW-1:0] reg_tel_addr;
  output reg reg_tel_wr;
  output wire [LVR_APB_DW-1:0] reg_tel_wdata;

  localparam integer DW = LVR_APB_DW;
  localparam integer AW = LVR_APB_AW;
  localparam integer WADDR_W = AW - 2;
  localparam integer GLB_WORD_W = 6;
  localparam integer RAIL_WORD_W = 6;
  localparam integer BANK_WORD_W = 5;
  localparam integer BANK_DATA_W = LVR_ILIM_W;
  localparam integer PH_SHIFT = 4;
  localparam integer PH_INDEX_W = AW - 1 - PH_SHIFT;
  localparam integer PH_REG_W = 2;
  localparam integer PHCFG_INDEX_W = 4;
  localparam integer EV_NUM = LVR_EV_W - LVR_EV_EFE_SAT;
  localparam integer CVT_NUM = 4;
  localparam integer LOST_W = LVR_NCLASS * LVR_LOST_W;
  localparam integer PAGE_LSB = 8;
  localparam integer BANK_PAGE_LSB = 7;
  localparam integer TRANS_PAGE_LSB = 6;
  localparam integer TRANS_WORD_W = 4;
  localparam integer FF_BASE_W = LVR_CFF_LL_R;
  localparam integer FF_LL_W = LVR_CFF_W - LVR_CFF_LL_R;
  localparam integer PHM_BASE_W = LVR_CPHM_AUTO_EN;
  localparam integer PHM_AUTO_W = LVR_CPHM_W - LVR_CPHM_AUTO_EN;

  // Global words
  localparam [GLB_WORD_W-1:0] W_ID = LVR_A_ID[7:2];
  localparam [GLB_WORD_W-1:0] W_BUILD = LVR_A_BUILD[7:2];
  localparam [GLB_WORD_W-1:0] W_IRQ_SUMMARY = LVR_A_IRQ_SUMMARY[7:2];
  localparam [GLB_WORD_W-1:0] W_PHASE_MAP = LVR_A_PHASE_MAP[7:2];
  localparam [GLB_WORD_W-1:0] W_PHASE_EN = LVR_A_PHASE_EN[7:2];
  localparam [GLB_WORD_W-1:0] W_TIMESTAMP = LVR_A_TIMESTAMP[7:2];
  localparam [GLB_WORD_W-1:0] W_CVT_STATUS = LVR_A_CVT_STATUS[7:2];
  localparam [GLB_WORD_W-1:0] W_CVT_IRQ_MASK = LVR_A_CVT_IRQ_MASK[7:2];
  localparam [GLB_WORD_W-1:0] W_CVT_DROP0 = LVR_A_CVT_DROP0[7:2];
  localparam [GLB_WORD_W-1:0] W_CVT_DROP1 = LVR_A_CVT_DROP1[7:2];

  // BUILD and IRQ_SUMMARY layout
  localparam integer F_BUILD_RAILS = 8;
  localparam integer F_BUILD_PHASES = 16;
  localparam integer BUILD_RAILS_W = 2;
  localparam integer BUILD_PHASES_W = 5;
  localparam integer VERSION_W = 4;
  localparam integer F_SUM_CVT = 8;
  localparam integer F_SUM_TEL = 9;
  localparam [DW-1:0] BUILD_VALUE = {
    {DW - F_BUILD_PHASES - BUILD_PHASES_W{1'b0}},
    N[BUILD_PHASES_W-1:0],
    {F_BUILD_PHASES - F_BUILD_RAILS - BUILD_RAILS_W{1'b0}},
    R[BUILD_RAILS_W-1:0],
    {F_BUILD_RAILS - VERSION_W{1'b0}},
    LVR_VERSION
  };

  localparam [AW-1:0] GLB_ADDR = LVR_A_ID;
  localparam [AW-1:0] PH_ADDR = LVR_A_PHASE_BASE;
  localparam [AW-1:0] PHCFG_ADDR = LVR_A_PHCFG_BASE;
  localparam integer TEL_WIN_LSB = 6;
  localparam [AW-1:0] TEL_LID_ADDR = LVR_A_TEL_LID_BASE;
  localparam [AW-1:0] TEL_PH_ADDR = LVR_A_TEL_PH_BASE;
  localparam [N-1:0] PHASE_EN_INIT = {N{1'b1}};

  // Base address of block number index
  /* verilator lint_off UNUSEDSIGNAL */
  function [AW-1:0] block_addr;
    input [AW-1:0] base;
    input [AW-1:0] stride;
    input integer index;
    begin
      block_addr = base + stride * index[AW-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Setup-phase decode
  wire reg_decode_s1;
  wire reg_glb_hit_s1;
  wire [GLB_WORD_W-1:0] reg_glb_word_s1;
  reg [DW-1:0] reg_glb_rdata_s1;
  reg reg_glb_mapped_s1;
  reg reg_glb_ro_s1;
  reg reg_glb_lock_s1;
  wire [R-1:0] reg_rail_hit_s1;
  wire [R*DW-1:0] reg_rail_rdata_s1;
  wire [R-1:0] reg_rail_mapped_s1;
  wire [R-1:0] reg_rail_ro_s1;
  wire [R-1:0] reg_trans_hit_s1;
  wire [R*DW-1:0] reg_trans_rdata_s1;
  wire [R-1:0] reg_trans_mapped_s1;
  wire [R-1:0] reg_trans_ro_s1;
  wire [2*R-1:0] reg_bank_hit_s1;
  wire [2*R*DW-1:0] reg_bank_rdata_s1;
  wire [2*R-1:0] reg_bank_mapped_s1;
  wire [2*R-1:0] reg_bank_locked_s1;
  wire reg_ph_hit_s1;
  wire [AW-1:0] reg_ph_rel_s1;
  wire [DW-1:0] reg_ph_rdata_s1;
  wire reg_ph_mapped_s1;
  wire reg_phcfg_hit_s1;
  wire [DW-1:0] reg_phcfg_rdata_s1;
  wire reg_phcfg_mapped_s1;
  wire reg_phcfg_ro_s1;
  wire reg_tel_lid_hit_s1;
  wire [R-1:0] reg_tel_rail_hit_s1;
  wire reg_tel_hit_s1;
  wire reg_tel_acc_s1;
  wire [R-1:0] reg_status_wr_s1;
  reg [DW-1:0] reg_rdata_s1;
  reg reg_mapped_s1;
  reg reg_ro_s1;
  reg reg_lock_s1;
  wire reg_err_s1;

  // Access-phase transfer
  reg [DW-1:0] reg_rdata_s2;
  reg reg_err_s2;
  reg reg_wr_s2;
  reg [WADDR_W-1:0] reg_waddr_s2;
  reg [DW-1:0] reg_wdata_s2;
  wire reg_glb_wr_s2;
  wire reg_phcfg_wr_s2;
  reg reg_tel_read_s2;
  reg reg_tel_write_s2;
  reg reg_tel_err_s2;

  // Global state
  reg [N-1:0] reg_phase_en_q;
  reg [LVR_TS_W-1:0] reg_timestamp_q;
  reg [CVT_NUM-1:0] reg_cvt_status;
  reg [CVT_NUM-1:0] reg_cvt_mask;
  wire [CVT_NUM-1:0] reg_cvt_clear;
  wire [CVT_NUM*LVR_DROP_W-1:0] reg_cvt_count;
  wire reg_phase_map_lock;
  wire [R-1:0] reg_rail_busy;
  wire reg_cvt_irq;
  wire [DW-1:0] reg_irq_summary;
  wire [R-1:0] reg_rail_irq;
  wire [R*EV_NUM-1:0] reg_events;
  wire [R*EV_NUM-1:0] reg_event_status;
  wire [R-1:0] reg_commit_pending;
  reg reg_irq_q;
  wire unused_ok;

  // APB response
  assign pready = rst_n;
  assign prdata = reg_rdata_s2 | ((reg_tel_read_s2 & tel_map) ? tel_rdata : {DW{1'b0}});
  assign pslverr = reg_err_s2 | reg_tel_err_s2 | ((reg_tel_read_s2 | reg_tel_write_s2) & ~tel_map) |
      (reg_tel_write_s2 & ~tel_wable);
  assign irq = reg_irq_q;

  // A transfer is decoded in its setup phase, and again while its access
  // phase waits out the reset, so that an access completing in the first
  // cycle after reset sees the state it would have seen in its setup phase.
  assign reg_decode_s1 = psel & ~(penable & pready);

  // Global block
  assign reg_glb_hit_s1 = (paddr[AW-1:PAGE_LSB] == GLB_ADDR[AW-1:PAGE_LSB]) & ~reg_tel_lid_hit_s1;
  assign reg_glb_word_s1 = paddr[PAGE_LSB-1:2];
  assign reg_phase_map_lock = |reg_rail_busy;

  always @(*) begin
    reg_glb_rdata_s1 = {DW{1'b0}};
    reg_glb_mapped_s1 = 1'b1;
    reg_glb_ro_s1 = 1'b1;
    reg_glb_lock_s1 = 1'b0;
    case (reg_glb_word_s1)
      W_ID: reg_glb_rdata_s1 = LVR_ID_VALUE;
      W_BUILD: reg_glb_rdata_s1 = BUILD_VALUE;
      W_IRQ_SUMMARY: reg_glb_rdata_s1 = reg_irq_summary;
      W_PHASE_MAP: begin
        reg_glb_rdata_s1[N-1:0] = reg_phase_map;
        reg_glb_ro_s1 = R < 2;
        reg_glb_lock_s1 = reg_phase_map_lock;
      end
      W_PHASE_EN: begin
        reg_glb_rdata_s1[N-1:0] = reg_phase_en_q;
        reg_glb_ro_s1 = 1'b0;
      end
      W_TIMESTAMP: reg_glb_rdata_s1 = reg_timestamp_q;
      W_CVT_STATUS: begin
        reg_glb_rdata_s1[CVT_NUM-1:0] = reg_cvt_status;
        reg_glb_ro_s1 = 1'b0;
      end
      W_CVT_IRQ_MASK: begin
        reg_glb_rdata_s1[CVT_NUM-1:0] = reg_cvt_mask;
        reg_glb_ro_s1 = 1'b0;
      end
      W_CVT_DROP0: reg_glb_rdata_s1 = reg_cvt_count[0+:2*LVR_DROP_W];
      W_CVT_DROP1: reg_glb_rdata_s1 = reg_cvt_count[2*LVR_DROP_W+:2*LVR_DROP_W];
      default: begin
        reg_glb_mapped_s1 = 1'b0;
        reg_glb_ro_s1 = 1'b0;
      end
    endcase
  end

  // Phase status blocks
  assign reg_ph_hit_s1 = paddr[AW-1:PAGE_LSB] == PH_ADDR[AW-1:PAGE_LSB];
  assign reg_ph_rel_s1 = paddr - LVR_A_PHASE_BASE;

  lvr_reg_phase #(
      .NUM_PHASES(N)
  ) u_phase (
      .clk(clk),
      .rst_n(rst_n),
      .rd_phase(reg_ph_rel_s1[PH_SHIFT+:PH_INDEX_W]),
      .rd_reg(reg_ph_rel_s1[2+:PH_REG_W]),
      .rd_data(reg_ph_rdata_s1),
      .rd_mapped(reg_ph_mapped_s1),
      .iadc_ok(iadc_ok),
      .iadc_data(iadc_data),
      .iadc_chan(iadc_chan),
      .tadc_ok(tadc_ok),
      .tadc_data(tadc_data),
      .tadc_chan(tadc_chan),
      .phm_active(phm_active),
      .phm_ramping(phm_ramping),
      .phm_offset(phm_offset),
      .pwm_de(pwm_de),
      .pwm_ph_ton_valid(pwm_ph_ton_valid),
      .pwm_ph_ton(pwm_ph_ton),
      .prot_phase_fault(prot_phase_fault),
      .phase_map(reg_phase_map)
  );

  // Phase configuration blocks
  assign reg_phcfg_hit_s1 = paddr[AW-1:PAGE_LSB] == PHCFG_ADDR[AW-1:PAGE_LSB];
  assign reg_phcfg_wr_s2 = reg_wr_s2 &
      (reg_waddr_s2[WADDR_W-1:PAGE_LSB-2] == PHCFG_ADDR[AW-1:PAGE_LSB]);

  lvr_reg_phcfg #(
      .NUM_PHASES(N)
  ) u_phcfg (
      .clk(clk),
      .rst_n(rst_n),
      .rd_phase(paddr[PH_SHIFT+:PHCFG_INDEX_W]),
      .rd_reg(paddr[2+:PH_REG_W]),
      .rd_data(reg_phcfg_rdata_s1),
      .rd_mapped(reg_phcfg_mapped_s1),
      .rd_ro(reg_phcfg_ro_s1),
      .wr_en(reg_phcfg_wr_s2),
      .wr_phase(reg_waddr_s2[PH_SHIFT-2+:PHCFG_INDEX_W]),
      .wr_reg(reg_waddr_s2[0+:PH_REG_W]),
      .wr_data(reg_wdata_s2),
      .isn_valid(isn_valid),
      .isn_phase(isn_phase),
      .isn_mid(isn_mid),
      .isn_phase_i(isn_phase_i),
      .bal_trim(bal_trim),
      .isn_cal(reg_isn_cal),
      .ph_ind(reg_ph_ind)
  );

  // Telemetry windows
  // lvr_tel decodes the setup-phase address and registers its read word and
  // flags, and we merge them into the response of the access phase. The
  // write strobe leaves here from a flop, so lvr_tel drops a write to a
  // register that its own flags call read-only or unmapped.
  assign reg_tel_addr = paddr;
  assign reg_tel_lid_hit_s1 = paddr[AW-1:TEL_WIN_LSB] == TEL_LID_ADDR[AW-1:TEL_WIN_LSB];
  assign reg_tel_hit_s1 = reg_tel_lid_hit_s1 | (|reg_tel_rail_hit_s1) |
      (paddr[AW-1:TEL_WIN_LSB] == TEL_PH_ADDR[AW-1:TEL_WIN_LSB]);
  assign reg_tel_acc_s1 = reg_decode_s1 & reg_tel_hit_s1;
  assign reg_tel_wdata = reg_wdata_s2;

  // Rails and their banks
  genvar r;
  genvar b;
  generate
    for (r = 0; r < R; r = r + 1) begin : g_rail
      localparam [AW-1:0] RAIL_ADDR = block_addr(LVR_A_RAIL_BASE, LVR_A_RAIL_STRIDE, r);
      localparam [AW-1:0] BANK_ADDR = block_addr(LVR_A_BANK_BASE, LVR_A_RAIL_STRIDE, r);
      localparam [AW-1:0] TEL_ADDR = block_addr(LVR_A_TEL_RAIL_BASE, LVR_A_RAIL_STRIDE, r);
      localparam [AW-1:0] TRANS_ADDR = block_addr(LVR_A_TRANS_BASE, LVR_A_TRANS_STRIDE, r);

      wire rail_wr;
      wire trans_wr;
      wire commit_apply;
      wire nlt_clear;

      assign reg_rail_busy[r] = reg_rail_en[r] |
          (prot_state[r*LVR_RAIL_ST_W+:LVR_RAIL_ST_W] != LVR_RAIL_OFF);
      assign reg_rail_hit_s1[r] = paddr[AW-1:PAGE_LSB] == RAIL_ADDR[AW-1:PAGE_LSB];
      assign reg_tel_rail_hit_s1[r] = paddr[AW-1:PAGE_LSB] == TEL_ADDR[AW-1:PAGE_LSB];
      assign rail_wr = reg_wr_s2 & (reg_waddr_s2[WADDR_W-1:PAGE_LSB-2] == RAIL_ADDR[AW-1:PAGE_LSB]);
      assign reg_trans_hit_s1[r] = paddr[AW-1:TRANS_PAGE_LSB] == TRANS_ADDR[AW-1:TRANS_PAGE_LSB];
      assign trans_wr = reg_wr_s2 &
          (reg_waddr_s2[WADDR_W-1:TRANS_PAGE_LSB-2] == TRANS_ADDR[AW-1:TRANS_PAGE_LSB]);

      lvr_reg_rail #(
          .RAIL(r)
      ) u_rail (
          .clk(clk),
          .rst_n(rst_n),
          .rd_word(paddr[PAGE_LSB-1:2]),
          .rd_data(reg_rail_rdata_s1[r*DW+:DW]),
          .rd_mapped(reg_rail_mapped_s1[r]),
          .rd_ro(reg_rail_ro_s1[r]),
          .wr_en(rail_wr),
          .wr_word(reg_waddr_s2[RAIL_WORD_W-1:0]),
          .wr_data(reg_wdata_s2),
          .boundary(comp_boundary[r]),
          .swap_ready(comp_swap_ready[r]),
          .swap_taken(comp_swap_taken[r]),
          .efe_valid(efe_valid),
          .efe_rail(efe_rail),
          .efe_sat(efe_sat),
          .efe_outlier(efe_outlier),
          .comp_valid(comp_valid),
          .comp_rail(comp_rail),
          .comp_u(comp_u),
          .comp_run(comp_run),
          .clamp_hi(comp_clamp_hi[r]),
          .clamp_lo(comp_clamp_lo[r]),
          .overrun(comp_overrun[r]),
          .dsat(comp_dsat[r]),
          .ff_valid(ff_valid),
          .ff_rail(ff_rail),
          .ff_ton(ff_ton),
          .ff_run(ff_run),
          .vin(ff_vin[r*LVR_VIN_W+:LVR_VIN_W]),
          .stale(pwm_stale[r]),
          .dcm(comp_dcm[r]),
          .seq_state(prot_state[r*LVR_RAIL_ST_W+:LVR_RAIL_ST_W]),
          .seq_run(prot_run[r]),
          .dac(ref_dac[r*LVR_DAC_W+:LVR_DAC_W]),
          .ref_state(ref_state[r*LVR_REF_ST_W+:LVR_REF_ST_W]),
          .prebias(ref_prebias[r]),
          .diode_req(ref_de[r]),
          .fault_status(prot_fault_status[r*LVR_NCLASS+:LVR_NCLASS]),
          .first_fault(prot_first_fault[r*LVR_NCLASS+:LVR_NCLASS]),
          .lost(prot_lost[r*LOST_W+:LOST_W]),
          .cap_value(prot_cap_value[r*CAP_W+:CAP_W]),
          .cap_time(prot_cap_time[r*CAP_W+:CAP_W]),
          .retry_count(prot_retry_count[r*LVR_RETRY_W+:LVR_RETRY_W]),
          .isn_total(isn_total[r*LVR_ITOT_W+:LVR_ITOT_W]),
          .isn_count(isn_count[r*LVR_ICNT_W+:LVR_ICNT_W]),
          .isn_unexp(isn_unexp[r]),
          .isn_overrun(isn_overrun[r]),
          .isn_temp_err(isn_temp_err[r]),
          .nlt_event(nlt_event[r]),
          .phm_fast(phm_fast[r]),
          .cfg_ref(reg_cfg_ref[r*LVR_CREF_W+:LVR_CREF_W]),
          .cfg_efe(reg_cfg_efe[r*LVR_CEFE_W+:LVR_CEFE_W]),
          .cfg_ff(reg_cfg_ff[r*LVR_CFF_W+:FF_BASE_W]),
          .cfg_pwm(reg_cfg_pwm[r*LVR_CPWM_W+:LVR_CPWM_W]),
          .cfg_phm(reg_cfg_phm[r*LVR_CPHM_W+:PHM_BASE_W]),
          .cfg_prot(reg_cfg_prot[r*LVR_CPROT_W+:LVR_CPROT_W]),
          .cfg_isn(reg_cfg_isn[r*LVR_CISN_W+:LVR_CISN_W]),
          .cfg_bal(reg_cfg_bal[r*LVR_CBAL_W+:LVR_CBAL_W]),
          .active_bank(reg_active_bank[r]),
          .swap_pending(reg_swap_pending[r]),
          .commit_pending(reg_commit_pending[r]),
          .commit_armed(reg_commit_armed[r]),
          .commit_apply(commit_apply),
          .rail_en(reg_rail_en[r]),
          .events(reg_events[r*EV_NUM+:EV_NUM]),
          .event_status(reg_event_status[r*EV_NUM+:EV_NUM]),
          .nlt_clear(nlt_clear),
          .irq_pending(reg_rail_irq[r])
      );

      lvr_reg_trans u_trans (
          .clk(clk),
          .rst_n(rst_n),
          .rd_word(paddr[TRANS_PAGE_LSB-1:2]),
          .rd_data(reg_trans_rdata_s1[r*DW+:DW]),
          .rd_mapped(reg_trans_mapped_s1[r]),
          .rd_ro(reg_trans_ro_s1[r]),
          .wr_en(trans_wr),
          .wr_word(reg_waddr_s2[TRANS_WORD_W-1:0]),
          .wr_data(reg_wdata_s2),
          .commit_apply(commit_apply),
          .event_clear(nlt_clear),
          .nlt_overlap(nlt_overlap[r]),
          .nlt_blank(nlt_blank[r]),
          .nlt_event(nlt_event[r]),
          .phm_count(phm_count[r*LVR_CNT_W+:LVR_CNT_W]),
          .cfg_nlt(reg_cfg_nlt[r*LVR_CNLT_W+:LVR_CNLT_W]),
          .cfg_ll(reg_cfg_ff[r*LVR_CFF_W+FF_BASE_W+:FF_LL_W]),
          .cfg_phm_auto(reg_cfg_phm[r*LVR_CPHM_W+PHM_BASE_W+:PHM_AUTO_W])
      );

      for (b = 0; b < 2; b = b + 1) begin : g_bank
        localparam integer SLOT = 2 * r + b;
        localparam [AW-1:0] ADDR = block_addr(BANK_ADDR, LVR_A_BANK_STRIDE, b);
        localparam BANK_ID = b;

        wire bank_wr;

        assign reg_bank_hit_s1[SLOT] = paddr[AW-1:BANK_PAGE_LSB] == ADDR[AW-1:BANK_PAGE_LSB];
        assign reg_bank_locked_s1[SLOT] = reg_swap_pending[r] | (reg_active_bank[r] == BANK_ID);
        assign bank_wr = reg_wr_s2 &
            (reg_waddr_s2[WADDR_W-1:BANK_PAGE_LSB-2] == ADDR[AW-1:BANK_PAGE_LSB]);

        lvr_reg_bank #(
            .NUM_PHASES(N)
        ) u_bank (
            .clk(clk),
            .rst_n(rst_n),
            .rd_word(paddr[BANK_PAGE_LSB-1:2]),
            .rd_data(reg_bank_rdata_s1[SLOT*DW+:DW]),
            .rd_mapped(reg_bank_mapped_s1[SLOT]),
            .wr_en(bank_wr),
            .wr_word(reg_waddr_s2[BANK_WORD_W-1:0]),
            .wr_data(reg_wdata_s2[BANK_DATA_W-1:0]),
            .bank_fixed(reg_bank[SLOT*LVR_BANK_W+:LVR_BANK_W]),
            .bank_gs(reg_bank_gs[SLOT*N*LVR_GS_W+:N*LVR_GS_W])
        );
      end
    end
  endgenerate

  // Read mux: every block has already picked its word, one AND-OR remains
  integer i;
  always @(*) begin
    reg_rdata_s1 = reg_glb_hit_s1 ? reg_glb_rdata_s1 : {DW{1'b0}};
    reg_mapped_s1 = reg_glb_hit_s1 & reg_glb_mapped_s1;
    reg_ro_s1 = reg_glb_hit_s1 & reg_glb_ro_s1;
    reg_lock_s1 = reg_glb_hit_s1 & reg_glb_lock_s1;
    if (reg_ph_hit_s1) begin
      reg_rdata_s1 = reg_rdata_s1 | reg_ph_rdata_s1;
      reg_mapped_s1 = reg_mapped_s1 | reg_ph_mapped_s1;
      reg_ro_s1 = 1'b1;
    end
    if (reg_phcfg_hit_s1) begin
      reg_rdata_s1  = reg_rdata_s1 | reg_phcfg_rdata_s1;
      reg_mapped_s1 = reg_mapped_s1 | reg_phcfg_mapped_s1;
      reg_ro_s1     = reg_ro_s1 | reg_phcfg_ro_s1;
    end
    for (i = 0; i < R; i = i + 1) begin
      if (reg_rail_hit_s1[i]) begin
        reg_rdata_s1 = reg_rdata_s1 | reg_rail_rdata_s1[i*DW+:DW];
        reg_mapped_s1 = reg_mapped_s1 | reg_rail_mapped_s1[i];
        reg_ro_s1 = reg_ro_s1 | reg_rail_ro_s1[i];
      end
    end
    for (i = 0; i < R; i = i + 1) begin
      if (reg_trans_hit_s1[i]) begin
        reg_rdata_s1 = reg_rdata_s1 | reg_trans_rdata_s1[i*DW+:DW];
        reg_mapped_s1 = reg_mapped_s1 | reg_trans_mapped_s1[i];
        reg_ro_s1 = reg_ro_s1 | reg_trans_ro_s1[i];
      end
    end
    for (i = 0; i < 2 * R; i = i + 1) begin
      if (reg_bank_hit_s1[i]) begin
        reg_rdata_s1  = reg_rdata_s1 | reg_bank_rdata_s1[i*DW+:DW];
        reg_mapped_s1 = reg_mapped_s1 | reg_bank_mapped_s1[i];
        reg_lock_s1   = reg_lock_s1 | reg_bank_locked_s1[i];
      end
    end
  end

  assign reg_err_s1 = ~reg_tel_hit_s1 &
      (~reg_mapped_s1 | (pwrite & (reg_ro_s1 | reg_lock_s1 | ~&pstrb)));

  // Fault clears
  // A status write is decoded in its setup phase, so the clear reaches
  // lvr_prot from a flop in the cycle of the access phase.
  genvar c;
  generate
    for (c = 0; c < R; c = c + 1) begin : g_fault_clr
      reg [LVR_NCLASS-1:0] fault_clr_s2;

      assign reg_status_wr_s1[c] = reg_decode_s1 & pwrite & ~reg_err_s1 & reg_rail_hit_s1[c] &
          (paddr[PAGE_LSB-1:2] == LVR_R_STATUS[PAGE_LSB-1:2]);

      always @(posedge clk or negedge rst_apb_n) begin
        if (!rst_apb_n) begin
          fault_clr_s2 <= {LVR_NCLASS{1'b0}};
        end else begin
          fault_clr_s2 <= reg_status_wr_s1[c] ? pwdata[LVR_NCLASS-1:0] : {LVR_NCLASS{1'b0}};
        end
      end

      assign reg_fault_clr[c*LVR_NCLASS+:LVR_NCLASS] = fault_clr_s2;
    end
  endgenerate

  // The transfer flops are cleared by the block's reset before its
  // synchronizer and released with it, two edges ahead of rst_n, so that a
  // setup phase in the last cycles of the internal reset reaches an access
  // phase in the first cycle after it. Nothing reads them while rst_n is low,
  // so a release close to a clock edge is harmless.
  always @(posedge clk or negedge rst_apb_n) begin
    if (!rst_apb_n) begin
      reg_rdata_s2 <= {DW{1'b0}};
      reg_err_s2 <= 1'b0;
      reg_wr_s2 <= 1'b0;
      reg_waddr_s2 <= {WADDR_W{1'b0}};
      reg_wdata_s2 <= {DW{1'b0}};
      reg_tel_read_s2 <= 1'b0;
      reg_tel_write_s2 <= 1'b0;
      reg_tel_err_s2 <= 1'b0;
      reg_tel_wr <= 1'b0;
    end else begin
      reg_rdata_s2 <= (reg_decode_s1 & ~pwrite & ~reg_err_s1) ? reg_rdata_s1 : {DW{1'b0}};
      reg_err_s2 <= reg_decode_s1 & reg_err_s1;
      reg_wr_s2 <= reg_decode_s1 & pwrite & ~reg_err_s1 & ~reg_tel_hit_s1;
      reg_waddr_s2 <= paddr[AW-1:2];
      reg_wdata_s2 <= pwdata;
      reg_tel_read_s2 <= reg_tel_acc_s1 & ~pwrite;
      reg_tel_write_s2 <= reg_tel_acc_s1 & pwrite;
      reg_tel_err_s2 <= reg_tel_acc_s1 & pwrite & ~&pstrb;
      reg_tel_wr <= reg_tel_acc_s1 & pwrite & &pstrb;
    end
  end

  // Global registers
  assign reg_glb_wr_s2 = reg_wr_s2 &
      (reg_waddr_s2[WADDR_W-1:PAGE_LSB-2] == GLB_ADDR[AW-1:PAGE_LSB]);

  generate
    if (R > 1) begin : g_phase_map
      reg [N-1:0] phase_map;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          phase_map <= {N{1'b0}};
        end else if (reg_glb_wr_s2 & (reg_waddr_s2[GLB_WORD_W-1:0] == W_PHASE_MAP)) begin
          phase_map <= reg_wdata_s2[N-1:0];
        end
      end

      assign reg_phase_map = phase_map;
    end else begin : g_phase_map_fixed
      assign reg_phase_map = {N{1'b0}};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_phase_en_q <= PHASE_EN_INIT;
      reg_cvt_mask   <= {CVT_NUM{1'b0}};
    end else if (reg_glb_wr_s2) begin
      if (reg_waddr_s2[GLB_WORD_W-1:0] == W_PHASE_EN) reg_phase_en_q <= reg_wdata_s2[N-1:0];
      if (reg_waddr_s2[GLB_WORD_W-1:0] == W_CVT_IRQ_MASK) begin
        reg_cvt_mask <= reg_wdata_s2[CVT_NUM-1:0];
      end
    end
  end

  assign reg_phase_en = reg_phase_en_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_timestamp_q <= {LVR_TS_W{1'b0}};
    end else begin
      reg_timestamp_q <= reg_timestamp_q + 1'b1;
    end
  end

  assign reg_timestamp = reg_timestamp_q;

  // Converter drops: status set wins over clear, counts restart at one
  assign reg_cvt_clear = (reg_glb_wr_s2 & (reg_waddr_s2[GLB_WORD_W-1:0] == W_CVT_STATUS)) ?
      reg_wdata_s2[CVT_NUM-1:0] : {CVT_NUM{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_cvt_status <= {CVT_NUM{1'b0}};
    end else begin
      reg_cvt_status <= (reg_cvt_status & ~reg_cvt_clear) | cvt_drop;
    end
  end

  genvar k;
  generate
    for (k = 0; k < CVT_NUM; k = k + 1) begin : g_drop
      reg [LVR_DROP_W-1:0] count;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count <= {LVR_DROP_W{1'b0}};
        end else if (reg_cvt_clear[k]) begin
          count <= {{LVR_DROP_W - 1{1'b0}}, cvt_drop[k]};
        end else if (cvt_drop[k] & ~&count) begin
          count <= count + 1'b1;
        end
      end

      assign reg_cvt_count[k*LVR_DROP_W+:LVR_DROP_W] = count;
    end
  endgenerate

  // Interrupt
  assign reg_cvt_irq = |(reg_cvt_status & reg_cvt_mask);
  assign reg_irq_summary = {
    {DW - F_SUM_TEL - 1{1'b0}}, tel_irq, reg_cvt_irq, {F_SUM_CVT - R{1'b0}}, reg_rail_irq
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_irq_q <= 1'b0;
    end else begin
      reg_irq_q <= |reg_irq_summary;
    end
  end

  // Inputs without a register, and state seen only by the bound checker
  assign unused_ok = &{
    1'b0,
    pprot,
    eadc_ok,
    eadc_chan,
    reg_ph_rel_s1[AW-1],
    reg_ph_rel_s1[1:0],
    reg_events,
    reg_event_status,
    reg_commit_pending
  };

endmodule

`default_nettype wire
