`default_nettype none

// Current balance. Every sample record from lvr_isn runs through one shared
// pipeline: the rail mean from the total and a reciprocal of the count, the
// phase's error against it, a proportional term and an integrator step. The
// integrator is read and written in one stage, so records of a phase can
// follow each other closely, and the trim is their clamped sum.
module lvr_bal #(
    parameter integer NUM_RAILS  = 1,
    parameter integer NUM_PHASES = 6
) (
    clk,
    rst_n,
    isn_valid,
    isn_rail,
    isn_phase,
    isn_retire,
    isn_avg,
    isn_total,
    isn_count,
    phm_active,
    phm_ramping,
    phm_respace,
    pwm_skipping,
    nlt_hold,
    prot_run,
    reg_phase_map,
    reg_cfg_bal,
    bal_trim
);

  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "lvr_params.vh"
  `include "lvr_cfg.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer R = NUM_RAILS;
  localparam integer N = NUM_PHASES;
  localparam integer RECIP_W = 17;
  localparam integer RECIP_LO_W = 9;
  localparam integer RECIP_HI_W = RECIP_W - RECIP_LO_W;
  localparam integer MLO_W = LVR_ITOT_W + RECIP_LO_W + 1;
  localparam integer MHI_W = LVR_ITOT_W + RECIP_HI_W + 1;
  localparam integer MSUM_W = LVR_ITOT_W + RECIP_W + 1;
  localparam integer MQ_W = MSUM_W - 16;
  localparam integer ERR_W = LVR_I_W + 1;
  localparam integer PROD_W = ERR_W + LVR_BAL_GAIN_W + 1;
  localparam integer KP_SHIFT = 5;
  localparam integer PTERM_W = PROD_W - KP_SHIFT;
  localparam integer INT_FRAC = 11;
  localparam integer INT_W = LVR_TRIM_W + INT_FRAC;
  localparam integer ISUM_W = PROD_W + 1;
  localparam integer ISUM_ALL_W = INT_W + 4;
  localparam integer CLO_W = ISUM_ALL_W + RECIP_LO_W + 1;
  localparam integer CHI_W = ISUM_ALL_W + RECIP_HI_W + 1;
  localparam integer CSUM_W = ISUM_ALL_W + RECIP_W + 1;
  localparam integer CQ_W = CSUM_W - 16;
  localparam integer DIFF_W = CQ_W + 1;
  localparam integer DINT_W = DIFF_W - INT_FRAC;
  localparam integer TSUM_W = PTERM_W + 1;
  localparam integer SETTLE_W = 12;
  localparam [SETTLE_W-1:0] SETTLE_LAST = 12'd4095;
  localparam [LVR_BAL_LIM_W-1:0] LIM_TOP = 12'd2047;
  localparam signed [MSUM_W-1:0] M_ROUND = 32768;
  localparam signed [CSUM_W-1:0] C_ROUND = 32768;
  localparam signed [PROD_W-1:0] P_ROUND = 16;
  localparam signed [LVR_I_W-1:0] I_MAX = 16'sh7FFF;
  localparam signed [LVR_I_W-1:0] I_MIN = -16'sh8000;

  input wire clk;
  input wire rst_n;
  input wire isn_valid;
  input wire [LVR_RAIL_CH_W-1:0] isn_rail;
  input wire [LVR_PH_CH_W-1:0] isn_phase;
  input wire isn_retire;
  input wire [LVR_I_W-1:0] isn_avg;
  input wire [R*LVR_ITOT_W-1:0] isn_total;
  input wire [R*LVR_ICNT_W-1:0] isn_count;
  input wire [N-1:0] phm_active;
  input wire [N-1:0] phm_ramping;
  input wire [R-1:0] phm_respace;
  input wire [R-1:0] pwm_skipping;
  input wire [R-1:0] nlt_hold;
  input wire [R-1:0] prot_run;
  input wire [N-1:0] reg_phase_map;
  input wire [R*LVR_CBAL_W-1:0] reg_cfg_bal;
  output reg [N*LVR_TRIM_W-1:0] bal_trim;

  // Rail of each phase
  wire [N-1:0] bal_map;

  generate
    if (R > 1) begin : g_map
      assign bal_map = reg_phase_map;
    end else begin : g_one_rail
      assign bal_map = {N{1'b0}};

      // One rail: PHASE_MAP reads as zero and is not used
      wire unused_map = ^reg_phase_map;
    end
  endgenerate

  // Freeze and clear per rail
  reg [N-1:0] bal_active_q;
  reg [N-1:0] bal_map_q;
  reg [R*SETTLE_W-1:0] bal_settle;
  wire [R-1:0] bal_frozen;
  wire [R-1:0] bal_clear_rail;
  wire bal_map_moved = bal_map != bal_map_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bal_active_q <= {N{1'b0}};
      bal_map_q <= {N{1'b0}};
    end else begin
      bal_active_q <= phm_active;
      bal_map_q <= bal_map;
    end
  end

  genvar r;
  generate
    for (r = 0; r < R; r = r + 1) begin : g_rail
      reg bal_changed;
      reg bal_ramp;
      integer j;
      wire [SETTLE_W-1:0] bal_settle_r = bal_settle[r*SETTLE_W+:SETTLE_W];

      always @(*) begin
        bal_changed = bal_map_moved;
        bal_ramp = 1'b0;
        for (j = 0; j < N; j = j + 1) begin
          if ((bal_map[j] ? 1 : 0) == r) begin
            bal_changed = bal_changed || (phm_active[j] != bal_active_q[j]);
            bal_ramp = bal_ramp || phm_ramping[j];
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bal_settle[r*SETTLE_W+:SETTLE_W] <= {SETTLE_W{1'b0}};
        end else if (bal_changed) begin
          bal_settle[r*SETTLE_W+:SETTLE_W] <= SETTLE_LAST;
        end else if (bal_settle_r != {SETTLE_W{1'b0}}) begin
          bal_settle[r*SETTLE_W+:SETTLE_W] <= bal_settle_r - 1'b1;
        end
      end

      assign bal_frozen[r] = nlt_hold[r] || phm_respace[r] || pwm_skipping[r] || bal_ramp ||
          bal_changed || bal_settle_r != {SETTLE_W{1'b0}};
      assign bal_clear_rail[r] = !prot_run[r] || !reg_cfg_bal[r*LVR_CBAL_W+LVR_CBAL_EN];
    end
  endgenerate

  wire [N-1:0] bal_clear_ph;
  genvar p;
  generate
    for (p = 0; p < N; p = p + 1) begin : g_clear
      if (R > 1) begin : g_two
        assign bal_clear_ph[p] = bal_clear_rail[bal_map[p]];
      end else begin : g_one
        assign bal_clear_ph[p] = bal_clear_rail[0];
      end
    end
  endgenerate

  // Record capture and a wait for the total to take it
  reg bal_valid_b1, bal_valid_b2;
  reg bal_retire_b1, bal_retire_b2;
  reg [LVR_PH_CH_W-1:0] bal_phase_b1, bal_phase_b2;
  reg [LVR_RAIL_CH_W-1:0] bal_rail_b1, bal_rail_b2;
  reg [LVR_I_W-1:0] bal_i_b1, bal_i_b2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bal_valid_b1  <= 1'b0;
      bal_retire_b1 <= 1'b0;
      bal_phase_b1  <= {LVR_PH_CH_W{1'b0}};
      bal_rail_b1   <= {LVR_RAIL_CH_W{1'b0}};
      bal_i_b1      <= {LVR_I_W{1'b0}};
      bal_valid_b2  <= 1'b0;
      bal_retire_b2 <= 1'b0;
      bal_phase_b2  <= {LVR_PH_CH_W{1'b0}};
      bal_rail_b2   <= {LVR_RAIL_CH_W{1'b0}};
      bal_i_b2      <= {LVR_I_W{1'b0}};
    end else begin
      bal_valid_b1  <= isn_valid;
      bal_retire_b1 <= isn_retire;
      bal_phase_b1  <= isn_phase;
      bal_rail_b1   <= isn_rail;
      bal_i_b1      <= isn_avg;
      bal_valid_b2  <= bal_valid_b1;
      bal_retire_b2 <= bal_retire_b1;
      bal_phase_b2  <= bal_phase_b1;
      bal_rail_b2   <= bal_rail_b1;
      bal_i_b2      <= bal_i_b1;
    end
  end

  // Total, count and settings of the record's rail
  reg [LVR_ITOT_W-1:0] bal_sel_total;
  reg [LVR_ICNT_W-1:0] bal_sel_count;
  reg [LVR_CBAL_W-1:0] bal_sel_cfg;
  reg [ISUM_ALL_W-1:0] bal_sel_isum;
  wire [RECIP_W-1:0] bal_recip;
  wire [R*ISUM_ALL_W-1:0] bal_rail_isum;
  integer q;

  always @(*) begin
    bal_sel_total = {LVR_ITOT_W{1'b0}};
    bal_sel_count = {LVR_ICNT_W{1'b0}};
    bal_sel_cfg   = {LVR_CBAL_W{1'b0}};
    bal_sel_isum  = {ISUM_ALL_W{1'b0}};
    for (q = 0; q < R; q = q + 1) begin
      if (bal_rail_b2 == q[LVR_RAIL_CH_W-1:0]) begin
        bal_sel_total = isn_total[q*LVR_ITOT_W+:LVR_ITOT_W];
        bal_sel_count = isn_count[q*LVR_ICNT_W+:LVR_ICNT_W];
        bal_sel_cfg   = reg_cfg_bal[q*LVR_CBAL_W+:LVR_CBAL_W];
        bal_sel_isum  = bal_rail_isum[q*ISUM_ALL_W+:ISUM_ALL_W];
      end
    end
  end

  // Reciprocal of the count, round(2^16 / n)
  lvr_recip_tab u_recip (
      .count(bal_sel_count),
      .recip(bal_recip)
  );

  reg bal_valid_b3;
  reg bal_retire_b3;
  reg [LVR_PH_CH_W-1:0] bal_phase_b3;
  reg [LVR_RAIL_CH_W-1:0] bal_rail_b3;
  reg [LVR_I_W-1:0] bal_i_b3;
  reg signed [LVR_ITOT_W-1:0] bal_total_b3;
  reg [RECIP_W-1:0] bal_recip_b3;
  reg [LVR_CBAL_W-1:0] bal_cfg_b3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bal_valid_b3  <= 1'b0;
      bal_retire_b3 <= 1'b0;
      bal_phase_b3  <= {LVR_PH_CH_W{1'b0}};
      bal_rail_b3   <= {LVR_RAIL_CH_W{1'b0}};
      bal_i_b3      <= {LVR_I_W{1'b0}};
      bal_total_b3  <= {LVR_ITOT_W{1'b0}};
      bal_recip_b3  <= {RECIP_W{1'b0}};
      bal_cfg_b3    <= {LVR_CBAL_W{1'b0}};
    end else begin
      bal_valid_b3  <= bal_valid_b2;
      bal_retire_b3 <= bal_retire_b2;
      bal_phase_b3  <= bal_phase_b2;
      bal_rail_b3   <= bal_rail_b2;
      bal_i_b3      <= bal_i_b2;
      bal_total_b3  <= bal_sel_total;
      bal_recip_b3  <= bal_recip;
      bal_cfg_b3    <= bal_sel_cfg;
    end
  end

  // Mean of the rail's integrators, which the trims leave out. The balance
  // error of a phase is taken right after its own sample but before the
  // others' samples of the period, so a load ramp moves every integrator
  // the same way. The loop cannot see that common part, and without this
  // it would pile up in every trim.
  reg signed [ISUM_ALL_W-1:0] bal_isum_b3;
  reg signed [CLO_W-1:0] bal_clo_b4;
  reg signed [CHI_W-1:0] bal_chi_b4;
  reg signed [CQ_W-1:0] bal_cq_b5;
  reg signed [CQ_W-1:0] bal_cq_b6;
  reg signed [CQ_W-1:0] bal_cq_b7;
  reg signed [CQ_W-1:0] bal_cq_b8;

  wire signed [CSUM_W-1:0] bal_csum_b4 = $signed(
      {{(CSUM_W - CHI_W - RECIP_LO_W) {bal_chi_b4[CHI_W-1]}}, bal_chi_b4, {RECIP_LO_W{1'b0}}}
  ) + $signed(
      {{(CSUM_W - CLO_W) {bal_clo_b4[CLO_W-1]}}, bal_clo_b4}
  ) + C_ROUND;
  wire [15:0] bal_unused_csum_b4 = bal_csum_b4[15:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bal_isum_b3 <= {ISUM_ALL_W{1'b0}};
      bal_clo_b4  <= {CLO_W{1'b0}};
      bal_chi_b4  <= {CHI_W{1'b0}};
      bal_cq_b5   <= {CQ_W{1'b0}};
      bal_cq_b6   <= {CQ_W{1'b0}};
      bal_cq_b7   <= {CQ_W{1'b0}};
      bal_cq_b8   <= {CQ_W{1'b0}};
    end else begin
      bal_isum_b3 <= bal_sel_isum;
      bal_clo_b4  <= bal_isum_b3 * $signed({1'b0, bal_recip_b3[RECIP_LO_W-1:0]});
      bal_chi_b4  <= bal_isum_b3 * $signed({1'b0, bal_recip_b3[RECIP_W-1:RECIP_LO_W]});
      bal_cq_b5   <= bal_csum_b4[CSUM_W-1:16];
      bal_cq_b6   <= bal_cq_b5;
      bal_cq_b7   <= bal_cq_b6;
      bal_cq_b8   <= bal_cq_b7;
    end
  end

  // Mean: total * RECIP, partial products, then the rounded sum
  reg bal_valid_b4;
  reg bal_retire_b4;
  reg [LVR_PH_CH_W-1:0] bal_phase_b4;
  reg [LVR_RAIL_CH_W-1:0] bal_rail_b4;
  reg [LVR_I_W-1:0] bal_i_b4;
  reg [LVR_CBAL_W-1:0] bal_cfg_b4;
  reg signed [MLO_W-1:0] bal_mlo_b4;
  reg signed [MHI_W-1:0] bal_mhi_b4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bal_valid_b4  <= 1'b0;
      bal_retire_b4 <= 1'b0;
      bal_phase_b4  <= {LVR_PH_CH_W{1'b0}};
      bal_rail_b4   <= {LVR_RAIL_CH_W{1'b0}};
      bal_i_b4      <= {LVR_I_W{1'b0}};
      bal_cfg_b4    <= {LVR_CBAL_W{1'b0}};
      bal_mlo_b4    <= {MLO_W{1'b0}};
      bal_mhi_b4    <= {MHI_W{1'b0}};
    end else begin
      bal_valid_b4  <= bal_valid_b3;
      bal_retire_b4 <= bal_retire_b3;
      bal_phase_b4  <= bal_phase_b3;
      bal_rail_b4   <= bal_rail_b3;
      bal_i_b4      <= bal_i_b3;
      bal_cfg_b4    <= bal_cfg_b3;
      bal_mlo_b4    <= bal_total_b3 * $signed({1'b0, bal_recip_b3[RECIP_LO_W-1:0]});
      bal_mhi_b4    <= bal_total_b3 * $signed({1'b0, bal_recip_b3[RECIP_W-1:RECIP_LO_W]});
    end
  end

  wire signed [MSUM_W-1:0] bal_msum_b4 = $signed(
      {{(MSUM_W - MHI_W - RECIP_LO_W) {bal_mhi_b4[MHI_W-1]}}, bal_mhi_b4, {RECIP_LO_W{1'b0}}}
  ) + $signed(
      {{(MSUM_W - MLO_W) {bal_mlo_b4[MLO_W-1]}}, bal_mlo_b4}
  ) + M_ROUND;
  wire [15:0] bal_unused_msum_b4 = bal_msum_b4[15:0];

  reg bal_valid_b5;
  reg bal_retire_b5;
  reg [LVR_PH_CH_W-1:0] bal_phase_b5;
  reg [LVR_RAIL_CH_W-1:0] bal_rail_b5;
  reg [LVR_I_W-1:0] bal_i_b5;
  reg [LVR_CBAL_W-1:0] bal_cfg_b5;
  reg signed [MQ_W-1:0] bal_mq_b5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bal_valid_b5  <= 1'b0;
      bal_retire_b5 <= 1'b0;
      bal_phase_b5  <= {LVR_PH_CH_W{1'b0}};
      bal_rail_b5   <= {LVR_RAIL_CH_W{1'b0}};
      bal_i_b5      <= {LVR_I_W{1'b0}};
      bal_cfg_b5    <= {LVR_CBAL_W{1'b0}};
      bal_mq_b5     <= {MQ_W{1'b0}};
    end else begin
      bal_valid_b5  <= bal_valid_b4;
      bal_retire_b5 <= bal_retire_b4;
      bal_phase_b5  <= bal_phase_b4;
      bal_rail_b5   <= bal_rail_b4;
      bal_i_b5      <= bal_i_b4;
      bal_cfg_b5    <= bal_cfg_b4;
      bal_mq_b5     <= bal_msum_b4[MSUM_W-1:16];
    end
  end

  // Mean saturated to 16 bits, then the error
  wire bal_mean_hi_b5 = bal_mq_b5 > $signed({{(MQ_W - LVR_I_W) {1'b0}}, I_MAX});
  wire bal_mean_lo_b5 = bal_mq_b5 < $signed({{(MQ_W - LVR_I_W) {1'b1}}, I_MIN});
  wire [LVR_I_W-1:0] bal_mean_b5 = bal_mean_hi_b5 ? I_MAX : bal_mean_lo_b5 ? I_MIN :
      bal_mq_b5[LVR_I_W-1:0];

  reg bal_valid_b6;
  reg bal_retire_b6;
  reg [LVR_PH_CH_W-1:0] bal_phase_b6;
  reg [LVR_RAIL_CH_W-1:0] bal_rail_b6;
  reg [LVR_CBAL_W-1:0] bal_cfg_b6;
  reg signed [ERR_W-1:0] bal_err_b6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bal_valid_b6  <= 1'b0;
      bal_retire_b6 <= 1'b0;
      bal_phase_b6  <= {LVR_PH_CH_W{1'b0}};
      bal_rail_b6   <= {LVR_RAIL_CH_W{1'b0}};
      bal_cfg_b6    <= {LVR_CBAL_W{1'b0}};
      bal_err_b6    <= {ERR_W{1'b0}};
    end else begin
      bal_valid_b6 <= bal_valid_b5;
      bal_retire_b6 <= bal_retire_b5;
      bal_phase_b6 <= bal_phase_b5;
      bal_rail_b6 <= bal_rail_b5;
      bal_cfg_b6 <= bal_cfg_b5;
      bal_err_b6 <= $signed(
          {bal_mean_b5[LVR_I_W-1], bal_mean_b5}
      ) - $signed(
          {bal_i_b5[LVR_I_W-1], bal_i_b5}
      );
    end
  end

  // Gain products
  wire [LVR_BAL_GAIN_W-1:0] bal_kp_b6 = bal_cfg_b6[LVR_CBAL_KP+:LVR_BAL_GAIN_W];
  wire [LVR_BAL_GAIN_W-1:0] bal_ki_b6 = bal_cfg_b6[LVR_CBAL_KI+:LVR_BAL_GAIN_W];

  reg bal_valid_b7;
  reg bal_retire_b7;
  reg [LVR_PH_CH_W-1:0] bal_phase_b7;
  reg [LVR_RAIL_CH_W-1:0] bal_rail_b7;
  reg [LVR_CBAL_W-1:0] bal_cfg_b7;
  reg signed [PROD_W-1:0] bal_pprod_b7;
  reg signed [PROD_W-1:0] bal_iprod_b7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bal_valid_b7  <= 1'b0;
      bal_retire_b7 <= 1'b0;
      bal_phase_b7  <= {LVR_PH_CH_W{1'b0}};
      bal_rail_b7   <= {LVR_RAIL_CH_W{1'b0}};
      bal_cfg_b7    <= {LVR_CBAL_W{1'b0}};
      bal_pprod_b7  <= {PROD_W{1'b0}};
      bal_iprod_b7  <= {PROD_W{1'b0}};
    end else begin
      bal_valid_b7  <= bal_valid_b6;
      bal_retire_b7 <= bal_retire_b6;
      bal_phase_b7  <= bal_phase_b6;
      bal_rail_b7   <= bal_rail_b6;
      bal_cfg_b7    <= bal_cfg_b6;
      bal_pprod_b7  <= bal_err_b6 * $signed({1'b0, bal_kp_b6});
      bal_iprod_b7  <= bal_err_b6 * $signed({1'b0, bal_ki_b6});
    end
  end

  // Proportional term and the integrator's clamp bounds, less the step, so
  // that the decision needs only one add beside its compares
  wire [LVR_BAL_LIM_W-1:0] bal_lim_raw_b7 = bal_cfg_b7[LVR_CBAL_LIMIT+:LVR_BAL_LIM_W];
  wire [LVR_BAL_LIM_W-1:0] bal_lim_b7 = (bal_lim_raw_b7 > LIM_TOP) ? LIM_TOP : bal_lim_raw_b7;
  wire signed [ISUM_W-1:0] bal_ilim_b7 = $signed(
      {{(ISUM_W - LVR_BAL_LIM_W - INT_FRAC) {1'b0}}, bal_lim_b7, {INT_FRAC{1'b0}}}
  );
  wire signed [ISUM_W-1:0] bal_istep_b7 = $signed(
      {{(ISUM_W - PROD_W) {bal_iprod_b7[PROD_W-1]}}, bal_iprod_b7}
  );
  wire signed [PROD_W-1:0] bal_pround_b7 = (bal_pprod_b7 + P_ROUND) >>> KP_SHIFT;

  reg bal_valid_b8;
  reg bal_retire_b8;
  reg [LVR_PH_CH_W-1:0] bal_phase_b8;
  reg [LVR_RAIL_CH_W-1:0] bal_rail_b8;
  reg [LVR_CBAL_W-1:0] bal_cfg_b8;
  reg [LVR_BAL_LIM_W-1:0] bal_lim_b8;
  reg signed [ISUM_W-1:0] bal_istep_b8;
  reg signed [ISUM_W-1:0] bal_room_hi_b8;
  reg signed [ISUM_W-1:0] bal_room_lo_b8;
  reg signed [PTERM_W-1:0] bal_pterm_b8;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bal_valid_b8   <= 1'b0;
      bal_retire_b8  <= 1'b0;
      bal_phase_b8   <= {LVR_PH_CH_W{1'b0}};
      bal_rail_b8    <= {LVR_RAIL_CH_W{1'b0}};
      bal_cfg_b8     <= {LVR_CBAL_W{1'b0}};
      bal_lim_b8     <= {LVR_BAL_LIM_W{1'b0}};
      bal_istep_b8   <= {ISUM_W{1'b0}};
      bal_room_hi_b8 <= {ISUM_W{1'b0}};
      bal_room_lo_b8 <= {ISUM_W{1'b0}};
      bal_pterm_b8   <= {PTERM_W{1'b0}};
    end else begin
      bal_valid_b8   <= bal_valid_b7;
      bal_retire_b8  <= bal_retire_b7;
      bal_phase_b8   <= bal_phase_b7;
      bal_rail_b8    <= bal_rail_b7;
      bal_cfg_b8     <= bal_cfg_b7;
      bal_lim_b8     <= bal_lim_b7;
      bal_istep_b8   <= bal_istep_b7;
      bal_room_hi_b8 <= bal_ilim_b7 - bal_istep_b7;
      bal_room_lo_b8 <= -bal_ilim_b7 - bal_istep_b7;
      bal_pterm_b8   <= bal_pround_b7[PTERM_W-1:0];
    end
  end

  wire [KP_SHIFT-1:0] bal_unused_pround_b7 = bal_pround_b7[PROD_W-1:PTERM_W];

  // Decision: integrator read, step, clamp and write in one cycle
  reg [INT_W*N-1:0] bal_int;
  reg signed [INT_W-1:0] bal_int_old;
  reg bal_rail_frozen;
  reg bal_rail_clear;
  reg [LVR_CBAL_W-1:0] bal_rail_cfg;
  integer s;

  always @(*) begin
    bal_int_old = {INT_W{1'b0}};
    for (s = 0; s < N; s = s + 1) begin
      if (bal_phase_b8 == s[LVR_PH_CH_W-1:0]) begin
        bal_int_old = bal_int[s*INT_W+:INT_W];
      end
    end
    bal_rail_frozen = 1'b0;
    bal_rail_clear  = 1'b0;
    bal_rail_cfg    = {LVR_CBAL_W{1'b0}};
    for (s = 0; s < R; s = s + 1) begin
      if (bal_rail_b8 == s[LVR_RAIL_CH_W-1:0]) begin
        bal_rail_frozen = bal_frozen[s];
        bal_rail_clear  = bal_clear_rail[s];
        bal_rail_cfg    = reg_cfg_bal[s*LVR_CBAL_W+:LVR_CBAL_W];
      end
    end
  end

  wire signed [ISUM_W-1:0] bal_int_wide = $signed(
      {{(ISUM_W - INT_W) {bal_int_old[INT_W-1]}}, bal_int_old}
  );
  wire signed [ISUM_W-1:0] bal_isum = bal_int_wide + bal_istep_b8;
  wire bal_int_hi = bal_int_wide > bal_room_hi_b8;
  wire bal_int_lo = bal_int_wide < bal_room_lo_b8;
  wire signed [ISUM_W-1:0] bal_int_top = $signed(
      {{(ISUM_W - LVR_BAL_LIM_W - INT_FRAC) {1'b0}}, bal_lim_b8, {INT_FRAC{1'b0}}}
  );
  wire signed [ISUM_W-1:0] bal_int_clamped = bal_int_hi ? bal_int_top : bal_int_lo ? -bal_int_top :
      bal_isum;
  wire signed [INT_W-1:0] bal_int_new = bal_retire_b8 ? {INT_W{1'b0}} : bal_int_clamped[INT_W-1:0];
  wire [ISUM_W-INT_W-1:0] bal_unused_int = bal_int_clamped[ISUM_W-1:INT_W];

  // The gains and the limit were taken six cycles ago. A commit since then
  // drops the record like a freeze, so that no update mixes two settings.
  wire bal_cfg_kept = bal_rail_cfg == bal_cfg_b8;
  wire bal_write = bal_valid_b8 && (bal_retire_b8 ||
      (!bal_rail_frozen && !bal_rail_clear && bal_cfg_kept));

  generate
    for (p = 0; p < N; p = p + 1) begin : g_int
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bal_int[p*INT_W+:INT_W] <= {INT_W{1'b0}};
        end else if (bal_clear_ph[p]) begin
          bal_int[p*INT_W+:INT_W] <= {INT_W{1'b0}};
        end else if (bal_write && bal_phase_b8 == p) begin
          bal_int[p*INT_W+:INT_W] <= bal_int_new;
        end
      end
    end
  endgenerate

  // Integrator sums per rail
  lvr_bal_sum #(
      .NUM_RAILS (R),
      .NUM_PHASES(N),
      .IN_W      (INT_W)
  ) u_sum (
      .clk       (clk),
      .rst_n     (rst_n),
      .phase_rail(bal_map),
      .value     (bal_int),
      .sum       (bal_rail_isum)
  );

  // Trim: proportional term plus the integrator less the rail's mean
  reg bal_write_b9;
  reg [LVR_PH_CH_W-1:0] bal_phase_b9;
  reg [LVR_BAL_LIM_W-1:0] bal_lim_b9;
  reg signed [PTERM_W-1:0] bal_pterm_b9;
  reg signed [INT_W-1:0] bal_int_b9;
  reg signed [CQ_W-1:0] bal_cq_b9;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bal_write_b9 <= 1'b0;
      bal_phase_b9 <= {LVR_PH_CH_W{1'b0}};
      bal_lim_b9   <= {LVR_BAL_LIM_W{1'b0}};
      bal_pterm_b9 <= {PTERM_W{1'b0}};
      bal_int_b9   <= {INT_W{1'b0}};
      bal_cq_b9    <= {CQ_W{1'b0}};
    end else begin
      bal_write_b9 <= bal_write;
      bal_phase_b9 <= bal_phase_b8;
      bal_lim_b9   <= bal_retire_b8 ? {LVR_BAL_LIM_W{1'b0}} : bal_lim_b8;
      bal_pterm_b9 <= bal_retire_b8 ? {PTERM_W{1'b0}} : bal_pterm_b8;
      bal_int_b9   <= bal_int_new;
      bal_cq_b9    <= bal_cq_b8;
    end
  end

  reg bal_write_b10;
  reg [LVR_PH_CH_W-1:0] bal_phase_b10;
  reg [LVR_BAL_LIM_W-1:0] bal_lim_b10;
  reg signed [PTERM_W-1:0] bal_pterm_b10;
  reg signed [DINT_W-1:0] bal_dint_b10;

  // A clear of the phase's rail on the way stops the write
  reg bal_clear_b9;
  reg bal_clear_b10;
  integer c;

  always @(*) begin
    bal_clear_b9  = 1'b0;
    bal_clear_b10 = 1'b0;
    for (c = 0; c < N; c = c + 1) begin
      if (bal_phase_b9 == c[LVR_PH_CH_W-1:0]) begin
        bal_clear_b9 = bal_clear_ph[c];
      end
      if (bal_phase_b10 == c[LVR_PH_CH_W-1:0]) begin
        bal_clear_b10 = bal_clear_ph[c];
      end
    end
  end

  wire signed [DIFF_W-1:0] bal_diff_b9 = $signed(
      {{(DIFF_W - INT_W) {bal_int_b9[INT_W-1]}}, bal_int_b9}
  ) - $signed(
      {bal_cq_b9[CQ_W-1], bal_cq_b9}
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bal_write_b10 <= 1'b0;
      bal_phase_b10 <= {LVR_PH_CH_W{1'b0}};
      bal_lim_b10   <= {LVR_BAL_LIM_W{1'b0}};
      bal_pterm_b10 <= {PTERM_W{1'b0}};
      bal_dint_b10  <= {DINT_W{1'b0}};
    end else begin
      bal_write_b10 <= bal_write_b9 && !bal_clear_b9;
      bal_phase_b10 <= bal_phase_b9;
      bal_lim_b10   <= bal_lim_b9;
      bal_pterm_b10 <= bal_pterm_b9;
      bal_dint_b10  <= bal_diff_b9[DIFF_W-1:INT_FRAC];
    end
  end

  wire [INT_FRAC-1:0] bal_unused_diff_b9 = bal_diff_b9[INT_FRAC-1:0];
  wire signed [TSUM_W-1:0] bal_tsum_b10 = $signed(
      {{(TSUM_W - PTERM_W) {bal_pterm_b10[PTERM_W-1]}}, bal_pterm_b10}
  ) + $signed(
      {{(TSUM_W - DINT_W) {bal_dint_b10[DINT_W-1]}}, bal_dint_b10}
  );

  reg bal_write_b11;
  reg [LVR_PH_CH_W-1:0] bal_phase_b11;
  reg [LVR_BAL_LIM_W-1:0] bal_lim_b11;
  reg signed [TSUM_W-1:0] bal_tsum_b11;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bal_write_b11 <= 1'b0;
      bal_phase_b11 <= {LVR_PH_CH_W{1'b0}};
      bal_lim_b11   <= {LVR_BAL_LIM_W{1'b0}};
      bal_tsum_b11  <= {TSUM_W{1'b0}};
    end else begin
      bal_write_b11 <= bal_write_b10 && !bal_clear_b10;
      bal_phase_b11 <= bal_phase_b10;
      bal_lim_b11   <= bal_lim_b10;
      bal_tsum_b11  <= bal_tsum_b10;
    end
  end

  wire signed [TSUM_W-1:0] bal_tlim_b11 = $signed({{(TSUM_W - LVR_BAL_LIM_W) {1'b0}}, bal_lim_b11});
  wire signed [TSUM_W-1:0] bal_trim_wide_b11 = (bal_tsum_b11 > bal_tlim_b11) ? bal_tlim_b11 :
      (bal_tsum_b11 < -bal_tlim_b11) ? -bal_tlim_b11 : bal_tsum_b11;
  wire [LVR_TRIM_W-1:0] bal_trim_b11 = bal_trim_wide_b11[LVR_TRIM_W-1:0];
  wire [TSUM_W-LVR_TRIM_W-1:0] bal_unused_trim_b11 = bal_trim_wide_b11[TSUM_W-1:LVR_TRIM_W];

  generate
    for (p = 0; p < N; p = p + 1) begin : g_trim
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bal_trim[p*LVR_TRIM_W+:LVR_TRIM_W] <= {LVR_TRIM_W{1'b0}};
        end else if (bal_clear_ph[p]) begin
          bal_trim[p*LVR_TRIM_W+:LVR_TRIM_W] <= {LVR_TRIM_W{1'b0}};
        end else if (bal_write_b11 && bal_phase_b11 == p) begin
          bal_trim[p*LVR_TRIM_W+:LVR_TRIM_W] <= bal_trim_b11;
        end
      end
    end
  endgenerate

endmodule

`default_nettype wire
