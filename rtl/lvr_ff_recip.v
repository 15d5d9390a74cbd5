`default_nettype none

// Reciprocal of the input-voltage code, R = 2^30 / v, for one sample per
// cycle. We normalize v to 2048..4095, take a seed from the table and run one
// Newton step y1 = y0 (2 - m y0), written as y0 + y0 d / 2^30 with the small
// residual d = 2^30 - m y0 so that the second product stays narrow. Every
// rounding matches the specification bit for bit. Latency is six cycles.
module lvr_ff_recip (
    clk,
    rst_n,
    in_valid,
    in_rail,
    in_vin,
    out_valid,
    out_rail,
    out_recip
);

  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "lvr_params.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NORM_W = 2;
  localparam integer INDEX_W = 6;
  localparam integer SEED_W = 19;
  localparam integer RECIP_SHIFT = 30;
  localparam integer MPROD_W = LVR_VIN_W + SEED_W;
  localparam integer SEED_LO_W = 10;
  localparam integer SEED_HI_W = SEED_W - SEED_LO_W;
  localparam integer RESID_W = 25;
  localparam integer RESID_LO_W = 13;
  localparam integer RESID_HI_W = RESID_W - RESID_LO_W;
  localparam integer QLO_W = SEED_W + RESID_LO_W;
  localparam integer QHI_W = SEED_W + RESID_HI_W + 1;
  localparam integer QSUM_W = QHI_W + 1;
  localparam integer QSUM_SHIFT = RECIP_SHIFT - RESID_LO_W;
  localparam integer CORR_W = QSUM_W - QSUM_SHIFT;
  localparam integer Y1_W = SEED_W + 1;
  localparam integer YSUM_W = SEED_W + 2;
  localparam [LVR_VIN_W-1:0] VIN_FLOOR = 12'd256;
  localparam [MPROD_W-1:0] ONE = 31'h4000_0000;

  input wire clk;
  input wire rst_n;

  input wire in_valid;
  input wire [LVR_RAIL_CH_W-1:0] in_rail;
  input wire [LVR_VIN_W-1:0] in_vin;

  output reg out_valid;
  output reg [LVR_RAIL_CH_W-1:0] out_rail;
  output reg [LVR_RECIP_W-1:0] out_recip;

  // Normalize and seed
  wire [LVR_VIN_W-1:0] ff_floor_s1 = (in_vin < VIN_FLOOR) ? VIN_FLOOR : in_vin;
  reg [NORM_W-1:0] ff_norm_s1;
  reg [LVR_VIN_W-1:0] ff_mant_s1;

  always @(*) begin
    if (ff_floor_s1[LVR_VIN_W-1]) begin
      ff_norm_s1 = 2'd0;
      ff_mant_s1 = ff_floor_s1;
    end else if (ff_floor_s1[LVR_VIN_W-2]) begin
      ff_norm_s1 = 2'd1;
      ff_mant_s1 = {ff_floor_s1[LVR_VIN_W-2:0], 1'b0};
    end else if (ff_floor_s1[LVR_VIN_W-3]) begin
      ff_norm_s1 = 2'd2;
      ff_mant_s1 = {ff_floor_s1[LVR_VIN_W-3:0], 2'b0};
    end else begin
      ff_norm_s1 = 2'd3;
      ff_mant_s1 = {ff_floor_s1[LVR_VIN_W-4:0], 3'b0};
    end
  end

  wire [SEED_W-1:0] ff_seed_s1;

  lvr_ff_seed u_seed (
      .index(ff_mant_s1[LVR_VIN_W-2-:INDEX_W]),
      .seed (ff_seed_s1)
  );

  reg ff_valid_s2;
  reg [LVR_RAIL_CH_W-1:0] ff_rail_s2;
  reg [NORM_W-1:0] ff_norm_s2;
  reg [LVR_VIN_W-1:0] ff_mant_s2;
  reg [SEED_W-1:0] ff_seed_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ff_valid_s2 <= 1'b0;
      ff_rail_s2  <= {LVR_RAIL_CH_W{1'b0}};
      ff_norm_s2  <= {NORM_W{1'b0}};
      ff_mant_s2  <= {LVR_VIN_W{1'b0}};
      ff_seed_s2  <= {SEED_W{1'b0}};
    end else begin
      ff_valid_s2 <= in_valid;
      if (in_valid) begin
        ff_rail_s2 <= in_rail;
        ff_norm_s2 <= ff_norm_s1;
        ff_mant_s2 <= ff_mant_s1;
        ff_seed_s2 <= ff_seed_s1;
      end
    end
  end

  // m * y0, partial products
  reg ff_valid_s3;
  reg [LVR_RAIL_CH_W-1:0] ff_rail_s3;
  reg [NORM_W-1:0] ff_norm_s3;
  reg [SEED_W-1:0] ff_seed_s3;
  reg [LVR_VIN_W+SEED_LO_W-1:0] ff_mprod_lo_s3;
  reg [LVR_VIN_W+SEED_HI_W-1:0] ff_mprod_hi_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ff_valid_s3    <= 1'b0;
      ff_rail_s3     <= {LVR_RAIL_CH_W{1'b0}};
      ff_norm_s3     <= {NORM_W{1'b0}};
      ff_seed_s3     <= {SEED_W{1'b0}};
      ff_mprod_lo_s3 <= {(LVR_VIN_W + SEED_LO_W) {1'b0}};
      ff_mprod_hi_s3 <= {(LVR_VIN_W + SEED_HI_W) {1'b0}};
    end else begin
      ff_valid_s3 <= ff_valid_s2;
      if (ff_valid_s2) begin
        ff_rail_s3     <= ff_rail_s2;
        ff_norm_s3     <= ff_norm_s2;
        ff_seed_s3     <= ff_seed_s2;
        ff_mprod_lo_s3 <= ff_mant_s2 * ff_seed_s2[SEED_LO_W-1:0];
        ff_mprod_hi_s3 <= ff_mant_s2 * ff_seed_s2[SEED_W-1:SEED_LO_W];
      end
    end
  end

  // Residual d = 2^30 - m * y0; it stays within 24 bits signed for every code
  wire [MPROD_W-1:0] ff_resid_full_s3 = ONE - {ff_mprod_hi_s3, {SEED_LO_W{1'b0}}} -
      {{(MPROD_W - LVR_VIN_W - SEED_LO_W) {1'b0}}, ff_mprod_lo_s3};
  wire [MPROD_W-RESID_W-1:0] ff_unused_resid_s3 = ff_resid_full_s3[MPROD_W-1:RESID_W];

  reg ff_valid_s4;
  reg [LVR_RAIL_CH_W-1:0] ff_rail_s4;
  reg [NORM_W-1:0] ff_norm_s4;
  reg [SEED_W-1:0] ff_seed_s4;
  reg [RESID_W-1:0] ff_resid_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ff_valid_s4 <= 1'b0;
      ff_rail_s4  <= {LVR_RAIL_CH_W{1'b0}};
      ff_norm_s4  <= {NORM_W{1'b0}};
      ff_seed_s4  <= {SEED_W{1'b0}};
      ff_resid_s4 <= {RESID_W{1'b0}};
    end else begin
      ff_valid_s4 <= ff_valid_s3;
      if (ff_valid_s3) begin
        ff_rail_s4  <= ff_rail_s3;
        ff_norm_s4  <= ff_norm_s3;
        ff_seed_s4  <= ff_seed_s3;
        ff_resid_s4 <= ff_resid_full_s3[RESID_W-1:0];
      end
    end
  end

  // y0 * d, partial products over the low (unsigned) and high (signed) parts of d
  wire [QLO_W-1:0] ff_qprod_lo_s4 = ff_seed_s4 * ff_resid_s4[RESID_LO_W-1:0];
  wire signed [QHI_W-1:0] ff_qprod_hi_s4 = $signed(
      {1'b0, ff_seed_s4}
  ) * $signed(
      ff_resid_s4[RESID_W-1:RESID_LO_W]
  );

  reg ff_valid_s5;
  reg [LVR_RAIL_CH_W-1:0] ff_rail_s5;
  reg [NORM_W-1:0] ff_norm_s5;
  reg [SEED_W-1:0] ff_seed_s5;
  reg [QLO_W-1:0] ff_qprod_lo_s5;
  reg signed [QHI_W-1:0] ff_qprod_hi_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ff_valid_s5    <= 1'b0;
      ff_rail_s5     <= {LVR_RAIL_CH_W{1'b0}};
      ff_norm_s5     <= {NORM_W{1'b0}};
      ff_seed_s5     <= {SEED_W{1'b0}};
      ff_qprod_lo_s5 <= {QLO_W{1'b0}};
      ff_qprod_hi_s5 <= {QHI_W{1'b0}};
    end else begin
      ff_valid_s5 <= ff_valid_s4;
      if (ff_valid_s4) begin
        ff_rail_s5     <= ff_rail_s4;
        ff_norm_s5     <= ff_norm_s4;
        ff_seed_s5     <= ff_seed_s4;
        ff_qprod_lo_s5 <= ff_qprod_lo_s4;
        ff_qprod_hi_s5 <= ff_qprod_hi_s4;
      end
    end
  end

  // The low product's bits under 2^13 cannot reach 2^30, so we drop them here
  wire signed [QSUM_W-1:0] ff_qsum_s5 = ff_qprod_hi_s5 + $signed(
      {{(QSUM_W - QLO_W + RESID_LO_W) {1'b0}}, ff_qprod_lo_s5[QLO_W-1:RESID_LO_W]}
  );
  wire [RESID_LO_W-1:0] ff_unused_qprod_lo_s5 = ff_qprod_lo_s5[RESID_LO_W-1:0];

  reg ff_valid_s6;
  reg [LVR_RAIL_CH_W-1:0] ff_rail_s6;
  reg [NORM_W-1:0] ff_norm_s6;
  reg [SEED_W-1:0] ff_seed_s6;
  reg signed [CORR_W-1:0] ff_corr_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ff_valid_s6 <= 1'b0;
      ff_rail_s6  <= {LVR_RAIL_CH_W{1'b0}};
      ff_norm_s6  <= {NORM_W{1'b0}};
      ff_seed_s6  <= {SEED_W{1'b0}};
      ff_corr_s6  <= {CORR_W{1'b0}};
    end else begin
      ff_valid_s6 <= ff_valid_s5;
      if (ff_valid_s5) begin
        ff_rail_s6 <= ff_rail_s5;
        ff_norm_s6 <= ff_norm_s5;
        ff_seed_s6 <= ff_seed_s5;
        ff_corr_s6 <= ff_qsum_s5[QSUM_W-1:QSUM_SHIFT];
      end
    end
  end

  wire [QSUM_SHIFT-1:0] ff_unused_qsum_s5 = ff_qsum_s5[QSUM_SHIFT-1:0];

  // Newton result and denormalization
  wire signed [YSUM_W-1:0] ff_y1_s6 = $signed(
      {{(YSUM_W - SEED_W) {1'b0}}, ff_seed_s6}
  ) + $signed(
      {{(YSUM_W - CORR_W) {ff_corr_s6[CORR_W-1]}}, ff_corr_s6}
  );
  wire [LVR_RECIP_W-1:0] ff_recip_s6 = {{(LVR_RECIP_W - Y1_W) {1'b0}}, ff_y1_s6[Y1_W-1:0]} << ff_norm_s6;
  wire [YSUM_W-Y1_W-1:0] ff_unused_y1_s6 = ff_y1_s6[YSUM_W-1:Y1_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_rail  <= {LVR_RAIL_CH_W{1'b0}};
      out_recip <= {LVR_RECIP_W{1'b0}};
    end else begin
      out_valid <= ff_valid_s6;
      if (ff_valid_s6) begin
        out_rail  <= ff_rail_s6;
        out_recip <= ff_recip_s6;
      end
    end
  end

endmodule

`default_nettype wire
