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
  wire [LVR_VIN_W-1:0] floor_s1 = (in_vin < VIN_FLOOR) ? VIN_FLOOR : in_vin;
  reg [NORM_W-1:0] norm_s1;
  reg [LVR_VIN_W-1:0] mant_s1;

  always @(*) begin
    if (floor_s1[LVR_VIN_W-1]) begin
      norm_s1 = 2'd0;
      mant_s1 = floor_s1;
    end else if (floor_s1[LVR_VIN_W-2]) begin
      norm_s1 = 2'd1;
      mant_s1 = {floor_s1[LVR_VIN_W-2:0], 1'b0};
    end else if (floor_s1[LVR_VIN_W-3]) begin
      norm_s1 = 2'd2;
      mant_s1 = {floor_s1[LVR_VIN_W-3:0], 2'b0};
    end else begin
      norm_s1 = 2'd3;
      mant_s1 = {floor_s1[LVR_VIN_W-4:0], 3'b0};
    end
  end

  wire [SEED_W-1:0] seed_s1;

  lvr_ff_seed u_seed (
      .index(mant_s1[LVR_VIN_W-2-:INDEX_W]),
      .seed (seed_s1)
  );

  reg valid_s2;
  reg [LVR_RAIL_CH_W-1:0] rail_s2;
  reg [NORM_W-1:0] norm_s2;
  reg [LVR_VIN_W-1:0] mant_s2;
  reg [SEED_W-1:0] seed_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      rail_s2  <= {LVR_RAIL_CH_W{1'b0}};
      norm_s2  <= {NORM_W{1'b0}};
      mant_s2  <= {LVR_VIN_W{1'b0}};
      seed_s2  <= {SEED_W{1'b0}};
    end else begin
      valid_s2 <= in_valid;
      if (in_valid) begin
        rail_s2 <= in_rail;
        norm_s2 <= norm_s1;
        mant_s2 <= mant_s1;
        seed_s2 <= seed_s1;
      end
    end
  end

  // m * y0, partial products
  reg valid_s3;
  reg [LVR_RAIL_CH_W-1:0] rail_s3;
  reg [NORM_W-1:0] norm_s3;
  reg [SEED_W-1:0] seed_s3;
  reg [LVR_VIN_W+SEED_LO_W-1:0] mprod_lo_s3;
  reg [LVR_VIN_W+SEED_HI_W-1:0] mprod_hi_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3    <= 1'b0;
      rail_s3     <= {LVR_RAIL_CH_W{1'b0}};
      norm_s3     <= {NORM_W{1'b0}};
      seed_s3     <= {SEED_W{1'b0}};
      mprod_lo_s3 <= {(LVR_VIN_W + SEED_LO_W) {1'b0}};
      mprod_hi_s3 <= {(LVR_VIN_W + SEED_HI_W) {1'b0}};
    end else begin
      valid_s3 <= valid_s2;
      if (valid_s2) begin
        rail_s3     <= rail_s2;
        norm_s3     <= norm_s2;
        seed_s3     <= seed_s2;
        mprod_lo_s3 <= mant_s2 * seed_s2[SEED_LO_W-1:0];
        mprod_hi_s3 <= mant_s2 * seed_s2[SEED_W-1:SEED_LO_W];
      end
    end
  end

  // Residual d = 2^30 - m * y0; it stays within 24 bits signed for every code
  wire [MPROD_W-1:0] resid_full_s3 = ONE - {mprod_hi_s3, {SEED_LO_W{1'b0}}} -
      {{(MPROD_W - LVR_VIN_W - SEED_LO_W) {1'b0}}, mprod_lo_s3};
  wire [MPROD_W-RESID_W-1:0] unused_resid_s3 = resid_full_s3[MPROD_W-1:RESID_W];

  reg valid_s4;
  reg [LVR_RAIL_CH_W-1:0] rail_s4;
  reg [NORM_W-1:0] norm_s4;
  reg [SEED_W-1:0] seed_s4;
  reg [RESID_W-1:0] resid_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
      rail_s4  <= {LVR_RAIL_CH_W{1'b0}};
      norm_s4  <= {NORM_W{1'b0}};
      seed_s4  <= {SEED_W{1'b0}};
      resid_s4 <= {RESID_W{1'b0}};
    end else begin
      valid_s4 <= valid_s3;
      if (valid_s3) begin
        rail_s4  <= rail_s3;
        norm_s4  <= norm_s3;
        seed_s4  <= seed_s3;
        resid_s4 <= resid_full_s3[RESID_W-1:0];
      end
    end
  end

  // y0 * d, partial products over the low (unsigned) and high (signed) parts of d
  wire [QLO_W-1:0] qprod_lo_s4 = seed_s4 * resid_s4[RESID_LO_W-1:0];
  wire signed [QHI_W-1:0] qprod_hi_s4 = $signed(
      {1'b0, seed_s4}
  ) * $signed(
      resid_s4[RESID_W-1:RESID_LO_W]
  );

  reg valid_s5;
  reg [LVR_RAIL_CH_W-1:0] rail_s5;
  reg [NORM_W-1:0] norm_s5;
  reg [SEED_W-1:0] seed_s5;
  reg [QLO_W-1:0] qprod_lo_s5;
  reg signed [QHI_W-1:0] qprod_hi_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5    <= 1'b0;
      rail_s5     <= {LVR_RAIL_CH_W{1'b0}};
      norm_s5     <= {NORM_W{1'b0}};
      seed_s5     <= {SEED_W{1'b0}};
      qprod_lo_s5 <= {QLO_W{1'b0}};
      qprod_hi_s5 <= {QHI_W{1'b0}};
    end else begin
      valid_s5 <= valid_s4;
      if (valid_s4) begin
        rail_s5     <= rail_s4;
        norm_s5     <= norm_s4;
        seed_s5     <= seed_s4;
        qprod_lo_s5 <= qprod_lo_s4;
        qprod_hi_s5 <= qprod_hi_s4;
      end
    end
  end

  // The low product's bits under 2^13 cannot reach 2^30, so we drop them here
  wire signed [QSUM_W-1:0] qsum_s5 = qprod_hi_s5 + $signed(
      {{(QSUM_W - QLO_W + RESID_LO_W) {1'b0}}, qprod_lo_s5[QLO_W-1:RESID_LO_W]}
  );
  wire [RESID_LO_W-1:0] unused_qprod_lo_s5 = qprod_lo_s5[RESID_LO_W-1:0];

  reg valid_s6;
  reg [LVR_RAIL_CH_W-1:0] rail_s6;
  reg [NORM_W-1:0] norm_s6;
  reg [SEED_W-1:0] seed_s6;
  reg signed [CORR_W-1:0] corr_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6 <= 1'b0;
      rail_s6  <= {LVR_RAIL_CH_W{1'b0}};
      norm_s6  <= {NORM_W{1'b0}};
      seed_s6  <= {SEED_W{1'b0}};
      corr_s6  <= {CORR_W{1'b0}};
    end else begin
      valid_s6 <= valid_s5;
      if (valid_s5) begin
        rail_s6 <= rail_s5;
        norm_s6 <= norm_s5;
        seed_s6 <= seed_s5;
        corr_s6 <= qsum_s5[QSUM_W-1:QSUM_SHIFT];
      end
    end
  end

  wire [QSUM_SHIFT-1:0] unused_qsum_s5 = qsum_s5[QSUM_SHIFT-1:0];

  // Newton result and denormalization
  wire signed [YSUM_W-1:0] y1_s6 = $signed(
      {2'b0, seed_s6}
  ) + $signed(
      {{(YSUM_W - CORR_W) {corr_s6[CORR_W-1]}}, corr_s6}
  );
  wire [LVR_RECIP_W-1:0] recip_s6 = {{(LVR_RECIP_W - Y1_W) {1'b0}}, y1_s6[Y1_W-1:0]} << norm_s6;
  wire [YSUM_W-Y1_W-1:0] unused_y1_s6 = y1_s6[YSUM_W-1:Y1_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_rail  <= {LVR_RAIL_CH_W{1'b0}};
      out_recip <= {LVR_RECIP_W{1'b0}};
    end else begin
      out_valid <= valid_s6;
      if (valid_s6) begin
        out_rail  <= rail_s6;
        out_recip <= recip_s6;
      end
    end
  end

endmodule

`default_nettype wire
