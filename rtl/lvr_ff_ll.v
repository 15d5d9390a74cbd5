`default_nettype none

// Load line of lvr_ff. Each rail filters its total current with
// I += ((I_tot << 16) - I) >>> FILT, keeping 16 fraction bits, on every
// isn_total_valid, and holds the filter at zero while its latest compensator
// record did not run. One shift-add multiplier visits the rails in turn and
// turns I_ll x R_LL into the droop in 18 cycles per rail.
module lvr_ff_ll #(
    parameter integer NUM_RAILS = 1
) (
    clk,
    rst_n,
    isn_total,
    isn_total_valid,
    comp_valid,
    comp_rail,
    comp_commit,
    comp_run,
    ll_bus_r,
    ll_bus_filt,
    ll_load,
    ff_droop
);

  // The shared include file defines more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "lvr_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer FRAC = 16;
  localparam integer ACC_W = LVR_ITOT_W + FRAC;
  localparam integer PROD_W = LVR_ITOT_W + LVR_LL_R_W;
  localparam integer ROUND_W = PROD_W + 1;
  localparam integer DROOP_RAW_W = ROUND_W - FRAC;
  localparam integer STEP_CNT_W = 5;
  localparam integer STEP_LAST_INT = LVR_LL_R_W + 1;
  localparam [STEP_CNT_W-1:0] STEP_LAST = STEP_LAST_INT[STEP_CNT_W-1:0];
  localparam integer LAST_RAIL_INT = NUM_RAILS - 1;
  localparam [LVR_RAIL_CH_W-1:0] LAST_RAIL = LAST_RAIL_INT[LVR_RAIL_CH_W-1:0];
  localparam [ROUND_W-1:0] ROUND_HALF = 1 << (FRAC - 1);
  localparam [ACC_W-1:0] ACC_HALF = 1 << (FRAC - 1);
  localparam [LVR_DACX_W-1:0] DROOP_MAX = {1'b0, {(LVR_DACX_W - 1) {1'b1}}};

  input wire clk;
  input wire rst_n;

  input wire [NUM_RAILS*LVR_ITOT_W-1:0] isn_total;
  input wire [NUM_RAILS-1:0] isn_total_valid;

  input wire comp_valid;
  input wire [LVR_RAIL_CH_W-1:0] comp_rail;
  input wire comp_commit;
  input wire comp_run;

  // Committed LL_CTRL fields of every rail, taken with a commit record or
  // when ll_load is high
  input wire [NUM_RAILS*LVR_LL_R_W-1:0] ll_bus_r;
  input wire [NUM_RAILS*LVR_LL_FILT_W-1:0] ll_bus_filt;
  input wire ll_load;

  output reg [NUM_RAILS*LVR_DACX_W-1:0] ff_droop;

  genvar rail;

  reg [NUM_RAILS*ACC_W-1:0] ll_acc_q;
  reg [NUM_RAILS*LVR_LL_R_W-1:0] ll_r_q;

  generate
    for (rail = 0; rail < NUM_RAILS; rail = rail + 1) begin : g_rail
      reg ll_run_q;
      reg ll_update_q;
      reg [LVR_LL_FILT_W-1:0] ll_filt_q;

      wire ll_hit = comp_valid && (comp_rail == rail);
      wire ll_load_here = ll_load || (ll_hit && comp_commit);

      // Committed fields and the run bit of the latest record
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ll_run_q <= 1'b0;
          ll_filt_q <= {LVR_LL_FILT_W{1'b0}};
          ll_r_q[rail*LVR_LL_R_W+:LVR_LL_R_W] <= {LVR_LL_R_W{1'b0}};
        end else begin
          if (ll_hit) ll_run_q <= comp_run;
          if (ll_load_here) begin
            ll_filt_q <= ll_bus_filt[rail*LVR_LL_FILT_W+:LVR_LL_FILT_W];
            ll_r_q[rail*LVR_LL_R_W+:LVR_LL_R_W] <= ll_bus_r[rail*LVR_LL_R_W+:LVR_LL_R_W];
          end
        end
      end

      // The total shows its new value the cycle after the pulse
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) ll_update_q <= 1'b0;
        else ll_update_q <= isn_total_valid[rail];
      end

      // Filter step, shared with the phase manager's filter
      wire [ACC_W-1:0] ll_next;

      lvr_filt_step #(
          .IN_W   (LVR_ITOT_W),
          .FRAC   (FRAC),
          .ACC_W  (ACC_W),
          .SHIFT_W(LVR_LL_FILT_W)
      ) u_filt (
          .filt_old  (ll_acc_q[rail*ACC_W+:ACC_W]),
          .filt_total(isn_total[rail*LVR_ITOT_W+:LVR_ITOT_W]),
          .filt_shift(ll_filt_q),
          .filt_new  (ll_next)
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ll_acc_q[rail*ACC_W+:ACC_W] <= {ACC_W{1'b0}};
        end else if (!ll_run_q) begin
          ll_acc_q[rail*ACC_W+:ACC_W] <= {ACC_W{1'b0}};
        end else if (ll_update_q) begin
          ll_acc_q[rail*ACC_W+:ACC_W] <= ll_next;
        end
      end
    end
  endgenerate

  // Multiplier sequence: load in step 0, one bit of R_LL per step from the
  // top, then round, limit and write in the last step
  reg [LVR_RAIL_CH_W-1:0] ll_mul_rail_q;
  reg [STEP_CNT_W-1:0] ll_mul_step_q;
  reg signed [LVR_ITOT_W-1:0] ll_mul_i_q;
  reg [LVR_LL_R_W-1:0] ll_mul_r_q;
  reg signed [PROD_W-1:0] ll_mul_p_q;

  reg [ACC_W-1:0] ll_snap_acc;
  reg [LVR_LL_R_W-1:0] ll_snap_r;

  always @(*) begin : read_snapshot
    integer r;
    ll_snap_acc = {ACC_W{1'b0}};
    ll_snap_r   = {LVR_LL_R_W{1'b0}};
    for (r = 0; r < NUM_RAILS; r = r + 1) begin
      if (ll_mul_rail_q == r[LVR_RAIL_CH_W-1:0]) begin
        ll_snap_acc = ll_acc_q[r*ACC_W+:ACC_W];
        ll_snap_r   = ll_r_q[r*LVR_LL_R_W+:LVR_LL_R_W];
      end
    end
  end

  // Round the filter to whole current LSBs. The filter settles on the total
  // exactly from above but up to 2^FILT - 1 below it from below, so a floor
  // here would leave a one-LSB offset.
  wire [ACC_W-1:0] ll_snap_round = ll_snap_acc + ACC_HALF;
  wire signed [LVR_ITOT_W-1:0] ll_snap_i = ll_snap_round[ACC_W-1:FRAC];
  wire [FRAC-1:0] ll_unused_snap = ll_snap_round[FRAC-1:0];

  wire ll_mul_load = ll_mul_step_q == {STEP_CNT_W{1'b0}};
  wire ll_mul_last = ll_mul_step_q == STEP_LAST;
  wire signed [PROD_W-1:0] ll_mul_addend = ll_mul_r_q[LVR_LL_R_W-1] ?
      {{(PROD_W - LVR_ITOT_W) {ll_mul_i_q[LVR_ITOT_W-1]}}, ll_mul_i_q} : {PROD_W{1'b0}};
  wire signed [PROD_W-1:0] ll_mul_next = (ll_mul_p_q <<< 1) + ll_mul_addend;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ll_mul_rail_q <= {LVR_RAIL_CH_W{1'b0}};
      ll_mul_step_q <= {STEP_CNT_W{1'b0}};
      ll_mul_i_q    <= {LVR_ITOT_W{1'b0}};
      ll_mul_r_q    <= {LVR_LL_R_W{1'b0}};
      ll_mul_p_q    <= {PROD_W{1'b0}};
    end else if (ll_mul_load) begin
      ll_mul_step_q <= ll_mul_step_q + 1'b1;
      ll_mul_i_q    <= ll_snap_i;
      ll_mul_r_q    <= ll_snap_r;
      ll_mul_p_q    <= {PROD_W{1'b0}};
    end else if (ll_mul_last) begin
      ll_mul_step_q <= {STEP_CNT_W{1'b0}};
      ll_mul_rail_q <= (ll_mul_rail_q == LAST_RAIL) ? {LVR_RAIL_CH_W{1'b0}} : ll_mul_rail_q + 1'b1;
    end else begin
      ll_mul_step_q <= ll_mul_step_q + 1'b1;
      ll_mul_r_q    <= ll_mul_r_q << 1;
      ll_mul_p_q    <= ll_mul_next;
    end
  end

  // (p + 2^15) >>> 16, limited to 0 and the largest 18-bit signed value
  wire signed [ROUND_W-1:0] ll_round = $signed(
      {ll_mul_p_q[PROD_W-1], ll_mul_p_q}
  ) + $signed(
      ROUND_HALF
  );
  wire signed [DROOP_RAW_W-1:0] ll_droop_raw = ll_round[ROUND_W-1:FRAC];
  wire [FRAC-1:0] ll_unused_round = ll_round[FRAC-1:0];
  wire ll_droop_neg = ll_droop_raw[DROOP_RAW_W-1];
  wire ll_droop_high = !ll_droop_neg && (|ll_droop_raw[DROOP_RAW_W-2:LVR_DACX_W-1]);

  generate
    for (rail = 0; rail < NUM_RAILS; rail = rail + 1) begin : g_droop
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ff_droop[rail*LVR_DACX_W+:LVR_DACX_W] <= {LVR_DACX_W{1'b0}};
        end else if (ll_mul_last && (ll_mul_rail_q == rail)) begin
          if (ll_droop_neg) ff_droop[rail*LVR_DACX_W+:LVR_DACX_W] <= {LVR_DACX_W{1'b0}};
          else if (ll_droop_high) ff_droop[rail*LVR_DACX_W+:LVR_DACX_W] <= DROOP_MAX;
          else ff_droop[rail*LVR_DACX_W+:LVR_DACX_W] <= ll_droop_raw[LVR_DACX_W-1:0];
        end
      end
    end
  endgenerate

endmodule

`default_nettype wire
