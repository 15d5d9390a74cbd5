`default_nettype none

// Reference generator for one rail. A ramp in 1/256 DAC LSB steps once per
// error sample of the rail, following the sequencer through soft-start,
// regulation with slew, soft-stop and hold, and parks the DAC at the absolute
// overvoltage limit at every start and every 64 samples of a pre-biased ramp.
// Two stages after each sample add the trim, subtract the droop and round to
// the DAC grid with hysteresis, so the DAC moves three cycles after a sample.
// After a down-slew we keep forced conduction until a sample finds the
// output within 1 mV of the reference, and after any move of the ramp or
// the trim in REG we flag a slew until the output is back or 64 samples
// have passed.
module lvr_ref #(
    parameter integer RAIL = 0
) (
    clk,
    rst_n,
    efe_valid,
    efe_rail,
    efe_err,
    efe_sat,
    reg_cfg_ref,
    prot_state,
    prot_start,
    ff_droop,
    ref_dac,
    ref_state,
    ref_prebias,
    ref_de,
    ref_down,
    ref_slew,
    ref_ramp_end,
    ref_ss_done,
    ref_stop_done,
    ref_abs_check
);

  // The shared includes carry constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "lvr_params.vh"
  `include "lvr_cfg.vh"
  `include "lvr_states.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer RAMP_FRAC = 8;
  localparam integer RAMP_W = LVR_DAC_W + RAMP_FRAC;
  localparam integer STEP_W = RAMP_W + 2;
  localparam integer TARGET_SUM_W = LVR_DAC_W + 2;
  localparam integer TRIM_W = LVR_CREF_HYST - LVR_CREF_TRIM;
  localparam integer X_W = LVR_DACX_W + 2;
  localparam integer PARK_CNT_W = 2;
  localparam integer REPARK_CNT_W = 6;
  localparam integer MODE_W = 2;
  localparam integer MARGIN_SEL_W = 2;
  localparam integer SET_PAD_W = TARGET_SUM_W - LVR_DAC_W;
  localparam integer MARGIN_PAD_W = TARGET_SUM_W - LVR_MARGIN_W;
  localparam integer HYST_MAX = 7;
  localparam integer RAMP_TO_X = RAMP_FRAC - LVR_DAC_FRAC;
  localparam signed [LVR_ERR_W-1:0] BACK_BAND = 32;
  localparam integer SETTLE_CNT_W = 6;
  localparam [SETTLE_CNT_W-1:0] SETTLE_LAST = {SETTLE_CNT_W{1'b1}};
  localparam integer TICK_W = 4;
  localparam [TICK_W-1:0] TICK_LAST = {TICK_W{1'b1}};
  localparam integer STOP_MARGIN_W = 8;
  localparam [STOP_MARGIN_W-1:0] STOP_MARGIN_LAST = {STOP_MARGIN_W{1'b1}};

  localparam integer RAIL_INT = RAIL;
  localparam [LVR_RAIL_CH_W-1:0] RAIL_ID = RAIL_INT[LVR_RAIL_CH_W-1:0];
  localparam [LVR_DAC_W-1:0] DAC_MAX = {LVR_DAC_W{1'b1}};
  localparam signed [X_W-1:0] X_MAX = {
    {(X_W - LVR_DAC_W - LVR_DAC_FRAC) {1'b0}}, DAC_MAX, {LVR_DAC_FRAC{1'b0}}
  };
  localparam signed [X_W-1:0] X_ROUND = 1 << (LVR_DAC_FRAC - 1);
  localparam signed [X_W-1:0] X_HYST_BASE = X_ROUND + 1;
  localparam [PARK_CNT_W-1:0] PARK_CHECK = 2'd0;
  localparam [PARK_CNT_W-1:0] PARK_RETURN = 2'd1;
  localparam [REPARK_CNT_W-1:0] REPARK_LAST = {REPARK_CNT_W{1'b1}};
  localparam [LVR_HYST_W-1:0] HYST_LIMIT = HYST_MAX[LVR_HYST_W-1:0];

  // DAC update carried by a sample
  localparam [MODE_W-1:0] MODE_KEEP = 2'd0;
  localparam [MODE_W-1:0] MODE_ABS = 2'd1;
  localparam [MODE_W-1:0] MODE_FORCE = 2'd2;
  localparam [MODE_W-1:0] MODE_HYST = 2'd3;

  input wire clk;
  input wire rst_n;

  input wire efe_valid;
  input wire [LVR_RAIL_CH_W-1:0] efe_rail;
  input wire [LVR_ERR_W-1:0] efe_err;
  input wire efe_sat;
  input wire [LVR_CREF_W-1:0] reg_cfg_ref;
  input wire [LVR_RAIL_ST_W-1:0] prot_state;
  input wire prot_start;
  input wire [LVR_DACX_W-1:0] ff_droop;

  output reg [LVR_DAC_W-1:0] ref_dac;
  output wire [LVR_REF_ST_W-1:0] ref_state;
  output reg ref_prebias;
  output reg ref_de;
  output reg ref_down;
  output reg ref_slew;
  output reg ref_ramp_end;
  output wire ref_ss_done;
  output wire ref_stop_done;
  output reg ref_abs_check;

  // Configuration fields
  wire [LVR_DAC_W-1:0] ref_cfg_setpoint = reg_cfg_ref[LVR_CREF_SETPOINT+:LVR_DAC_W];
  wire [LVR_SLEW_W-1:0] ref_cfg_slew = reg_cfg_ref[LVR_CREF_SLEW+:LVR_SLEW_W];
  wire [LVR_SLEW_W-1:0] ref_cfg_ss_slew = reg_cfg_ref[LVR_CREF_SS_SLEW+:LVR_SLEW_W];
  wire [LVR_MARGIN_W-1:0] ref_cfg_margin_hi = reg_cfg_ref[LVR_CREF_MARGIN_HI+:LVR_MARGIN_W];
  wire [LVR_MARGIN_W-1:0] ref_cfg_margin_lo = reg_cfg_ref[LVR_CREF_MARGIN_LO+:LVR_MARGIN_W];
  wire [TRIM_W-1:0] ref_cfg_trim = reg_cfg_ref[LVR_CREF_TRIM+:TRIM_W];
  wire [LVR_HYST_W-1:0] ref_cfg_hyst = reg_cfg_ref[LVR_CREF_HYST+:LVR_HYST_W];
  wire [MARGIN_SEL_W-1:0] ref_cfg_margin_sel = reg_cfg_ref[LVR_CREF_MARGIN_SEL+:MARGIN_SEL_W];
  wire [LVR_DAC_W-1:0] ref_cfg_ov_abs = reg_cfg_ref[LVR_CREF_OV_ABS+:LVR_DAC_W];

  // Target with margin, limited to the DAC range
  reg signed [TARGET_SUM_W-1:0] ref_margin_sum;

  always @(*) begin
    case (ref_cfg_margin_sel)
      LVR_MARGIN_HIGH:
      ref_margin_sum = $signed({{SET_PAD_W{1'b0}}, ref_cfg_setpoint}) +
          $signed({{MARGIN_PAD_W{1'b0}}, ref_cfg_margin_hi});
      LVR_MARGIN_LOW:
      ref_margin_sum = $signed({{SET_PAD_W{1'b0}}, ref_cfg_setpoint}) -
          $signed({{MARGIN_PAD_W{1'b0}}, ref_cfg_margin_lo});
      default: ref_margin_sum = $signed({{SET_PAD_W{1'b0}}, ref_cfg_setpoint});
    endcase
  end

  reg [LVR_DAC_W-1:0] ref_target_code_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_target_code_q <= {LVR_DAC_W{1'b0}};
    end else if (ref_margin_sum[TARGET_SUM_W-1]) begin
      ref_target_code_q <= {LVR_DAC_W{1'b0}};
    end else if (ref_margin_sum[TARGET_SUM_W-2]) begin
      ref_target_code_q <= DAC_MAX;
    end else begin
      ref_target_code_q <= ref_margin_sum[LVR_DAC_W-1:0];
    end
  end

  wire [RAMP_W-1:0] ref_target = {ref_target_code_q, {RAMP_FRAC{1'b0}}};

  // Sequencer overrides, which take the cycle's sample with them
  reg [LVR_REF_ST_W-1:0] ref_state_q;
  reg [RAMP_W-1:0] ref_ramp_q;
  reg [PARK_CNT_W-1:0] ref_park_count_q;
  reg [REPARK_CNT_W-1:0] ref_repark_count_q;
  reg ref_ss_done_q;
  reg ref_stop_done_q;

  wire ref_sample = efe_valid && (efe_rail == RAIL_ID);
  wire ref_seq_idle = (prot_state == LVR_RAIL_OFF) || (prot_state == LVR_RAIL_LATCHED);
  wire ref_seq_hold = (prot_state == LVR_RAIL_SHUTDOWN) || (prot_state == LVR_RAIL_WAIT);
  wire ref_seq_stop = prot_state == LVR_RAIL_SOFTSTOP;
  wire ref_moving = (ref_state_q == LVR_REF_PARK) || (ref_state_q == LVR_REF_RAMP) || (ref_state_q == LVR_REF_REG);
  wire ref_go_idle = !prot_start && ref_seq_idle && (ref_state_q != LVR_REF_IDLE);
  wire ref_go_hold = !prot_start && ref_seq_hold && (ref_state_q != LVR_REF_HOLD);
  wire ref_go_stop = !prot_start && ref_seq_stop && ref_moving;
  wire ref_cancel = prot_start || ref_go_idle;
  wire ref_step = ref_sample && !prot_start && !ref_go_idle && !ref_go_hold && !ref_go_stop;

  // Ramp arithmetic, each bound checked with a single add
  wire [STEP_W-1:0] ref_ramp_wide = {{(STEP_W - RAMP_W) {1'b0}}, ref_ramp_q};
  wire [STEP_W-1:0] ref_target_wide = {{(STEP_W - RAMP_W) {1'b0}}, ref_target};
  wire [STEP_W-1:0] ref_ss_wide = {{(STEP_W - LVR_SLEW_W) {1'b0}}, ref_cfg_ss_slew};
  wire [STEP_W-1:0] ref_slew_wide = {{(STEP_W - LVR_SLEW_W) {1'b0}}, ref_cfg_slew};

  wire [STEP_W-1:0] ref_ss_up = ref_ramp_wide + ref_ss_wide;
  wire [STEP_W-1:0] ref_ss_up_over = ref_ramp_wide + ref_ss_wide - ref_target_wide;
  wire [STEP_W-1:0] ref_ss_down = ref_ramp_wide - ref_ss_wide;
  wire [STEP_W-1:0] ref_slew_up = ref_ramp_wide + ref_slew_wide;
  wire [STEP_W-1:0] ref_slew_up_over = ref_ramp_wide + ref_slew_wide - ref_target_wide;
  wire [STEP_W-1:0] ref_slew_down = ref_ramp_wide - ref_slew_wide;
  wire [STEP_W-1:0] ref_slew_down_under = ref_ramp_wide - ref_slew_wide - ref_target_wide;
  wire ref_above_target = ref_ramp_q > ref_target;
  wire ref_below_target = ref_ramp_q < ref_target;
  wire [STEP_W-RAMP_W-1:0] ref_unused_carry = ref_ss_up[STEP_W-1:RAMP_W] | ref_slew_up[STEP_W-1:RAMP_W] |
      ref_slew_down[STEP_W-1:RAMP_W];

  wire ref_ss_reached = !ref_ss_up_over[STEP_W-1];
  wire ref_slew_up_reached = !ref_slew_up_over[STEP_W-1];
  wire ref_slew_down_reached = ref_slew_down_under[STEP_W-1] || (ref_slew_down_under == {STEP_W{1'b0}});
  wire ref_ss_down_zero = ref_ss_down[STEP_W-1] || (ref_ss_down == {STEP_W{1'b0}});

  wire ref_err_not_negative = !efe_err[LVR_ERR_W-1];

  // Output back inside the band around the reference
  wire ref_err_in_band = !efe_sat && ($signed(
      efe_err
  ) <= BACK_BAND) && ($signed(
      efe_err
  ) >= -BACK_BAND);

  // State and ramp
  reg [LVR_REF_ST_W-1:0] ref_state_next;
  reg [RAMP_W-1:0] ref_ramp_next;
  reg ref_prebias_next;
  reg ref_de_next;
  reg ref_abs_check_next;
  reg [PARK_CNT_W-1:0] ref_park_count_next;
  reg [REPARK_CNT_W-1:0] ref_repark_count_next;
  reg [MODE_W-1:0] ref_mode_next;

  always @(*) begin
    ref_state_next = ref_state_q;
    ref_ramp_next = ref_ramp_q;
    ref_prebias_next = ref_prebias;
    ref_de_next = ref_de;
    ref_abs_check_next = ref_abs_check;
    ref_park_count_next = ref_park_count_q;
    ref_repark_count_next = ref_repark_count_q;
    ref_mode_next = MODE_KEEP;

    if (prot_start) begin
      ref_state_next = LVR_REF_PARK;
      ref_ramp_next = {RAMP_W{1'b0}};
      ref_prebias_next = 1'b1;
      ref_de_next = 1'b1;
      ref_abs_check_next = 1'b0;
      ref_park_count_next = PARK_CHECK;
      ref_repark_count_next = {REPARK_CNT_W{1'b0}};
    end else if (ref_go_idle) begin
      ref_state_next = LVR_REF_IDLE;
      ref_ramp_next = {RAMP_W{1'b0}};
      ref_prebias_next = 1'b0;
      ref_de_next = 1'b0;
      ref_abs_check_next = 1'b0;
    end else if (ref_go_hold) begin
      ref_state_next = LVR_REF_HOLD;
      ref_abs_check_next = 1'b0;
    end else if (ref_go_stop) begin
      ref_state_next = LVR_REF_STOP;
      ref_de_next = 1'b0;
      ref_abs_check_next = 1'b0;
    end else if (ref_step) begin
      case (ref_state_q)
        LVR_REF_PARK: begin
          ref_park_count_next = ref_park_count_q + 1'b1;
          if (ref_park_count_q == PARK_CHECK) begin
            ref_abs_check_next = 1'b1;
          end else if (ref_park_count_q == PARK_RETURN) begin
            ref_abs_check_next = 1'b0;
            ref_mode_next = MODE_FORCE;
          end else begin
            ref_state_next = LVR_REF_RAMP;
            ref_repark_count_next = {REPARK_CNT_W{1'b0}};
          end
        end

        LVR_REF_RAMP: begin
          ref_mode_next = MODE_HYST;
          ref_repark_count_next = ref_repark_count_q + 1'b1;
          if (ref_ss_reached) begin
            // A target lowered during soft-start is met by slewing down in REG
            ref_ramp_next = ref_above_target ? ref_ramp_q : ref_target;
            ref_state_next = LVR_REF_REG;
            ref_prebias_next = 1'b0;
            ref_de_next = 1'b0;
          end else begin
            ref_ramp_next = ref_ss_up[RAMP_W-1:0];
            if (ref_err_not_negative) begin
              ref_prebias_next = 1'b0;
            end else if (ref_prebias && (ref_repark_count_q == REPARK_LAST)) begin
              ref_state_next = LVR_REF_PARK;
              ref_park_count_next = PARK_CHECK;
              ref_mode_next = MODE_ABS;
            end
          end
        end

        LVR_REF_REG: begin
          ref_mode_next = MODE_HYST;
          if (ref_below_target) begin
            ref_ramp_next = ref_slew_up_reached ? ref_target : ref_slew_up[RAMP_W-1:0];
          end else if (ref_above_target) begin
            ref_ramp_next = ref_slew_down_reached ? ref_target : ref_slew_down[RAMP_W-1:0];
          end
        end

        LVR_REF_STOP: begin
          ref_mode_next = MODE_HYST;
          ref_ramp_next = ref_ss_down_zero ? {RAMP_W{1'b0}} : ref_ss_down[RAMP_W-1:0];
        end

        default: begin
          ref_mode_next = MODE_KEEP;
        end
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_state_q        <= LVR_REF_IDLE;
      ref_ramp_q         <= {RAMP_W{1'b0}};
      ref_prebias        <= 1'b0;
      ref_de             <= 1'b0;
      ref_abs_check      <= 1'b0;
      ref_park_count_q   <= PARK_CHECK;
      ref_repark_count_q <= {REPARK_CNT_W{1'b0}};
      ref_ss_done_q      <= 1'b0;
      ref_stop_done_q    <= 1'b0;
    end else begin
      ref_state_q        <= ref_state_next;
      ref_ramp_q         <= ref_ramp_next;
      ref_prebias        <= ref_prebias_next;
      ref_de             <= ref_de_next;
      ref_abs_check      <= ref_abs_check_next;
      ref_park_count_q   <= ref_park_count_next;
      ref_repark_count_q <= ref_repark_count_next;
      ref_ss_done_q      <= (ref_state_next == LVR_REF_REG) || (ref_state_next == LVR_REF_STOP);
      ref_stop_done_q    <= (ref_state_next == LVR_REF_STOP) && (ref_ramp_next == {RAMP_W{1'b0}});
    end
  end

  assign ref_state   = ref_state_q;

  // Done flags decoded from the next state, so lvr_prot gets them from flops
  assign ref_ss_done = ref_ss_done_q;

  // Soft-stop deadline. A copy of the ramp steps down by the soft-stop slew
  // every 16 cycles whether samples arrive or not, and 256 sample periods
  // after the copy reaches zero the soft-stop ends anyway, so a rail whose
  // samples stall cannot stay in soft-stop.
  reg [RAMP_W-1:0] ref_stop_ramp_q;
  reg [TICK_W-1:0] ref_stop_tick_q;
  reg [STOP_MARGIN_W-1:0] ref_stop_margin_q;
  reg ref_stop_late_q;

  wire [STEP_W-1:0] ref_stop_down = {{(STEP_W - RAMP_W) {1'b0}}, ref_stop_ramp_q} - ref_ss_wide;
  wire ref_stop_down_zero = ref_stop_down[STEP_W-1] || (ref_stop_down == {STEP_W{1'b0}}) ||
      (ref_cfg_ss_slew == {LVR_SLEW_W{1'b0}});
  wire [STEP_W-RAMP_W-2:0] ref_unused_stop_carry = ref_stop_down[STEP_W-2:RAMP_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_stop_ramp_q   <= {RAMP_W{1'b0}};
      ref_stop_tick_q   <= {TICK_W{1'b0}};
      ref_stop_margin_q <= {STOP_MARGIN_W{1'b0}};
      ref_stop_late_q   <= 1'b0;
    end else if (ref_go_stop) begin
      ref_stop_ramp_q   <= ref_ramp_q;
      ref_stop_tick_q   <= {TICK_W{1'b0}};
      ref_stop_margin_q <= {STOP_MARGIN_W{1'b0}};
      ref_stop_late_q   <= 1'b0;
    end else if (ref_state_q == LVR_REF_STOP) begin
      ref_stop_tick_q <= ref_stop_tick_q + 1'b1;
      if (ref_stop_tick_q == TICK_LAST) begin
        if (ref_stop_ramp_q != {RAMP_W{1'b0}}) begin
          ref_stop_ramp_q <= ref_stop_down_zero ? {RAMP_W{1'b0}} : ref_stop_down[RAMP_W-1:0];
        end else if (ref_stop_margin_q == STOP_MARGIN_LAST) begin
          ref_stop_late_q <= 1'b1;
        end else begin
          ref_stop_margin_q <= ref_stop_margin_q + 1'b1;
        end
      end
    end
  end

  assign ref_stop_done = ref_stop_done_q || (ref_stop_late_q && (ref_state_q == LVR_REF_STOP));

  // Down-slew hold: set while slewing down, cleared by a sample in the band
  // once the ramp has stopped
  reg  ref_down_hold_q;
  wire ref_in_reg = ref_state_q == LVR_REF_REG;
  wire ref_back = ref_step && ref_in_reg && !ref_above_target && ref_err_in_band;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_down_hold_q <= 1'b0;
    end else if (!ref_in_reg || prot_start || ref_go_idle || ref_go_hold || ref_go_stop) begin
      ref_down_hold_q <= 1'b0;
    end else if (ref_above_target) begin
      ref_down_hold_q <= 1'b1;
    end else if (ref_back) begin
      ref_down_hold_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_down <= 1'b0;
    end else begin
      ref_down <= (ref_state_q == LVR_REF_STOP) || (ref_in_reg && (ref_above_target || ref_down_hold_q));
    end
  end

  // Slew flag for lvr_nlt: set by ramp motion, a trim change or the entry
  // into REG, cleared by a sample at the target with the output in the band
  // or by the 64th sample at the target
  reg ref_slew_hold_q;
  reg [SETTLE_CNT_W-1:0] ref_settle_count_q;
  reg [TRIM_W-1:0] ref_trim_last_q;

  wire ref_at_target = !ref_above_target && !ref_below_target;
  wire ref_enter_reg = (ref_state_next == LVR_REF_REG) && !ref_in_reg;
  wire ref_trim_moved = ref_cfg_trim != ref_trim_last_q;
  wire ref_slew_set = (ref_in_reg && (!ref_at_target || ref_trim_moved)) || ref_enter_reg;
  wire ref_settle_sample = ref_step && ref_in_reg && ref_at_target;
  wire ref_settled = ref_settle_sample && (ref_err_in_band || (ref_settle_count_q == SETTLE_LAST));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_trim_last_q <= {TRIM_W{1'b0}};
    end else begin
      ref_trim_last_q <= ref_cfg_trim;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_slew_hold_q <= 1'b0;
      ref_settle_count_q <= {SETTLE_CNT_W{1'b0}};
    end else if (ref_slew_set) begin
      ref_slew_hold_q <= 1'b1;
      ref_settle_count_q <= {SETTLE_CNT_W{1'b0}};
    end else if (!ref_in_reg || prot_start || ref_go_idle || ref_go_hold || ref_go_stop || ref_settled) begin
      ref_slew_hold_q <= 1'b0;
      ref_settle_count_q <= {SETTLE_CNT_W{1'b0}};
    end else if (ref_settle_sample && ref_slew_hold_q) begin
      ref_settle_count_q <= ref_settle_count_q + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_slew <= 1'b0;
    end else begin
      ref_slew <= ref_in_reg && (!ref_at_target || ref_slew_hold_q);
    end
  end

  // End of a ramp for the compensator: soft-start's hand-over, an up-slew
  // stopping on its target, and the end of the down-slew hold, which is
  // where a down-slew gives the rail back to diode emulation
  wire ref_ss_end = ref_step && (ref_state_q == LVR_REF_RAMP) && (ref_state_next == LVR_REF_REG);
  wire ref_slew_end = ref_step && ref_in_reg && ref_below_target && (ref_ramp_next == ref_target);
  wire ref_down_end = ref_down && ref_in_reg && !ref_above_target && !ref_down_hold_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_ramp_end <= 1'b0;
    end else begin
      ref_ramp_end <= ref_ss_end || ref_slew_end || ref_down_end;
    end
  end

  // DAC value x = ramp / 16 + trim - droop, in 1/16 DAC LSB, and x + 8
  reg [MODE_W-1:0] ref_mode_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_mode_s1 <= MODE_KEEP;
    end else begin
      ref_mode_s1 <= ref_cancel ? MODE_KEEP : ref_mode_next;
    end
  end

  wire signed [X_W-1:0] ref_ramp_x = $signed(
      {{(X_W - RAMP_W + RAMP_TO_X) {1'b0}}, ref_ramp_q[RAMP_W-1:RAMP_TO_X]}
  );
  wire signed [X_W-1:0] ref_trim_x = $signed(
      {{(X_W - TRIM_W) {ref_cfg_trim[TRIM_W-1]}}, ref_cfg_trim}
  );
  wire signed [X_W-1:0] ref_droop_x = $signed(
      {{(X_W - LVR_DACX_W) {ff_droop[LVR_DACX_W-1]}}, ff_droop}
  );
  wire signed [X_W-1:0] ref_x_s1 = ref_ramp_x + ref_trim_x - ref_droop_x;
  wire signed [X_W-1:0] ref_x_round_s1 = ref_ramp_x + ref_trim_x - ref_droop_x + X_ROUND;
  wire [RAMP_TO_X-1:0] ref_unused_ramp_frac = ref_ramp_q[RAMP_TO_X-1:0];

  // The hysteresis travels with x, because a commit in the next cycle would
  // otherwise pair the old TRIM with the new hysteresis
  wire [LVR_HYST_W-1:0] ref_hyst_s1 = (ref_cfg_hyst > HYST_LIMIT) ? HYST_LIMIT : ref_cfg_hyst;

  reg [MODE_W-1:0] ref_mode_s2;
  reg signed [X_W-1:0] ref_x_s2;
  reg signed [X_W-1:0] ref_x_round_s2;
  reg [LVR_HYST_W-1:0] ref_hyst_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_mode_s2    <= MODE_KEEP;
      ref_x_s2       <= {X_W{1'b0}};
      ref_x_round_s2 <= {X_W{1'b0}};
      ref_hyst_s2    <= {LVR_HYST_W{1'b0}};
    end else begin
      ref_mode_s2 <= ref_cancel ? MODE_KEEP : ref_mode_s1;
      if (ref_mode_s1 != MODE_KEEP) begin
        ref_x_s2       <= ref_x_s1;
        ref_x_round_s2 <= ref_x_round_s1;
        ref_hyst_s2    <= ref_hyst_s1;
      end
    end
  end

  // Limit, round and apply the hysteresis
  wire ref_x_low_s2 = ref_x_s2[X_W-1];
  wire ref_x_high_s2 = !ref_x_low_s2 && (ref_x_s2 > X_MAX);
  wire signed [X_W-1:0] ref_x_lim_s2 = ref_x_low_s2 ? {X_W{1'b0}} : (ref_x_high_s2 ? X_MAX : ref_x_s2);
  wire [LVR_DAC_W-1:0] ref_code_s2 = ref_x_low_s2 ? {LVR_DAC_W{1'b0}} :
      (ref_x_high_s2 ? DAC_MAX : ref_x_round_s2[LVR_DAC_FRAC+:LVR_DAC_W]);
  wire [X_W-LVR_DAC_W-LVR_DAC_FRAC-1:0] ref_unused_round_hi = ref_x_round_s2[X_W-1:LVR_DAC_W+LVR_DAC_FRAC];
  wire [LVR_DAC_FRAC-1:0] ref_unused_round_lo = ref_x_round_s2[LVR_DAC_FRAC-1:0];

  wire signed [X_W-1:0] ref_dac_x = $signed(
      {{(X_W - LVR_DAC_W - LVR_DAC_FRAC) {1'b0}}, ref_dac, {LVR_DAC_FRAC{1'b0}}}
  );
  wire signed [X_W-1:0] ref_hyst_x = X_HYST_BASE + $signed(
      {{(X_W - LVR_HYST_W) {1'b0}}, ref_hyst_s2}
  );
  wire signed [X_W-1:0] ref_rise_s2 = ref_x_lim_s2 - ref_dac_x - ref_hyst_x;
  wire signed [X_W-1:0] ref_fall_s2 = ref_dac_x - ref_x_lim_s2 - ref_hyst_x;
  wire ref_moved_s2 = !ref_rise_s2[X_W-1] || !ref_fall_s2[X_W-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_dac <= {LVR_DAC_W{1'b0}};
    end else if (prot_start) begin
      ref_dac <= ref_cfg_ov_abs;
    end else if (ref_go_idle) begin
      ref_dac <= {LVR_DAC_W{1'b0}};
    end else begin
      case (ref_mode_s2)
        MODE_ABS:   ref_dac <= ref_cfg_ov_abs;
        MODE_FORCE: ref_dac <= ref_code_s2;
        MODE_HYST:  ref_dac <= ref_moved_s2 ? ref_code_s2 : ref_dac;
        default:    ref_dac <= ref_dac;
      endcase
    end
  end

endmodule

`default_nettype wire
