`default_nettype none

// Current slopes of every phase for the estimate: (Vin - Vout) / L while
// high, Vout / L while low and (Vout + VF) / L while off, in 2^-12 current
// LSB per cycle. One pipeline serves every phase and slope in turn, so a
// result is a * 2^14 / (25 l) through the feed-forward reciprocal with every
// step rounded down, and each slope is written 15 cycles after its operands.
module lvr_isn_slope #(
    parameter integer NUM_RAILS  = 1,
    parameter integer NUM_PHASES = 6
) (
    clk,
    rst_n,
    ff_vin,
    ref_dac,
    reg_cfg_isn,
    reg_phase_map,
    reg_ph_ind,
    slope_up,
    slope_low,
    slope_off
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
  localparam integer PTR_W = (N > 1) ? $clog2(N) : 1;
  localparam integer LAST_PHASE = N - 1;
  localparam [PTR_W-1:0] PTR_LAST = LAST_PHASE[PTR_W-1:0];

  // Operand widths
  localparam integer SLOPE_W = 22;
  localparam integer A_W = 17;
  localparam integer X_W = 15;
  localparam integer MANT_W = LVR_VIN_W;
  localparam integer EXP_W = 5;
  localparam integer RMAN_W = 18;
  localparam integer RMAN_LSB = 2;
  localparam integer SPLIT = 9;
  localparam integer PP_W = A_W + SPLIT;
  localparam integer PROD_W = A_W + RMAN_W;
  localparam integer SH_W = 5;
  localparam integer RECIP_DELAY = 6;
  localparam integer SEL_W = 2;

  localparam [SEL_W-1:0] SEL_UP = 2'd0;
  localparam [SEL_W-1:0] SEL_LOW = 2'd1;
  localparam [SEL_W-1:0] SEL_OFF = 2'd2;
  localparam [EXP_W-1:0] MANT_TOP = 5'd11;
  localparam [SH_W-1:0] SH_BASE = 5'd14;
  localparam [MANT_W:0] MANT_WRAP = 13'd4096;
  localparam [MANT_W-1:0] MANT_HALF = 12'd2048;
  localparam [SLOPE_W-1:0] SLOPE_MAX = {SLOPE_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire [R*LVR_VIN_W-1:0] ff_vin;
  input wire [R*LVR_DAC_W-1:0] ref_dac;
  input wire [R*LVR_CISN_W-1:0] reg_cfg_isn;
  input wire [N-1:0] reg_phase_map;
  input wire [N*LVR_IND_W-1:0] reg_ph_ind;
  output reg [N*SLOPE_W-1:0] slope_up;
  output reg [N*SLOPE_W-1:0] slope_low;
  output reg [N*SLOPE_W-1:0] slope_off;

  function [EXP_W-1:0] lead;
    input [X_W-1:0] value;
    integer b;
    begin
      lead = {EXP_W{1'b0}};
      for (b = 0; b < X_W; b = b + 1) if (value[b]) lead = b[EXP_W-1:0];
    end
  endfunction

  // Phase and slope pointer
  reg [PTR_W-1:0] slp_ptr_q;
  reg [SEL_W-1:0] slp_sel_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slp_ptr_q <= {PTR_W{1'b0}};
      slp_sel_q <= SEL_UP;
    end else if (slp_sel_q == SEL_OFF) begin
      slp_sel_q <= SEL_UP;
      slp_ptr_q <= (slp_ptr_q == PTR_LAST) ? {PTR_W{1'b0}} : slp_ptr_q + 1'b1;
    end else begin
      slp_sel_q <= slp_sel_q + 1'b1;
    end
  end

  // Operand select
  wire slp_rail_s0;

  generate
    if (R > 1) begin : g_map
      assign slp_rail_s0 = reg_phase_map[slp_ptr_q];
    end else begin : g_one_rail
      assign slp_rail_s0 = 1'b0;

      // One rail: PHASE_MAP reads as zero and is not used
      wire unused_map = ^reg_phase_map;
    end
  endgenerate

  wire [LVR_CISN_W-1:0] slp_cfg_s0 = reg_cfg_isn[slp_rail_s0*LVR_CISN_W+:LVR_CISN_W];
  wire [LVR_CISN_W-LVR_VF_W-1:0] unused_cfg = slp_cfg_s0[LVR_CISN_W-1:LVR_CISN_VF+LVR_VF_W];

  reg [PTR_W-1:0] slp_ptr_s1;
  reg [SEL_W-1:0] slp_sel_s1;
  reg [LVR_IND_W-1:0] slp_ind_s1;
  reg [LVR_VIN_W-1:0] slp_vin_s1;
  reg [LVR_DAC_W-1:0] slp_dac_s1;
  reg [LVR_VF_W-1:0] slp_vf_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slp_ptr_s1 <= {PTR_W{1'b0}};
      slp_sel_s1 <= SEL_UP;
      slp_ind_s1 <= {LVR_IND_W{1'b0}};
      slp_vin_s1 <= {LVR_VIN_W{1'b0}};
      slp_dac_s1 <= {LVR_DAC_W{1'b0}};
      slp_vf_s1  <= {LVR_VF_W{1'b0}};
    end else begin
      slp_ptr_s1 <= slp_ptr_q;
      slp_sel_s1 <= slp_sel_q;
      slp_ind_s1 <= reg_ph_ind[slp_ptr_q*LVR_IND_W+:LVR_IND_W];
      slp_vin_s1 <= ff_vin[slp_rail_s0*LVR_VIN_W+:LVR_VIN_W];
      slp_dac_s1 <= ref_dac[slp_rail_s0*LVR_DAC_W+:LVR_DAC_W];
      slp_vf_s1  <= slp_cfg_s0[LVR_CISN_VF+:LVR_VF_W];
    end
  end

  // Voltage across the inductor and 25 l
  wire signed [A_W+1:0] slp_vup_s1 = $signed(
      {3'b0, slp_vin_s1, 4'd0}
  ) + $signed(
      {5'b0, slp_vin_s1, 2'd0}
  ) - $signed(
      {6'b0, slp_dac_s1}
  );
  wire [A_W:0] slp_voff_s1 = {5'd0, slp_dac_s1} + {6'd0, slp_vf_s1};
  wire [LVR_IND_W-1:0] slp_l_s1 = (slp_ind_s1 == {LVR_IND_W{1'b0}}) ?
      {{(LVR_IND_W - 1) {1'b0}}, 1'b1} : slp_ind_s1;
  wire [X_W-1:0] slp_x_s1 = {1'b0, slp_l_s1, 4'd0} + {2'b0, slp_l_s1, 3'd0} + {5'd0, slp_l_s1};

  reg [A_W-1:0] slp_a_s1;

  always @(*) begin
    case (slp_sel_s1)
      SEL_UP:  slp_a_s1 = slp_vup_s1[A_W+1] ? {A_W{1'b0}} : slp_vup_s1[A_W-1:0];
      SEL_LOW: slp_a_s1 = {{(A_W - LVR_DAC_W) {1'b0}}, slp_dac_s1};
      default: slp_a_s1 = slp_voff_s1[A_W-1:0];
    endcase
  end

  wire unused_a_s1 = ^{slp_vup_s1[A_W], slp_voff_s1[A_W]};

  reg [PTR_W-1:0] slp_ptr_s2;
  reg [SEL_W-1:0] slp_sel_s2;
  reg [A_W-1:0] slp_a_s2;
  reg [X_W-1:0] slp_x_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slp_ptr_s2 <= {PTR_W{1'b0}};
      slp_sel_s2 <= SEL_UP;
      slp_a_s2   <= {A_W{1'b0}};
      slp_x_s2   <= {X_W{1'b0}};
    end else begin
      slp_ptr_s2 <= slp_ptr_s1;
      slp_sel_s2 <= slp_sel_s1;
      slp_a_s2   <= slp_a_s1;
      slp_x_s2   <= slp_x_s1;
    end
  end

  // Leading one of 25 l; it lies between bits 4 and 14
  reg [PTR_W-1:0] slp_ptr_s3;
  reg [SEL_W-1:0] slp_sel_s3;
  reg [  A_W-1:0] slp_a_s3;
  reg [  X_W-1:0] slp_x_s3;
  reg [EXP_W-1:0] slp_lead_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slp_ptr_s3  <= {PTR_W{1'b0}};
      slp_sel_s3  <= SEL_UP;
      slp_a_s3    <= {A_W{1'b0}};
      slp_x_s3    <= {X_W{1'b0}};
      slp_lead_s3 <= {EXP_W{1'b0}};
    end else begin
      slp_ptr_s3  <= slp_ptr_s2;
      slp_sel_s3  <= slp_sel_s2;
      slp_a_s3    <= slp_a_s2;
      slp_x_s3    <= slp_x_s2;
      slp_lead_s3 <= lead(slp_x_s2);
    end
  end

  // Mantissa of 12 bits, truncated with a sticky bit for the round-up;
  // the exponent is the shift, signed
  wire slp_big_s3 = (slp_lead_s3 >= MANT_TOP);
  wire [EXP_W-1:0] slp_down_s3 = slp_lead_s3 - MANT_TOP;
  wire [EXP_W-1:0] slp_up_s3 = MANT_TOP - slp_lead_s3;
  wire [X_W-1:0] slp_shift_s3 = slp_big_s3 ? (slp_x_s3 >> slp_down_s3) : (slp_x_s3 << slp_up_s3);
  wire [X_W-MANT_W-1:0] unused_shift_s3 = slp_shift_s3[X_W-1:MANT_W];
  wire [X_W-1:0] slp_mask_s3 = ~({X_W{1'b1}} << slp_down_s3);
  wire slp_sticky_s3 = slp_big_s3 && ((slp_x_s3 & slp_mask_s3) != {X_W{1'b0}});
  wire [EXP_W-1:0] slp_exp_s3 = slp_big_s3 ? slp_down_s3 : (~slp_up_s3 + 1'b1);

  reg [PTR_W-1:0] slp_ptr_s4;
  reg [SEL_W-1:0] slp_sel_s4;
  reg [A_W-1:0] slp_a_s4;
  reg [MANT_W-1:0] slp_mant_s4;
  reg slp_sticky_s4;
  reg [EXP_W-1:0] slp_exp_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slp_ptr_s4    <= {PTR_W{1'b0}};
      slp_sel_s4    <= SEL_UP;
      slp_a_s4      <= {A_W{1'b0}};
      slp_mant_s4   <= {MANT_W{1'b0}};
      slp_sticky_s4 <= 1'b0;
      slp_exp_s4    <= {EXP_W{1'b0}};
    end else begin
      slp_ptr_s4    <= slp_ptr_s3;
      slp_sel_s4    <= slp_sel_s3;
      slp_a_s4      <= slp_a_s3;
      slp_mant_s4   <= slp_shift_s3[MANT_W-1:0];
      slp_sticky_s4 <= slp_sticky_s3;
      slp_exp_s4    <= slp_exp_s3;
    end
  end

  // Round-up; 4096 becomes 2048 with the exponent one higher, and the final
  // shift 14 + x is formed here
  wire [MANT_W:0] slp_mant_up_s4 = {1'b0, slp_mant_s4} + {{MANT_W{1'b0}}, slp_sticky_s4};
  wire slp_wrap_s4 = (slp_mant_up_s4 == MANT_WRAP);

  reg [PTR_W-1:0] slp_ptr_s5;
  reg [SEL_W-1:0] slp_sel_s5;
  reg [A_W-1:0] slp_a_s5;
  reg [MANT_W-1:0] slp_mant_s5;
  reg [SH_W-1:0] slp_sh_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slp_ptr_s5  <= {PTR_W{1'b0}};
      slp_sel_s5  <= SEL_UP;
      slp_a_s5    <= {A_W{1'b0}};
      slp_mant_s5 <= {MANT_W{1'b0}};
      slp_sh_s5   <= {SH_W{1'b0}};
    end else begin
      slp_ptr_s5  <= slp_ptr_s4;
      slp_sel_s5  <= slp_sel_s4;
      slp_a_s5    <= slp_a_s4;
      slp_mant_s5 <= slp_wrap_s4 ? MANT_HALF : slp_mant_up_s4[MANT_W-1:0];
      slp_sh_s5   <= SH_BASE + slp_exp_s4 + {{(SH_W - 1) {1'b0}}, slp_wrap_s4};
    end
  end

  // Reciprocal of the mantissa, six cycles
  wire unused_recip_valid;
  wire [LVR_RAIL_CH_W-1:0] unused_recip_rail;
  wire [LVR_RECIP_W-1:0] slp_recip_s11;

  lvr_ff_recip u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_rail  ({LVR_RAIL_CH_W{1'b0}}),
      .in_vin   (slp_mant_s5),
      .out_valid(unused_recip_valid),
      .out_rail (unused_recip_rail),
      .out_recip(slp_recip_s11)
  );

  // Wait for the reciprocal
  localparam integer WAIT_W = PTR_W + SEL_W + A_W + SH_W;
  localparam integer WAIT_DEPTH = RECIP_DELAY;

  reg [WAIT_W*WAIT_DEPTH-1:0] slp_wait_q;
  wire [WAIT_W-1:0] slp_wait_in = {slp_ptr_s5, slp_sel_s5, slp_a_s5, slp_sh_s5};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) slp_wait_q <= {(WAIT_W * WAIT_DEPTH) {1'b0}};
    else slp_wait_q <= {slp_wait_q[WAIT_W*(WAIT_DEPTH-1)-1:0], slp_wait_in};
  end

  wire [WAIT_W-1:0] slp_wait_s11 = slp_wait_q[WAIT_W*(WAIT_DEPTH-1)+:WAIT_W];
  wire [PTR_W-1:0] slp_ptr_s11 = slp_wait_s11[WAIT_W-1-:PTR_W];
  wire [SEL_W-1:0] slp_sel_s11 = slp_wait_s11[A_W+SH_W+:SEL_W];
  wire [A_W-1:0] slp_a_s11 = slp_wait_s11[SH_W+:A_W];
  wire [SH_W-1:0] slp_sh_s11 = slp_wait_s11[SH_W-1:0];
  wire [RMAN_W-1:0] slp_rman_s11 = slp_recip_s11[RMAN_LSB+:RMAN_W];
  wire [LVR_RECIP_W-RMAN_W-1:0] unused_recip_bits = {
    slp_recip_s11[LVR_RECIP_W-1:RMAN_LSB+RMAN_W], slp_recip_s11[RMAN_LSB-1:0]
  };

  // Product partial products
  reg [PTR_W-1:0] slp_ptr_s12;
  reg [SEL_W-1:0] slp_sel_s12;
  reg [PP_W-1:0] slp_pp_lo_s12;
  reg [PP_W-1:0] slp_pp_hi_s12;
  reg [SH_W-1:0] slp_sh_s12;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slp_ptr_s12   <= {PTR_W{1'b0}};
      slp_sel_s12   <= SEL_UP;
      slp_pp_lo_s12 <= {PP_W{1'b0}};
      slp_pp_hi_s12 <= {PP_W{1'b0}};
      slp_sh_s12    <= {SH_W{1'b0}};
    end else begin
      slp_ptr_s12   <= slp_ptr_s11;
      slp_sel_s12   <= slp_sel_s11;
      slp_pp_lo_s12 <= slp_a_s11 * slp_rman_s11[SPLIT-1:0];
      slp_pp_hi_s12 <= slp_a_s11 * slp_rman_s11[RMAN_W-1:SPLIT];
      slp_sh_s12    <= slp_sh_s11;
    end
  end

  wire [PROD_W-1:0] slp_prod_s12 = {slp_pp_hi_s12, {SPLIT{1'b0}}} +
      {{(PROD_W - PP_W) {1'b0}}, slp_pp_lo_s12};

  reg [PTR_W-1:0] slp_ptr_s13;
  reg [SEL_W-1:0] slp_sel_s13;
  reg [PROD_W-1:0] slp_prod_s13;
  reg [SH_W-1:0] slp_sh_s13;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slp_ptr_s13  <= {PTR_W{1'b0}};
      slp_sel_s13  <= SEL_UP;
      slp_prod_s13 <= {PROD_W{1'b0}};
      slp_sh_s13   <= {SH_W{1'b0}};
    end else begin
      slp_ptr_s13  <= slp_ptr_s12;
      slp_sel_s13  <= slp_sel_s12;
      slp_prod_s13 <= slp_prod_s12;
      slp_sh_s13   <= slp_sh_s12;
    end
  end

  wire [PROD_W-1:0] slp_shifted_s13 = slp_prod_s13 >> slp_sh_s13;
  wire slp_sat_s13 = (slp_shifted_s13[PROD_W-1:SLOPE_W] != {(PROD_W - SLOPE_W) {1'b0}});

  reg [PTR_W-1:0] slp_ptr_s14;
  reg [SEL_W-1:0] slp_sel_s14;
  reg [SLOPE_W-1:0] slp_value_s14;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slp_ptr_s14   <= {PTR_W{1'b0}};
      slp_sel_s14   <= SEL_UP;
      slp_value_s14 <= {SLOPE_W{1'b0}};
    end else begin
      slp_ptr_s14   <= slp_ptr_s13;
      slp_sel_s14   <= slp_sel_s13;
      slp_value_s14 <= slp_sat_s13 ? SLOPE_MAX : slp_shifted_s13[SLOPE_W-1:0];
    end
  end

  // The pipeline leaves reset holding no real entry, so nothing is written
  // back until the entry of the first cycle after reset reaches stage 14.
  localparam integer FILL_W = 4;
  localparam [FILL_W-1:0] FILL_LAST = 4'd14;

  reg [FILL_W-1:0] slp_fill_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) slp_fill_q <= {FILL_W{1'b0}};
    else if (slp_fill_q != FILL_LAST) slp_fill_q <= slp_fill_q + 1'b1;
  end

  wire slp_live_s14 = (slp_fill_q == FILL_LAST);

  genvar p;
  generate
    for (p = 0; p < N; p = p + 1) begin : g_slope
      localparam [PTR_W-1:0] PHASE = p;
      wire slp_here = slp_live_s14 && (slp_ptr_s14 == PHASE);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slope_up[p*SLOPE_W+:SLOPE_W]  <= {SLOPE_W{1'b0}};
          slope_low[p*SLOPE_W+:SLOPE_W] <= {SLOPE_W{1'b0}};
          slope_off[p*SLOPE_W+:SLOPE_W] <= {SLOPE_W{1'b0}};
        end else if (slp_here) begin
          if (slp_sel_s14 == SEL_UP) slope_up[p*SLOPE_W+:SLOPE_W] <= slp_value_s14;
          if (slp_sel_s14 == SEL_LOW) slope_low[p*SLOPE_W+:SLOPE_W] <= slp_value_s14;
          if (slp_sel_s14 == SEL_OFF) slope_off[p*SLOPE_W+:SLOPE_W] <= slp_value_s14;
        end
      end
    end
  endgenerate

endmodule

`default_nettype wire
