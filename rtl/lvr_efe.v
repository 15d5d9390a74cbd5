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
  reg                     valid_s1;
  reg [LVR_RAIL_CH_W-1:0] rail_s1;
  reg [       CODE_W-1:0] code_s1;
  reg                     sat_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      rail_s1  <= {LVR_RAIL_CH_W{1'b0}};
      code_s1  <= {CODE_W{1'b0}};
      sat_s1   <= 1'b0;
    end else begin
      valid_s1 <= eadc_ok;
      if (eadc_ok) begin
        rail_s1 <= eadc_chan;
        code_s1 <= eadc_data;
        sat_s1  <= (eadc_data == CODE_MIN) || (eadc_data == CODE_MAX);
      end
    end
  end

  // Per-rail configuration and state for the sample in stage 1
  reg signed [CODE_W-1:0] cfg_offset_s1;
  reg [LVR_EFE_GAIN_W-1:0] cfg_gain_s1;
  reg [CODE_W-1:0] cfg_threshold_s1;
  reg [CNT_W-1:0] cfg_max_count_s1;

  reg [NUM_RAILS-1:0] seen_q;
  reg [NUM_RAILS*CODE_W-1:0] last_code_q;
  reg [NUM_RAILS*CNT_W-1:0] count_q;
  reg [NUM_RAILS*LVR_ERR_W-1:0] last_err_q;
  reg [NUM_RAILS-1:0] last_sat_q;

  reg seen_s1;
  reg signed [CODE_W-1:0] last_code_s1;
  reg [CNT_W-1:0] count_s1;

  always @(*) begin : read_state_s1
    integer r;
    cfg_offset_s1    = {CODE_W{1'b0}};
    cfg_gain_s1      = {LVR_EFE_GAIN_W{1'b0}};
    cfg_threshold_s1 = {CODE_W{1'b0}};
    cfg_max_count_s1 = {CNT_W{1'b0}};
    seen_s1          = 1'b0;
    last_code_s1     = {CODE_W{1'b0}};
    count_s1         = {CNT_W{1'b0}};
    for (r = 0; r < NUM_RAILS; r = r + 1) begin
      if (rail_s1 == r[LVR_RAIL_CH_W-1:0]) begin
        cfg_offset_s1    = reg_cfg_efe[r*LVR_CEFE_W+LVR_CEFE_OFFSET+:CODE_W];
        cfg_gain_s1      = reg_cfg_efe[r*LVR_CEFE_W+LVR_CEFE_GAIN+:LVR_EFE_GAIN_W];
        cfg_threshold_s1 = reg_cfg_efe[r*LVR_CEFE_W+LVR_CEFE_OUT_TH+:CODE_W];
        cfg_max_count_s1 = reg_cfg_efe[r*LVR_CEFE_W+LVR_CEFE_OUT_MAX+:CNT_W];
        seen_s1          = seen_q[r];
        last_code_s1     = last_code_q[r*CODE_W+:CODE_W];
        count_s1         = count_q[r*CNT_W+:CNT_W];
      end
    end
  end

  // Outlier decision
  wire signed [DIFF_W-1:0] jump_s1 = $signed(code_s1) - last_code_s1;
  wire [DIFF_W-1:0] jump_mag_s1 = jump_s1[DIFF_W-1] ? -jump_s1 : jump_s1;
  wire replace_s1 = (cfg_threshold_s1 != {CODE_W{1'b0}}) && seen_s1 &&
      (jump_mag_s1 > {1'b0, cfg_threshold_s1}) && (count_s1 < cfg_max_count_s1);

  genvar rail;
  generate
    for (rail = 0; rail < NUM_RAILS; rail = rail + 1) begin : g_outlier
      wire hit_s1 = valid_s1 && (rail_s1 == rail);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          seen_q[rail] <= 1'b0;
          last_code_q[rail*CODE_W+:CODE_W] <= {CODE_W{1'b0}};
          count_q[rail*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
        end else if (hit_s1) begin
          if (replace_s1) begin
            count_q[rail*CNT_W+:CNT_W] <= count_s1 + 1'b1;
          end else begin
            seen_q[rail] <= 1'b1;
            last_code_q[rail*CODE_W+:CODE_W] <= code_s1;
            count_q[rail*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
          end
        end
      end
    end
  endgenerate

  // Calibration products, (c - o) * g split as c * g - o * g
  wire signed [       PROD_W-1:0] code_prod_s1 = $signed(code_s1) * $signed({1'b0, cfg_gain_s1});
  wire signed [       PROD_W-1:0] offset_prod_s1 = cfg_offset_s1 * $signed({1'b0, cfg_gain_s1});

  reg                             valid_s2;
  reg         [LVR_RAIL_CH_W-1:0] rail_s2;
  reg                             sat_s2;
  reg                             replace_s2;
  reg signed  [       PROD_W-1:0] code_prod_s2;
  reg signed  [       PROD_W-1:0] offset_prod_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2       <= 1'b0;
      rail_s2        <= {LVR_RAIL_CH_W{1'b0}};
      sat_s2         <= 1'b0;
      replace_s2     <= 1'b0;
      code_prod_s2   <= {PROD_W{1'b0}};
      offset_prod_s2 <= {PROD_W{1'b0}};
    end else begin
      valid_s2 <= valid_s1;
      if (valid_s1) begin
        rail_s2        <= rail_s1;
        sat_s2         <= sat_s1;
        replace_s2     <= replace_s1;
        code_prod_s2   <= code_prod_s1;
        offset_prod_s2 <= offset_prod_s1;
      end
    end
  end

  // Rounding and replacement
  wire signed [PROD_W-1:0] cal_sum_s2 = code_prod_s2 - offset_prod_s2 + ROUND_BIAS;
  wire signed [PROD_W-CAL_SHIFT-1:0] cal_err_s2 = cal_sum_s2[PROD_W-1:CAL_SHIFT];
  wire [CAL_SHIFT-1:0] unused_cal_frac_s2 = cal_sum_s2[CAL_SHIFT-1:0];
  wire [LVR_ERR_W-1:0] new_err_s2 = {
    {(LVR_ERR_W - PROD_W + CAL_SHIFT) {cal_err_s2[PROD_W-CAL_SHIFT-1]}}, cal_err_s2
  };

  reg [LVR_ERR_W-1:0] held_err_s2;
  reg held_sat_s2;

  always @(*) begin : read_held_s2
    integer r;
    held_err_s2 = {LVR_ERR_W{1'b0}};
    held_sat_s2 = 1'b0;
    for (r = 0; r < NUM_RAILS; r = r + 1) begin
      if (rail_s2 == r[LVR_RAIL_CH_W-1:0]) begin
        held_err_s2 = last_err_q[r*LVR_ERR_W+:LVR_ERR_W];
        held_sat_s2 = last_sat_q[r];
      end
    end
  end

  generate
    for (rail = 0; rail < NUM_RAILS; rail = rail + 1) begin : g_held
      wire accept_s2 = valid_s2 && !replace_s2 && (rail_s2 == rail);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          last_err_q[rail*LVR_ERR_W+:LVR_ERR_W] <= {LVR_ERR_W{1'b0}};
          last_sat_q[rail] <= 1'b0;
        end else if (accept_s2) begin
          last_err_q[rail*LVR_ERR_W+:LVR_ERR_W] <= new_err_s2;
          last_sat_q[rail] <= sat_s2;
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
      efe_valid <= valid_s2;
      if (valid_s2) begin
        efe_rail    <= rail_s2;
        efe_err     <= replace_s2 ? held_err_s2 : new_err_s2;
        efe_sat     <= replace_s2 ? held_sat_s2 : sat_s2;
        efe_outlier <= replace_s2;
      end
    end
  end

endmodule

`default_nettype wire
