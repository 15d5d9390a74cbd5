`default_nettype none

// Per-rail factors of the diode-emulation scaling, recomputed in the
// background: Q = 2^32 / P for the duty and A = 2^16 (Vin + VF) / (Vout + VF).
// One reciprocal pipeline (seed table and one Newton step) takes a new job
// every cycle, alternating between the period and the output voltage of each
// rail, so every factor follows its inputs within 2R + 11 cycles.
module lvr_isn_factor #(
    parameter integer NUM_RAILS = 1
) (
    clk,
    rst_n,
    pwm_period,
    ff_vin,
    ref_dac,
    reg_cfg_isn,
    factor_q,
    factor_a
);

  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "lvr_params.vh"
  `include "lvr_cfg.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer R = NUM_RAILS;
  localparam integer FACT_Q_W = 25;
  localparam integer FACT_A_W = 24;
  localparam integer JOBS = 2 * R;
  localparam integer JOB_W = 2;
  localparam integer JOB_END = JOBS - 1;
  localparam [JOB_W-1:0] JOB_LAST = JOB_END[JOB_W-1:0];
  localparam integer X_W = 14;
  localparam integer NORM_W = 4;
  localparam integer INDEX_W = 6;
  localparam integer SEED_W = 19;
  localparam integer SEED_LO_W = 10;
  localparam integer SEED_HI_W = SEED_W - SEED_LO_W;
  localparam integer MPROD_W = X_W + SEED_W + 1;
  localparam integer RESID_W = 26;
  localparam integer RESID_LO_W = 13;
  localparam integer RESID_HI_W = RESID_W - RESID_LO_W;
  localparam integer QLO_W = SEED_W + RESID_LO_W;
  localparam integer QHI_W = SEED_W + RESID_HI_W + 1;
  localparam integer QSUM_W = QHI_W + 1;
  localparam integer CORR_SHIFT = 32 - RESID_LO_W;
  localparam integer CORR_W = QSUM_W - CORR_SHIFT;
  localparam integer VS_W = 17;
  localparam integer VPROD_LO_W = VS_W + SEED_LO_W;
  localparam integer VPROD_HI_W = VS_W + SEED_HI_W;
  localparam integer VPROD_W = VS_W + SEED_W;
  localparam integer A_SHIFT = 16;
  localparam integer A_WIDE_W = VPROD_W + X_W;
  localparam integer A_RAW_W = VPROD_W - A_SHIFT + X_W - 1;
  localparam [X_W-1:0] P_FLOOR = 14'd128;
  localparam [X_W-1:0] V_FLOOR = 14'd1;
  localparam [MPROD_W-1:0] ONE = 34'h1_0000_0000;
  localparam [FACT_A_W-1:0] A_MAX = {FACT_A_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire [R*LVR_PER_W-1:0] pwm_period;
  input wire [R*LVR_VIN_W-1:0] ff_vin;
  input wire [R*LVR_DAC_W-1:0] ref_dac;
  input wire [R*LVR_CISN_W-1:0] reg_cfg_isn;
  output reg [R*FACT_Q_W-1:0] factor_q;
  output reg [R*FACT_A_W-1:0] factor_a;

  // Job schedule: job 2r is rail r's period, job 2r + 1 its output voltage
  reg [JOB_W-1:0] isn_job;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      isn_job <= {JOB_W{1'b0}};
    end else if (isn_job == JOB_LAST) begin
      isn_job <= {JOB_W{1'b0}};
    end else begin
      isn_job <= isn_job + 1'b1;
    end
  end

  wire                        isn_kind_b0 = isn_job[0];
  wire    [LVR_RAIL_CH_W-1:0] isn_rail_b0 = {1'b0, isn_job[JOB_W-1:1]};
  reg     [    LVR_PER_W-1:0] isn_period_b0;
  reg     [    LVR_VIN_W-1:0] isn_vin_b0;
  reg     [    LVR_DAC_W-1:0] isn_dac_b0;
  reg     [     LVR_VF_W-1:0] isn_vf_b0;
  integer                     q;

  always @(*) begin
    isn_period_b0 = {LVR_PER_W{1'b0}};
    isn_vin_b0 = {LVR_VIN_W{1'b0}};
    isn_dac_b0 = {LVR_DAC_W{1'b0}};
    isn_vf_b0 = {LVR_VF_W{1'b0}};
    for (q = 0; q < R; q = q + 1) begin
      if (isn_rail_b0 == q[LVR_RAIL_CH_W-1:0]) begin
        isn_period_b0 = pwm_period[q*LVR_PER_W+:LVR_PER_W];
        isn_vin_b0 = ff_vin[q*LVR_VIN_W+:LVR_VIN_W];
        isn_dac_b0 = ref_dac[q*LVR_DAC_W+:LVR_DAC_W];
        isn_vf_b0 = reg_cfg_isn[q*LVR_CISN_W+LVR_CISN_VF+:LVR_VF_W];
      end
    end
  end

  // Argument and 20 v
  reg isn_kind_b1;
  reg [LVR_RAIL_CH_W-1:0] isn_rail_b1;
  reg [X_W-1:0] isn_x_b1;
  reg [VS_W-1:0] isn_vin20_b1;
  reg [LVR_VF_W-1:0] isn_vf_b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      isn_kind_b1  <= 1'b0;
      isn_rail_b1  <= {LVR_RAIL_CH_W{1'b0}};
      isn_x_b1     <= {X_W{1'b0}};
      isn_vin20_b1 <= {VS_W{1'b0}};
      isn_vf_b1    <= {LVR_VF_W{1'b0}};
    end else begin
      isn_kind_b1 <= isn_kind_b0;
      isn_rail_b1 <= isn_rail_b0;
      if (isn_kind_b0) begin
        isn_x_b1 <= {1'b0, isn_dac_b0} + {{(X_W - LVR_VF_W) {1'b0}}, isn_vf_b0};
      end else begin
        isn_x_b1 <= {{(X_W - LVR_PER_W) {1'b0}}, isn_period_b0};
      end
      isn_vin20_b1 <= {1'b0, isn_vin_b0, 4'b0} + {3'b0, isn_vin_b0, 2'b0};
      isn_vf_b1 <= isn_vf_b0;
    end
  end

  // Floors and Vin + VF
  wire [X_W-1:0] isn_floor_b1 = isn_kind_b1 ? V_FLOOR : P_FLOOR;

  reg isn_kind_b2;
  reg [LVR_RAIL_CH_W-1:0] isn_rail_b2;
  reg [X_W-1:0] isn_x_b2;
  reg [VS_W-1:0] isn_vs_b2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      isn_kind_b2 <= 1'b0;
      isn_rail_b2 <= {LVR_RAIL_CH_W{1'b0}};
      isn_x_b2    <= {X_W{1'b0}};
      isn_vs_b2   <= {VS_W{1'b0}};
    end else begin
      isn_kind_b2 <= isn_kind_b1;
      isn_rail_b2 <= isn_rail_b1;
      isn_x_b2    <= (isn_x_b1 < isn_floor_b1) ? isn_floor_b1 : isn_x_b1;
      isn_vs_b2   <= isn_vin20_b1 + {{(VS_W - LVR_VF_W) {1'b0}}, isn_vf_b1};
    end
  end

  // Normalize and seed
  reg [NORM_W-1:0] isn_norm_b2;
  reg [X_W-1:0] isn_mant_b2;
  integer b;

  always @(*) begin
    isn_norm_b2 = {NORM_W{1'b0}};
    for (b = 0; b < X_W; b = b + 1) begin
      if (isn_x_b2[b]) begin
        isn_norm_b2 = X_W[NORM_W-1:0] - 1'b1 - b[NORM_W-1:0];
      end
    end
  end

  always @(*) begin
    isn_mant_b2 = isn_x_b2 << isn_norm_b2;
  end

  wire [SEED_W-1:0] isn_seed_b2;

  lvr_ff_seed u_seed (
      .index(isn_mant_b2[X_W-2-:INDEX_W]),
      .seed (isn_seed_b2)
  );

  reg isn_kind_b3;
  reg [LVR_RAIL_CH_W-1:0] isn_rail_b3;
  reg [NORM_W-1:0] isn_norm_b3;
  reg [X_W-1:0] isn_mant_b3;
  reg [SEED_W-1:0] isn_seed_b3;
  reg [VS_W-1:0] isn_vs_b3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      isn_kind_b3 <= 1'b0;
      isn_rail_b3 <= {LVR_RAIL_CH_W{1'b0}};
      isn_norm_b3 <= {NORM_W{1'b0}};
      isn_mant_b3 <= {X_W{1'b0}};
      isn_seed_b3 <= {SEED_W{1'b0}};
      isn_vs_b3   <= {VS_W{1'b0}};
    end else begin
      isn_kind_b3 <= isn_kind_b2;
      isn_rail_b3 <= isn_rail_b2;
      isn_norm_b3 <= isn_norm_b2;
      isn_mant_b3 <= isn_mant_b2;
      isn_seed_b3 <= isn_seed_b2;
      isn_vs_b3   <= isn_vs_b2;
    end
  end

  // m * y0, partial products
  reg isn_kind_b4;
  reg [LVR_RAIL_CH_W-1:0] isn_rail_b4;
  reg [NORM_W-1:0] isn_norm_b4;
  reg [SEED_W-1:0] isn_seed_b4;
  reg [VS_W-1:0] isn_vs_b4;
  reg [X_W+SEED_LO_W-1:0] isn_mprod_lo_b4;
  reg [X_W+SEED_HI_W-1:0] isn_mprod_hi_b4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      isn_kind_b4     <= 1'b0;
      isn_rail_b4     <= {LVR_RAIL_CH_W{1'b0}};
      isn_norm_b4     <= {NORM_W{1'b0}};
      isn_seed_b4     <= {SEED_W{1'b0}};
      isn_vs_b4       <= {VS_W{1'b0}};
      isn_mprod_lo_b4 <= {(X_W + SEED_LO_W) {1'b0}};
      isn_mprod_hi_b4 <= {(X_W + SEED_HI_W) {1'b0}};
    end else begin
      isn_kind_b4     <= isn_kind_b3;
      isn_rail_b4     <= isn_rail_b3;
      isn_norm_b4     <= isn_norm_b3;
      isn_seed_b4     <= isn_seed_b3;
      isn_vs_b4       <= isn_vs_b3;
      isn_mprod_lo_b4 <= isn_mant_b3 * isn_seed_b3[SEED_LO_W-1:0];
      isn_mprod_hi_b4 <= isn_mant_b3 * isn_seed_b3[SEED_W-1:SEED_LO_W];
    end
  end

  // Residual 2^32 - m * y0, below 2^25 in magnitude for every m
  wire [MPROD_W-1:0] isn_resid_full_b4 = ONE -
      {1'b0, isn_mprod_hi_b4, {SEED_LO_W{1'b0}}} -
      {{(MPROD_W - X_W - SEED_LO_W) {1'b0}}, isn_mprod_lo_b4};
  wire [MPROD_W-RESID_W-1:0] isn_unused_resid_b4 = isn_resid_full_b4[MPROD_W-1:RESID_W];

  reg isn_kind_b5;
  reg [LVR_RAIL_CH_W-1:0] isn_rail_b5;
  reg [NORM_W-1:0] isn_norm_b5;
  reg [SEED_W-1:0] isn_seed_b5;
  reg [VS_W-1:0] isn_vs_b5;
  reg [RESID_W-1:0] isn_resid_b5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      isn_kind_b5  <= 1'b0;
      isn_rail_b5  <= {LVR_RAIL_CH_W{1'b0}};
      isn_norm_b5  <= {NORM_W{1'b0}};
      isn_seed_b5  <= {SEED_W{1'b0}};
      isn_vs_b5    <= {VS_W{1'b0}};
      isn_resid_b5 <= {RESID_W{1'b0}};
    end else begin
      isn_kind_b5  <= isn_kind_b4;
      isn_rail_b5  <= isn_rail_b4;
      isn_norm_b5  <= isn_norm_b4;
      isn_seed_b5  <= isn_seed_b4;
      isn_vs_b5    <= isn_vs_b4;
      isn_resid_b5 <= isn_resid_full_b4[RESID_W-1:0];
    end
  end

  // y0 * d, partial products over the unsigned low and signed high parts of d
  reg isn_kind_b6;
  reg [LVR_RAIL_CH_W-1:0] isn_rail_b6;
  reg [NORM_W-1:0] isn_norm_b6;
  reg [SEED_W-1:0] isn_seed_b6;
  reg [VS_W-1:0] isn_vs_b6;
  reg [QLO_W-1:0] isn_qprod_lo_b6;
  reg signed [QHI_W-1:0] isn_qprod_hi_b6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      isn_kind_b6     <= 1'b0;
      isn_rail_b6     <= {LVR_RAIL_CH_W{1'b0}};
      isn_norm_b6     <= {NORM_W{1'b0}};
      isn_seed_b6     <= {SEED_W{1'b0}};
      isn_vs_b6       <= {VS_W{1'b0}};
      isn_qprod_lo_b6 <= {QLO_W{1'b0}};
      isn_qprod_hi_b6 <= {QHI_W{1'b0}};
    end else begin
      isn_kind_b6 <= isn_kind_b5;
      isn_rail_b6 <= isn_rail_b5;
      isn_norm_b6 <= isn_norm_b5;
      isn_seed_b6 <= isn_seed_b5;
      isn_vs_b6 <= isn_vs_b5;
      isn_qprod_lo_b6 <= isn_seed_b5 * isn_resid_b5[RESID_LO_W-1:0];
      isn_qprod_hi_b6 <= $signed({1'b0, isn_seed_b5}) * $signed(isn_resid_b5[RESID_W-1:RESID_LO_W]);
    end
  end

  // Low product bits under 2^13 cannot reach 2^32 once floored, so they go
  wire signed [QSUM_W-1:0] isn_qsum_b6 = isn_qprod_hi_b6 + $signed(
      {{(QSUM_W - QLO_W + RESID_LO_W) {1'b0}}, isn_qprod_lo_b6[QLO_W-1:RESID_LO_W]}
  );
  wire [RESID_LO_W-1:0] isn_unused_qlo_b6 = isn_qprod_lo_b6[RESID_LO_W-1:0];
  wire [CORR_SHIFT-1:0] isn_unused_qsum_b6 = isn_qsum_b6[CORR_SHIFT-1:0];

  reg isn_kind_b7;
  reg [LVR_RAIL_CH_W-1:0] isn_rail_b7;
  reg [NORM_W-1:0] isn_norm_b7;
  reg [SEED_W-1:0] isn_seed_b7;
  reg [VS_W-1:0] isn_vs_b7;
  reg signed [CORR_W-1:0] isn_corr_b7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      isn_kind_b7 <= 1'b0;
      isn_rail_b7 <= {LVR_RAIL_CH_W{1'b0}};
      isn_norm_b7 <= {NORM_W{1'b0}};
      isn_seed_b7 <= {SEED_W{1'b0}};
      isn_vs_b7   <= {VS_W{1'b0}};
      isn_corr_b7 <= {CORR_W{1'b0}};
    end else begin
      isn_kind_b7 <= isn_kind_b6;
      isn_rail_b7 <= isn_rail_b6;
      isn_norm_b7 <= isn_norm_b6;
      isn_seed_b7 <= isn_seed_b6;
      isn_vs_b7   <= isn_vs_b6;
      isn_corr_b7 <= isn_qsum_b6[QSUM_W-1:CORR_SHIFT];
    end
  end

  // Newton result; it stays below 2^19
  wire signed [SEED_W+1:0] isn_y1_full_b7 = $signed(
      {2'b00, isn_seed_b7}
  ) + $signed(
      {{(SEED_W + 2 - CORR_W) {isn_corr_b7[CORR_W-1]}}, isn_corr_b7}
  );
  wire [1:0] isn_unused_y1_b7 = isn_y1_full_b7[SEED_W+1:SEED_W];

  reg isn_kind_b8;
  reg [LVR_RAIL_CH_W-1:0] isn_rail_b8;
  reg [NORM_W-1:0] isn_norm_b8;
  reg [VS_W-1:0] isn_vs_b8;
  reg [SEED_W-1:0] isn_y1_b8;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      isn_kind_b8 <= 1'b0;
      isn_rail_b8 <= {LVR_RAIL_CH_W{1'b0}};
      isn_norm_b8 <= {NORM_W{1'b0}};
      isn_vs_b8   <= {VS_W{1'b0}};
      isn_y1_b8   <= {SEED_W{1'b0}};
    end else begin
      isn_kind_b8 <= isn_kind_b7;
      isn_rail_b8 <= isn_rail_b7;
      isn_norm_b8 <= isn_norm_b7;
      isn_vs_b8   <= isn_vs_b7;
      isn_y1_b8   <= isn_y1_full_b7[SEED_W-1:0];
    end
  end

  // Period factor Q = y << n; the floor of 128 keeps n at 6 or less
  wire [FACT_Q_W+X_W-1:0] isn_q_full_b8 = {{(FACT_Q_W + X_W - SEED_W) {1'b0}}, isn_y1_b8} <<
      isn_norm_b8;
  wire [X_W-1:0] isn_unused_q_b8 = isn_q_full_b8[FACT_Q_W+X_W-1:FACT_Q_W];

  // Vs * y, partial products
  reg isn_kind_b9;
  reg [LVR_RAIL_CH_W-1:0] isn_rail_b9;
  reg [NORM_W-1:0] isn_norm_b9;
  reg [VPROD_LO_W-1:0] isn_vprod_lo_b9;
  reg [VPROD_HI_W-1:0] isn_vprod_hi_b9;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      isn_kind_b9     <= 1'b0;
      isn_rail_b9     <= {LVR_RAIL_CH_W{1'b0}};
      isn_norm_b9     <= {NORM_W{1'b0}};
      isn_vprod_lo_b9 <= {VPROD_LO_W{1'b0}};
      isn_vprod_hi_b9 <= {VPROD_HI_W{1'b0}};
    end else begin
      isn_kind_b9     <= isn_kind_b8;
      isn_rail_b9     <= isn_rail_b8;
      isn_norm_b9     <= isn_norm_b8;
      isn_vprod_lo_b9 <= isn_vs_b8 * isn_y1_b8[SEED_LO_W-1:0];
      isn_vprod_hi_b9 <= isn_vs_b8 * isn_y1_b8[SEED_W-1:SEED_LO_W];
    end
  end

  reg isn_kind_b10;
  reg [LVR_RAIL_CH_W-1:0] isn_rail_b10;
  reg [NORM_W-1:0] isn_norm_b10;
  reg [VPROD_W-1:0] isn_vprod_b10;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      isn_kind_b10  <= 1'b0;
      isn_rail_b10  <= {LVR_RAIL_CH_W{1'b0}};
      isn_norm_b10  <= {NORM_W{1'b0}};
      isn_vprod_b10 <= {VPROD_W{1'b0}};
    end else begin
      isn_kind_b10 <= isn_kind_b9;
      isn_rail_b10 <= isn_rail_b9;
      isn_norm_b10 <= isn_norm_b9;
      isn_vprod_b10 <= {isn_vprod_hi_b9, {SEED_LO_W{1'b0}}} +
          {{(VPROD_W - VPROD_LO_W) {1'b0}}, isn_vprod_lo_b9};
    end
  end

  // A = (Vs * y) >> (16 - n), limited to 24 bits
  wire [A_WIDE_W-1:0] isn_a_wide_b10 = {isn_vprod_b10, {X_W{1'b0}}} >>
      (A_SHIFT + X_W - {{(32 - NORM_W) {1'b0}}, isn_norm_b10});
  wire [A_RAW_W-1:0] isn_a_shift_b10 = isn_a_wide_b10[A_RAW_W-1:0];
  wire [A_WIDE_W-A_RAW_W-1:0] isn_unused_a_b10 = isn_a_wide_b10[A_WIDE_W-1:A_RAW_W];
  wire isn_a_over_b10 = |isn_a_shift_b10[A_RAW_W-1:FACT_A_W];
  wire [FACT_A_W-1:0] isn_a_b10 = isn_a_over_b10 ? A_MAX : isn_a_shift_b10[FACT_A_W-1:0];

  // Factor registers
  genvar r;
  generate
    for (r = 0; r < R; r = r + 1) begin : g_rail
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          factor_q[r*FACT_Q_W+:FACT_Q_W] <= {FACT_Q_W{1'b0}};
          factor_a[r*FACT_A_W+:FACT_A_W] <= {FACT_A_W{1'b0}};
        end else begin
          if (!isn_kind_b8 && isn_rail_b8 == r) begin
            factor_q[r*FACT_Q_W+:FACT_Q_W] <= isn_q_full_b8[FACT_Q_W-1:0];
          end
          if (isn_kind_b10 && isn_rail_b10 == r) begin
            factor_a[r*FACT_A_W+:FACT_A_W] <= isn_a_b10;
          end
        end
      end
    end
  endgenerate

endmodule

`default_nettype wire
