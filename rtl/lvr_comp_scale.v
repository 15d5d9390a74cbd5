`default_nettype none

// Gain scheduling for one rail. A change of the active phase count or a new
// swap request starts a run of six products on a small multiplier (Kp, Ki,
// Kd of bank 0, then of bank 1), and all six scaled gains are loaded at once
// nine cycles after the change. A further change during a run restarts it.
module lvr_comp_scale #(
    parameter integer NUM_PHASES = 6
) (
    clk,
    rst_n,
    scl_gain_raw,
    scl_gs,
    scl_count,
    scl_swap_pending,
    scl_swap_taken,
    scl_gain,
    scl_swap_ready,
    scl_swap_ready_nxt
);

  // The shared include file defines more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "lvr_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NUM_BANKS = 2;
  localparam integer GAINS = 3;
  localparam integer SET_W = GAINS * LVR_COEF_W;
  localparam integer JOBS = NUM_BANKS * GAINS;
  localparam integer STEP_W = 3;
  localparam integer STEP_LAST_INT = JOBS - 1;
  localparam [STEP_W-1:0] STEP_LAST = STEP_LAST_INT[STEP_W-1:0];
  localparam [STEP_W-1:0] STEP_BANK1 = GAINS[STEP_W-1:0];
  localparam integer GS_HALF_W = LVR_GS_W / 2;
  localparam integer PP_W = LVR_COEF_W + GS_HALF_W + 1;
  localparam integer SUM_W = LVR_COEF_W + LVR_GS_W;
  localparam integer RND_W = SUM_W - LVR_GS_FRAC;
  localparam [SUM_W-1:0] ROUND_HALF = 1 << (LVR_GS_FRAC - 1);
  localparam integer GS_TABLE_W = NUM_PHASES * LVR_GS_W;
  localparam integer COUNT_TOP_INT = NUM_PHASES - 1;
  localparam [LVR_CNT_W-1:0] COUNT_TOP = COUNT_TOP_INT[LVR_CNT_W-1:0];
  localparam [LVR_COEF_W-1:0] GAIN_MAX = {1'b0, {(LVR_COEF_W - 1) {1'b1}}};
  localparam [LVR_COEF_W-1:0] GAIN_MIN = {1'b1, {(LVR_COEF_W - 1) {1'b0}}};
  localparam integer RND_TOP = LVR_COEF_W - 1;

  input wire clk;
  input wire rst_n;
  // Kp, Ki, Kd of bank 0, then bank 1, from bit 0 up
  input wire [NUM_BANKS*SET_W-1:0] scl_gain_raw;
  input wire [NUM_BANKS*GS_TABLE_W-1:0] scl_gs;
  input wire [LVR_CNT_W-1:0] scl_count;
  input wire scl_swap_pending;
  input wire scl_swap_taken;
  output reg [NUM_BANKS*SET_W-1:0] scl_gain;
  output reg scl_swap_ready;
  output reg scl_swap_ready_nxt;

  reg                                   scl_init;
  reg         [          LVR_CNT_W-1:0] scl_count_q;
  reg                                   scl_pending_q;
  reg         [           LVR_GS_W-1:0] scl_gs0;
  reg         [           LVR_GS_W-1:0] scl_gs1;
  reg                                   scl_busy;
  reg         [             STEP_W-1:0] scl_step;
  reg                                   scl_valid_s1;
  reg         [             STEP_W-1:0] scl_step_s1;
  reg signed  [               PP_W-1:0] scl_pp_hi_s1;
  reg signed  [               PP_W-1:0] scl_pp_lo_s1;
  reg                                   scl_valid_s2;
  reg         [             STEP_W-1:0] scl_step_s2;
  reg signed  [              SUM_W-1:0] scl_sum_s2;
  reg         [(JOBS-1)*LVR_COEF_W-1:0] scl_part;

  wire                                  scl_trigger;
  reg         [          LVR_CNT_W-1:0] scl_index;
  reg signed  [         LVR_COEF_W-1:0] scl_k;
  reg         [           LVR_GS_W-1:0] scl_gs_sel;
  wire signed [               PP_W-1:0] scl_pp_hi;
  wire signed [               PP_W-1:0] scl_pp_lo;
  wire signed [              SUM_W-1:0] scl_sum;
  wire signed [              SUM_W-1:0] scl_rnd_full;
  wire signed [              RND_W-1:0] scl_rnd;
  reg signed  [         LVR_COEF_W-1:0] scl_result;
  wire                                  scl_load;
  wire        [        LVR_GS_FRAC-1:0] unused_rnd_low;

  // Start on reset, a new count or a new swap request
  assign scl_trigger = scl_init || (scl_count != scl_count_q) || (scl_swap_pending && !scl_pending_q);

  // Table entry k = max(n, 1) - 1, held inside the table
  always @(*) begin
    if (scl_count == {LVR_CNT_W{1'b0}}) scl_index = {LVR_CNT_W{1'b0}};
    else if (scl_count > COUNT_TOP) scl_index = COUNT_TOP;
    else scl_index = scl_count - 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scl_init <= 1'b1;
      scl_count_q <= {LVR_CNT_W{1'b0}};
      scl_pending_q <= 1'b0;
      scl_gs0 <= {LVR_GS_W{1'b0}};
      scl_gs1 <= {LVR_GS_W{1'b0}};
      scl_busy <= 1'b0;
      scl_step <= {STEP_W{1'b0}};
    end else begin
      scl_init <= 1'b0;
      scl_count_q <= scl_count;
      scl_pending_q <= scl_swap_pending;
      if (scl_trigger) begin
        scl_gs0  <= scl_gs[scl_index*LVR_GS_W+:LVR_GS_W];
        scl_gs1  <= scl_gs[GS_TABLE_W+scl_index*LVR_GS_W+:LVR_GS_W];
        scl_busy <= 1'b1;
        scl_step <= {STEP_W{1'b0}};
      end else if (scl_busy) begin
        if (scl_step == STEP_LAST) scl_busy <= 1'b0;
        else scl_step <= scl_step + 1'b1;
      end
    end
  end

  // Operand select
  always @(*) begin
    scl_k = $signed(scl_gain_raw[scl_step*LVR_COEF_W+:LVR_COEF_W]);
    scl_gs_sel = (scl_step >= STEP_BANK1) ? scl_gs1 : scl_gs0;
  end

  // Two partial products over the halves of the table entry
  assign scl_pp_hi = scl_k * $signed({1'b0, scl_gs_sel[LVR_GS_W-1:GS_HALF_W]});
  assign scl_pp_lo = scl_k * $signed({1'b0, scl_gs_sel[GS_HALF_W-1:0]});
  assign scl_sum = ($signed(
      {{(SUM_W - PP_W) {scl_pp_hi_s1[PP_W-1]}}, scl_pp_hi_s1}
  ) <<< GS_HALF_W) + $signed(
      {{(SUM_W - PP_W) {scl_pp_lo_s1[PP_W-1]}}, scl_pp_lo_s1}
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scl_valid_s1 <= 1'b0;
      scl_step_s1  <= {STEP_W{1'b0}};
      scl_pp_hi_s1 <= {PP_W{1'b0}};
      scl_pp_lo_s1 <= {PP_W{1'b0}};
      scl_valid_s2 <= 1'b0;
      scl_step_s2  <= {STEP_W{1'b0}};
      scl_sum_s2   <= {SUM_W{1'b0}};
    end else begin
      scl_valid_s1 <= scl_busy && !scl_trigger;
      scl_step_s1  <= scl_step;
      scl_pp_hi_s1 <= scl_pp_hi;
      scl_pp_lo_s1 <= scl_pp_lo;
      scl_valid_s2 <= scl_valid_s1 && !scl_trigger;
      scl_step_s2  <= scl_step_s1;
      scl_sum_s2   <= scl_sum;
    end
  end

  // Round half up, then saturate to the coefficient width
  assign scl_rnd_full = scl_sum_s2 + ROUND_HALF;
  assign scl_rnd = scl_rnd_full[SUM_W-1:LVR_GS_FRAC];
  assign unused_rnd_low = scl_rnd_full[LVR_GS_FRAC-1:0];

  always @(*) begin
    if ((|scl_rnd[RND_W-1:RND_TOP]) && !(&scl_rnd[RND_W-1:RND_TOP])) begin
      scl_result = scl_rnd[RND_W-1] ? GAIN_MIN : GAIN_MAX;
    end else scl_result = scl_rnd[LVR_COEF_W-1:0];
  end

  // A change in the last cycle of a run abandons it too
  assign scl_load = scl_valid_s2 && (scl_step_s2 == STEP_LAST) && !scl_trigger;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scl_part <= {(JOBS - 1) * LVR_COEF_W{1'b0}};
      scl_gain <= {NUM_BANKS * SET_W{1'b0}};
      scl_swap_ready <= 1'b0;
    end else begin
      if (scl_valid_s2 && (scl_step_s2 != STEP_LAST)) begin
        scl_part[scl_step_s2*LVR_COEF_W+:LVR_COEF_W] <= scl_result;
      end
      if (scl_load) scl_gain <= {scl_result, scl_part};
      scl_swap_ready <= scl_swap_ready_nxt;
    end
  end

  // Next ready state, also for the registered swap-taken pulse of lvr_comp
  always @(*) begin
    if (scl_trigger || scl_swap_taken || !scl_swap_pending) scl_swap_ready_nxt = 1'b0;
    else if (scl_load) scl_swap_ready_nxt = 1'b1;
    else scl_swap_ready_nxt = scl_swap_ready;
  end

endmodule

`default_nettype wire
