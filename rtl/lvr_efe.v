`default_nettype none

// Error front end. One pipeline serves the shared error converter and keeps
// per-rail outlier state, so it takes a sample every cycle whatever the rail.
// Stage 1 decides the outlier replacement and forms c * g and o * g, stage 2
// subtracts and rounds, giving (c - o) * g / 64 with the calibrated zero code
// landing exactly on zero. A replaced sample repeats the rail's last output.
module lvr_efe #(
    parameter integer NUM_RAILS  = 1,
    /* verilator lint_off UNUSEDPARAM */
    parameter integer NUM_PHASES = 6
    /* verilator lint_on UNUSEDPARAM */
) (
    clk,
    rst_n,
    eadc_ok,
    eadc_data,
    eadc_chan,
    reg_cfg_efe,
    efe_valid,
    efe_rail,
    efe_err,
    efe_sat,
    efe_outlier
);

  // The shared includes carry constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "lvr_params.vh"
  `include "lvr_cfg.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  input wire eadc_ok;
  input wire [LVR_EADC_W-1:0] eadc_data;
  input wire [LVR_RAIL_CH_W-1:0] eadc_chan;
  input wire [NUM_RAILS*LVR_CEFE_W-1:0] reg_cfg_efe;

  output reg efe_valid;
  output reg [LVR_RAIL_CH_W-1:0] efe_rail;
  output reg [LVR_ERR_W-1:0] efe_err;
  output reg efe_sat;
  output reg efe_outlier;

  localparam integer CODE_W = LVR_EADC_W;
  localparam integer DIFF_W = CODE_W + 1;
  localparam integer PROD_W = CODE_W + LVR_EFE_GAIN_W + 1;
  localparam integer CAL_SHIFT = LVR_EFE_GAIN_FRAC - LVR_ERR_FRAC;
  localparam signed [PROD_W-1:0] ROUND_BIAS = 1 << (CAL_SHIFT - 1);
  localparam integer CNT_W = LVR_OUT_MAX_W;
  localparam signed [CODE_W-1:0] CODE_MIN = {1'b1, {(CODE_W - 1) {1'b0}}};
  localparam signed [CODE_W-1:0] CODE_MAX = {1'b0, {(CODE_W - 1) {1'b1}}};

  // Input register
  reg                     efe_valid_s1;
  reg [LVR_RAIL_CH_W-1:0] efe_rail_s1;
  reg [       CODE_W-1:0] efe_code_s1;
  reg                     efe_sat_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      efe_valid_s1 <= 1'b0;
      efe_rail_s1  <= {LVR_RAIL_CH_W{1'b0}};
      efe_code_s1  <= {CODE_W{1'b0}};
      efe_sat_s1   <= 1'b0;
    end else begin
      efe_valid_s1 <= eadc_ok;
      if (eadc_ok) begin
        efe_rail_s1 <= eadc_chan;
        efe_code_s1 <= eadc_data;
        efe_sat_s1  <= (eadc_data == CODE_MIN) || (eadc_data == CODE_MAX);
      end
    end
  end

  // Per-rail configuration and state for the sample in stage 1
  reg signed [CODE_W-1:0] efe_cfg_offset_s1;
  reg [LVR_EFE_GAIN_W-1:0] efe_cfg_gain_s1;
  reg [CODE_W-1:0] efe_cfg_threshold_s1;
  reg [CNT_W-1:0] efe_cfg_max_count_s1;

  reg [NUM_RAILS-1:0] efe_seen_q;
  reg [NUM_RAILS*CODE_W-1:0] efe_last_code_q;
  reg [NUM_RAILS*CNT_W-1:0] efe_count_q;
  reg [NUM_RAILS*LVR_ERR_W-1:0] efe_last_err_q;
  reg [NUM_RAILS-1:0] efe_last_sat_q;

  reg efe_seen_s1;
  reg signed [CODE_W-1:0] efe_last_code_s1;
  reg [CNT_W-1:0] efe_count_s1;

  always @(*) begin : read_state_s1
    integer r;
    efe_cfg_offset_s1    = {CODE_W{1'b0}};
    efe_cfg_gain_s1      = {LVR_EFE_GAIN_W{1'b0}};
    efe_cfg_threshold_s1 = {CODE_W{1'b0}};
    efe_cfg_max_count_s1 = {CNT_W{1'b0}};
    efe_seen_s1          = 1'b0;
    efe_last_code_s1     = {CODE_W{1'b0}};
    efe_count_s1         = {CNT_W{1'b0}};
    for (r = 0; r < NUM_RAILS; r = r + 1) begin
      if (efe_rail_s1 == r[LVR_RAIL_CH_W-1:0]) begin
        efe_cfg_offset_s1    = reg_cfg_efe[r*LVR_CEFE_W+LVR_CEFE_OFFSET+:CODE_W];
        efe_cfg_gain_s1      = reg_cfg_efe[r*LVR_CEFE_W+LVR_CEFE_GAIN+:LVR_EFE_GAIN_W];
        efe_cfg_threshold_s1 = reg_cfg_efe[r*LVR_CEFE_W+LVR_CEFE_OUT_TH+:CODE_W];
        efe_cfg_max_count_s1 = reg_cfg_efe[r*LVR_CEFE_W+LVR_CEFE_OUT_MAX+:CNT_W];
        efe_seen_s1          = efe_seen_q[r];
        efe_last_code_s1     = efe_last_code_q[r*CODE_W+:CODE_W];
        efe_count_s1         = efe_count_q[r*CNT_W+:CNT_W];
      end
    end
  end

  // Outlier decision
  wire signed [DIFF_W-1:0] efe_jump_s1 = $signed(efe_code_s1) - efe_last_code_s1;
  wire [DIFF_W-1:0] efe_jump_mag_s1 = efe_jump_s1[DIFF_W-1] ? -efe_jump_s1 : efe_jump_s1;
  wire efe_replace_s1 = (efe_cfg_threshold_s1 != {CODE_W{1'b0}}) && efe_seen_s1 &&
      (efe_jump_mag_s1 > {1'b0, efe_cfg_threshold_s1}) && (efe_count_s1 < efe_cfg_max_count_s1);

  genvar rail;
  generate
    for (rail = 0; rail < NUM_RAILS; rail = rail + 1) begin : g_outlier
      wire efe_hit_s1 = efe_valid_s1 && (efe_rail_s1 == rail);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          efe_seen_q[rail] <= 1'b0;
          efe_last_code_q[rail*CODE_W+:CODE_W] <= {CODE_W{1'b0}};
          efe_count_q[rail*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
        end else if (efe_hit_s1) begin
          if (efe_replace_s1) begin
            efe_count_q[rail*CNT_W+:CNT_W] <= efe_count_s1 + 1'b1;
          end else begin
            efe_seen_q[rail] <= 1'b1;
            efe_last_code_q[rail*CODE_W+:CODE_W] <= efe_code_s1;
            efe_count_q[rail*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
          end
        end
      end
    end
  endgenerate

  // Calibration products, (c - o) * g split as c * g - o * g
  wire signed [PROD_W-1:0] efe_code_prod_s1 = $signed(
      efe_code_s1
  ) * $signed(
      {1'b0, efe_cfg_gain_s1}
  );
  wire signed [PROD_W-1:0] efe_offset_prod_s1 = efe_cfg_offset_s1 * $signed(
      {1'b0, efe_cfg_gain_s1}
  );

  reg efe_valid_s2;
  reg [LVR_RAIL_CH_W-1:0] efe_rail_s2;
  reg efe_sat_s2;
  reg efe_replace_s2;
  reg signed [PROD_W-1:0] efe_code_prod_s2;
  reg signed [PROD_W-1:0] efe_offset_prod_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      efe_valid_s2       <= 1'b0;
      efe_rail_s2        <= {LVR_RAIL_CH_W{1'b0}};
      efe_sat_s2         <= 1'b0;
      efe_replace_s2     <= 1'b0;
      efe_code_prod_s2   <= {PROD_W{1'b0}};
      efe_offset_prod_s2 <= {PROD_W{1'b0}};
    end else begin
      efe_valid_s2 <= efe_valid_s1;
      if (efe_valid_s1) begin
        efe_rail_s2        <= efe_rail_s1;
        efe_sat_s2         <= efe_sat_s1;
        efe_replace_s2     <= efe_replace_s1;
        efe_code_prod_s2   <= efe_code_prod_s1;
        efe_offset_prod_s2 <= efe_offset_prod_s1;
      end
    end
  end

  // Rounding and replacement
  wire signed [PROD_W-1:0] efe_cal_sum_s2 = efe_code_prod_s2 - efe_offset_prod_s2 + ROUND_BIAS;
  wire signed [PROD_W-CAL_SHIFT-1:0] efe_cal_err_s2 = efe_cal_sum_s2[PROD_W-1:CAL_SHIFT];
  wire [CAL_SHIFT-1:0] efe_unused_cal_frac_s2 = efe_cal_sum_s2[CAL_SHIFT-1:0];
  wire [LVR_ERR_W-1:0] efe_new_err_s2 = {
    {(LVR_ERR_W - PROD_W + CAL_SHIFT) {efe_cal_err_s2[PROD_W-CAL_SHIFT-1]}}, efe_cal_err_s2
  };

  reg [LVR_ERR_W-1:0] efe_held_err_s2;
  reg efe_held_sat_s2;

  always @(*) begin : read_held_s2
    integer r;
    efe_held_err_s2 = {LVR_ERR_W{1'b0}};
    efe_held_sat_s2 = 1'b0;
    for (r = 0; r < NUM_RAILS; r = r + 1) begin
      if (efe_rail_s2 == r[LVR_RAIL_CH_W-1:0]) begin
        efe_held_err_s2 = efe_last_err_q[r*LVR_ERR_W+:LVR_ERR_W];
        efe_held_sat_s2 = efe_last_sat_q[r];
      end
    end
  end

  generate
    for (rail = 0; rail < NUM_RAILS; rail = rail + 1) begin : g_held
      wire efe_accept_s2 = efe_valid_s2 && !efe_replace_s2 && (efe_rail_s2 == rail);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          efe_last_err_q[rail*LVR_ERR_W+:LVR_ERR_W] <= {LVR_ERR_W{1'b0}};
          efe_last_sat_q[rail] <= 1'b0;
        end else if (efe_accept_s2) begin
          efe_last_err_q[rail*LVR_ERR_W+:LVR_ERR_W] <= efe_new_err_s2;
          efe_last_sat_q[rail] <= efe_sat_s2;
        end
      end
    end
  endgenerate

  // Output register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      efe_valid   <= 1'b0;
      efe_rail    <= {LVR_RAIL_CH_W{1'b0}};
      efe_err     <= {LVR_ERR_W{1'b0}};
      efe_sat     <= 1'b0;
      efe_outlier <= 1'b0;
    end else begin
      efe_valid <= efe_valid_s2;
      if (efe_valid_s2) begin
        efe_rail    <= efe_rail_s2;
        efe_err     <= efe_replace_s2 ? efe_held_err_s2 : efe_new_err_s2;
        efe_sat     <= efe_replace_s2 ? efe_held_sat_s2 : efe_sat_s2;
        efe_outlier <= efe_replace_s2;
      end
    end
  end

endmodule

`default_nettype wire
