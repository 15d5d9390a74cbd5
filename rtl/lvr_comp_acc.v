`default_nettype none

// Compensator accumulator, rail state and output record. The five MAC
// products of a window arrive on consecutive cycles and are folded into the
// derivative state, the integrator and the output sum, which is then rounded
// and clamped. The window's context moves to the tail registers with the
// last pass, together with the integrator's start value (the preset of a
// start or a mode switch, the hand-back fill, or the rail's integrator plus
// the slew feed-forward), so the next window can start while this one
// finishes.
module lvr_comp_acc #(
    parameter integer NUM_RAILS = 1
) (
    clk,
    rst_n,
    acc_running,
    acc_last_pass,
    acc_int_stage,
    acc_out_stage,
    acc_prod,
    acc_take,
    acc_take_rail,
    acc_take_err,
    acc_eprev,
    acc_first,
    acc_dstate,
    ctx_rail,
    ctx_run,
    ctx_first,
    ctx_preset,
    ctx_switch,
    ctx_pre_start,
    ctx_pre_value,
    ctx_fill,
    ctx_fill_u,
    ctx_commit,
    ctx_swap,
    ctx_hold,
    ctx_q_pos,
    ctx_q_neg,
    ctx_capped,
    ctx_int_max,
    ctx_int_min,
    ctx_u_hi,
    ctx_u_min,
    comp_valid,
    comp_rail,
    comp_u,
    comp_commit,
    comp_swap,
    comp_run,
    comp_start,
    comp_fill,
    comp_preset,
    comp_clamp_hi,
    comp_clamp_lo
);

  // The shared include file defines more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "lvr_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer RAIL_W = LVR_RAIL_CH_W;
  localparam integer DP_W = LVR_PROD_W;
  localparam integer DSUM_W = LVR_PROD_W + 1;
  localparam integer ISUM_W = LVR_ACC_W + 1;
  localparam integer URAW_W = LVR_ACC_W - LVR_ACC_FRAC;
  localparam integer LIM_PAD_W = LVR_ACC_W - LVR_ILIM_W - LVR_ACC_FRAC;
  localparam integer U_PAD_W = URAW_W - LVR_U_W;
  localparam [LVR_ACC_W-1:0] ROUND_HALF = 1 << (LVR_ACC_FRAC - 1);
  localparam [LVR_DST_W-1:0] DST_MAX = {1'b0, {(LVR_DST_W - 1) {1'b1}}};
  localparam [LVR_DST_W-1:0] DST_MIN = {1'b1, {(LVR_DST_W - 1) {1'b0}}};
  localparam [LVR_ACC_W-1:0] ACC_MAX = {1'b0, {(LVR_ACC_W - 1) {1'b1}}};
  localparam [LVR_ACC_W-1:0] ACC_MIN = {1'b1, {(LVR_ACC_W - 1) {1'b0}}};
  localparam integer DSUM_TOP = LVR_DST_W - 1;
  localparam integer UHI_PAD_W = LVR_ILIM_W - LVR_U_W;
  localparam integer FILL_PAD_W = LVR_ACC_W - LVR_U_W - LVR_ACC_FRAC;

  input wire clk;
  input wire rst_n;
  input wire [NUM_RAILS-1:0] acc_running;
  // Boundary + 5, + 7 and + 10
  input wire acc_last_pass;
  input wire acc_int_stage;
  input wire acc_out_stage;
  input wire [LVR_PROD_W-1:0] acc_prod;
  input wire acc_take;
  input wire [RAIL_W-1:0] acc_take_rail;
  input wire [LVR_ERR_W-1:0] acc_take_err;
  output wire [NUM_RAILS*LVR_ERR_W-1:0] acc_eprev;
  output wire [NUM_RAILS-1:0] acc_first;
  output wire [NUM_RAILS*LVR_DST_W-1:0] acc_dstate;
  input wire [RAIL_W-1:0] ctx_rail;
  input wire ctx_run;
  input wire ctx_first;
  input wire ctx_preset;
  input wire ctx_switch;
  input wire [LVR_ACC_W-1:0] ctx_pre_start;
  input wire [LVR_ACC_W-1:0] ctx_pre_value;
  input wire ctx_fill;
  input wire [LVR_U_W-1:0] ctx_fill_u;
  input wire ctx_commit;
  input wire ctx_swap;
  input wire ctx_hold;
  input wire ctx_q_pos;
  input wire ctx_q_neg;
  input wire ctx_capped;
  input wire [LVR_ILIM_W-1:0] ctx_int_max;
  input wire [LVR_ILIM_W-1:0] ctx_int_min;
  input wire [LVR_U_W-1:0] ctx_u_hi;
  input wire [LVR_U_W-1:0] ctx_u_min;
  output reg comp_valid;
  output reg [RAIL_W-1:0] comp_rail;
  output reg [LVR_U_W-1:0] comp_u;
  output reg comp_commit;
  output reg comp_swap;
  output reg comp_run;
  output reg comp_start;
  output reg comp_fill;
  output reg [LVR_U_W-1:0] comp_preset;
  output reg [NUM_RAILS-1:0] comp_clamp_hi;
  output reg [NUM_RAILS-1:0] comp_clamp_lo;

  // Rail state
  reg         [NUM_RAILS*LVR_ERR_W-1:0] st_eprev;
  reg         [          NUM_RAILS-1:0] st_first;
  reg         [NUM_RAILS*LVR_DST_W-1:0] st_dstate;
  reg         [NUM_RAILS*LVR_ACC_W-1:0] st_integ;
  reg         [          NUM_RAILS-1:0] st_hi;
  reg         [          NUM_RAILS-1:0] st_lo;

  // Tail of the window context
  reg         [             RAIL_W-1:0] tail_rail;
  reg                                   tail_run;
  reg                                   tail_first;
  reg                                   tail_preset;
  reg                                   tail_switch;
  reg                                   tail_fill;
  reg         [          LVR_ACC_W-1:0] tail_i0;
  reg                                   tail_commit;
  reg                                   tail_swap;
  reg                                   tail_hold;
  reg                                   tail_q_pos;
  reg                                   tail_q_neg;
  reg                                   tail_capped;
  reg signed  [         LVR_ILIM_W-1:0] tail_int_hi;
  reg signed  [         LVR_ILIM_W-1:0] tail_int_min;
  reg         [            LVR_U_W-1:0] tail_u_hi;
  reg         [            LVR_U_W-1:0] tail_u_min;

  // Datapath
  reg signed  [               DP_W-1:0] acc_dlo_s4;
  reg signed  [               DP_W-1:0] acc_dp_s5;
  reg signed  [          LVR_DST_W-1:0] acc_dnew_s6;
  reg signed  [          LVR_DST_W-1:0] acc_dnew_s7;
  reg signed  [          LVR_ACC_W-1:0] acc_ic_s7;
  reg signed  [          LVR_ACC_W-1:0] acc_pd_s8;
  reg signed  [          LVR_ACC_W-1:0] acc_inew_s8;
  reg signed  [          LVR_ACC_W-1:0] acc_y_s9;
  reg signed  [             URAW_W-1:0] acc_uraw_s10;

  wire signed [             DSUM_W-1:0] acc_dsum;
  wire                                  acc_dsum_ovf;
  reg signed  [          LVR_DST_W-1:0] acc_dnew;
  reg         [          LVR_ACC_W-1:0] acc_i_rail;
  reg         [          LVR_ACC_W-1:0] acc_i0;
  wire signed [         LVR_ILIM_W-1:0] acc_u_hi_lim;
  wire signed [          LVR_ACC_W-1:0] acc_integ;
  wire        [          LVR_ACC_W-1:0] acc_pre_round;
  reg                                   acc_prev_hi;
  reg                                   acc_prev_lo;
  wire                                  acc_freeze;
  wire signed [             ISUM_W-1:0] acc_isum;
  reg signed  [          LVR_ACC_W-1:0] acc_ic;
  wire signed [          LVR_ACC_W-1:0] acc_int_hi;
  wire signed [          LVR_ACC_W-1:0] acc_int_lo;
  reg signed  [          LVR_ACC_W-1:0] acc_inew;
  wire signed [             ISUM_W-1:0] acc_pd_sum;
  reg signed  [          LVR_ACC_W-1:0] acc_pd;
  wire signed [             ISUM_W-1:0] acc_y_sum;
  reg signed  [          LVR_ACC_W-1:0] acc_y;
  wire signed [          LVR_ACC_W-1:0] acc_y_rnd;
  wire signed [             URAW_W-1:0] acc_u_hi;
  wire signed [             URAW_W-1:0] acc_u_min;
  wire                                  acc_clamp_hi;
  wire                                  acc_clamp_lo;
  reg         [            LVR_U_W-1:0] acc_u;
  reg         [          NUM_RAILS-1:0] tail_sel;
  reg         [          NUM_RAILS-1:0] ctx_sel;
  reg         [          NUM_RAILS-1:0] take_sel;
  wire        [       LVR_ACC_FRAC-1:0] unused_rnd_low;
  genvar g;

  assign acc_eprev  = st_eprev;
  assign acc_first  = st_first;
  assign acc_dstate = st_dstate;

  // Rail decode
  always @(*) begin : p_decode
    integer r;
    for (r = 0; r < NUM_RAILS; r = r + 1) begin
      tail_sel[r] = (tail_rail == r[RAIL_W-1:0]);
      ctx_sel[r]  = (ctx_rail == r[RAIL_W-1:0]);
      take_sel[r] = acc_take && (acc_take_rail == r[RAIL_W-1:0]);
    end
  end

  // Tail load with the last pass
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_rail <= {RAIL_W{1'b0}};
      tail_run <= 1'b0;
      tail_first <= 1'b0;
      tail_preset <= 1'b0;
      tail_switch <= 1'b0;
      tail_fill <= 1'b0;
      tail_i0 <= {LVR_ACC_W{1'b0}};
      tail_commit <= 1'b0;
      tail_swap <= 1'b0;
      tail_hold <= 1'b0;
      tail_q_pos <= 1'b0;
      tail_q_neg <= 1'b0;
      tail_capped <= 1'b0;
      tail_int_hi <= {LVR_ILIM_W{1'b0}};
      tail_int_min <= {LVR_ILIM_W{1'b0}};
      tail_u_hi <= {LVR_U_W{1'b0}};
      tail_u_min <= {LVR_U_W{1'b0}};
    end else if (acc_last_pass) begin
      tail_rail <= ctx_rail;
      tail_run <= ctx_run;
      tail_first <= ctx_first;
      tail_preset <= ctx_preset;
      tail_switch <= ctx_switch;
      tail_fill <= ctx_fill;
      tail_i0 <= acc_i0;
      tail_commit <= ctx_commit;
      tail_swap <= ctx_swap;
      tail_hold <= ctx_hold;
      tail_q_pos <= ctx_q_pos;
      tail_q_neg <= ctx_q_neg;
      tail_capped <= ctx_capped;
      tail_int_hi <= ($signed(ctx_int_max) > acc_u_hi_lim) ? acc_u_hi_lim : ctx_int_max;
      tail_int_min <= ctx_int_min;
      tail_u_hi <= ctx_u_hi;
      tail_u_min <= ctx_u_min;
    end
  end

  // Derivative state: floor(p * D / 2^17) + Kd * dlt
  assign acc_dsum = $signed(
      {acc_dp_s5[DP_W-1], acc_dp_s5}
  ) + $signed(
      {acc_prod[LVR_PROD_W-1], acc_prod}
  );

  // Saturation looks at the bits above the result, not at a compare
  assign acc_dsum_ovf = (|acc_dsum[DSUM_W-1:DSUM_TOP]) && !(&acc_dsum[DSUM_W-1:DSUM_TOP]);

  always @(*) begin
    if (acc_dsum_ovf) acc_dnew = acc_dsum[DSUM_W-1] ? DST_MIN : DST_MAX;
    else acc_dnew = acc_dsum[LVR_DST_W-1:0];
  end

  // Integrator start value, taken with the last pass. The previous window
  // of the same rail wrote its integrator at least three cycles before.
  // I + F cannot wrap: I stays within its 32-bit clamps and F within 28 bits.
  always @(*) begin : p_irail
    integer r;
    acc_i_rail = {LVR_ACC_W{1'b0}};
    for (r = 0; r < NUM_RAILS; r = r + 1) begin
      if (ctx_sel[r]) acc_i_rail = acc_i_rail | st_integ[r*LVR_ACC_W+:LVR_ACC_W];
    end
  end

  // A hand-back fill takes the place of whatever start value the sample had
  always @(*) begin
    if (ctx_fill) acc_i0 = {{FILL_PAD_W{1'b0}}, ctx_fill_u, {LVR_ACC_FRAC{1'b0}}};
    else if (ctx_preset) acc_i0 = ctx_pre_start;
    else acc_i0 = acc_i_rail + ctx_pre_value;
  end

  // Integrator ceiling: the lower of INT_MAX and the output's upper clamp
  assign acc_u_hi_lim = $signed({{UHI_PAD_W{1'b0}}, ctx_u_hi});

  // Integrator with conditional integration. A preset clears the clamp
  // flags, and the first sample after a start always presets, so no cleared
  // state needs reading here. A pulse cut by the cycle-by-cycle cap stops
  // integration upward, as a clamp of u at its ceiling does.
  assign acc_integ = tail_i0;

  always @(*) begin : p_integ
    integer r;
    acc_prev_hi = 1'b0;
    acc_prev_lo = 1'b0;
    for (r = 0; r < NUM_RAILS; r = r + 1) begin
      if (tail_sel[r] && !tail_preset && !tail_fill) begin
        acc_prev_hi = acc_prev_hi | st_hi[r];
        acc_prev_lo = acc_prev_lo | st_lo[r];
      end
    end
  end

  assign acc_freeze = tail_hold || ((acc_prev_hi || tail_capped) && tail_q_pos) || (acc_prev_lo && tail_q_neg);
  assign acc_isum = $signed(
      {acc_integ[LVR_ACC_W-1], acc_integ}
  ) + $signed(
      {{(ISUM_W - LVR_PROD_W) {acc_prod[LVR_PROD_W-1]}}, acc_prod}
  );

  always @(*) begin
    if (acc_freeze) acc_ic = acc_integ;
    else if (acc_isum[ISUM_W-1] != acc_isum[ISUM_W-2])
      acc_ic = acc_isum[ISUM_W-1] ? ACC_MIN : ACC_MAX;
    else acc_ic = acc_isum[LVR_ACC_W-1:0];
  end

  // Integrator limits in accumulator units
  assign acc_int_hi = {{LIM_PAD_W{tail_int_hi[LVR_ILIM_W-1]}}, tail_int_hi, {LVR_ACC_FRAC{1'b0}}};
  assign acc_int_lo = {{LIM_PAD_W{tail_int_min[LVR_ILIM_W-1]}}, tail_int_min, {LVR_ACC_FRAC{1'b0}}};

  // Crossed limits give the upper one, as min(max(I, lo), hi) does
  always @(*) begin
    if ((acc_ic_s7 > acc_int_hi) || (acc_int_lo > acc_int_hi)) acc_inew = acc_int_hi;
    else if (acc_ic_s7 < acc_int_lo) acc_inew = acc_int_lo;
    else acc_inew = acc_ic_s7;
  end

  // Output sum
  assign acc_pd_sum = $signed(
      {{(ISUM_W - LVR_PROD_W) {acc_prod[LVR_PROD_W-1]}}, acc_prod}
  ) + $signed(
      {{(ISUM_W - LVR_DST_W) {acc_dnew_s7[LVR_DST_W-1]}}, acc_dnew_s7}
  );
  assign acc_y_sum = $signed(
      {acc_pd_s8[LVR_ACC_W-1], acc_pd_s8}
  ) + $signed(
      {acc_inew_s8[LVR_ACC_W-1], acc_inew_s8}
  );

  always @(*) begin
    if (acc_pd_sum[ISUM_W-1] != acc_pd_sum[ISUM_W-2])
      acc_pd = acc_pd_sum[ISUM_W-1] ? ACC_MIN : ACC_MAX;
    else acc_pd = acc_pd_sum[LVR_ACC_W-1:0];
    if (acc_y_sum[ISUM_W-1] != acc_y_sum[ISUM_W-2]) acc_y = acc_y_sum[ISUM_W-1] ? ACC_MIN : ACC_MAX;
    else acc_y = acc_y_sum[LVR_ACC_W-1:0];
  end

  // Round half up. PD and the clamped integrator keep Y below 2^36, so the
  // 40-bit add cannot wrap.
  assign acc_y_rnd = acc_y_s9 + $signed(ROUND_HALF);
  assign unused_rnd_low = acc_y_rnd[LVR_ACC_FRAC-1:0];

  // Output clamps
  assign acc_u_hi = $signed({{U_PAD_W{1'b0}}, tail_u_hi});
  assign acc_u_min = $signed({{U_PAD_W{1'b0}}, tail_u_min});
  assign acc_clamp_hi = acc_uraw_s10 > acc_u_hi;
  assign acc_clamp_lo = acc_uraw_s10 < acc_u_min;

  always @(*) begin
    if (acc_clamp_hi || (acc_u_min > acc_u_hi)) acc_u = tail_u_hi;
    else if (acc_clamp_lo) acc_u = tail_u_min;
    else acc_u = acc_uraw_s10[LVR_U_W-1:0];
  end

  // Pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_dlo_s4 <= {DP_W{1'b0}};
      acc_dp_s5 <= {DP_W{1'b0}};
      acc_dnew_s6 <= {LVR_DST_W{1'b0}};
      acc_dnew_s7 <= {LVR_DST_W{1'b0}};
      acc_ic_s7 <= {LVR_ACC_W{1'b0}};
      acc_pd_s8 <= {LVR_ACC_W{1'b0}};
      acc_inew_s8 <= {LVR_ACC_W{1'b0}};
      acc_y_s9 <= {LVR_ACC_W{1'b0}};
      acc_uraw_s10 <= {URAW_W{1'b0}};
    end else begin
      acc_dlo_s4 <= $signed(acc_prod) >>> LVR_DST_LO_W;
      acc_dp_s5 <= acc_prod + acc_dlo_s4;
      acc_dnew_s6 <= acc_dnew;
      acc_dnew_s7 <= acc_dnew_s6;
      acc_ic_s7 <= acc_ic;
      acc_pd_s8 <= acc_pd;
      acc_inew_s8 <= acc_inew;
      acc_y_s9 <= acc_y;
      acc_uraw_s10 <= acc_y_rnd[LVR_ACC_W-1:LVR_ACC_FRAC];
    end
  end

  // Preset command for the command filter, rounded like u. The preset is
  // below 2^28, so the sum fits.
  assign acc_pre_round = tail_i0 + ROUND_HALF;
  wire unused_pre_round = ^{acc_pre_round[LVR_ACC_W-1:LVR_ACC_FRAC+LVR_U_W], acc_pre_round[LVR_ACC_FRAC-1:0]};

  // Output record
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comp_valid <= 1'b0;
      comp_rail <= {RAIL_W{1'b0}};
      comp_u <= {LVR_U_W{1'b0}};
      comp_commit <= 1'b0;
      comp_swap <= 1'b0;
      comp_run <= 1'b0;
      comp_start <= 1'b0;
      comp_fill <= 1'b0;
      comp_preset <= {LVR_U_W{1'b0}};
    end else begin
      comp_valid <= acc_out_stage;
      if (acc_out_stage) begin
        comp_rail <= tail_rail;
        comp_u <= tail_run ? acc_u : {LVR_U_W{1'b0}};
        comp_commit <= tail_commit;
        comp_swap <= tail_swap;
        comp_run <= tail_run;
        comp_start <= tail_run && tail_first;
        comp_fill <= tail_run && tail_switch;
        comp_preset <= (tail_run && (tail_first || tail_switch)) ?
            acc_pre_round[LVR_ACC_FRAC+:LVR_U_W] : {LVR_U_W{1'b0}};
      end
    end
  end

  // Rail state. A stopped rail only sets its first flag, and the first
  // sample after a start reads a zero derivative state and the preset. Windows already in flight still
  // write back, so their own records match the state they started from.
  generate
    for (g = 0; g < NUM_RAILS; g = g + 1) begin : g_rail
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          st_eprev[g*LVR_ERR_W+:LVR_ERR_W] <= {LVR_ERR_W{1'b0}};
          st_first[g] <= 1'b1;
        end else if (!acc_running[g]) begin
          st_first[g] <= 1'b1;
        end else if (take_sel[g]) begin
          st_eprev[g*LVR_ERR_W+:LVR_ERR_W] <= acc_take_err;
          st_first[g] <= 1'b0;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          st_dstate[g*LVR_DST_W+:LVR_DST_W] <= {LVR_DST_W{1'b0}};
          st_integ[g*LVR_ACC_W+:LVR_ACC_W] <= {LVR_ACC_W{1'b0}};
          st_hi[g] <= 1'b0;
          st_lo[g] <= 1'b0;
        end else begin
          if (acc_last_pass && ctx_run && ctx_sel[g]) begin
            st_dstate[g*LVR_DST_W+:LVR_DST_W] <= acc_dnew;
          end
          if (acc_int_stage && tail_run && tail_sel[g]) begin
            st_integ[g*LVR_ACC_W+:LVR_ACC_W] <= acc_inew;
          end
          if (acc_out_stage && tail_run && tail_sel[g]) begin
            st_hi[g] <= acc_clamp_hi;
            st_lo[g] <= acc_clamp_lo;
          end
        end
      end

      // Clamp flags of the rail's latest record
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          comp_clamp_hi[g] <= 1'b0;
          comp_clamp_lo[g] <= 1'b0;
        end else if (acc_out_stage && tail_sel[g]) begin
          comp_clamp_hi[g] <= tail_run && acc_clamp_hi;
          comp_clamp_lo[g] <= tail_run && acc_clamp_lo;
        end
      end
    end
  endgenerate

endmodule

`default_nettype wire
