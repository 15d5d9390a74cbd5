`default_nettype none

// Per-phase current estimate between samples. Every cycle each phase adds
// its own slope for the state of its pins (high, low or off). A driven phase
// may go negative, as forced conduction does, and only an off phase stops at
// zero. A sample corrects it by the sample less the estimate recorded at
// that sample's strobe, so converter latency does not matter. The slopes
// come from one shared pipeline, and the rail totals from an adder tree.
module lvr_isn_est #(
    parameter integer NUM_RAILS  = 1,
    parameter integer NUM_PHASES = 6
) (
    clk,
    rst_n,
    pwm_level,
    pwm_drive,
    istrobe,
    phm_active,
    prot_phase_fault,
    prot_run,
    reg_phase_map,
    reg_ph_ind,
    reg_cfg_isn,
    ff_vin,
    ref_dac,
    take_valid,
    take_phase,
    isn_valid,
    isn_retire,
    isn_phase,
    isn_mid,
    isn_est,
    isn_est_total
);

  // Shared include files define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "lvr_params.vh"
  `include "lvr_cfg.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer R = NUM_RAILS;
  localparam integer N = NUM_PHASES;

  // Estimate: sign, 15 integer and 12 fraction bits
  localparam integer FRAC = 12;
  localparam integer EST_W = LVR_I_W + FRAC;
  localparam integer MAG_W = EST_W - 1;
  localparam integer SLOPE_W = 22;
  localparam integer CORR_W = EST_W + 1;
  localparam integer CAND_W = CORR_W + 1;
  localparam integer SUM_W = CAND_W + 1;
  localparam integer TAKE_DELAY = 10;
  localparam integer TAKE_W = 1 + LVR_PH_CH_W + EST_W;
  localparam [EST_W-1:0] EST_MAX = {1'b0, {MAG_W{1'b1}}};
  localparam [EST_W-1:0] EST_MIN = {1'b1, {MAG_W{1'b0}}};

  input wire clk;
  input wire rst_n;
  input wire [N-1:0] pwm_level;
  input wire [N-1:0] pwm_drive;
  input wire [N-1:0] istrobe;
  input wire [N-1:0] phm_active;
  input wire [N-1:0] prot_phase_fault;
  input wire [R-1:0] prot_run;
  input wire [N-1:0] reg_phase_map;
  input wire [N*LVR_IND_W-1:0] reg_ph_ind;
  input wire [R*LVR_CISN_W-1:0] reg_cfg_isn;
  input wire [R*LVR_VIN_W-1:0] ff_vin;
  input wire [R*LVR_DAC_W-1:0] ref_dac;
  input wire take_valid;
  input wire [LVR_PH_CH_W-1:0] take_phase;
  input wire isn_valid;
  input wire isn_retire;
  input wire [LVR_PH_CH_W-1:0] isn_phase;
  input wire [LVR_I_W-1:0] isn_mid;
  output wire [N*LVR_I_W-1:0] isn_est;
  output wire [R*LVR_ITOT_W-1:0] isn_est_total;

  // Slopes
  wire [N*SLOPE_W-1:0] est_slope_up;
  wire [N*SLOPE_W-1:0] est_slope_low;
  wire [N*SLOPE_W-1:0] est_slope_off;

  lvr_isn_slope #(
      .NUM_RAILS (R),
      .NUM_PHASES(N)
  ) u_slope (
      .clk          (clk),
      .rst_n        (rst_n),
      .ff_vin       (ff_vin),
      .ref_dac      (ref_dac),
      .reg_cfg_isn  (reg_cfg_isn),
      .reg_phase_map(reg_phase_map),
      .reg_ph_ind   (reg_ph_ind),
      .slope_up     (est_slope_up),
      .slope_low    (est_slope_low),
      .slope_off    (est_slope_off)
  );

  // Rail of each phase
  wire [N-1:0] est_rail;

  generate
    if (R > 1) begin : g_map
      assign est_rail = reg_phase_map;
    end else begin : g_one_rail
      assign est_rail = {N{1'b0}};
    end
  endgenerate

  // Estimates and the values recorded at each strobe
  reg [N*EST_W-1:0] est_value;
  reg [N*EST_W-1:0] est_strobe;

  // Estimate at the strobe of each taken sample, carried until its record
  // leaves the calibration pipeline
  reg [EST_W-1:0] est_take_sel;
  integer q;

  always @(*) begin
    est_take_sel = {EST_W{1'b0}};
    for (q = 0; q < N; q = q + 1) begin
      if (take_phase == q[LVR_PH_CH_W-1:0]) est_take_sel = est_strobe[q*EST_W+:EST_W];
    end
  end

  reg [TAKE_W*TAKE_DELAY-1:0] est_take_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) est_take_q <= {(TAKE_W * TAKE_DELAY) {1'b0}};
    else
      est_take_q <= {est_take_q[TAKE_W*(TAKE_DELAY-1)-1:0], take_valid, take_phase, est_take_sel};
  end

  wire [TAKE_W-1:0] est_take_out = est_take_q[TAKE_W*(TAKE_DELAY-1)+:TAKE_W];
  wire est_take_ok = est_take_out[TAKE_W-1];
  wire [LVR_PH_CH_W-1:0] est_take_phase = est_take_out[EST_W+:LVR_PH_CH_W];
  wire [EST_W-1:0] est_take_value = est_take_out[EST_W-1:0];

  // Error at the strobe
  wire est_corr_now = isn_valid && !isn_retire && est_take_ok && (isn_phase == est_take_phase);
  wire signed [CORR_W-1:0] est_corr = $signed(
      {isn_mid[LVR_I_W-1], isn_mid, {FRAC{1'b0}}}
  ) - $signed(
      {est_take_value[EST_W-1], est_take_value}
  );

  reg est_corr_ok_q;
  reg [LVR_PH_CH_W-1:0] est_corr_phase_q;
  reg signed [CORR_W-1:0] est_corr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_corr_ok_q <= 1'b0;
      est_corr_phase_q <= {LVR_PH_CH_W{1'b0}};
      est_corr_q <= {CORR_W{1'b0}};
    end else begin
      est_corr_ok_q <= est_corr_now;
      est_corr_phase_q <= isn_phase;
      est_corr_q <= est_corr;
    end
  end

  // Correction plus each slope of its phase, so the phase still makes one
  // add in the cycle that takes it
  reg [SLOPE_W-1:0] est_sel_up;
  reg [SLOPE_W-1:0] est_sel_low;
  reg [SLOPE_W-1:0] est_sel_off;
  reg [N-1:0] est_corr_hit;
  integer s;

  always @(*) begin
    est_sel_up   = {SLOPE_W{1'b0}};
    est_sel_low  = {SLOPE_W{1'b0}};
    est_sel_off  = {SLOPE_W{1'b0}};
    est_corr_hit = {N{1'b0}};
    for (s = 0; s < N; s = s + 1) begin
      if (est_corr_phase_q == s[LVR_PH_CH_W-1:0]) begin
        est_sel_up = est_slope_up[s*SLOPE_W+:SLOPE_W];
        est_sel_low = est_slope_low[s*SLOPE_W+:SLOPE_W];
        est_sel_off = est_slope_off[s*SLOPE_W+:SLOPE_W];
        est_corr_hit[s] = est_corr_ok_q;
      end
    end
  end

  wire signed [CAND_W-1:0] est_corr_ext = {est_corr_q[CORR_W-1], est_corr_q};
  wire signed [CAND_W-1:0] est_up_ext = $signed({{(CAND_W - SLOPE_W) {1'b0}}, est_sel_up});
  wire signed [CAND_W-1:0] est_low_ext = $signed({{(CAND_W - SLOPE_W) {1'b0}}, est_sel_low});
  wire signed [CAND_W-1:0] est_off_ext = $signed({{(CAND_W - SLOPE_W) {1'b0}}, est_sel_off});

  reg [N-1:0] est_cand_hit;
  reg signed [CAND_W-1:0] est_cand_up;
  reg signed [CAND_W-1:0] est_cand_low;
  reg signed [CAND_W-1:0] est_cand_off;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_cand_hit <= {N{1'b0}};
      est_cand_up  <= {CAND_W{1'b0}};
      est_cand_low <= {CAND_W{1'b0}};
      est_cand_off <= {CAND_W{1'b0}};
    end else begin
      est_cand_hit <= est_corr_hit;
      est_cand_up  <= est_corr_ext + est_up_ext;
      est_cand_low <= est_corr_ext - est_low_ext;
      est_cand_off <= est_corr_ext - est_off_ext;
    end
  end

  // Saturation of one sum to the estimate's range
  function [EST_W-1:0] est_clamp;
    input [SUM_W-1:0] sum;
    reg wide;
    begin
      wide = (sum[SUM_W-1:MAG_W] != {(SUM_W - MAG_W) {1'b0}}) &&
          (sum[SUM_W-1:MAG_W] != {(SUM_W - MAG_W) {1'b1}});
      if (wide) est_clamp = sum[SUM_W-1] ? EST_MIN : EST_MAX;
      else est_clamp = sum[EST_W-1:0];
    end
  endfunction

  // Per-phase update: three adds and a pick
  reg [N*LVR_I_W-1:0] est_out;

  genvar p;
  generate
    for (p = 0; p < N; p = p + 1) begin : g_phase
      wire [EST_W-1:0] est_now = est_value[p*EST_W+:EST_W];
      wire [SLOPE_W-1:0] est_up = est_slope_up[p*SLOPE_W+:SLOPE_W];
      wire [SLOPE_W-1:0] est_low = est_slope_low[p*SLOPE_W+:SLOPE_W];
      wire [SLOPE_W-1:0] est_off = est_slope_off[p*SLOPE_W+:SLOPE_W];
      wire est_high = pwm_level[p];
      wire est_driven = pwm_drive[p];
      wire est_stop = !phm_active[p] || prot_phase_fault[p] || !prot_run[est_rail[p]];

      // One sum for each pin state, so the pins only pick a result. They
      // arrive late in the cycle from lvr_pwm. A falling slope is added as
      // its complement with a carry in, and a correction replaces the slope
      // with its candidate.
      wire [CAND_W-1:0] est_step_up = est_cand_hit[p] ? est_cand_up :
          {{(CAND_W - SLOPE_W) {1'b0}}, est_up};
      wire [CAND_W-1:0] est_step_low = est_cand_hit[p] ? est_cand_low :
          ~{{(CAND_W - SLOPE_W) {1'b0}}, est_low};
      wire [CAND_W-1:0] est_step_off = est_cand_hit[p] ? est_cand_off :
          ~{{(CAND_W - SLOPE_W) {1'b0}}, est_off};
      wire est_carry_in = !est_cand_hit[p];
      wire [SUM_W-1:0] est_now_x = {{(SUM_W - EST_W) {est_now[EST_W-1]}}, est_now};

      wire [SUM_W-1:0] est_sum_up = est_now_x + {est_step_up[CAND_W-1], est_step_up};
      wire [SUM_W-1:0] est_sum_low = est_now_x + {est_step_low[CAND_W-1], est_step_low} +
          {{(SUM_W - 1) {1'b0}}, est_carry_in};
      wire [SUM_W-1:0] est_sum_off = est_now_x + {est_step_off[CAND_W-1], est_step_off} +
          {{(SUM_W - 1) {1'b0}}, est_carry_in};

      // A sum past the estimate's range saturates. An off phase stops at
      // zero: a negative current left in an off stage returns to zero
      // through the high-side diode within a few cycles, so we zero it at
      // once.
      wire [EST_W-1:0] est_next_up = est_clamp(est_sum_up);
      wire [EST_W-1:0] est_next_low = est_clamp(est_sum_low);
      wire [EST_W-1:0] est_next_off = est_sum_off[SUM_W-1] ? {EST_W{1'b0}} :
          est_clamp(est_sum_off);

      reg [EST_W-1:0] est_next;

      always @(*) begin
        if (est_stop) est_next = {EST_W{1'b0}};
        else if (est_high) est_next = est_next_up;
        else if (est_driven) est_next = est_next_low;
        else est_next = est_next_off;
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          est_value[p*EST_W+:EST_W]   <= {EST_W{1'b0}};
          est_strobe[p*EST_W+:EST_W]  <= {EST_W{1'b0}};
          est_out[p*LVR_I_W+:LVR_I_W] <= {LVR_I_W{1'b0}};
        end else begin
          est_value[p*EST_W+:EST_W] <= est_next;
          if (istrobe[p]) est_strobe[p*EST_W+:EST_W] <= est_now;
          est_out[p*LVR_I_W+:LVR_I_W] <= est_next[EST_W-1] ? {LVR_I_W{1'b0}} :
              {1'b0, est_next[MAG_W-1:FRAC]};
        end
      end
    end
  endgenerate

  // The outputs read zero through the negative part of the ripple
  assign isn_est = est_out;

  // Rail totals, one level of the adder tree per cycle
  localparam integer LEVELS = (N > 1) ? $clog2(N) : 1;
  localparam integer PART_W = LVR_I_W - 1;
  localparam integer TREE_W = PART_W + LEVELS;

  genvar r;
  genvar l;
  genvar i;
  generate
    for (r = 0; r < R; r = r + 1) begin : g_total
      wire [N*TREE_W-1:0] est_leaf;

      for (i = 0; i < N; i = i + 1) begin : g_leaf
        wire est_member = (est_rail[i] == r);
        assign est_leaf[i*TREE_W+:TREE_W] = est_member ?
            {{LEVELS{1'b0}}, isn_est[i*LVR_I_W+:PART_W]} : {TREE_W{1'b0}};
      end

      for (l = 1; l <= LEVELS; l = l + 1) begin : g_level
        localparam integer PREV = (N + (1 << (l - 1)) - 1) >> (l - 1);
        localparam integer COUNT = (N + (1 << l) - 1) >> l;
        wire [ PREV*TREE_W-1:0] est_below;
        reg  [COUNT*TREE_W-1:0] est_node;

        if (l == 1) begin : g_first
          assign est_below = est_leaf;
        end else begin : g_next
          assign est_below = g_level[l-1].est_node;
        end

        for (i = 0; i < COUNT; i = i + 1) begin : g_node
          wire [TREE_W-1:0] est_left = est_below[2*i*TREE_W+:TREE_W];
          wire [TREE_W-1:0] est_right;

          if (2 * i + 1 < PREV) begin : g_pair
            assign est_right = est_below[(2*i+1)*TREE_W+:TREE_W];
          end else begin : g_single
            assign est_right = {TREE_W{1'b0}};
          end

          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) est_node[i*TREE_W+:TREE_W] <= {TREE_W{1'b0}};
            else est_node[i*TREE_W+:TREE_W] <= est_left + est_right;
          end
        end
      end

      assign isn_est_total[r*LVR_ITOT_W+:LVR_ITOT_W] = {
        {(LVR_ITOT_W - TREE_W) {1'b0}}, g_level[LEVELS].est_node[TREE_W-1:0]
      };
    end
  endgenerate

endmodule

`default_nettype wire
