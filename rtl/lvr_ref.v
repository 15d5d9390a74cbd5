`default_nettype none

// Reference generator for one rail. A ramp in 1/256 DAC LSB steps once per
// error sample of the rail, following the sequencer through soft-start,
// regulation with slew, soft-stop and hold, and parks the DAC at the absolute
// overvoltage limit at every start and every 64 samples of a pre-biased ramp.
// Two stages after each sample add the trim, subtract the droop and round to
// the DAC grid with hysteresis, so the DAC moves three cycles after a sample.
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
  localparam integer HYST_MAX = 7;
  localparam integer RAMP_TO_X = RAMP_FRAC - LVR_DAC_FRAC;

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
  output wire ref_ss_done;
  output wire ref_stop_done;
  output reg ref_abs_check;

  // Configuration fields
  wire [LVR_DAC_W-1:0] cfg_setpoint = reg_cfg_ref[LVR_CREF_SETPOINT+:LVR_DAC_W];
  wire [LVR_SLEW_W-1:0] cfg_slew = reg_cfg_ref[LVR_CREF_SLEW+:LVR_SLEW_W];
  wire [LVR_SLEW_W-1:0] cfg_ss_slew = reg_cfg_ref[LVR_CREF_SS_SLEW+:LVR_SLEW_W];
  wire [LVR_MARGIN_W-1:0] cfg_margin_hi = reg_cfg_ref[LVR_CREF_MARGIN_HI+:LVR_MARGIN_W];
  wire [LVR_MARGIN_W-1:0] cfg_margin_lo = reg_cfg_ref[LVR_CREF_MARGIN_LO+:LVR_MARGIN_W];
  wire [TRIM_W-1:0] cfg_trim = reg_cfg_ref[LVR_CREF_TRIM+:TRIM_W];
  wire [LVR_HYST_W-1:0] cfg_hyst = reg_cfg_ref[LVR_CREF_HYST+:LVR_HYST_W];
  wire [1:0] cfg_margin_sel = reg_cfg_ref[LVR_CREF_MARGIN_SEL+:2];
  wire [LVR_DAC_W-1:0] cfg_ov_abs = reg_cfg_ref[LVR_CREF_OV_ABS+:LVR_DAC_W];

  // Unused by this release: the saturation flag only matters to protection
  wire unused_sat = efe_sat;

  // Target with margin, limited to the DAC range
  reg signed [TARGET_SUM_W-1:0] margin_sum;

  always @(*) begin
    case (cfg_margin_sel)
      LVR_MARGIN_HIGH: margin_sum = $signed({2'b0, cfg_setpoint}) + $signed({5'b0, cfg_margin_hi});
      LVR_MARGIN_LOW:  margin_sum = $signed({2'b0, cfg_setpoint}) - $signed({5'b0, cfg_margin_lo});
      default:         margin_sum = $signed({2'b0, cfg_setpoint});
    endcase
  end

  reg [LVR_DAC_W-1:0] target_code_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_code_q <= {LVR_DAC_W{1'b0}};
    end else if (margin_sum[TARGET_SUM_W-1]) begin
      target_code_q <= {LVR_DAC_W{1'b0}};
    end else if (margin_sum[TARGET_SUM_W-2]) begin
      target_code_q <= DAC_MAX;
    end else begin
      target_code_q <= margin_sum[LVR_DAC_W-1:0];
    end
  end

  wire [RAMP_W-1:0] target = {target_code_q, {RAMP_FRAC{1'b0}}};

  // Sequencer overrides, which take the cycle's sample with them
  reg [LVR_REF_ST_W-1:0] state_q;
  reg [RAMP_W-1:0] ramp_q;
  reg [PARK_CNT_W-1:0] park_count_q;
  reg [REPARK_CNT_W-1:0] repark_count_q;

  wire sample = efe_valid && (efe_rail == RAIL_ID);
  wire seq_idle = (prot_state == LVR_RAIL_OFF) || (prot_state == LVR_RAIL_LATCHED);
  wire seq_hold = (prot_state == LVR_RAIL_SHUTDOWN) || (prot_state == LVR_RAIL_WAIT);
  wire seq_stop = prot_state == LVR_RAIL_SOFTSTOP;
  wire moving = (state_q == LVR_REF_PARK) || (state_q == LVR_REF_RAMP) || (state_q == LVR_REF_REG);
  wire go_idle = !prot_start && seq_idle && (state_q != LVR_REF_IDLE);
  wire go_hold = !prot_start && seq_hold && (state_q != LVR_REF_HOLD);
  wire go_stop = !prot_start && seq_stop && moving;
  wire cancel = prot_start || go_idle;
  wire step = sample && !prot_start && !go_idle && !go_hold && !go_stop;

  // Ramp arithmetic, each bound checked with a single add
  wire [STEP_W-1:0] ramp_wide = {2'b0, ramp_q};
  wire [STEP_W-1:0] target_wide = {2'b0, target};
  wire [STEP_W-1:0] ss_wide = {{(STEP_W - LVR_SLEW_W) {1'b0}}, cfg_ss_slew};
  wire [STEP_W-1:0] slew_wide = {{(STEP_W - LVR_SLEW_W) {1'b0}}, cfg_slew};

  wire [STEP_W-1:0] ss_up = ramp_wide + ss_wide;
  wire [STEP_W-1:0] ss_up_over = ramp_wide + ss_wide - target_wide;
  wire [STEP_W-1:0] ss_down = ramp_wide - ss_wide;
  wire [STEP_W-1:0] slew_up = ramp_wide + slew_wide;
  wire [STEP_W-1:0] slew_up_over = ramp_wide + slew_wide - target_wide;
  wire [STEP_W-1:0] slew_down = ramp_wide - slew_wide;
  wire [STEP_W-1:0] slew_down_under = ramp_wide - slew_wide - target_wide;
  wire above_target = ramp_q > target;
  wire below_target = ramp_q < target;
  wire [STEP_W-RAMP_W-1:0] unused_carry = ss_up[STEP_W-1:RAMP_W] | slew_up[STEP_W-1:RAMP_W] |
      slew_down[STEP_W-1:RAMP_W];

  wire ss_reached = !ss_up_over[STEP_W-1];
  wire slew_up_reached = !slew_up_over[STEP_W-1];
  wire slew_down_reached = slew_down_under[STEP_W-1] || (slew_down_under == {STEP_W{1'b0}});
  wire ss_down_zero = ss_down[STEP_W-1] || (ss_down == {STEP_W{1'b0}});

  wire err_not_negative = !efe_err[LVR_ERR_W-1];

  // State and ramp
  reg [LVR_REF_ST_W-1:0] state_next;
  reg [RAMP_W-1:0] ramp_next;
  reg prebias_next;
  reg de_next;
  reg abs_check_next;
  reg [PARK_CNT_W-1:0] park_count_next;
  reg [REPARK_CNT_W-1:0] repark_count_next;
  reg [MODE_W-1:0] mode_next;

  always @(*) begin
    state_next = state_q;
    ramp_next = ramp_q;
    prebias_next = ref_prebias;
    de_next = ref_de;
    abs_check_next = ref_abs_check;
    park_count_next = park_count_q;
    repark_count_next = repark_count_q;
    mode_next = MODE_KEEP;

    if (prot_start) begin
      state_next = LVR_REF_PARK;
      ramp_next = {RAMP_W{1'b0}};
      prebias_next = 1'b1;
      de_next = 1'b1;
      abs_check_next = 1'b0;
      park_count_next = PARK_CHECK;
      repark_count_next = {REPARK_CNT_W{1'b0}};
    end else if (go_idle) begin
      state_next = LVR_REF_IDLE;
      ramp_next = {RAMP_W{1'b0}};
      prebias_next = 1'b0;
      de_next = 1'b0;
      abs_check_next = 1'b0;
    end else if (go_hold) begin
      state_next = LVR_REF_HOLD;
      abs_check_next = 1'b0;
    end else if (go_stop) begin
      state_next = LVR_REF_STOP;
      de_next = 1'b0;
      abs_check_next = 1'b0;
    end else if (step) begin
      case (state_q)
        LVR_REF_PARK: begin
          park_count_next = park_count_q + 1'b1;
          if (park_count_q == PARK_CHECK) begin
            abs_check_next = 1'b1;
          end else if (park_count_q == PARK_RETURN) begin
            abs_check_next = 1'b0;
            mode_next = MODE_FORCE;
          end else begin
            state_next = LVR_REF_RAMP;
            repark_count_next = {REPARK_CNT_W{1'b0}};
          end
        end

        LVR_REF_RAMP: begin
          mode_next = MODE_HYST;
          repark_count_next = repark_count_q + 1'b1;
          if (ss_reached) begin
            // A target lowered during soft-start is met by slewing down in REG
            ramp_next = above_target ? ramp_q : target;
            state_next = LVR_REF_REG;
            prebias_next = 1'b0;
            de_next = 1'b0;
          end else begin
            ramp_next = ss_up[RAMP_W-1:0];
            if (err_not_negative) begin
              prebias_next = 1'b0;
            end else if (ref_prebias && (repark_count_q == REPARK_LAST)) begin
              state_next = LVR_REF_PARK;
              park_count_next = PARK_CHECK;
              mode_next = MODE_ABS;
            end
          end
        end

        LVR_REF_REG: begin
          mode_next = MODE_HYST;
          if (below_target) begin
            ramp_next = slew_up_reached ? target : slew_up[RAMP_W-1:0];
          end else if (above_target) begin
            ramp_next = slew_down_reached ? target : slew_down[RAMP_W-1:0];
          end
        end

        LVR_REF_STOP: begin
          mode_next = MODE_HYST;
          ramp_next = ss_down_zero ? {RAMP_W{1'b0}} : ss_down[RAMP_W-1:0];
        end

        default: begin
          mode_next = MODE_KEEP;
        end
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= LVR_REF_IDLE;
      ramp_q         <= {RAMP_W{1'b0}};
      ref_prebias    <= 1'b0;
      ref_de         <= 1'b0;
      ref_abs_check  <= 1'b0;
      park_count_q   <= PARK_CHECK;
      repark_count_q <= {REPARK_CNT_W{1'b0}};
    end else begin
      state_q        <= state_next;
      ramp_q         <= ramp_next;
      ref_prebias    <= prebias_next;
      ref_de         <= de_next;
      ref_abs_check  <= abs_check_next;
      park_count_q   <= park_count_next;
      repark_count_q <= repark_count_next;
    end
  end

  assign ref_state = state_q;

  assign ref_ss_done = (state_q == LVR_REF_REG) || (state_q == LVR_REF_STOP);
  assign ref_stop_done = (state_q == LVR_REF_STOP) && (ramp_q == {RAMP_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_down <= 1'b0;
    end else begin
      ref_down <= (state_q == LVR_REF_STOP) || ((state_q == LVR_REF_REG) && above_target);
    end
  end

  // DAC value x = ramp / 16 + trim - droop, in 1/16 DAC LSB, and x + 8
  reg [MODE_W-1:0] mode_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_s1 <= MODE_KEEP;
    end else begin
      mode_s1 <= cancel ? MODE_KEEP : mode_next;
    end
  end

  wire signed [X_W-1:0] ramp_x = $signed(
      {{(X_W - RAMP_W + RAMP_TO_X) {1'b0}}, ramp_q[RAMP_W-1:RAMP_TO_X]}
  );
  wire signed [X_W-1:0] trim_x = $signed({{(X_W - TRIM_W) {cfg_trim[TRIM_W-1]}}, cfg_trim});
  wire signed [X_W-1:0] droop_x = $signed(
      {{(X_W - LVR_DACX_W) {ff_droop[LVR_DACX_W-1]}}, ff_droop}
  );
  wire signed [X_W-1:0] x_s1 = ramp_x + trim_x - droop_x;
  wire signed [X_W-1:0] x_round_s1 = ramp_x + trim_x - droop_x + X_ROUND;
  wire [RAMP_TO_X-1:0] unused_ramp_frac = ramp_q[RAMP_TO_X-1:0];

  reg [MODE_W-1:0] mode_s2;
  reg signed [X_W-1:0] x_s2;
  reg signed [X_W-1:0] x_round_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_s2    <= MODE_KEEP;
      x_s2       <= {X_W{1'b0}};
      x_round_s2 <= {X_W{1'b0}};
    end else begin
      mode_s2 <= cancel ? MODE_KEEP : mode_s1;
      if (mode_s1 != MODE_KEEP) begin
        x_s2       <= x_s1;
        x_round_s2 <= x_round_s1;
      end
    end
  end

  // Limit, round and apply the hysteresis
  wire x_low_s2 = x_s2[X_W-1];
  wire x_high_s2 = !x_low_s2 && (x_s2 > X_MAX);
  wire signed [X_W-1:0] x_lim_s2 = x_low_s2 ? {X_W{1'b0}} : (x_high_s2 ? X_MAX : x_s2);
  wire [LVR_DAC_W-1:0] code_s2 = x_low_s2 ? {LVR_DAC_W{1'b0}} :
      (x_high_s2 ? DAC_MAX : x_round_s2[LVR_DAC_FRAC+:LVR_DAC_W]);
  wire [X_W-LVR_DAC_W-LVR_DAC_FRAC-1:0] unused_round_hi = x_round_s2[X_W-1:LVR_DAC_W+LVR_DAC_FRAC];
  wire [LVR_DAC_FRAC-1:0] unused_round_lo = x_round_s2[LVR_DAC_FRAC-1:0];

  wire [LVR_HYST_W-1:0] hyst = (cfg_hyst > HYST_LIMIT) ? HYST_LIMIT : cfg_hyst;
  wire signed [X_W-1:0] dac_x = $signed(
      {{(X_W - LVR_DAC_W - LVR_DAC_FRAC) {1'b0}}, ref_dac, {LVR_DAC_FRAC{1'b0}}}
  );
  wire signed [X_W-1:0] hyst_x = X_HYST_BASE + $signed({{(X_W - LVR_HYST_W) {1'b0}}, hyst});
  wire signed [X_W-1:0] rise_s2 = x_lim_s2 - dac_x - hyst_x;
  wire signed [X_W-1:0] fall_s2 = dac_x - x_lim_s2 - hyst_x;
  wire moved_s2 = !rise_s2[X_W-1] || !fall_s2[X_W-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_dac <= {LVR_DAC_W{1'b0}};
    end else if (prot_start) begin
      ref_dac <= cfg_ov_abs;
    end else if (go_idle) begin
      ref_dac <= {LVR_DAC_W{1'b0}};
    end else begin
      case (mode_s2)
        MODE_ABS:   ref_dac <= cfg_ov_abs;
        MODE_FORCE: ref_dac <= code_s2;
        MODE_HYST:  ref_dac <= moved_s2 ? code_s2 : ref_dac;
        default:    ref_dac <= ref_dac;
      endcase
    end
  end

endmodule

`default_nettype wire
