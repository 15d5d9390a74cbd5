`default_nettype none

// Overlap on-time cap of every phase: the time its current needs to climb
// from the end of its last sampled pulse to the overcurrent limit, that is
// (I_lim - i) * L * 200 / (20 Vin - Vref) less the part of the sampled pulse
// after its strobe. One pipeline visits the phases in turn, a phase per
// cycle. We divide through the feed-forward reciprocal unit: the voltage is
// normalized to a 12-bit mantissa rounded up and the product and reciprocal
// are truncated, so every step rounds the cap down and it never exceeds the
// exact value. A phase's cap is written 14 cycles after its inputs are taken.
module lvr_nlt_cap #(
    parameter integer NUM_RAILS  = 1,
    parameter integer NUM_PHASES = 6
) (
    clk,
    rst_n,
    ref_dac,
    reg_cfg_prot,
    reg_phase_map,
    reg_ph_ind,
    isn_valid,
    isn_phase,
    isn_retire,
    isn_mid,
    isn_ton,
    ff_vin,
    nlt_cap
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
  localparam integer DIFF_W = LVR_I_W + 1;
  localparam integer DI_W = LVR_I_W;
  localparam integer L200_W = 18;
  localparam integer V_W = 18;
  localparam integer VMAG_W = V_W - 1;
  localparam integer MANT_W = LVR_VIN_W;
  localparam integer EXP_W = 6;
  localparam integer MANT_MSB = MANT_W - 1;
  localparam [EXP_W-1:0] MANT_TOP = MANT_MSB[EXP_W-1:0];
  localparam integer NUM_W = DI_W + L200_W;
  localparam integer NUM_LZ_W = 6;
  localparam integer NMAN_W = 18;
  localparam integer NSH_W = 5;
  localparam integer NMAN_MSB = NMAN_W - 1;
  localparam [NUM_LZ_W-1:0] NMAN_TOP = NMAN_MSB[NUM_LZ_W-1:0];
  localparam integer SPLIT = 9;
  localparam integer PP_W = DI_W + SPLIT;
  localparam integer RMAN_W = 18;
  localparam integer PP2_W = NMAN_W + SPLIT;
  localparam integer PROD_W = NMAN_W + RMAN_W;
  localparam integer SH_W = 6;
  localparam integer RECIP_DELAY = 6;
  localparam integer TAIL_W = LVR_CAP_W;
  localparam integer ON_W = LVR_TON_W - 4;

  // 2^30 / m with m in [2048, 4095] is at most 2^19, so R[19:2] keeps 18
  // bits and the bits above 19 are zero
  localparam integer RMAN_LSB = 2;
  localparam integer SHIFT_BASE = 30 - RMAN_LSB;
  localparam [SH_W-1:0] SH_BASE = SHIFT_BASE[SH_W-1:0];
  localparam [MANT_W:0] MANT_WRAP = 13'd4096;
  localparam [MANT_W-1:0] MANT_HALF = 12'd2048;
  localparam [LVR_CAP_W-1:0] CAP_OPEN = {LVR_CAP_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire [R*LVR_DAC_W-1:0] ref_dac;
  input wire [R*LVR_CPROT_W-1:0] reg_cfg_prot;
  input wire [N-1:0] reg_phase_map;
  input wire [N*LVR_IND_W-1:0] reg_ph_ind;
  input wire isn_valid;
  input wire [LVR_PH_CH_W-1:0] isn_phase;
  input wire isn_retire;
  input wire [LVR_I_W-1:0] isn_mid;
  input wire [LVR_TON_W-1:0] isn_ton;
  input wire [R*LVR_VIN_W-1:0] ff_vin;
  output reg [N*LVR_CAP_W-1:0] nlt_cap;

  // Position of the leading one; zero for a zero operand
  function [EXP_W-1:0] lead_v;
    input [VMAG_W-1:0] value;
    integer b;
    begin
      lead_v = {EXP_W{1'b0}};
      for (b = 0; b < VMAG_W; b = b + 1) if (value[b]) lead_v = b[EXP_W-1:0];
    end
  endfunction

  function [NUM_LZ_W-1:0] lead_n;
    input [NUM_W-1:0] value;
    integer b;
    begin
      lead_n = {NUM_LZ_W{1'b0}};
      for (b = 0; b < NUM_W; b = b + 1) if (value[b]) lead_n = b[NUM_LZ_W-1:0];
    end
  endfunction

  // Time from the strobe cycle to the fall of the sampled pulse
  wire [ON_W-1:0] nlt_on = isn_ton[LVR_TON_W-1:4];
  wire [ON_W:0] nlt_on_mid = {1'b0, nlt_on} + 17'd32;
  wire [ON_W:0] nlt_on_lead = {1'b0, nlt_on_mid[ON_W:6], 5'd0};
  wire [ON_W:0] nlt_after = {1'b0, nlt_on} - nlt_on_lead;
  wire unused_ton = ^{isn_ton[3:0], nlt_on_mid[5:0], nlt_after[ON_W]};

  // Last sample of every phase; a retirement clears it
  reg [N*LVR_I_W-1:0] nlt_mid_q;
  reg [N*TAIL_W-1:0] nlt_tail_q;

  genvar p;
  generate
    for (p = 0; p < N; p = p + 1) begin : g_sample
      localparam [LVR_PH_CH_W-1:0] PHASE_CH = p;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          nlt_mid_q[p*LVR_I_W+:LVR_I_W] <= {LVR_I_W{1'b0}};
          nlt_tail_q[p*TAIL_W+:TAIL_W]  <= {TAIL_W{1'b0}};
        end else if (isn_valid && (isn_phase == PHASE_CH)) begin
          nlt_mid_q[p*LVR_I_W+:LVR_I_W] <= isn_retire ? {LVR_I_W{1'b0}} : isn_mid;
          nlt_tail_q[p*TAIL_W+:TAIL_W]  <= isn_retire ? {TAIL_W{1'b0}} : nlt_after[TAIL_W-1:0];
        end
      end
    end
  endgenerate

  // Phase pointer
  reg [PTR_W-1:0] nlt_ptr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) nlt_ptr_q <= {PTR_W{1'b0}};
    else if (nlt_ptr_q == PTR_LAST) nlt_ptr_q <= {PTR_W{1'b0}};
    else nlt_ptr_q <= nlt_ptr_q + 1'b1;
  end

  // Operand select
  wire nlt_rail_s0;

  generate
    if (R > 1) begin : g_map
      assign nlt_rail_s0 = reg_phase_map[nlt_ptr_q];
    end else begin : g_one_rail
      assign nlt_rail_s0 = 1'b0;

      // One rail: PHASE_MAP reads as zero and is not used
      wire unused_map = ^reg_phase_map;
    end
  endgenerate

  wire [LVR_OC_LIM_W-1:0] nlt_lim_s0 = reg_cfg_prot[nlt_rail_s0*LVR_CPROT_W+LVR_CPROT_OC_LIM+:LVR_OC_LIM_W];

  reg [PTR_W-1:0] nlt_ptr_s1;
  reg [LVR_I_W-1:0] nlt_i_s1;
  reg [LVR_IND_W-1:0] nlt_ind_s1;
  reg [LVR_OC_LIM_W-1:0] nlt_lim_s1;
  reg [LVR_VIN_W-1:0] nlt_vin_s1;
  reg [LVR_DAC_W-1:0] nlt_dac_s1;
  reg [TAIL_W-1:0] nlt_tail_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nlt_ptr_s1 <= {PTR_W{1'b0}};
      nlt_i_s1 <= {LVR_I_W{1'b0}};
      nlt_ind_s1 <= {LVR_IND_W{1'b0}};
      nlt_lim_s1 <= {LVR_OC_LIM_W{1'b0}};
      nlt_vin_s1 <= {LVR_VIN_W{1'b0}};
      nlt_dac_s1 <= {LVR_DAC_W{1'b0}};
      nlt_tail_s1 <= {TAIL_W{1'b0}};
    end else begin
      nlt_ptr_s1 <= nlt_ptr_q;
      nlt_i_s1 <= nlt_mid_q[nlt_ptr_q*LVR_I_W+:LVR_I_W];
      nlt_ind_s1 <= reg_ph_ind[nlt_ptr_q*LVR_IND_W+:LVR_IND_W];
      nlt_lim_s1 <= nlt_lim_s0;
      nlt_vin_s1 <= ff_vin[nlt_rail_s0*LVR_VIN_W+:LVR_VIN_W];
      nlt_dac_s1 <= ref_dac[nlt_rail_s0*LVR_DAC_W+:LVR_DAC_W];
      nlt_tail_s1 <= nlt_tail_q[nlt_ptr_q*TAIL_W+:TAIL_W];
    end
  end

  // Current headroom, L x 200 and the voltage across the inductor
  wire signed [DIFF_W-1:0] nlt_diff_s1 = $signed(
      {{(DIFF_W - LVR_OC_LIM_W) {1'b0}}, nlt_lim_s1}
  ) - $signed(
      {nlt_i_s1[LVR_I_W-1], nlt_i_s1}
  );
  wire nlt_full_s1 = nlt_diff_s1[DIFF_W-1] || (nlt_diff_s1 == {DIFF_W{1'b0}});
  wire [L200_W-1:0] nlt_l200_s1 = {1'b0, nlt_ind_s1, 7'd0} + {2'b0, nlt_ind_s1, 6'd0} +
      {5'd0, nlt_ind_s1, 3'd0};
  wire signed [V_W-1:0] nlt_v_s1 = $signed(
      {2'b0, nlt_vin_s1, 4'd0}
  ) + $signed(
      {4'b0, nlt_vin_s1, 2'd0}
  ) - $signed(
      {5'b0, nlt_dac_s1}
  );

  reg [PTR_W-1:0] nlt_ptr_s2;
  reg [TAIL_W-1:0] nlt_tail_s2;
  reg [DI_W-1:0] nlt_di_s2;
  reg nlt_full_s2;
  reg [L200_W-1:0] nlt_l200_s2;
  reg nlt_lzero_s2;
  reg signed [V_W-1:0] nlt_v_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nlt_ptr_s2   <= {PTR_W{1'b0}};
      nlt_tail_s2  <= {TAIL_W{1'b0}};
      nlt_di_s2    <= {DI_W{1'b0}};
      nlt_full_s2  <= 1'b0;
      nlt_l200_s2  <= {L200_W{1'b0}};
      nlt_lzero_s2 <= 1'b0;
      nlt_v_s2     <= {V_W{1'b0}};
    end else begin
      nlt_ptr_s2   <= nlt_ptr_s1;
      nlt_tail_s2  <= nlt_tail_s1;
      nlt_di_s2    <= nlt_diff_s1[DI_W-1:0];
      nlt_full_s2  <= nlt_full_s1;
      nlt_l200_s2  <= nlt_l200_s1;
      nlt_lzero_s2 <= (nlt_ind_s1 == {LVR_IND_W{1'b0}});
      nlt_v_s2     <= nlt_v_s1;
    end
  end

  // Numerator partial products; leading one of the voltage
  wire nlt_open_s2 = nlt_lzero_s2 || nlt_v_s2[V_W-1] || (nlt_v_s2 == {V_W{1'b0}});

  reg [PTR_W-1:0] nlt_ptr_s3;
  reg [TAIL_W-1:0] nlt_tail_s3;
  reg [PP_W-1:0] nlt_pp_lo_s3;
  reg [PP_W-1:0] nlt_pp_hi_s3;
  reg nlt_full_s3;
  reg nlt_open_s3;
  reg [VMAG_W-1:0] nlt_v_s3;
  reg [EXP_W-1:0] nlt_vlead_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nlt_ptr_s3   <= {PTR_W{1'b0}};
      nlt_tail_s3  <= {TAIL_W{1'b0}};
      nlt_pp_lo_s3 <= {PP_W{1'b0}};
      nlt_pp_hi_s3 <= {PP_W{1'b0}};
      nlt_full_s3  <= 1'b0;
      nlt_open_s3  <= 1'b0;
      nlt_v_s3     <= {VMAG_W{1'b0}};
      nlt_vlead_s3 <= {EXP_W{1'b0}};
    end else begin
      nlt_ptr_s3   <= nlt_ptr_s2;
      nlt_tail_s3  <= nlt_tail_s2;
      nlt_pp_lo_s3 <= nlt_di_s2 * nlt_l200_s2[SPLIT-1:0];
      nlt_pp_hi_s3 <= nlt_di_s2 * nlt_l200_s2[L200_W-1:SPLIT];
      nlt_full_s3  <= nlt_full_s2;
      nlt_open_s3  <= nlt_open_s2;
      nlt_v_s3     <= nlt_v_s2[VMAG_W-1:0];
      nlt_vlead_s3 <= lead_v(nlt_v_s2[VMAG_W-1:0]);
    end
  end

  // Numerator sum; voltage mantissa and exponent, v = m 2^e for e >= 0
  // truncated, with a sticky bit for the round-up
  wire [NUM_W-1:0] nlt_num_s3 = {nlt_pp_hi_s3, {SPLIT{1'b0}}} +
      {{(NUM_W - PP_W) {1'b0}}, nlt_pp_lo_s3};
  wire nlt_vbig_s3 = (nlt_vlead_s3 >= MANT_TOP);
  wire [EXP_W-1:0] nlt_vdown_s3 = nlt_vlead_s3 - MANT_TOP;
  wire [EXP_W-1:0] nlt_vup_s3 = MANT_TOP - nlt_vlead_s3;
  wire [VMAG_W-1:0] nlt_vshift_s3 = nlt_vbig_s3 ? (nlt_v_s3 >> nlt_vdown_s3) :
      (nlt_v_s3 << nlt_vup_s3);
  wire [VMAG_W-MANT_W-1:0] unused_vshift_s3 = nlt_vshift_s3[VMAG_W-1:MANT_W];
  wire [VMAG_W-1:0] nlt_vmask_s3 = ~({VMAG_W{1'b1}} << nlt_vdown_s3);
  wire nlt_sticky_s3 = nlt_vbig_s3 && ((nlt_v_s3 & nlt_vmask_s3) != {VMAG_W{1'b0}});
  wire [EXP_W-1:0] nlt_vexp_s3 = nlt_vbig_s3 ? nlt_vdown_s3 : (~nlt_vup_s3 + 1'b1);

  reg [PTR_W-1:0] nlt_ptr_s4;
  reg [TAIL_W-1:0] nlt_tail_s4;
  reg [NUM_W-1:0] nlt_num_s4;
  reg nlt_full_s4;
  reg nlt_open_s4;
  reg [MANT_W-1:0] nlt_mant_s4;
  reg nlt_sticky_s4;
  reg [EXP_W-1:0] nlt_vexp_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nlt_ptr_s4    <= {PTR_W{1'b0}};
      nlt_tail_s4 <= {TAIL_W{1'b0}};
      nlt_num_s4    <= {NUM_W{1'b0}};
      nlt_full_s4   <= 1'b0;
      nlt_open_s4   <= 1'b0;
      nlt_mant_s4   <= {MANT_W{1'b0}};
      nlt_sticky_s4 <= 1'b0;
      nlt_vexp_s4   <= {EXP_W{1'b0}};
    end else begin
      nlt_ptr_s4    <= nlt_ptr_s3;
      nlt_tail_s4 <= nlt_tail_s3;
      nlt_num_s4    <= nlt_num_s3;
      nlt_full_s4   <= nlt_full_s3;
      nlt_open_s4   <= nlt_open_s3;
      nlt_mant_s4   <= nlt_vshift_s3[MANT_W-1:0];
      nlt_sticky_s4 <= nlt_sticky_s3;
      nlt_vexp_s4   <= nlt_vexp_s3;
    end
  end

  // Mantissa round-up; 4096 becomes 2048 with the exponent one higher
  wire [MANT_W:0] nlt_mant_up_s4 = {1'b0, nlt_mant_s4} + {{MANT_W{1'b0}}, nlt_sticky_s4};
  wire nlt_wrap_s4 = (nlt_mant_up_s4 == MANT_WRAP);

  reg [PTR_W-1:0] nlt_ptr_s5;
  reg [TAIL_W-1:0] nlt_tail_s5;
  reg [NUM_W-1:0] nlt_num_s5;
  reg [NUM_LZ_W-1:0] nlt_nlead_s5;
  reg nlt_full_s5;
  reg nlt_open_s5;
  reg [MANT_W-1:0] nlt_mant_s5;
  reg [EXP_W-1:0] nlt_vexp_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nlt_ptr_s5   <= {PTR_W{1'b0}};
      nlt_tail_s5  <= {TAIL_W{1'b0}};
      nlt_num_s5   <= {NUM_W{1'b0}};
      nlt_nlead_s5 <= {NUM_LZ_W{1'b0}};
      nlt_full_s5  <= 1'b0;
      nlt_open_s5  <= 1'b0;
      nlt_mant_s5  <= {MANT_W{1'b0}};
      nlt_vexp_s5  <= {EXP_W{1'b0}};
    end else begin
      nlt_ptr_s5   <= nlt_ptr_s4;
      nlt_tail_s5  <= nlt_tail_s4;
      nlt_num_s5   <= nlt_num_s4;
      nlt_nlead_s5 <= lead_n(nlt_num_s4);
      nlt_full_s5  <= nlt_full_s4;
      nlt_open_s5  <= nlt_open_s4;
      nlt_mant_s5  <= nlt_wrap_s4 ? MANT_HALF : nlt_mant_up_s4[MANT_W-1:0];
      nlt_vexp_s5  <= nlt_vexp_s4 + {{(EXP_W - 1) {1'b0}}, nlt_wrap_s4};
    end
  end

  // Reciprocal of the mantissa, six cycles
  wire unused_recip_valid;
  wire [LVR_RAIL_CH_W-1:0] unused_recip_rail;
  wire [LVR_RECIP_W-1:0] nlt_recip_s11;

  lvr_ff_recip u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_rail  ({LVR_RAIL_CH_W{1'b0}}),
      .in_vin   (nlt_mant_s5),
      .out_valid(unused_recip_valid),
      .out_rail (unused_recip_rail),
      .out_recip(nlt_recip_s11)
  );

  // Numerator mantissa, 18 bits truncated, N >= n 2^q
  wire [NUM_LZ_W-1:0] nlt_nexcess_s5 = nlt_nlead_s5 - NMAN_TOP;
  wire [NSH_W-1:0] nlt_nsh_s5 = (nlt_nlead_s5 > NMAN_TOP) ? nlt_nexcess_s5[NSH_W-1:0] :
      {NSH_W{1'b0}};
  wire [NUM_W-1:0] nlt_nman_s5 = nlt_num_s5 >> nlt_nsh_s5;
  wire [NUM_W-NMAN_W-1:0] unused_nman_s5 = nlt_nman_s5[NUM_W-1:NMAN_W];
  wire unused_nexcess_s5 = nlt_nexcess_s5[NUM_LZ_W-1];

  reg [PTR_W-1:0] nlt_ptr_s6;
  reg [TAIL_W-1:0] nlt_tail_s6;
  reg [NMAN_W-1:0] nlt_nman_s6;
  reg [NSH_W-1:0] nlt_nsh_s6;
  reg nlt_full_s6;
  reg nlt_open_s6;
  reg [EXP_W-1:0] nlt_vexp_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nlt_ptr_s6  <= {PTR_W{1'b0}};
      nlt_tail_s6 <= {TAIL_W{1'b0}};
      nlt_nman_s6 <= {NMAN_W{1'b0}};
      nlt_nsh_s6  <= {NSH_W{1'b0}};
      nlt_full_s6 <= 1'b0;
      nlt_open_s6 <= 1'b0;
      nlt_vexp_s6 <= {EXP_W{1'b0}};
    end else begin
      nlt_ptr_s6  <= nlt_ptr_s5;
      nlt_tail_s6 <= nlt_tail_s5;
      nlt_nman_s6 <= nlt_nman_s5[NMAN_W-1:0];
      nlt_nsh_s6  <= nlt_nsh_s5;
      nlt_full_s6 <= nlt_full_s5;
      nlt_open_s6 <= nlt_open_s5;
      nlt_vexp_s6 <= nlt_vexp_s5;
    end
  end

  // Final shift, t = (n x R') >> (28 + e - q); it lies in 1..34
  wire [SH_W-1:0] nlt_sh_s6 = SH_BASE + nlt_vexp_s6 - {{(SH_W - NSH_W) {1'b0}}, nlt_nsh_s6};

  // Wait for the reciprocal
  localparam integer WAIT_W = PTR_W + TAIL_W + NMAN_W + SH_W + 2;
  localparam integer WAIT_DEPTH = RECIP_DELAY - 1;

  reg [WAIT_W*WAIT_DEPTH-1:0] nlt_wait_q;
  wire [WAIT_W-1:0] nlt_wait_in = {
    nlt_ptr_s6, nlt_tail_s6, nlt_nman_s6, nlt_sh_s6, nlt_full_s6, nlt_open_s6
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) nlt_wait_q <= {(WAIT_W * WAIT_DEPTH) {1'b0}};
    else nlt_wait_q <= {nlt_wait_q[WAIT_W*(WAIT_DEPTH-1)-1:0], nlt_wait_in};
  end

  wire [WAIT_W-1:0] nlt_wait_s11 = nlt_wait_q[WAIT_W*(WAIT_DEPTH-1)+:WAIT_W];
  wire [PTR_W-1:0] nlt_ptr_s11 = nlt_wait_s11[WAIT_W-1-:PTR_W];
  wire [TAIL_W-1:0] nlt_tail_s11 = nlt_wait_s11[NMAN_W+SH_W+2+:TAIL_W];
  wire [NMAN_W-1:0] nlt_nman_s11 = nlt_wait_s11[SH_W+2+:NMAN_W];
  wire [SH_W-1:0] nlt_sh_s11 = nlt_wait_s11[2+:SH_W];
  wire nlt_full_s11 = nlt_wait_s11[1];
  wire nlt_open_s11 = nlt_wait_s11[0];
  wire [RMAN_W-1:0] nlt_rman_s11 = nlt_recip_s11[RMAN_LSB+:RMAN_W];
  wire [LVR_RECIP_W-RMAN_W-1:0] unused_recip_bits = {
    nlt_recip_s11[LVR_RECIP_W-1:RMAN_LSB+RMAN_W], nlt_recip_s11[RMAN_LSB-1:0]
  };

  // Product partial products
  reg [PTR_W-1:0] nlt_ptr_s12;
  reg [TAIL_W-1:0] nlt_tail_s12;
  reg [PP2_W-1:0] nlt_pp2_lo_s12;
  reg [PP2_W-1:0] nlt_pp2_hi_s12;
  reg [SH_W-1:0] nlt_sh_s12;
  reg nlt_full_s12;
  reg nlt_open_s12;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nlt_ptr_s12    <= {PTR_W{1'b0}};
      nlt_tail_s12   <= {TAIL_W{1'b0}};
      nlt_pp2_lo_s12 <= {PP2_W{1'b0}};
      nlt_pp2_hi_s12 <= {PP2_W{1'b0}};
      nlt_sh_s12     <= {SH_W{1'b0}};
      nlt_full_s12   <= 1'b0;
      nlt_open_s12   <= 1'b0;
    end else begin
      nlt_ptr_s12    <= nlt_ptr_s11;
      nlt_tail_s12   <= nlt_tail_s11;
      nlt_pp2_lo_s12 <= nlt_nman_s11 * nlt_rman_s11[SPLIT-1:0];
      nlt_pp2_hi_s12 <= nlt_nman_s11 * nlt_rman_s11[RMAN_W-1:SPLIT];
      nlt_sh_s12     <= nlt_sh_s11;
      nlt_full_s12   <= nlt_full_s11;
      nlt_open_s12   <= nlt_open_s11;
    end
  end

  wire [PROD_W-1:0] nlt_prod_s12 = {nlt_pp2_hi_s12, {SPLIT{1'b0}}} +
      {{(PROD_W - PP2_W) {1'b0}}, nlt_pp2_lo_s12};

  reg [PTR_W-1:0] nlt_ptr_s13;
  reg [TAIL_W-1:0] nlt_tail_s13;
  reg [PROD_W-1:0] nlt_prod_s13;
  reg [SH_W-1:0] nlt_sh_s13;
  reg nlt_full_s13;
  reg nlt_open_s13;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nlt_ptr_s13  <= {PTR_W{1'b0}};
      nlt_tail_s13 <= {TAIL_W{1'b0}};
      nlt_prod_s13 <= {PROD_W{1'b0}};
      nlt_sh_s13   <= {SH_W{1'b0}};
      nlt_full_s13 <= 1'b0;
      nlt_open_s13 <= 1'b0;
    end else begin
      nlt_ptr_s13  <= nlt_ptr_s12;
      nlt_tail_s13 <= nlt_tail_s12;
      nlt_prod_s13 <= nlt_prod_s12;
      nlt_sh_s13   <= nlt_sh_s12;
      nlt_full_s13 <= nlt_full_s12;
      nlt_open_s13 <= nlt_open_s12;
    end
  end

  wire [PROD_W-1:0] nlt_time_s13 = nlt_prod_s13 >> nlt_sh_s13;
  wire nlt_sat_s13 = (nlt_time_s13[PROD_W-1:LVR_CAP_W] != {(PROD_W - LVR_CAP_W) {1'b0}});

  reg [PTR_W-1:0] nlt_ptr_s14;
  reg [TAIL_W-1:0] nlt_tail_s14;
  reg [LVR_CAP_W-1:0] nlt_time_s14;
  reg nlt_full_s14;
  reg nlt_open_s14;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nlt_ptr_s14  <= {PTR_W{1'b0}};
      nlt_tail_s14 <= {TAIL_W{1'b0}};
      nlt_time_s14 <= {LVR_CAP_W{1'b0}};
      nlt_full_s14 <= 1'b0;
      nlt_open_s14 <= 1'b0;
    end else begin
      nlt_ptr_s14  <= nlt_ptr_s13;
      nlt_tail_s14 <= nlt_tail_s13;
      nlt_time_s14 <= nlt_sat_s13 ? CAP_OPEN : nlt_time_s13[LVR_CAP_W-1:0];
      nlt_full_s14 <= nlt_full_s13;
      nlt_open_s14 <= nlt_open_s13;
    end
  end

  // Write back; a phase at its limit gets no overlap time at all
  wire [LVR_CAP_W:0] nlt_left_s14 = {1'b0, nlt_time_s14} - {1'b0, nlt_tail_s14};
  wire [LVR_CAP_W-1:0] nlt_rest_s14 = nlt_left_s14[LVR_CAP_W] ? {LVR_CAP_W{1'b0}} :
      nlt_left_s14[LVR_CAP_W-1:0];
  wire [LVR_CAP_W-1:0] nlt_cap_s14 = nlt_full_s14 ? {LVR_CAP_W{1'b0}} :
      (nlt_open_s14 ? CAP_OPEN : nlt_rest_s14);

  // The pipeline leaves reset holding no real entry, so nothing is written
  // back until the entry of the first cycle after reset reaches stage 14.
  localparam integer FILL_W = 4;
  localparam [FILL_W-1:0] FILL_LAST = 4'd14;

  reg [FILL_W-1:0] nlt_fill_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) nlt_fill_q <= {FILL_W{1'b0}};
    else if (nlt_fill_q != FILL_LAST) nlt_fill_q <= nlt_fill_q + 1'b1;
  end

  wire nlt_live_s14 = (nlt_fill_q == FILL_LAST);

  generate
    for (p = 0; p < N; p = p + 1) begin : g_cap
      localparam [PTR_W-1:0] PHASE = p;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) nlt_cap[p*LVR_CAP_W+:LVR_CAP_W] <= {LVR_CAP_W{1'b0}};
        else if (nlt_live_s14 && (nlt_ptr_s14 == PHASE))
          nlt_cap[p*LVR_CAP_W+:LVR_CAP_W] <= nlt_cap_s14;
      end
    end
  endgenerate

endmodule

`default_nettype wire
