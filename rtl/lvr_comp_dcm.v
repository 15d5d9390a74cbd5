`default_nettype none

// Light-load detection and the discontinuous-conduction command of every
// rail. Each rail filters its total current once per sample boundary, fast
// upward and slowly downward. One
// bit-serial engine visits the rails in turn: it compares the per-phase
// current with half the ripple of the rail's last on-time, then finds the
// on-time that a buck in discontinuous conduction needs for that current,
// t^2 = N / D, and the command u that lvr_ff turns into that on-time. A
// second pass of the same datapath finds the command for the rail's load
// estimate, which the compensator presets at the end of a ramp. Every step
// is a shift-add, a restoring divide or a square-root digit, so no stage
// holds more than one add of at most 41 bits.
module lvr_comp_dcm #(
    parameter integer NUM_RAILS  = 1,
    parameter integer NUM_PHASES = 6
) (
    clk,
    rst_n,
    dcm_boundary,
    dcm_ramp_end,
    isn_est_total,
    load_est,
    load_valid,
    phm_count,
    ff_vin,
    ff_scale,
    ff_period,
    ff_valid,
    ff_rail,
    ff_ton,
    ff_commit,
    ff_run,
    ref_dac,
    reg_cfg_isn,
    reg_cfg_pwm,
    reg_cfg_nlt,
    reg_ph_ind,
    reg_phase_map,
    dcm_light,
    dcm_u,
    dcm_load_u,
    dcm_drop_u
);

  // The shared includes carry constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "lvr_params.vh"
  `include "lvr_cfg.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer R = NUM_RAILS;
  localparam integer N = NUM_PHASES;
  localparam integer RAIL_W = LVR_RAIL_CH_W;
  localparam integer GUARD_TO_TON = 4;

  // Current filter: 16 integer bits of total current and 8 fraction bits
  localparam integer I16_W = 16;
  localparam integer FILT_FRAC = 8;
  localparam integer FILT_W = I16_W + FILT_FRAC;
  localparam integer FILT_SHIFT_UP = 2;
  localparam integer FILT_SHIFT_DOWN = 6;
  localparam integer FDIFF_W = FILT_W + 1;
  localparam [I16_W-1:0] I16_MAX = {I16_W{1'b1}};

  // Path drop: L x RPATH x RECIP[n] / 2^32 in u LSB
  localparam integer RECIP_W = 17;
  localparam integer RC_SPLIT = 9;
  localparam integer RPP_LO_W = LVR_RPATH_W + RC_SPLIT;
  localparam integer RPP_HI_W = LVR_RPATH_W + RECIP_W - RC_SPLIT;
  localparam integer RR_W = 32;
  localparam integer RR_HALF = RR_W / 2;
  localparam integer LPP_W = I16_W + RR_HALF;
  localparam integer DROP_W = LPP_W + 1 - RR_HALF;
  localparam [LPP_W:0] DROP_ROUND = 1 << (RR_W - 1);
  localparam [LVR_CNT_W-1:0] CNT_ONE = 1;

  // Load estimate average: 8 fraction bits, 128 samples
  localparam integer LOAD_W = LVR_ITOT_W + FILT_FRAC;
  localparam integer LOAD_SHIFT = 7;
  localparam integer EST_SHIFT = 4;

  // Operand widths
  localparam integer VIN20_W = LVR_VIN_W + 5;
  localparam integer A2_W = VIN20_W + 1;
  localparam integer DV_W = LVR_DAC_W + 1;
  localparam integer LI_W = LVR_IND_W + I16_W;
  localparam integer NA_W = LVR_CNT_W + VIN20_W;
  localparam integer PD_W = LVR_PER_W + DV_W;
  localparam integer W_W = LI_W + 5;
  localparam integer NA_ENTER_W = NA_W + 1;
  localparam integer NA_LEAVE_W = NA_W + 4;
  localparam integer ENTER_W = NA_ENTER_W + LVR_TON_W;
  localparam integer LEAVE_W = NA_LEAVE_W + LVR_TON_W;

  // Shift-add multiplier: X up to 31 bits, Y up to 25 bits
  localparam integer MX_W = W_W;
  localparam integer MY_W = PD_W;
  localparam integer MP_W = MX_W + MY_W;
  localparam integer MHI_W = MX_W + 1;

  // Compares of 4W with 2H and of 16W with 13H, in two 24-bit halves
  localparam integer CMP_W = 48;
  localparam integer CMP_HALF = CMP_W / 2;
  localparam integer W4_SHIFT = 10;
  localparam integer W16_SHIFT = 12;

  // t^2 = (25 l i P (Vout + VF)) * 2^17 / (n (20 v + VF) (20 v - Vout))
  localparam integer Z_W = 40;
  localparam integer D_W = NA_W + VIN20_W;
  localparam integer NUM_W = W_W + PD_W;
  localparam integer NUM_SHIFT = 17;
  localparam integer DIV1_TOP = Z_W - NUM_SHIFT;
  localparam integer T_W = Z_W / 2;
  localparam integer REM2_W = LVR_SCALE_W + 1;
  localparam [LVR_U_W-1:0] U_MAX = {LVR_U_W{1'b1}};
  localparam [Z_W-1:0] Z_MAX = {Z_W{1'b1}};

  localparam integer CNT_W = 6;
  localparam integer MUL_LAST_INT = MY_W - 1;
  localparam integer DIV1_LAST_INT = Z_W - 1;
  localparam integer SQRT_LAST_INT = T_W - 1;
  localparam integer DIV2_LAST_INT = LVR_U_W - 1;
  localparam [CNT_W-1:0] MUL_LAST = MUL_LAST_INT[CNT_W-1:0];
  localparam [CNT_W-1:0] DIV1_LAST = DIV1_LAST_INT[CNT_W-1:0];
  localparam [CNT_W-1:0] SQRT_LAST = SQRT_LAST_INT[CNT_W-1:0];
  localparam [CNT_W-1:0] DIV2_LAST = DIV2_LAST_INT[CNT_W-1:0];
  localparam integer LAST_RAIL_INT = R - 1;
  localparam [RAIL_W-1:0] LAST_RAIL = LAST_RAIL_INT[RAIL_W-1:0];

  // Engine states
  localparam integer ST_W = 4;
  localparam [ST_W-1:0] ST_LOAD = 4'd0;
  localparam [ST_W-1:0] ST_PRODUCTS = 4'd1;
  localparam [ST_W-1:0] ST_SCALE = 4'd2;
  localparam [ST_W-1:0] ST_MUL = 4'd3;
  localparam [ST_W-1:0] ST_COMPARE = 4'd4;
  localparam [ST_W-1:0] ST_DECIDE = 4'd5;
  localparam [ST_W-1:0] ST_DIV1_START = 4'd6;
  localparam [ST_W-1:0] ST_DIV1 = 4'd7;
  localparam [ST_W-1:0] ST_SQRT = 4'd8;
  localparam [ST_W-1:0] ST_DIV2_START = 4'd9;
  localparam [ST_W-1:0] ST_DIV2 = 4'd10;
  localparam [ST_W-1:0] ST_STORE = 4'd11;
  localparam [ST_W-1:0] ST_NUM_START = 4'd12;

  // Multiplier jobs in order
  localparam integer JOB_W = 2;
  localparam [JOB_W-1:0] JOB_ENTER = 2'd0;
  localparam [JOB_W-1:0] JOB_LEAVE = 2'd1;
  localparam [JOB_W-1:0] JOB_NUM = 2'd2;
  localparam [JOB_W-1:0] JOB_DEN = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire [R-1:0] dcm_boundary;
  input wire [R-1:0] dcm_ramp_end;
  input wire [R*LVR_ITOT_W-1:0] isn_est_total;
  input wire [R*LVR_ITOT_W-1:0] load_est;
  input wire [R-1:0] load_valid;
  input wire [R*LVR_CNT_W-1:0] phm_count;
  input wire [R*LVR_VIN_W-1:0] ff_vin;
  input wire [R*LVR_SCALE_W-1:0] ff_scale;
  input wire [R*LVR_PER_W-1:0] ff_period;
  input wire ff_valid;
  input wire [RAIL_W-1:0] ff_rail;
  input wire [LVR_TON_W-1:0] ff_ton;
  input wire ff_commit;
  input wire ff_run;
  input wire [R*LVR_DAC_W-1:0] ref_dac;
  input wire [R*LVR_CISN_W-1:0] reg_cfg_isn;
  input wire [R*LVR_CPWM_W-1:0] reg_cfg_pwm;
  input wire [R*LVR_CNLT_W-1:0] reg_cfg_nlt;
  input wire [N*LVR_IND_W-1:0] reg_ph_ind;
  input wire [N-1:0] reg_phase_map;
  output reg [R-1:0] dcm_light;
  output reg [R*LVR_U_W-1:0] dcm_u;
  output reg [R*LVR_U_W-1:0] dcm_load_u;
  output reg [R*LVR_U_W-1:0] dcm_drop_u;

  reg [R*FILT_W-1:0] dcm_filt;
  reg [R*LOAD_W-1:0] dcm_est_avg;
  // Only the path resistance of the transient settings is read here
  wire unused_cfg_nlt = ^reg_cfg_nlt;
  // Only MIN_ON of the PWM settings is read here
  wire unused_cfg_pwm = ^reg_cfg_pwm;

  reg [R*LOAD_W-1:0] dcm_load_filt;
  reg [R*I16_W-1:0] dcm_load;
  reg [R*LVR_TON_W-1:0] dcm_ton;
  reg [R*LVR_GUARD_W-1:0] dcm_min_on_q;
  reg [R*LVR_IND_W-1:0] dcm_rail_ind;
  genvar g;

  // Filtered total current, clamped to 0 .. 256 A
  generate
    for (g = 0; g < R; g = g + 1) begin : g_filt
      // The estimated total follows the pins, where the sampled total keeps
      // the last sample of a phase that skips (the charging current of a
      // ramp, after the ramp has ended). In diode emulation it is a sum of
      // current triangles, so a short signed average comes first.
      wire signed [LOAD_W-1:0] est_in = {
        isn_est_total[g*LVR_ITOT_W+:LVR_ITOT_W], {FILT_FRAC{1'b0}}
      };
      wire signed [LOAD_W-1:0] est_now = dcm_est_avg[g*LOAD_W+:LOAD_W];
      wire signed [LOAD_W:0] est_diff = {est_in[LOAD_W-1], est_in} - {est_now[LOAD_W-1], est_now};
      wire signed [LOAD_W:0] est_step = est_diff >>> EST_SHIFT;
      wire unused_est_top = est_step[LOAD_W];
      wire [FILT_FRAC-1:0] unused_est_frac = est_now[FILT_FRAC-1:0];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) dcm_est_avg[g*LOAD_W+:LOAD_W] <= {LOAD_W{1'b0}};
        else if (dcm_boundary[g]) dcm_est_avg[g*LOAD_W+:LOAD_W] <= est_now + est_step[LOAD_W-1:0];
      end

      wire signed [LVR_ITOT_W-1:0] total = est_now[LOAD_W-1:FILT_FRAC];
      wire [I16_W-1:0] total_clamped = total[LVR_ITOT_W-1] ? {I16_W{1'b0}} :
          (|total[LVR_ITOT_W-2:I16_W]) ? I16_MAX : total[I16_W-1:0];
      wire [FILT_W-1:0] filt_now = dcm_filt[g*FILT_W+:FILT_W];
      wire signed [FDIFF_W-1:0] filt_diff = $signed(
          {1'b0, total_clamped, {FILT_FRAC{1'b0}}}
      ) - $signed(
          {1'b0, filt_now}
      );
      // A rising current is followed within a few samples, so a rail that
      // takes load leaves discontinuous mode before its gains can ring, and
      // a falling one only after 64 samples.
      wire signed [FDIFF_W-1:0] filt_step = filt_diff[FDIFF_W-1] ? (filt_diff >>> FILT_SHIFT_DOWN) :
          (filt_diff >>> FILT_SHIFT_UP);

      // The sum stays within 0 .. 2^24 - 1, so the step's sign bit drops out
      wire unused_step_sign = filt_step[FDIFF_W-1];

      // At the end of a ramp the total still carries the ramp's charging
      // current, so the filter restarts from the load estimate
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) dcm_filt[g*FILT_W+:FILT_W] <= {FILT_W{1'b0}};
        else if (dcm_ramp_end[g])
          dcm_filt[g*FILT_W+:FILT_W] <= {dcm_load[g*I16_W+:I16_W], {FILT_FRAC{1'b0}}};
        else if (dcm_boundary[g]) dcm_filt[g*FILT_W+:FILT_W] <= filt_now + filt_step[FILT_W-1:0];
      end

      // Averaged load estimate. In diode emulation the estimate of one
      // sample is the instantaneous sum of a few current triangles, several
      // amperes either side of the load, so we average it with its sign
      // before the clamp.
      wire signed [LOAD_W-1:0] load_in = {load_est[g*LVR_ITOT_W+:LVR_ITOT_W], {FILT_FRAC{1'b0}}};
      wire signed [LOAD_W-1:0] load_now = dcm_load_filt[g*LOAD_W+:LOAD_W];
      wire signed [LOAD_W:0] load_diff = {load_in[LOAD_W-1], load_in} - {load_now[LOAD_W-1], load_now};
      wire signed [LOAD_W:0] load_step = load_diff >>> LOAD_SHIFT;

      // The step keeps the sum between the old value and the input
      wire unused_load_top = load_step[LOAD_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) dcm_load_filt[g*LOAD_W+:LOAD_W] <= {LOAD_W{1'b0}};
        else if (load_valid[g]) dcm_load_filt[g*LOAD_W+:LOAD_W] <= load_now + load_step[LOAD_W-1:0];
      end

      wire signed [LVR_ITOT_W-1:0] load = load_now[LOAD_W-1:FILT_FRAC];
      wire [FILT_FRAC-1:0] unused_load_frac = load_now[FILT_FRAC-1:0];
      wire [I16_W-1:0] load_clamped = load[LVR_ITOT_W-1] ? {I16_W{1'b0}} :
          (|load[LVR_ITOT_W-2:I16_W]) ? I16_MAX : load[I16_W-1:0];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) dcm_load[g*I16_W+:I16_W] <= {I16_W{1'b0}};
        else dcm_load[g*I16_W+:I16_W] <= load_clamped;
      end

      // Path drop of the averaged load, for the continuous preset. The
      // inputs move slowly, so the six stages only add latency.
      wire [LVR_CNT_W-1:0] count_in = phm_count[g*LVR_CNT_W+:LVR_CNT_W];
      wire [LVR_CNT_W-1:0] count_eff = (count_in == {LVR_CNT_W{1'b0}}) ? CNT_ONE : count_in;
      wire [  RECIP_W-1:0] recip;

      lvr_recip_tab u_recip (
          .count(count_eff),
          .recip(recip)
      );

      reg [LVR_RPATH_W-1:0] drop_rpath_s1;
      reg [RECIP_W-1:0] drop_recip_s1;
      reg [I16_W-1:0] drop_load_s1;
      reg [RPP_LO_W-1:0] drop_rpp_lo_s2;
      reg [RPP_HI_W-1:0] drop_rpp_hi_s2;
      reg [I16_W-1:0] drop_load_s2;
      reg [RR_W-1:0] drop_rr_s3;
      reg [I16_W-1:0] drop_load_s3;
      reg [LPP_W-1:0] drop_lpp_lo_s4;
      reg [LPP_W-1:0] drop_lpp_hi_s4;
      reg [LPP_W-RR_HALF:0] drop_carry_s5;
      reg [LPP_W-1:0] drop_lpp_hi_s5;

      // RPATH x RECIP is below 2^32 for every count
      wire [RR_W:0] drop_rr_sum = {drop_rpp_hi_s2, {RC_SPLIT{1'b0}}} +
          {{(RR_W + 1 - RPP_LO_W) {1'b0}}, drop_rpp_lo_s2};
      wire unused_rr_top = drop_rr_sum[RR_W];
      wire [LPP_W:0] drop_lo_round = {1'b0, drop_lpp_lo_s4} + DROP_ROUND;
      wire [RR_HALF-1:0] unused_lo_round = drop_lo_round[RR_HALF-1:0];
      wire [LPP_W:0] drop_sum = {1'b0, drop_lpp_hi_s5} + {{(RR_HALF - 1) {1'b0}}, drop_carry_s5};
      wire [RR_HALF-1:0] unused_drop_frac = drop_sum[RR_HALF-1:0];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          drop_rpath_s1 <= {LVR_RPATH_W{1'b0}};
          drop_recip_s1 <= {RECIP_W{1'b0}};
          drop_load_s1 <= {I16_W{1'b0}};
          drop_rpp_lo_s2 <= {RPP_LO_W{1'b0}};
          drop_rpp_hi_s2 <= {RPP_HI_W{1'b0}};
          drop_load_s2 <= {I16_W{1'b0}};
          drop_rr_s3 <= {RR_W{1'b0}};
          drop_load_s3 <= {I16_W{1'b0}};
          drop_lpp_lo_s4 <= {LPP_W{1'b0}};
          drop_lpp_hi_s4 <= {LPP_W{1'b0}};
          drop_carry_s5 <= {(LPP_W - RR_HALF + 1) {1'b0}};
          drop_lpp_hi_s5 <= {LPP_W{1'b0}};
          dcm_drop_u[g*LVR_U_W+:LVR_U_W] <= {LVR_U_W{1'b0}};
        end else begin
          drop_rpath_s1 <= reg_cfg_nlt[g*LVR_CNLT_W+LVR_CNLT_RPATH+:LVR_RPATH_W];
          drop_recip_s1 <= recip;
          drop_load_s1 <= dcm_load[g*I16_W+:I16_W];
          drop_rpp_lo_s2 <= drop_rpath_s1 * drop_recip_s1[RC_SPLIT-1:0];
          drop_rpp_hi_s2 <= drop_rpath_s1 * drop_recip_s1[RECIP_W-1:RC_SPLIT];
          drop_load_s2 <= drop_load_s1;
          drop_rr_s3 <= drop_rr_sum[RR_W-1:0];
          drop_load_s3 <= drop_load_s2;
          drop_lpp_lo_s4 <= drop_load_s3 * drop_rr_s3[RR_HALF-1:0];
          drop_lpp_hi_s4 <= drop_load_s3 * drop_rr_s3[RR_W-1:RR_HALF];
          drop_carry_s5 <= drop_lo_round[LPP_W:RR_HALF];
          drop_lpp_hi_s5 <= drop_lpp_hi_s4;
          dcm_drop_u[g*LVR_U_W+:LVR_U_W] <= {{(LVR_U_W - DROP_W) {1'b0}}, drop_sum[LPP_W:RR_HALF]};
        end
      end

      // On-time of the rail's last running record
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) dcm_ton[g*LVR_TON_W+:LVR_TON_W] <= {LVR_TON_W{1'b0}};
        else if (ff_valid && (ff_rail == g[RAIL_W-1:0]))
          dcm_ton[g*LVR_TON_W+:LVR_TON_W] <= ff_run ? ff_ton : {LVR_TON_W{1'b0}};
      end

      // Minimum on-time in use, taken with lvr_pwm at the commit record
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) dcm_min_on_q[g*LVR_GUARD_W+:LVR_GUARD_W] <= LVR_MIN_ON_RESET;
        else if (ff_valid && ff_commit && (ff_rail == g[RAIL_W-1:0]))
          dcm_min_on_q[g*LVR_GUARD_W+:LVR_GUARD_W] <=
              reg_cfg_pwm[g*LVR_CPWM_W+LVR_CPWM_MIN_ON+:LVR_GUARD_W];
      end

      // Inductance of the rail's lowest-numbered phase
      always @(posedge clk or negedge rst_n) begin : p_ind
        integer p;
        reg found;
        reg [LVR_IND_W-1:0] ind;
        if (!rst_n) begin
          dcm_rail_ind[g*LVR_IND_W+:LVR_IND_W] <= {LVR_IND_W{1'b0}};
        end else begin
          found = 1'b0;
          ind   = {LVR_IND_W{1'b0}};
          for (p = N - 1; p >= 0; p = p - 1) begin
            if ((R == 1) || (reg_phase_map[p] == g[0])) begin
              found = 1'b1;
              ind   = reg_ph_ind[p*LVR_IND_W+:LVR_IND_W];
            end
          end
          dcm_rail_ind[g*LVR_IND_W+:LVR_IND_W] <= found ? ind : {LVR_IND_W{1'b0}};
        end
      end
    end
  endgenerate

  // Engine state
  reg [ST_W-1:0] eng_state;
  reg [RAIL_W-1:0] eng_rail;
  reg [CNT_W-1:0] eng_count;
  reg [JOB_W-1:0] eng_job;
  reg eng_second;

  // Operands of the rail in work
  reg [VIN20_W-1:0] op_a1;
  reg [VIN20_W-1:0] op_a2;
  reg op_valid;
  reg op_skip;
  reg [DV_W-1:0] op_dv;
  reg [I16_W-1:0] op_i;
  reg [LVR_CNT_W-1:0] op_n;
  reg [LVR_IND_W-1:0] op_l;
  reg [LVR_PER_W-1:0] op_p;
  reg [LVR_TON_W-1:0] op_ton;
  reg [LVR_SCALE_W-1:0] op_s;
  reg [LI_W-1:0] op_li;
  reg [NA_W-1:0] op_na;
  reg [PD_W-1:0] op_pd;
  reg [W_W-1:0] op_w;
  reg [NA_LEAVE_W-1:0] op_na13;

  // Products
  reg [ENTER_W-1:0] res_enter;
  reg [LEAVE_W-1:0] res_leave;
  reg [NUM_W-1:0] res_num;
  reg [D_W-1:0] res_den;

  // Multiplier
  reg [MX_W-1:0] mul_x;
  reg [MY_W-1:0] mul_y;
  reg [MHI_W-1:0] mul_hi;
  reg [MY_W-1:0] mul_lo;
  wire [MHI_W-1:0] mul_sum = mul_hi + (mul_y[0] ? {1'b0, mul_x} : {MHI_W{1'b0}});
  wire [MP_W-1:0] mul_product = {mul_sum, mul_lo[MY_W-1:1]};
  wire unused_mul_lo = mul_lo[0];

  // Compare halves
  reg cmp_enter_hi_lt;
  reg cmp_enter_hi_eq;
  reg cmp_enter_lo_lt;
  reg cmp_leave_hi_gt;
  reg cmp_leave_hi_eq;
  reg cmp_leave_lo_gt;
  reg cmp_skip_hi_gt;
  reg cmp_skip_hi_eq;
  reg cmp_skip_lo_gt;
  wire [CMP_W-1:0] cmp_w4 = {{(CMP_W - W_W - W4_SHIFT) {1'b0}}, op_w, {W4_SHIFT{1'b0}}};
  wire [CMP_W-1:0] cmp_w16 = {{(CMP_W - W_W - W16_SHIFT) {1'b0}}, op_w, {W16_SHIFT{1'b0}}};
  wire [CMP_W-1:0] cmp_enter_h = {{(CMP_W - ENTER_W) {1'b0}}, res_enter};
  wire [CMP_W-1:0] cmp_leave_h = {{(CMP_W - LEAVE_W) {1'b0}}, res_leave};
  wire cmp_enter = cmp_enter_hi_lt || (cmp_enter_hi_eq && cmp_enter_lo_lt);
  wire cmp_leave = cmp_leave_hi_gt || (cmp_leave_hi_eq && cmp_leave_lo_gt);
  wire [CMP_W-1:0] cmp_skip_h = {{(CMP_W - ENTER_W - 2) {1'b0}}, res_enter, 2'b00};
  wire cmp_skip_leave = cmp_skip_hi_gt || (cmp_skip_hi_eq && cmp_skip_lo_gt);

  // Divider and square root
  reg [D_W-1:0] div_rem;
  reg [Z_W-1:0] div_bits;
  reg [Z_W-2:0] div_q;
  wire [D_W:0] div_shifted = {div_rem, div_bits[Z_W-1]};
  wire [D_W+1:0] div_diff = {1'b0, div_shifted} - {2'b00, res_den};
  wire div_fits = !div_diff[D_W+1];
  wire [NUM_W-1:0] div_top = res_num >> DIV1_TOP;

  reg [Z_W-1:0] sq_op;
  reg [Z_W-1:0] sq_res;
  reg [Z_W-1:0] sq_one;
  wire [Z_W:0] sq_diff = {1'b0, sq_op} - {1'b0, (sq_res | sq_one)};
  wire sq_fits = !sq_diff[Z_W];

  reg [REM2_W-1:0] dv2_rem;
  reg [LVR_U_W-1:0] dv2_q;
  wire [REM2_W:0] dv2_diff = {dv2_rem, 1'b0} - {2'b00, op_s};
  wire dv2_fits = !dv2_diff[REM2_W];
  wire [T_W-1:0] sq_root = sq_res[T_W-1:0];

  // Rail operands for the load state
  reg [LVR_VIN_W-1:0] sel_vin;
  reg [LVR_DAC_W-1:0] sel_dac;
  reg [LVR_VF_W-1:0] sel_vf;
  reg [LVR_PER_W-1:0] sel_p;
  reg [LVR_CNT_W-1:0] sel_n;
  reg [I16_W-1:0] sel_i;
  reg [LVR_IND_W-1:0] sel_l;
  reg [LVR_TON_W-1:0] sel_ton;
  reg [LVR_SCALE_W-1:0] sel_s;
  reg [LVR_GUARD_W-1:0] sel_cfg_min_on;
  reg [I16_W-1:0] sel_load;

  always @(*) begin : p_select
    integer r;
    sel_vin = {LVR_VIN_W{1'b0}};
    sel_dac = {LVR_DAC_W{1'b0}};
    sel_vf = {LVR_VF_W{1'b0}};
    sel_p = {LVR_PER_W{1'b0}};
    sel_n = {LVR_CNT_W{1'b0}};
    sel_i = {I16_W{1'b0}};
    sel_l = {LVR_IND_W{1'b0}};
    sel_ton = {LVR_TON_W{1'b0}};
    sel_s = {LVR_SCALE_W{1'b0}};
    sel_cfg_min_on = {LVR_GUARD_W{1'b0}};
    sel_load = {I16_W{1'b0}};
    for (r = 0; r < R; r = r + 1) begin
      if (eng_rail == r[RAIL_W-1:0]) begin
        sel_vin = ff_vin[r*LVR_VIN_W+:LVR_VIN_W];
        sel_dac = ref_dac[r*LVR_DAC_W+:LVR_DAC_W];
        sel_vf = reg_cfg_isn[r*LVR_CISN_W+LVR_CISN_VF+:LVR_VF_W];
        sel_p = ff_period[r*LVR_PER_W+:LVR_PER_W];
        sel_n = phm_count[r*LVR_CNT_W+:LVR_CNT_W];
        sel_i = dcm_filt[r*FILT_W+FILT_FRAC+:I16_W];
        sel_l = dcm_rail_ind[r*LVR_IND_W+:LVR_IND_W];
        sel_ton = dcm_ton[r*LVR_TON_W+:LVR_TON_W];
        sel_s = ff_scale[r*LVR_SCALE_W+:LVR_SCALE_W];
        sel_cfg_min_on = dcm_min_on_q[r*LVR_GUARD_W+:LVR_GUARD_W];
        sel_load = dcm_load[r*I16_W+:I16_W];
      end
    end
  end

  // P is the period that lvr_ff took with the scale S, so a command never
  // pairs one period with the scale of another. MIN_ON is the one lvr_pwm
  // runs, with its floor.
  wire [LVR_GUARD_W-1:0] sel_min_on_lim = (sel_cfg_min_on < LVR_MIN_ON_FLOOR) ? LVR_MIN_ON_FLOOR :
      sel_cfg_min_on;
  wire [LVR_TON_W-1:0] sel_min_on = {
    {(LVR_TON_W - LVR_GUARD_W - GUARD_TO_TON) {1'b0}}, sel_min_on_lim, {GUARD_TO_TON{1'b0}}
  };

  wire [VIN20_W-1:0] sel_vin20 = {sel_vin, 4'b0000} + {2'b00, sel_vin, 2'b00};
  wire [VIN20_W-1:0] sel_a1 = sel_vin20 + {{(VIN20_W - LVR_VF_W) {1'b0}}, sel_vf};
  wire signed [A2_W-1:0] sel_a2 = $signed(
      {1'b0, sel_vin20}
  ) - $signed(
      {{(A2_W - LVR_DAC_W) {1'b0}}, sel_dac}
  );
  // Below the minimum on-time the PWM delivers minimum pulses, so the
  // ripple that counts is that of a minimum pulse. No discontinuous phase
  // carries half of it on average, so while pulses skip the rail leaves the
  // mode only above the whole ripple, clear of the averaging noise of a
  // few skipping pulses.
  wire sel_skip = sel_ton < sel_min_on;
  wire [LVR_TON_W-1:0] sel_ton_eff = sel_skip ? sel_min_on : sel_ton;

  wire [DV_W-1:0] sel_dv = {1'b0, sel_dac} + {{(DV_W - LVR_VF_W) {1'b0}}, sel_vf};

  // Engine
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_state <= ST_LOAD;
      eng_rail <= {RAIL_W{1'b0}};
      eng_count <= {CNT_W{1'b0}};
      eng_job <= JOB_ENTER;
      eng_second <= 1'b0;
      op_a1 <= {VIN20_W{1'b0}};
      op_a2 <= {VIN20_W{1'b0}};
      op_valid <= 1'b0;
      op_skip <= 1'b0;
      op_dv <= {DV_W{1'b0}};
      op_i <= {I16_W{1'b0}};
      op_n <= {LVR_CNT_W{1'b0}};
      op_l <= {LVR_IND_W{1'b0}};
      op_p <= {LVR_PER_W{1'b0}};
      op_ton <= {LVR_TON_W{1'b0}};
      op_s <= {LVR_SCALE_W{1'b0}};
      op_li <= {LI_W{1'b0}};
      op_na <= {NA_W{1'b0}};
      op_pd <= {PD_W{1'b0}};
      op_w <= {W_W{1'b0}};
      op_na13 <= {NA_LEAVE_W{1'b0}};
      res_enter <= {ENTER_W{1'b0}};
      res_leave <= {LEAVE_W{1'b0}};
      res_num <= {NUM_W{1'b0}};
      res_den <= {D_W{1'b0}};
      mul_x <= {MX_W{1'b0}};
      mul_y <= {MY_W{1'b0}};
      mul_hi <= {MHI_W{1'b0}};
      mul_lo <= {MY_W{1'b0}};
      cmp_enter_hi_lt <= 1'b0;
      cmp_enter_hi_eq <= 1'b0;
      cmp_enter_lo_lt <= 1'b0;
      cmp_leave_hi_gt <= 1'b0;
      cmp_leave_hi_eq <= 1'b0;
      cmp_leave_lo_gt <= 1'b0;
      cmp_skip_hi_gt <= 1'b0;
      cmp_skip_hi_eq <= 1'b0;
      cmp_skip_lo_gt <= 1'b0;
      div_rem <= {D_W{1'b0}};
      div_bits <= {Z_W{1'b0}};
      div_q <= {(Z_W - 1) {1'b0}};
      sq_op <= {Z_W{1'b0}};
      sq_res <= {Z_W{1'b0}};
      sq_one <= {Z_W{1'b0}};
      dv2_rem <= {REM2_W{1'b0}};
      dv2_q <= {LVR_U_W{1'b0}};
      dcm_light <= {R{1'b0}};
      dcm_u <= {R * LVR_U_W{1'b0}};
      dcm_load_u <= {R * LVR_U_W{1'b0}};
    end else begin
      case (eng_state)
        ST_LOAD: begin
          op_a1 <= sel_a1;
          op_a2 <= sel_a2[VIN20_W-1:0];
          op_valid <= !sel_a2[A2_W-1] && (sel_a2 != {A2_W{1'b0}});
          op_dv <= sel_dv;
          op_i <= sel_i;
          op_n <= (sel_n == {LVR_CNT_W{1'b0}}) ? {{(LVR_CNT_W - 1) {1'b0}}, 1'b1} : sel_n;
          op_l <= sel_l;
          op_p <= sel_p;
          op_ton <= sel_ton_eff;
          op_skip <= sel_skip;
          op_s <= sel_s;
          eng_state <= ST_PRODUCTS;
        end

        ST_PRODUCTS: begin
          op_li <= op_l * op_i;
          op_na <= op_n * op_a2;
          op_pd <= op_p * op_dv;
          eng_state <= ST_SCALE;
        end

        // 25 l i and 13 n a2, then the first product, 2 n a2 t
        ST_SCALE: begin
          op_w <= {op_li, 4'b0000} + {1'b0, op_li, 3'b000} + {5'b00000, op_li};
          op_na13 <= {op_na, 3'b000} + {1'b0, op_na, 2'b00} + {3'b000, op_na};
          eng_job <= JOB_ENTER;
          eng_count <= {CNT_W{1'b0}};
          mul_hi <= {MHI_W{1'b0}};
          mul_lo <= {MY_W{1'b0}};
          mul_x <= {{(MX_W - NA_ENTER_W) {1'b0}}, op_na, 1'b0};
          mul_y <= {{(MY_W - LVR_TON_W) {1'b0}}, op_ton};
          eng_state <= eng_second ? ST_NUM_START : ST_MUL;
        end

        // The load pass needs only the numerator, and the denominator of
        // the first pass still stands
        ST_NUM_START: begin
          eng_job   <= JOB_NUM;
          mul_x     <= op_w;
          mul_y     <= op_pd;
          eng_state <= ST_MUL;
        end

        ST_MUL: begin
          mul_hi <= mul_sum >> 1;
          mul_lo <= {mul_sum[0], mul_lo[MY_W-1:1]};
          mul_y <= mul_y >> 1;
          eng_count <= eng_count + 1'b1;
          if (eng_count == MUL_LAST) begin
            eng_count <= {CNT_W{1'b0}};
            mul_hi <= {MHI_W{1'b0}};
            mul_lo <= {MY_W{1'b0}};
            case (eng_job)
              JOB_ENTER: begin
                res_enter <= mul_product[ENTER_W-1:0];
                eng_job <= JOB_LEAVE;
                mul_x <= {{(MX_W - NA_LEAVE_W) {1'b0}}, op_na13};
                mul_y <= {{(MY_W - LVR_TON_W) {1'b0}}, op_ton};
              end
              JOB_LEAVE: begin
                res_leave <= mul_product[LEAVE_W-1:0];
                eng_job <= JOB_NUM;
                mul_x <= op_w;
                mul_y <= op_pd;
              end
              JOB_NUM: begin
                res_num <= mul_product[NUM_W-1:0];
                eng_job <= JOB_DEN;
                mul_x   <= {{(MX_W - NA_W) {1'b0}}, op_na};
                mul_y   <= {{(MY_W - VIN20_W) {1'b0}}, op_a1};
                if (eng_second) eng_state <= ST_DIV1_START;
              end
              default: begin
                res_den   <= mul_product[D_W-1:0];
                eng_state <= ST_COMPARE;
              end
            endcase
          end
        end

        ST_COMPARE: begin
          cmp_enter_hi_lt <= cmp_w4[CMP_W-1:CMP_HALF] < cmp_enter_h[CMP_W-1:CMP_HALF];
          cmp_enter_hi_eq <= cmp_w4[CMP_W-1:CMP_HALF] == cmp_enter_h[CMP_W-1:CMP_HALF];
          cmp_enter_lo_lt <= cmp_w4[CMP_HALF-1:0] < cmp_enter_h[CMP_HALF-1:0];
          cmp_leave_hi_gt <= cmp_w16[CMP_W-1:CMP_HALF] > cmp_leave_h[CMP_W-1:CMP_HALF];
          cmp_leave_hi_eq <= cmp_w16[CMP_W-1:CMP_HALF] == cmp_leave_h[CMP_W-1:CMP_HALF];
          cmp_leave_lo_gt <= cmp_w16[CMP_HALF-1:0] > cmp_leave_h[CMP_HALF-1:0];
          cmp_skip_hi_gt <= cmp_w4[CMP_W-1:CMP_HALF] > cmp_skip_h[CMP_W-1:CMP_HALF];
          cmp_skip_hi_eq <= cmp_w4[CMP_W-1:CMP_HALF] == cmp_skip_h[CMP_W-1:CMP_HALF];
          cmp_skip_lo_gt <= cmp_w4[CMP_HALF-1:0] > cmp_skip_h[CMP_HALF-1:0];
          eng_state <= ST_DECIDE;
        end

        // Enter below 1/2 of half the ripple, leave above 13/16 of it. While
        // pulses skip, leave only above the whole ripple of a minimum pulse.
        ST_DECIDE: begin : p_decide
          integer r;
          for (r = 0; r < R; r = r + 1) begin
            if (eng_rail == r[RAIL_W-1:0]) begin
              if (!op_valid) dcm_light[r] <= 1'b0;
              else if ((op_i == {I16_W{1'b0}}) || cmp_enter) dcm_light[r] <= 1'b1;
              else if (op_skip ? cmp_skip_leave : cmp_leave) dcm_light[r] <= 1'b0;
            end
          end
          eng_state <= ST_DIV1_START;
        end

        // Z = N 2^17 / D, saturated to 40 bits
        ST_DIV1_START: begin
          div_rem <= div_top[D_W-1:0];
          div_bits <= {res_num[DIV1_TOP-1:0], {NUM_SHIFT{1'b0}}};
          div_q <= {(Z_W - 1) {1'b0}};
          eng_count <= {CNT_W{1'b0}};
          if (|div_top[NUM_W-1:D_W] || (div_top[D_W-1:0] >= res_den)) begin
            sq_op <= Z_MAX;
            sq_res <= {Z_W{1'b0}};
            sq_one <= {1'b1, {(Z_W - 1) {1'b0}}} >> 1;
            eng_state <= ST_SQRT;
          end else begin
            eng_state <= ST_DIV1;
          end
        end

        ST_DIV1: begin
          div_rem <= div_fits ? div_diff[D_W-1:0] : div_shifted[D_W-1:0];
          div_bits <= div_bits << 1;
          div_q <= {div_q[Z_W-3:0], div_fits};
          eng_count <= eng_count + 1'b1;
          if (eng_count == DIV1_LAST) begin
            eng_count <= {CNT_W{1'b0}};
            sq_op <= {div_q, div_fits};
            sq_res <= {Z_W{1'b0}};
            sq_one <= {1'b1, {(Z_W - 1) {1'b0}}} >> 1;
            eng_state <= ST_SQRT;
          end
        end

        // Integer square root, one digit per cycle
        ST_SQRT: begin
          if (sq_fits) begin
            sq_op  <= sq_diff[Z_W-1:0];
            sq_res <= (sq_res >> 1) | sq_one;
          end else begin
            sq_res <= sq_res >> 1;
          end
          sq_one <= sq_one >> 2;
          eng_count <= eng_count + 1'b1;
          if (eng_count == SQRT_LAST) begin
            eng_count <= {CNT_W{1'b0}};
            eng_state <= ST_DIV2_START;
          end
        end

        // u = t 2^18 / S, saturated to 18 bits
        ST_DIV2_START: begin
          dv2_rem <= {{(REM2_W - T_W) {1'b0}}, sq_root};
          dv2_q   <= {LVR_U_W{1'b0}};
          if (op_s == {LVR_SCALE_W{1'b0}}) begin
            eng_state <= ST_STORE;
          end else if ({{(REM2_W - T_W) {1'b0}}, sq_root} >= {1'b0, op_s}) begin
            dv2_q <= U_MAX;
            eng_state <= ST_STORE;
          end else begin
            eng_state <= ST_DIV2;
          end
        end

        ST_DIV2: begin
          dv2_rem <= dv2_fits ? dv2_diff[REM2_W-1:0] : {dv2_rem[REM2_W-2:0], 1'b0};
          dv2_q <= {dv2_q[LVR_U_W-2:0], dv2_fits};
          eng_count <= eng_count + 1'b1;
          if (eng_count == DIV2_LAST) begin
            eng_count <= {CNT_W{1'b0}};
            eng_state <= ST_STORE;
          end
        end

        // The first store starts the load pass of the same rail
        ST_STORE: begin : p_store
          integer r;
          for (r = 0; r < R; r = r + 1) begin
            if (eng_rail == r[RAIL_W-1:0]) begin
              if (eng_second) dcm_load_u[r*LVR_U_W+:LVR_U_W] <= op_valid ? dv2_q : {LVR_U_W{1'b0}};
              else dcm_u[r*LVR_U_W+:LVR_U_W] <= op_valid ? dv2_q : {LVR_U_W{1'b0}};
            end
          end
          if (eng_second) begin
            eng_second <= 1'b0;
            eng_rail   <= (eng_rail == LAST_RAIL) ? {RAIL_W{1'b0}} : eng_rail + 1'b1;
            eng_state  <= ST_LOAD;
          end else begin
            eng_second <= 1'b1;
            op_i       <= sel_load;
            eng_state  <= ST_PRODUCTS;
          end
        end

        default: eng_state <= ST_LOAD;
      endcase
    end
  end

endmodule

`default_nettype wire
