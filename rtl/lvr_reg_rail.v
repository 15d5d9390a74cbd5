`default_nettype none

// One rail's register block: shadows and their committed copies, the commit
// and swap handshakes with lvr_comp, and the rail's live and status
// registers. Shadows are kept as 32-bit words with the unwritable bits held
// at zero, so the read mux is a plain word select and the committed buses
// are cut out of the word vector by the field functions below.
module lvr_reg_rail #(
    parameter integer RAIL = 0
) (
    clk,
    rst_n,
    rd_word,
    rd_data,
    rd_mapped,
    rd_ro,
    wr_en,
    wr_word,
    wr_data,
    boundary,
    swap_ready,
    swap_taken,
    efe_valid,
    efe_rail,
    efe_sat,
    efe_outlier,
    comp_valid,
    comp_rail,
    comp_u,
    comp_run,
    clamp_hi,
    clamp_lo,
    overrun,
    dsat,
    ff_valid,
    ff_rail,
    ff_ton,
    ff_run,
    vin,
    stale,
    dcm,
    seq_state,
    seq_run,
    dac,
    ref_state,
    prebias,
    diode_req,
    fault_status,
    first_fault,
    lost,
    cap_value,
    cap_time,
    retry_count,
    isn_total,
    isn_count,
    isn_unexp,
    isn_overrun,
    isn_temp_err,
    nlt_event,
    phm_fast,
    cfg_ref,
    cfg_efe,
    cfg_ff,
    cfg_pwm,
    cfg_phm,
    cfg_prot,
    cfg_isn,
    cfg_bal,
    active_bank,
    swap_pending,
    commit_pending,
    commit_armed,
    commit_apply,
    rail_en,
    events,
    event_status,
    nlt_clear,
    irq_pending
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

  localparam integer DW = LVR_APB_DW;
  localparam integer WORD_W = 6;
  localparam integer CAP_W = LVR_NCLASS * LVR_TS_W;
  localparam integer LOST_W = LVR_NCLASS * LVR_LOST_W;
  localparam integer EV_NUM = LVR_EV_W - LVR_EV_EFE_SAT;
  localparam integer RESP_W = LVR_NCLASS * LVR_RESP_W;
  localparam integer FF_BASE_W = LVR_CFF_LL_R;
  localparam integer PHM_BASE_W = LVR_CPHM_AUTO_EN;
  localparam [LVR_RAIL_CH_W-1:0] RAIL_ID = RAIL[LVR_RAIL_CH_W-1:0];

  // Helper and field functions read only part of their arguments
  /* verilator lint_off UNUSEDSIGNAL */
  function [WORD_W-1:0] to_word;
    input integer index;
    begin
      to_word = index[WORD_W-1:0];
    end
  endfunction

  function integer to_int;
    input [WORD_W-1:0] word;
    begin
      to_int = {{32 - WORD_W{1'b0}}, word};
    end
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Word indices within the rail block
  localparam [WORD_W-1:0] W_REF_SETPOINT = LVR_R_REF_SETPOINT[7:2];
  localparam [WORD_W-1:0] W_REF_SLEW = LVR_R_REF_SLEW[7:2];
  localparam [WORD_W-1:0] W_REF_SS_SLEW = LVR_R_REF_SS_SLEW[7:2];
  localparam [WORD_W-1:0] W_REF_MARGIN = LVR_R_REF_MARGIN[7:2];
  localparam [WORD_W-1:0] W_REF_TRIM = LVR_R_REF_TRIM[7:2];
  localparam [WORD_W-1:0] W_REF_CTRL = LVR_R_REF_CTRL[7:2];
  localparam [WORD_W-1:0] W_EFE_CAL = LVR_R_EFE_CAL[7:2];
  localparam [WORD_W-1:0] W_EFE_OUTLIER = LVR_R_EFE_OUTLIER[7:2];
  localparam [WORD_W-1:0] W_FF_CTRL = LVR_R_FF_CTRL[7:2];
  localparam [WORD_W-1:0] W_FF_RECIP = LVR_R_FF_RECIP[7:2];
  localparam [WORD_W-1:0] W_PWM_PERIOD = LVR_R_PWM_PERIOD[7:2];
  localparam [WORD_W-1:0] W_PWM_MIN_ON = LVR_R_PWM_MIN_ON[7:2];
  localparam [WORD_W-1:0] W_PWM_MIN_OFF = LVR_R_PWM_MIN_OFF[7:2];
  localparam [WORD_W-1:0] W_PWM_MAX_DUTY = LVR_R_PWM_MAX_DUTY[7:2];
  localparam [WORD_W-1:0] W_PWM_CTRL = LVR_R_PWM_CTRL[7:2];
  localparam [WORD_W-1:0] W_PHM_CTRL = LVR_R_PHM_CTRL[7:2];
  localparam [WORD_W-1:0] W_PROT_VOUT = LVR_R_PROT_VOUT[7:2];
  localparam [WORD_W-1:0] W_PROT_OV_ABS = LVR_R_PROT_OV_ABS[7:2];
  localparam [WORD_W-1:0] W_PROT_VIN = LVR_R_PROT_VIN[7:2];
  localparam [WORD_W-1:0] W_PROT_LOF = LVR_R_PROT_LOF[7:2];
  localparam [WORD_W-1:0] W_PROT_RESP = LVR_R_PROT_RESP[7:2];
  localparam [WORD_W-1:0] W_PROT_RETRY = LVR_R_PROT_RETRY[7:2];
  localparam [WORD_W-1:0] W_PROT_OT = LVR_R_PROT_OT[7:2];
  localparam [WORD_W-1:0] W_ISN_CTRL = LVR_R_ISN_CTRL[7:2];
  localparam [WORD_W-1:0] W_ISN_TEMP = LVR_R_ISN_TEMP[7:2];
  localparam [WORD_W-1:0] W_BAL_CTRL = LVR_R_BAL_CTRL[7:2];
  localparam [WORD_W-1:0] W_BAL_LIMIT = LVR_R_BAL_LIMIT[7:2];
  localparam [WORD_W-1:0] W_PROT_OC = LVR_R_PROT_OC[7:2];
  localparam [WORD_W-1:0] W_PROT_TOC = LVR_R_PROT_TOC[7:2];
  localparam [WORD_W-1:0] W_PROT_OV_HOLD = LVR_R_PROT_OV_HOLD[7:2];
  localparam [WORD_W-1:0] W_PROT_SLEW = LVR_R_PROT_SLEW[7:2];
  localparam [WORD_W-1:0] W_RAIL_CTRL = LVR_R_RAIL_CTRL[7:2];
  localparam [WORD_W-1:0] W_COMMIT = LVR_R_COMMIT[7:2];
  localparam [WORD_W-1:0] W_BANK_CTRL = LVR_R_BANK_CTRL[7:2];
  localparam [WORD_W-1:0] W_RAIL_STATUS = LVR_R_RAIL_STATUS[7:2];
  localparam [WORD_W-1:0] W_STATUS = LVR_R_STATUS[7:2];
  localparam [WORD_W-1:0] W_IRQ_MASK = LVR_R_IRQ_MASK[7:2];
  localparam [WORD_W-1:0] W_FIRST_FAULT = LVR_R_FIRST_FAULT[7:2];
  localparam [WORD_W-1:0] W_REF_STATUS = LVR_R_REF_STATUS[7:2];
  localparam [WORD_W-1:0] W_COUNTS = LVR_R_COUNTS[7:2];
  localparam [WORD_W-1:0] W_RETRY_COUNT = LVR_R_RETRY_COUNT[7:2];
  localparam [WORD_W-1:0] W_LOST = LVR_R_LOST[7:2];
  localparam [WORD_W-1:0] W_LAST_U = LVR_R_LAST_U[7:2];
  localparam [WORD_W-1:0] W_LAST_TON = LVR_R_LAST_TON[7:2];
  localparam [WORD_W-1:0] W_VIN = LVR_R_VIN[7:2];
  localparam [WORD_W-1:0] W_ISN_TOTAL = LVR_R_ISN_TOTAL[7:2];
  localparam [WORD_W-1:0] W_CAP_FIRST = LVR_R_CAP_BASE[7:2];
  localparam [WORD_W-1:0] W_CAP_LAST = to_word(to_int(W_CAP_FIRST) + 2 * LVR_NCLASS - 1);
  localparam integer CAP_SEL_W = 4;

  // Shadow words occupy the bottom of the block
  localparam integer SH_WORDS = to_int(W_PROT_SLEW) + 1;
  localparam [WORD_W-1:0] SH_LAST = W_PROT_SLEW;
  localparam integer SH_W = SH_WORDS * DW;

  // Field positions inside the register words
  localparam integer F_MARGIN_LO = 16;
  localparam integer F_HYST = 16;
  localparam integer F_GAIN = 16;
  localparam integer F_OUT_MAX = 16;
  localparam integer F_STALE = 4;
  localparam integer F_RLEN = 8;
  localparam integer F_OV_REL = 8;
  localparam integer F_UV_TH = 16;
  localparam integer F_VIN_REL = 16;
  localparam integer F_RETRIES = 16;
  localparam integer F_OT_REL = 16;
  localparam integer F_FILT = 4;
  localparam integer F_RETIRE = 16;
  localparam integer F_TREF = 16;
  localparam integer F_BAL_KP = 8;
  localparam integer F_BAL_KI = 16;
  localparam integer F_OC_CNT = 16;
  localparam integer F_COUNT = 24;

  // Field widths that have no shared name
  localparam integer TRIM_W = LVR_CREF_HYST - LVR_CREF_TRIM;
  localparam integer MSEL_W = LVR_CREF_OV_ABS - LVR_CREF_MARGIN_SEL;
  localparam integer OUT_TH_W = LVR_CEFE_OUT_MAX - LVR_CEFE_OUT_TH;
  localparam integer COUNT_W = 16;

  // RAIL_STATUS layout
  localparam integer S_SEQ = 0;
  localparam integer S_REF = 3;
  localparam integer S_PREBIAS = 6;
  localparam integer S_DE = 7;
  localparam integer S_COMMIT = 8;
  localparam integer S_SWAP = 9;
  localparam integer S_BANK = 10;
  localparam integer S_READY = 11;
  localparam integer S_CLAMP_HI = 12;
  localparam integer S_CLAMP_LO = 13;
  localparam integer S_PERMIT = 14;
  localparam integer S_STALE = 15;
  localparam integer S_DCM = 16;

  // Event order in the STATUS event field
  localparam integer E_SAT = LVR_EV_EFE_SAT - LVR_EV_EFE_SAT;
  localparam integer E_OUTLIER = LVR_EV_EFE_OUTLIER - LVR_EV_EFE_SAT;
  localparam integer E_OVERRUN = LVR_EV_COMP_OVERRUN - LVR_EV_EFE_SAT;
  localparam integer E_STALE = LVR_EV_STALE - LVR_EV_EFE_SAT;
  localparam integer E_ISN_UNEXP = LVR_EV_ISN_UNEXP - LVR_EV_EFE_SAT;
  localparam integer E_ISN_OVERRUN = LVR_EV_ISN_OVERRUN - LVR_EV_EFE_SAT;
  localparam integer E_ISN_TEMP = LVR_EV_ISN_TEMP - LVR_EV_EFE_SAT;
  localparam integer E_NLT_EVENT = LVR_EV_NLT_EVENT - LVR_EV_EFE_SAT;
  localparam integer E_PHM_FAST = LVR_EV_PHM_FAST - LVR_EV_EFE_SAT;

  /* verilator lint_off UNUSEDSIGNAL */
  function [DW-1:0] field_mask;
    input integer lsb;
    input integer width;
    reg [2*DW-1:0] wide;
    begin
      wide = ((64'd1 << width) - 64'd1) << lsb;
      field_mask = wide[DW-1:0];
    end
  endfunction

  // Writable bits of each shadow word
  function [DW-1:0] shadow_mask;
    input [WORD_W-1:0] word;
    begin
      case (word)
        W_REF_SETPOINT: shadow_mask = field_mask(0, LVR_DAC_W);
        W_REF_SLEW: shadow_mask = field_mask(0, LVR_SLEW_W);
        W_REF_SS_SLEW: shadow_mask = field_mask(0, LVR_SLEW_W);
        W_REF_MARGIN:
        shadow_mask = field_mask(0, LVR_MARGIN_W) | field_mask(F_MARGIN_LO, LVR_MARGIN_W);
        W_REF_TRIM: shadow_mask = field_mask(0, TRIM_W) | field_mask(F_HYST, LVR_HYST_W);
        W_REF_CTRL: shadow_mask = field_mask(0, MSEL_W);
        W_EFE_CAL: shadow_mask = field_mask(0, LVR_EADC_W) | field_mask(F_GAIN, LVR_EFE_GAIN_W);
        W_EFE_OUTLIER: shadow_mask = field_mask(0, OUT_TH_W) | field_mask(F_OUT_MAX, LVR_OUT_MAX_W);
        W_FF_CTRL: shadow_mask = field_mask(0, 1) | field_mask(F_FILT, LVR_FILT_W);
        W_FF_RECIP: shadow_mask = field_mask(0, LVR_RECIP_W);
        W_PWM_PERIOD: shadow_mask = field_mask(0, LVR_PER_W);
        W_PWM_MIN_ON: shadow_mask = field_mask(0, LVR_GUARD_W);
        W_PWM_MIN_OFF: shadow_mask = field_mask(0, LVR_GUARD_W);
        W_PWM_MAX_DUTY: shadow_mask = field_mask(0, LVR_DUTY_W);
        W_PWM_CTRL: shadow_mask = field_mask(0, 1) | field_mask(F_STALE, LVR_STALE_W);
        W_PHM_CTRL: shadow_mask = field_mask(0, LVR_STEP_W) | field_mask(F_RLEN, LVR_RLEN_W);
        W_PROT_VOUT:
        shadow_mask = field_mask(0, LVR_VTH_W) | field_mask(F_OV_REL, LVR_VTH_W) |
            field_mask(F_UV_TH, LVR_VTH_W);
        W_PROT_OV_ABS: shadow_mask = field_mask(0, LVR_DAC_W);
        W_PROT_VIN: shadow_mask = field_mask(0, LVR_VIN_W) | field_mask(F_VIN_REL, LVR_VIN_W);
        W_PROT_LOF: shadow_mask = field_mask(0, LVR_LOF_W);
        W_PROT_RESP: shadow_mask = field_mask(0, RESP_W);
        W_PROT_RETRY: shadow_mask = field_mask(0, LVR_WAIT_W) | field_mask(F_RETRIES, LVR_RETRY_W);
        W_PROT_OT: shadow_mask = field_mask(0, LVR_TADC_W) | field_mask(F_OT_REL, LVR_TADC_W);
        W_ISN_CTRL: shadow_mask = field_mask(0, LVR_VF_W) | field_mask(F_RETIRE, LVR_RETIRE_W);
        W_ISN_TEMP: shadow_mask = field_mask(0, LVR_TC_W) | field_mask(F_TREF, LVR_TREF_W);
        W_BAL_CTRL:
        shadow_mask = field_mask(0, 1) | field_mask(F_BAL_KP, LVR_BAL_GAIN_W) |
            field_mask(F_BAL_KI, LVR_BAL_GAIN_W);
        W_BAL_LIMIT: shadow_mask = field_mask(0, LVR_BAL_LIM_W);
        W_PROT_OC: shadow_mask = field_mask(0, LVR_OC_LIM_W) | field_mask(F_OC_CNT, LVR_OC_CNT_W);
        W_PROT_TOC: shadow_mask = field_mask(0, LVR_TOC_LIM_W);
        W_PROT_OV_HOLD: shadow_mask = field_mask(0, LVR_OV_HOLD_W);
        W_PROT_SLEW: shadow_mask = field_mask(0, LVR_PROT_SLEW_W);
        default: shadow_mask = {DW{1'b0}};
      endcase
    end
  endfunction

  // Reset value of each shadow word
  function [DW-1:0] shadow_reset;
    input [WORD_W-1:0] word;
    begin
      case (word)
        W_REF_SLEW: shadow_reset = 32'h0000_0100;
        W_REF_SS_SLEW: shadow_reset = 32'h0000_0040;
        W_REF_TRIM: shadow_reset = 32'h0004_0000;
        W_EFE_CAL: shadow_reset = 32'h0400_0000;
        W_FF_CTRL: shadow_reset = 32'h0000_0041;
        W_FF_RECIP: shadow_reset = 32'h0006_D3A0;
        W_PWM_PERIOD: shadow_reset = 32'd400;
        W_PWM_MIN_ON: shadow_reset = 32'd128;
        W_PWM_MIN_OFF: shadow_reset = 32'd128;
        W_PWM_MAX_DUTY: shadow_reset = 32'd922;
        W_PWM_CTRL: shadow_reset = 32'h0000_0040;
        W_PHM_CTRL: shadow_reset = 32'h0000_1008;
        W_PROT_VOUT: shadow_reset = 32'h0064_1464;
        W_PROT_OV_ABS: shadow_reset = 32'd6000;
        W_PROT_VIN: shadow_reset = 32'h0708_0640;
        W_PROT_LOF: shadow_reset = 32'd64;
        W_PROT_RETRY: shadow_reset = 32'h0003_0064;
        W_PROT_OT: shadow_reset = 32'h02A4_02F4;
        W_ISN_CTRL: shadow_reset = 32'h0004_0960;
        W_ISN_TEMP: shadow_reset = 32'h0164_0000;
        W_BAL_CTRL: shadow_reset = 32'h0010_1001;
        W_BAL_LIMIT: shadow_reset = 32'h0000_0200;
        W_PROT_OC: shadow_reset = 32'h0003_3C00;
        W_PROT_TOC: shadow_reset = 32'h0007_FFFF;
        W_PROT_OV_HOLD: shadow_reset = 32'd100;
        W_PROT_SLEW: shadow_reset = 32'h0000_0100;
        default: shadow_reset = {DW{1'b0}};
      endcase
    end
  endfunction

  function [SH_W-1:0] shadow_table;
    input integer masks;
    integer word;
    begin
      for (word = 0; word < SH_WORDS; word = word + 1) begin
        if (masks != 0) shadow_table[word*DW+:DW] = shadow_mask(to_word(word));
        else shadow_table[word*DW+:DW] = shadow_reset(to_word(word));
      end
    end
  endfunction

  localparam [SH_W-1:0] SH_MASK = shadow_table(1);
  localparam [SH_W-1:0] SH_INIT = shadow_table(0);

  // Committed buses cut from a shadow vector
  function [LVR_CREF_W-1:0] ref_fields;
    input [SH_W-1:0] sh;
    begin
      ref_fields = {LVR_CREF_W{1'b0}};
      ref_fields[LVR_CREF_SETPOINT+:LVR_DAC_W] = sh[W_REF_SETPOINT*DW+:LVR_DAC_W];
      ref_fields[LVR_CREF_SLEW+:LVR_SLEW_W] = sh[W_REF_SLEW*DW+:LVR_SLEW_W];
      ref_fields[LVR_CREF_SS_SLEW+:LVR_SLEW_W] = sh[W_REF_SS_SLEW*DW+:LVR_SLEW_W];
      ref_fields[LVR_CREF_MARGIN_HI+:LVR_MARGIN_W] = sh[W_REF_MARGIN*DW+:LVR_MARGIN_W];
      ref_fields[LVR_CREF_MARGIN_LO+:LVR_MARGIN_W] = sh[W_REF_MARGIN*DW+F_MARGIN_LO+:LVR_MARGIN_W];
      ref_fields[LVR_CREF_TRIM+:TRIM_W] = sh[W_REF_TRIM*DW+:TRIM_W];
      ref_fields[LVR_CREF_HYST+:LVR_HYST_W] = sh[W_REF_TRIM*DW+F_HYST+:LVR_HYST_W];
      ref_fields[LVR_CREF_MARGIN_SEL+:MSEL_W] = sh[W_REF_CTRL*DW+:MSEL_W];
      ref_fields[LVR_CREF_OV_ABS+:LVR_DAC_W] = sh[W_PROT_OV_ABS*DW+:LVR_DAC_W];
    end
  endfunction

  function [LVR_CEFE_W-1:0] efe_fields;
    input [SH_W-1:0] sh;
    begin
      efe_fields = {LVR_CEFE_W{1'b0}};
      efe_fields[LVR_CEFE_OFFSET+:LVR_EADC_W] = sh[W_EFE_CAL*DW+:LVR_EADC_W];
      efe_fields[LVR_CEFE_GAIN+:LVR_EFE_GAIN_W] = sh[W_EFE_CAL*DW+F_GAIN+:LVR_EFE_GAIN_W];
      efe_fields[LVR_CEFE_OUT_TH+:OUT_TH_W] = sh[W_EFE_OUTLIER*DW+:OUT_TH_W];
      efe_fields[LVR_CEFE_OUT_MAX+:LVR_OUT_MAX_W] = sh[W_EFE_OUTLIER*DW+F_OUT_MAX+:LVR_OUT_MAX_W];
    end
  endfunction

  function [FF_BASE_W-1:0] ff_fields;
    input [SH_W-1:0] sh;
    begin
      ff_fields = {FF_BASE_W{1'b0}};
      ff_fields[LVR_CFF_EN] = sh[W_FF_CTRL*DW];
      ff_fields[LVR_CFF_RECIP+:LVR_RECIP_W] = sh[W_FF_RECIP*DW+:LVR_RECIP_W];
      ff_fields[LVR_CFF_PERIOD+:LVR_PER_W] = sh[W_PWM_PERIOD*DW+:LVR_PER_W];
      ff_fields[LVR_CFF_DMAX+:LVR_DUTY_W] = sh[W_PWM_MAX_DUTY*DW+:LVR_DUTY_W];
      ff_fields[LVR_CFF_FILT+:LVR_FILT_W] = sh[W_FF_CTRL*DW+F_FILT+:LVR_FILT_W];
    end
  endfunction

  function [LVR_CPWM_W-1:0] pwm_fields;
    input [SH_W-1:0] sh;
    begin
      pwm_fields = {LVR_CPWM_W{1'b0}};
      pwm_fields[LVR_CPWM_PERIOD+:LVR_PER_W] = sh[W_PWM_PERIOD*DW+:LVR_PER_W];
      pwm_fields[LVR_CPWM_MIN_ON+:LVR_GUARD_W] = sh[W_PWM_MIN_ON*DW+:LVR_GUARD_W];
      pwm_fields[LVR_CPWM_MIN_OFF+:LVR_GUARD_W] = sh[W_PWM_MIN_OFF*DW+:LVR_GUARD_W];
      pwm_fields[LVR_CPWM_DMAX+:LVR_DUTY_W] = sh[W_PWM_MAX_DUTY*DW+:LVR_DUTY_W];
      pwm_fields[LVR_CPWM_STALE+:LVR_STALE_W] = sh[W_PWM_CTRL*DW+F_STALE+:LVR_STALE_W];
      pwm_fields[LVR_CPWM_DE_EN] = sh[W_PWM_CTRL*DW];
    end
  endfunction

  function [PHM_BASE_W-1:0] phm_fields;
    input [SH_W-1:0] sh;
    begin
      phm_fields = {PHM_BASE_W{1'b0}};
      phm_fields[LVR_CPHM_STEP+:LVR_STEP_W] = sh[W_PHM_CTRL*DW+:LVR_STEP_W];
      phm_fields[LVR_CPHM_RLEN+:LVR_RLEN_W] = sh[W_PHM_CTRL*DW+F_RLEN+:LVR_RLEN_W];
    end
  endfunction

  function [LVR_CPROT_W-1:0] prot_fields;
    input [SH_W-1:0] sh;
    begin
      prot_fields = {LVR_CPROT_W{1'b0}};
      prot_fields[LVR_CPROT_OV_TH+:LVR_VTH_W] = sh[W_PROT_VOUT*DW+:LVR_VTH_W];
      prot_fields[LVR_CPROT_OV_REL+:LVR_VTH_W] = sh[W_PROT_VOUT*DW+F_OV_REL+:LVR_VTH_W];
      prot_fields[LVR_CPROT_UV_TH+:LVR_VTH_W] = sh[W_PROT_VOUT*DW+F_UV_TH+:LVR_VTH_W];
      prot_fields[LVR_CPROT_OV_ABS+:LVR_DAC_W] = sh[W_PROT_OV_ABS*DW+:LVR_DAC_W];
      prot_fields[LVR_CPROT_VIN_UV+:LVR_VIN_W] = sh[W_PROT_VIN*DW+:LVR_VIN_W];
      prot_fields[LVR_CPROT_VIN_REL+:LVR_VIN_W] = sh[W_PROT_VIN*DW+F_VIN_REL+:LVR_VIN_W];
      prot_fields[LVR_CPROT_LOF+:LVR_LOF_W] = sh[W_PROT_LOF*DW+:LVR_LOF_W];
      prot_fields[LVR_CPROT_RESP+:RESP_W] = sh[W_PROT_RESP*DW+:RESP_W];
      prot_fields[LVR_CPROT_WAIT+:LVR_WAIT_W] = sh[W_PROT_RETRY*DW+:LVR_WAIT_W];
      prot_fields[LVR_CPROT_RETRIES+:LVR_RETRY_W] = sh[W_PROT_RETRY*DW+F_RETRIES+:LVR_RETRY_W];
      prot_fields[LVR_CPROT_OT_TH+:LVR_TADC_W] = sh[W_PROT_OT*DW+:LVR_TADC_W];
      prot_fields[LVR_CPROT_OT_REL+:LVR_TADC_W] = sh[W_PROT_OT*DW+F_OT_REL+:LVR_TADC_W];
      prot_fields[LVR_CPROT_OC_LIM+:LVR_OC_LIM_W] = sh[W_PROT_OC*DW+:LVR_OC_LIM_W];
      prot_fields[LVR_CPROT_OC_CNT+:LVR_OC_CNT_W] = sh[W_PROT_OC*DW+F_OC_CNT+:LVR_OC_CNT_W];
      prot_fields[LVR_CPROT_TOC_LIM+:LVR_TOC_LIM_W] = sh[W_PROT_TOC*DW+:LVR_TOC_LIM_W];
      prot_fields[LVR_CPROT_OV_HOLD+:LVR_OV_HOLD_W] = sh[W_PROT_OV_HOLD*DW+:LVR_OV_HOLD_W];
      prot_fields[LVR_CPROT_SLEW+:LVR_PROT_SLEW_W] = sh[W_PROT_SLEW*DW+:LVR_PROT_SLEW_W];
    end
  endfunction

  function [LVR_CISN_W-1:0] isn_fields;
    input [SH_W-1:0] sh;
    begin
      isn_fields = {LVR_CISN_W{1'b0}};
      isn_fields[LVR_CISN_VF+:LVR_VF_W] = sh[W_ISN_CTRL*DW+:LVR_VF_W];
      isn_fields[LVR_CISN_RETIRE+:LVR_RETIRE_W] = sh[W_ISN_CTRL*DW+F_RETIRE+:LVR_RETIRE_W];
      isn_fields[LVR_CISN_TC+:LVR_TC_W] = sh[W_ISN_TEMP*DW+:LVR_TC_W];
      isn_fields[LVR_CISN_TREF+:LVR_TREF_W] = sh[W_ISN_TEMP*DW+F_TREF+:LVR_TREF_W];
    end
  endfunction

  function [LVR_CBAL_W-1:0] bal_fields;
    input [SH_W-1:0] sh;
    begin
      bal_fields = {LVR_CBAL_W{1'b0}};
      bal_fields[LVR_CBAL_EN] = sh[W_BAL_CTRL*DW];
      bal_fields[LVR_CBAL_KP+:LVR_BAL_GAIN_W] = sh[W_BAL_CTRL*DW+F_BAL_KP+:LVR_BAL_GAIN_W];
      bal_fields[LVR_CBAL_KI+:LVR_BAL_GAIN_W] = sh[W_BAL_CTRL*DW+F_BAL_KI+:LVR_BAL_GAIN_W];
      bal_fields[LVR_CBAL_LIMIT+:LVR_BAL_LIM_W] = sh[W_BAL_LIMIT*DW+:LVR_BAL_LIM_W];
    end
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  localparam [LVR_CREF_W-1:0] REF_INIT = ref_fields(SH_INIT);
  localparam [LVR_CEFE_W-1:0] EFE_INIT = efe_fields(SH_INIT);
  localparam [FF_BASE_W-1:0] FF_INIT = ff_fields(SH_INIT);
  localparam [LVR_CPWM_W-1:0] PWM_INIT = pwm_fields(SH_INIT);
  localparam [PHM_BASE_W-1:0] PHM_INIT = phm_fields(SH_INIT);
  localparam [LVR_CPROT_W-1:0] PROT_INIT = prot_fields(SH_INIT);
  localparam [LVR_CISN_W-1:0] ISN_INIT = isn_fields(SH_INIT);
  localparam [LVR_CBAL_W-1:0] BAL_INIT = bal_fields(SH_INIT);

  input wire clk;
  input wire rst_n;

  // Read port, setup phase
  input wire [WORD_W-1:0] rd_word;
  output reg [DW-1:0] rd_data;
  output reg rd_mapped;
  output reg rd_ro;

  // Write port, access phase
  input wire wr_en;
  input wire [WORD_W-1:0] wr_word;
  input wire [DW-1:0] wr_data;

  // Compensator handshakes
  input wire boundary;
  input wire swap_ready;
  input wire swap_taken;

  // Streams and status of the rest of the block
  input wire efe_valid;
  input wire [LVR_RAIL_CH_W-1:0] efe_rail;
  input wire efe_sat;
  input wire efe_outlier;
  input wire comp_valid;
  input wire [LVR_RAIL_CH_W-1:0] comp_rail;
  input wire [LVR_U_W-1:0] comp_u;
  input wire comp_run;
  input wire clamp_hi;
  input wire clamp_lo;
  input wire overrun;
  input wire dsat;
  input wire ff_valid;
  input wire [LVR_RAIL_CH_W-1:0] ff_rail;
  input wire [LVR_TON_W-1:0] ff_ton;
  input wire ff_run;
  input wire [LVR_VIN_W-1:0] vin;
  input wire stale;
  input wire dcm;
  input wire [LVR_RAIL_ST_W-1:0] seq_state;
  input wire seq_run;
  input wire [LVR_DAC_W-1:0] dac;
  input wire [LVR_REF_ST_W-1:0] ref_state;
  input wire prebias;
  input wire diode_req;
  input wire [LVR_NCLASS-1:0] fault_status;
  input wire [LVR_NCLASS-1:0] first_fault;
  input wire [LOST_W-1:0] lost;
  input wire [CAP_W-1:0] cap_value;
  input wire [CAP_W-1:0] cap_time;
  input wire [LVR_RETRY_W-1:0] retry_count;
  input wire [LVR_ITOT_W-1:0] isn_total;
  input wire [LVR_ICNT_W-1:0] isn_count;
  input wire isn_unexp;
  input wire isn_overrun;
  input wire isn_temp_err;
  input wire nlt_event;
  input wire phm_fast;

  // Committed copies and controls; the transient block adds the upper
  // fields of the feed-forward and phase manager buses
  output reg [LVR_CREF_W-1:0] cfg_ref;
  output reg [LVR_CEFE_W-1:0] cfg_efe;
  output reg [FF_BASE_W-1:0] cfg_ff;
  output reg [LVR_CPWM_W-1:0] cfg_pwm;
  output reg [PHM_BASE_W-1:0] cfg_phm;
  output reg [LVR_CPROT_W-1:0] cfg_prot;
  output reg [LVR_CISN_W-1:0] cfg_isn;
  output reg [LVR_CBAL_W-1:0] cfg_bal;
  output reg active_bank;
  output reg swap_pending;
  output reg commit_pending;
  output reg commit_armed;
  output wire commit_apply;
  output reg rail_en;
  output wire [EV_NUM-1:0] events;
  output reg [EV_NUM-1:0] event_status;
  output wire nlt_clear;
  output wire irq_pending;

  wire [SH_W-1:0] reg_shadow;
  reg reg_commit_skip;
  reg [LVR_EV_W-1:0] reg_irq_mask;
  reg reg_stale_seen;
  reg [COUNT_W-1:0] reg_overrun_count;
  reg [COUNT_W-1:0] reg_outlier_count;
  reg [LVR_U_W-1:0] reg_last_u;
  reg [LVR_TON_W-1:0] reg_last_ton;

  wire reg_sh_write;
  wire reg_commit_request;
  wire reg_commit_pending_next;
  wire reg_commit_skip_next;
  wire reg_swap_request;
  wire reg_swap_apply;
  wire reg_status_write;
  wire [EV_NUM-1:0] reg_event_clear;
  wire reg_efe_mine;
  wire [DW-1:0] reg_status_word;
  wire [DW-1:0] reg_rail_status_word;
  wire [DW-1:0] reg_counts_word;
  wire [2*LVR_NCLASS*DW-1:0] reg_cap_words;
  wire [CAP_SEL_W-1:0] reg_cap_sel;

  // Shadow registers. Only the writable bits get a flop, because the flow
  // keeps a flop whose input is tied to its own reset value.
  assign reg_sh_write = wr_en & (wr_word <= SH_LAST);

  genvar sh_bit;
  generate
    for (sh_bit = 0; sh_bit < SH_W; sh_bit = sh_bit + 1) begin : g_shadow
      localparam [WORD_W-1:0] WORD = to_word(sh_bit / DW);
      localparam integer FIELD_BIT = sh_bit % DW;

      if (SH_MASK[sh_bit]) begin : g_flop
        reg shadow_bit;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            shadow_bit <= SH_INIT[sh_bit];
          end else if (reg_sh_write & (wr_word == WORD)) begin
            shadow_bit <= wr_data[FIELD_BIT];
          end
        end

        assign reg_shadow[sh_bit] = shadow_bit;
      end else begin : g_zero
        assign reg_shadow[sh_bit] = 1'b0;
      end
    end
  endgenerate

  // Commit: armed at COMMIT, applied at a boundary, then one boundary skipped
  assign reg_commit_request = wr_en & (wr_word == W_COMMIT) & wr_data[0];
  assign commit_apply = boundary & commit_armed;
  assign reg_commit_pending_next = reg_commit_request | (commit_pending & ~commit_apply);
  assign reg_commit_skip_next = commit_apply | (reg_commit_skip & ~boundary);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_pending <= 1'b0;
      reg_commit_skip <= 1'b0;
      commit_armed <= 1'b0;
    end else begin
      commit_pending <= reg_commit_pending_next;
      reg_commit_skip <= reg_commit_skip_next;
      commit_armed <= reg_commit_pending_next & ~reg_commit_skip_next;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_ref  <= REF_INIT;
      cfg_efe  <= EFE_INIT;
      cfg_ff   <= FF_INIT;
      cfg_pwm  <= PWM_INIT;
      cfg_phm  <= PHM_INIT;
      cfg_prot <= PROT_INIT;
      cfg_isn  <= ISN_INIT;
      cfg_bal  <= BAL_INIT;
    end else if (commit_apply) begin
      cfg_ref  <= ref_fields(reg_shadow);
      cfg_efe  <= efe_fields(reg_shadow);
      cfg_ff   <= ff_fields(reg_shadow);
      cfg_pwm  <= pwm_fields(reg_shadow);
      cfg_phm  <= phm_fields(reg_shadow);
      cfg_prot <= prot_fields(reg_shadow);
      cfg_isn  <= isn_fields(reg_shadow);
      cfg_bal  <= bal_fields(reg_shadow);
    end
  end

  // Bank swap
  assign reg_swap_request = wr_en & (wr_word == W_BANK_CTRL) & wr_data[0];
  assign reg_swap_apply   = swap_taken & swap_pending;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_pending <= 1'b0;
      active_bank  <= 1'b0;
    end else begin
      swap_pending <= swap_pending ? ~swap_taken : reg_swap_request;
      active_bank  <= active_bank ^ reg_swap_apply;
    end
  end

  // Live controls
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rail_en <= 1'b0;
      reg_irq_mask <= {LVR_EV_W{1'b0}};
    end else if (wr_en) begin
      if (wr_word == W_RAIL_CTRL) rail_en <= wr_data[0];
      if (wr_word == W_IRQ_MASK) reg_irq_mask <= wr_data[LVR_EV_W-1:0];
    end
  end

  // Status events
  assign reg_efe_mine = efe_valid & (efe_rail == RAIL_ID);
  assign events[E_SAT] = (reg_efe_mine & efe_sat) | dsat;
  assign events[E_OUTLIER] = reg_efe_mine & efe_outlier;
  assign events[E_OVERRUN] = overrun;
  assign events[E_STALE] = stale & ~reg_stale_seen;
  assign events[E_ISN_UNEXP] = isn_unexp;
  assign events[E_ISN_OVERRUN] = isn_overrun;
  assign events[E_ISN_TEMP] = isn_temp_err;
  assign events[E_NLT_EVENT] = nlt_event;
  assign events[E_PHM_FAST] = phm_fast;

  assign reg_status_write = wr_en & (wr_word == W_STATUS);
  assign reg_event_clear = reg_status_write ? wr_data[LVR_EV_EFE_SAT+:EV_NUM] : {EV_NUM{1'b0}};
  assign nlt_clear = reg_event_clear[E_NLT_EVENT];

  // A new event wins over a clear in the same cycle. The PWM reports a rail
  // stale from reset until its first record, and that is no event.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_status   <= {EV_NUM{1'b0}};
      reg_stale_seen <= 1'b1;
    end else begin
      event_status   <= (event_status & ~reg_event_clear) | events;
      reg_stale_seen <= stale;
    end
  end

  // Event counts restart at one when an event meets their clear
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_overrun_count <= {COUNT_W{1'b0}};
    end else if (reg_event_clear[E_OVERRUN]) begin
      reg_overrun_count <= {{COUNT_W - 1{1'b0}}, events[E_OVERRUN]};
    end else if (events[E_OVERRUN] & ~&reg_overrun_count) begin
      reg_overrun_count <= reg_overrun_count + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_outlier_count <= {COUNT_W{1'b0}};
    end else if (reg_event_clear[E_OUTLIER]) begin
      reg_outlier_count <= {{COUNT_W - 1{1'b0}}, events[E_OUTLIER]};
    end else if (events[E_OUTLIER] & ~&reg_outlier_count) begin
      reg_outlier_count <= reg_outlier_count + 1'b1;
    end
  end

  // Latest records of the rail
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_last_u <= {LVR_U_W{1'b0}};
    end else if (comp_valid & comp_run & (comp_rail == RAIL_ID)) begin
      reg_last_u <= comp_u;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_last_ton <= {LVR_TON_W{1'b0}};
    end else if (ff_valid & ff_run & (ff_rail == RAIL_ID)) begin
      reg_last_ton <= ff_ton;
    end
  end

  // Read views
  assign reg_status_word = {
    {DW - LVR_EV_W{1'b0}}, event_status, {LVR_EV_EFE_SAT - LVR_NCLASS{1'b0}}, fault_status
  };
  assign irq_pending = |(reg_status_word[LVR_EV_W-1:0] & reg_irq_mask);

  assign reg_rail_status_word[S_SEQ+:LVR_RAIL_ST_W] = seq_state;
  assign reg_rail_status_word[S_REF+:LVR_REF_ST_W] = ref_state;
  assign reg_rail_status_word[S_PREBIAS] = prebias;
  assign reg_rail_status_word[S_DE] = diode_req;
  assign reg_rail_status_word[S_COMMIT] = commit_pending;
  assign reg_rail_status_word[S_SWAP] = swap_pending;
  assign reg_rail_status_word[S_BANK] = active_bank;
  assign reg_rail_status_word[S_READY] = swap_ready;
  assign reg_rail_status_word[S_CLAMP_HI] = clamp_hi;
  assign reg_rail_status_word[S_CLAMP_LO] = clamp_lo;
  assign reg_rail_status_word[S_PERMIT] = seq_run & ~prebias & ~stale;
  assign reg_rail_status_word[S_STALE] = stale;
  assign reg_rail_status_word[S_DCM] = dcm;
  assign reg_rail_status_word[DW-1:S_DCM+1] = {DW - S_DCM - 1{1'b0}};

  assign reg_counts_word = {reg_outlier_count, reg_overrun_count};

  genvar c;
  generate
    for (c = 0; c < LVR_NCLASS; c = c + 1) begin : g_cap
      assign reg_cap_words[2*c*DW+:DW] = cap_value[c*LVR_TS_W+:LVR_TS_W];
      assign reg_cap_words[(2*c+1)*DW+:DW] = cap_time[c*LVR_TS_W+:LVR_TS_W];
    end
  endgenerate

  assign reg_cap_sel = rd_word[CAP_SEL_W-1:0];

  always @(*) begin
    rd_data = {DW{1'b0}};
    rd_mapped = 1'b1;
    rd_ro = 1'b1;
    if (rd_word <= SH_LAST) begin
      rd_data = reg_shadow[rd_word*DW+:DW];
      rd_ro   = 1'b0;
    end else if ((rd_word >= W_CAP_FIRST) && (rd_word <= W_CAP_LAST)) begin
      rd_data = reg_cap_words[reg_cap_sel*DW+:DW];
    end else begin
      case (rd_word)
        W_RAIL_CTRL: begin
          rd_data[0] = rail_en;
          rd_ro = 1'b0;
        end
        W_COMMIT: rd_ro = 1'b0;
        W_BANK_CTRL: rd_ro = 1'b0;
        W_RAIL_STATUS: rd_data = reg_rail_status_word;
        W_STATUS: begin
          rd_data = reg_status_word;
          rd_ro   = 1'b0;
        end
        W_IRQ_MASK: begin
          rd_data[LVR_EV_W-1:0] = reg_irq_mask;
          rd_ro = 1'b0;
        end
        W_FIRST_FAULT: rd_data[LVR_NCLASS-1:0] = first_fault;
        W_REF_STATUS: rd_data[LVR_DAC_W-1:0] = dac;
        W_COUNTS: rd_data = reg_counts_word;
        W_RETRY_COUNT: rd_data[LVR_RETRY_W-1:0] = retry_count;
        W_LOST: rd_data[LOST_W-1:0] = lost;
        W_LAST_U: rd_data[LVR_U_W-1:0] = reg_last_u;
        W_LAST_TON: rd_data[LVR_TON_W-1:0] = reg_last_ton;
        W_VIN: rd_data[LVR_VIN_W-1:0] = vin;
        W_ISN_TOTAL: begin
          rd_data[LVR_ITOT_W-1:0] = isn_total;
          rd_data[F_COUNT+:LVR_ICNT_W] = isn_count;
        end
        default: begin
          rd_mapped = 1'b0;
          rd_ro = 1'b0;
        end
      endcase
    end
  end

endmodule

`default_nettype wire
