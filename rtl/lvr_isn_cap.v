`default_nettype none

// Cycle-by-cycle cap of every phase: the time its estimated current needs
// to reach the overcurrent limit, (I_lim - i) * L * 200 / (20 Vin - Vref) in
// 1/32 cycle, less 32 for every cycle the phase has been high since the
// estimate was read and one cycle more for lvr_pwm's input register. One
// pipeline visits the phases in turn and divides through the feed-forward
// reciprocal with every step rounded towards a shorter cap.
module lvr_isn_cap #(
    parameter integer NUM_RAILS  = 1,
    parameter integer NUM_PHASES = 6
) (
    clk,
    rst_n,
    ref_dac,
    reg_cfg_prot,
    reg_phase_map,
    reg_ph_ind,
    isn_est,
    pwm_level,
    ff_vin,
    isn_cap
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
  localparam integer MARK_W = 4;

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
  input wire [N*LVR_I_W-1:0] isn_est;
  input wire [N-1:0] pwm_level;
  input wire [R*LVR_VIN_W-1:0] ff_vin;
  output reg [N*LVR_CAP_W-1:0] isn_cap;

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

  // High cycles of every phase, counted modulo 16. An entry marks the count
  // when it reads the estimate and takes the difference off at the end.
  reg [N*MARK_W-1:0] cap_high_q;

  genvar p;
  generate
    for (p = 0; p < N; p = p + 1) begin : g_high
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) cap_high_q[p*MARK_W+:MARK_W] <= {MARK_W{1'b0}};
        else if (pwm_level[p]) cap_high_q[p*MARK_W+:MARK_W] <= cap_high_q[p*MARK_W+:MARK_W] + 1'b1;
      end
    end
  endgenerate

  // Phase pointer
  reg [PTR_W-1:0] cap_ptr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cap_ptr_q <= {PTR_W{1'b0}};
    else if (cap_ptr_q == PTR_LAST) cap_ptr_q <= {PTR_W{1'b0}};
    else cap_ptr_q <= cap_ptr_q + 1'b1;
  end

  // Operand select
  wire cap_rail_s0;

  generate
    if (R > 1) begin : g_map
      assign cap_rail_s0 = reg_phase_map[cap_ptr_q];
    end else begin : g_one_rail
      assign cap_rail_s0 = 1'b0;

      // One rail: PHASE_MAP reads as zero and is not used
      wire unused_map = ^reg_phase_map;
    end
  endgenerate

  wire [LVR_OC_LIM_W-1:0] cap_lim_s0 = reg_cfg_prot[cap_rail_s0*LVR_CPROT_W+LVR_CPROT_OC_LIM+:LVR_OC_LIM_W];

  reg [PTR_W-1:0] cap_ptr_s1;
  reg [LVR_I_W-1:0] cap_i_s1;
  reg [LVR_IND_W-1:0] cap_ind_s1;
  reg [LVR_OC_LIM_W-1:0] cap_lim_s1;
  reg [LVR_VIN_W-1:0] cap_vin_s1;
  reg [LVR_DAC_W-1:0] cap_dac_s1;
  reg [MARK_W-1:0] cap_mark_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_ptr_s1 <= {PTR_W{1'b0}};
      cap_i_s1 <= {LVR_I_W{1'b0}};
      cap_ind_s1 <= {LVR_IND_W{1'b0}};
      cap_lim_s1 <= {LVR_OC_LIM_W{1'b0}};
      cap_vin_s1 <= {LVR_VIN_W{1'b0}};
      cap_dac_s1 <= {LVR_DAC_W{1'b0}};
      cap_mark_s1 <= {MARK_W{1'b0}};
    end else begin
      cap_ptr_s1 <= cap_ptr_q;
      cap_i_s1 <= isn_est[cap_ptr_q*LVR_I_W+:LVR_I_W];
      cap_ind_s1 <= reg_ph_ind[cap_ptr_q*LVR_IND_W+:LVR_IND_W];
      cap_lim_s1 <= cap_lim_s0;
      cap_vin_s1 <= ff_vin[cap_rail_s0*LVR_VIN_W+:LVR_VIN_W];
      cap_dac_s1 <= ref_dac[cap_rail_s0*LVR_DAC_W+:LVR_DAC_W];
      cap_mark_s1 <= cap_high_q[cap_ptr_q*MARK_W+:MARK_W];
    end
  end

  // Current headroom, L x 200 and the voltage across the inductor
  wire signed [DIFF_W-1:0] cap_diff_s1 = $signed(
      {{(DIFF_W - LVR_OC_LIM_W) {1'b0}}, cap_lim_s1}
  ) - $signed(
      {cap_i_s1[LVR_I_W-1], cap_i_s1}
  );
  wire cap_full_s1 = cap_diff_s1[DIFF_W-1] || (cap_diff_s1 == {DIFF_W{1'b0}});
  wire [L200_W-1:0] cap_l200_s1 = {1'b0, cap_ind_s1, 7'd0} + {2'b0, cap_ind_s1, 6'd0} +
      {5'd0, cap_ind_s1, 3'd0};
  wire signed [V_W-1:0] cap_v_s1 = $signed(
      {2'b0, cap_vin_s1, 4'd0}
  ) + $signed(
      {4'b0, cap_vin_s1, 2'd0}
  ) - $signed(
      {5'b0, cap_dac_s1}
  );

  reg [PTR_W-1:0] cap_ptr_s2;
  reg [MARK_W-1:0] cap_mark_s2;
  reg [DI_W-1:0] cap_di_s2;
  reg cap_full_s2;
  reg [L200_W-1:0] cap_l200_s2;
  reg cap_lzero_s2;
  reg signed [V_W-1:0] cap_v_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_ptr_s2   <= {PTR_W{1'b0}};
      cap_mark_s2  <= {MARK_W{1'b0}};
      cap_di_s2    <= {DI_W{1'b0}};
      cap_full_s2  <= 1'b0;
      cap_l200_s2  <= {L200_W{1'b0}};
      cap_lzero_s2 <= 1'b0;
      cap_v_s2     <= {V_W{1'b0}};
    end else begin
      cap_ptr_s2   <= cap_ptr_s1;
      cap_mark_s2  <= cap_mark_s1;
      cap_di_s2    <= cap_diff_s1[DI_W-1:0];
      cap_full_s2  <= cap_full_s1;
      cap_l200_s2  <= cap_l200_s1;
      cap_lzero_s2 <= (cap_ind_s1 == {LVR_IND_W{1'b0}});
      cap_v_s2     <= cap_v_s1;
    end
  end

  // Numerator partial products; leading one of the voltage
  wire cap_open_s2 = cap_lzero_s2 || cap_v_s2[V_W-1] || (cap_v_s2 == {V_W{1'b0}});

  reg [PTR_W-1:0] cap_ptr_s3;
  reg [MARK_W-1:0] cap_mark_s3;
  reg [PP_W-1:0] cap_pp_lo_s3;
  reg [PP_W-1:0] cap_pp_hi_s3;
  reg cap_full_s3;
  reg cap_open_s3;
  reg [VMAG_W-1:0] cap_v_s3;
  reg [EXP_W-1:0] cap_vlead_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_ptr_s3   <= {PTR_W{1'b0}};
      cap_mark_s3  <= {MARK_W{1'b0}};
      cap_pp_lo_s3 <= {PP_W{1'b0}};
      cap_pp_hi_s3 <= {PP_W{1'b0}};
      cap_full_s3  <= 1'b0;
      cap_open_s3  <= 1'b0;
      cap_v_s3     <= {VMAG_W{1'b0}};
      cap_vlead_s3 <= {EXP_W{1'b0}};
    end else begin
      cap_ptr_s3   <= cap_ptr_s2;
      cap_mark_s3  <= cap_mark_s2;
      cap_pp_lo_s3 <= cap_di_s2 * cap_l200_s2[SPLIT-1:0];
      cap_pp_hi_s3 <= cap_di_s2 * cap_l200_s2[L200_W-1:SPLIT];
      cap_full_s3  <= cap_full_s2;
      cap_open_s3  <= cap_open_s2;
      cap_v_s3     <= cap_v_s2[VMAG_W-1:0];
      cap_vlead_s3 <= lead_v(cap_v_s2[VMAG_W-1:0]);
    end
  end

  // Numerator sum; voltage mantissa and exponent, v = m 2^e for e >= 0
  // truncated, with a sticky bit for the round-up
  wire [NUM_W-1:0] cap_num_s3 = {cap_pp_hi_s3, {SPLIT{1'b0}}} +
      {{(NUM_W - PP_W) {1'b0}}, cap_pp_lo_s3};
  wire cap_vbig_s3 = (cap_vlead_s3 >= MANT_TOP);
  wire [EXP_W-1:0] cap_vdown_s3 = cap_vlead_s3 - MANT_TOP;
  wire [EXP_W-1:0] cap_vup_s3 = MANT_TOP - cap_vlead_s3;
  wire [VMAG_W-1:0] cap_vshift_s3 = cap_vbig_s3 ? (cap_v_s3 >> cap_vdown_s3) :
      (cap_v_s3 << cap_vup_s3);
  wire [VMAG_W-MANT_W-1:0] unused_vshift_s3 = cap_vshift_s3[VMAG_W-1:MANT_W];
  wire [VMAG_W-1:0] cap_vmask_s3 = ~({VMAG_W{1'b1}} << cap_vdown_s3);
  wire cap_sticky_s3 = cap_vbig_s3 && ((cap_v_s3 & cap_vmask_s3) != {VMAG_W{1'b0}});
  wire [EXP_W-1:0] cap_vexp_s3 = cap_vbig_s3 ? cap_vdown_s3 : (~cap_vup_s3 + 1'b1);

  reg [PTR_W-1:0] cap_ptr_s4;
  reg [MARK_W-1:0] cap_mark_s4;
  reg [NUM_W-1:0] cap_num_s4;
  reg cap_full_s4;
  reg cap_open_s4;
  reg [MANT_W-1:0] cap_mant_s4;
  reg cap_sticky_s4;
  reg [EXP_W-1:0] cap_vexp_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_ptr_s4    <= {PTR_W{1'b0}};
      cap_mark_s4 <= {MARK_W{1'b0}};
      cap_num_s4    <= {NUM_W{1'b0}};
      cap_full_s4   <= 1'b0;
      cap_open_s4   <= 1'b0;
      cap_mant_s4   <= {MANT_W{1'b0}};
      cap_sticky_s4 <= 1'b0;
      cap_vexp_s4   <= {EXP_W{1'b0}};
    end else begin
      cap_ptr_s4    <= cap_ptr_s3;
      cap_mark_s4 <= cap_mark_s3;
      cap_num_s4    <= cap_num_s3;
      cap_full_s4   <= cap_full_s3;
      cap_open_s4   <= cap_open_s3;
      cap_mant_s4   <= cap_vshift_s3[MANT_W-1:0];
      cap_sticky_s4 <= cap_sticky_s3;
      cap_vexp_s4   <= cap_vexp_s3;
    end
  end

  // Mantissa round-up; 4096 becomes 2048 with the exponent one higher
  wire [MANT_W:0] cap_mant_up_s4 = {1'b0, cap_mant_s4} + {{MANT_W{1'b0}}, cap_sticky_s4};
  wire cap_wrap_s4 = (cap_mant_up_s4 == MANT_WRAP);

  reg [PTR_W-1:0] cap_ptr_s5;
  reg [MARK_W-1:0] cap_mark_s5;
  reg [NUM_W-1:0] cap_num_s5;
  reg [NUM_LZ_W-1:0] cap_nlead_s5;
  reg cap_full_s5;
  reg cap_open_s5;
  reg [MANT_W-1:0] cap_mant_s5;
  reg [EXP_W-1:0] cap_vexp_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_ptr_s5   <= {PTR_W{1'b0}};
      cap_mark_s5  <= {MARK_W{1'b0}};
      cap_num_s5   <= {NUM_W{1'b0}};
      cap_nlead_s5 <= {NUM_LZ_W{1'b0}};
      cap_full_s5  <= 1'b0;
      cap_open_s5  <= 1'b0;
      cap_mant_s5  <= {MANT_W{1'b0}};
      cap_vexp_s5  <= {EXP_W{1'b0}};
    end else begin
      cap_ptr_s5   <= cap_ptr_s4;
      cap_mark_s5  <= cap_mark_s4;
      cap_num_s5   <= cap_num_s4;
      cap_nlead_s5 <= lead_n(cap_num_s4);
      cap_full_s5  <= cap_full_s4;
      cap_open_s5  <= cap_open_s4;
      cap_mant_s5  <= cap_wrap_s4 ? MANT_HALF : cap_mant_up_s4[MANT_W-1:0];
      cap_vexp_s5  <= cap_vexp_s4 + {{(EXP_W - 1) {1'b0}}, cap_wrap_s4};
    end
  end

  // Reciprocal of the mantissa, six cycles
  wire unused_recip_valid;
  wire [LVR_RAIL_CH_W-1:0] unused_recip_rail;
  wire [LVR_RECIP_W-1:0] cap_recip_s11;

  lvr_ff_recip u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_rail  ({LVR_RAIL_CH_W{1'b0}}),
      .in_vin   (cap_mant_s5),
      .out_valid(unused_recip_valid),
      .out_rail (unused_recip_rail),
      .out_recip(cap_recip_s11)
  );

  // Numerator mantissa, 18 bits truncated, N >= n 2^q
  wire [NUM_LZ_W-1:0] cap_nexcess_s5 = cap_nlead_s5 - NMAN_TOP;
  wire [NSH_W-1:0] cap_nsh_s5 = (cap_nlead_s5 > NMAN_TOP) ? cap_nexcess_s5[NSH_W-1:0] :
      {NSH_W{1'b0}};
  wire [NUM_W-1:0] cap_nman_s5 = cap_num_s5 >> cap_nsh_s5;
  wire [NUM_W-NMAN_W-1:0] unused_nman_s5 = cap_nman_s5[NUM_W-1:NMAN_W];
  wire unused_nexcess_s5 = cap_nexcess_s5[NUM_LZ_W-1];

  reg [PTR_W-1:0] cap_ptr_s6;
  reg [MARK_W-1:0] cap_mark_s6;
  reg [NMAN_W-1:0] cap_nman_s6;
  reg [NSH_W-1:0] cap_nsh_s6;
  reg cap_full_s6;
  reg cap_open_s6;
  reg [EXP_W-1:0] cap_vexp_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_ptr_s6  <= {PTR_W{1'b0}};
      cap_mark_s6 <= {MARK_W{1'b0}};
      cap_nman_s6 <= {NMAN_W{1'b0}};
      cap_nsh_s6  <= {NSH_W{1'b0}};
      cap_full_s6 <= 1'b0;
      cap_open_s6 <= 1'b0;
      cap_vexp_s6 <= {EXP_W{1'b0}};
    end else begin
      cap_ptr_s6  <= cap_ptr_s5;
      cap_mark_s6 <= cap_mark_s5;
      cap_nman_s6 <= cap_nman_s5[NMAN_W-1:0];
      cap_nsh_s6  <= cap_nsh_s5;
      cap_full_s6 <= cap_full_s5;
      cap_open_s6 <= cap_open_s5;
      cap_vexp_s6 <= cap_vexp_s5;
    end
  end

  // Final shift, t = (n x R') >> (28 + e - q); it lies in 1..34
  wire [SH_W-1:0] cap_sh_s6 = SH_BASE + cap_vexp_s6 - {{(SH_W - NSH_W) {1'b0}}, cap_nsh_s6};

  // Wait for the reciprocal
  localparam integer WAIT_W = PTR_W + MARK_W + NMAN_W + SH_W + 2;
  localparam integer WAIT_DEPTH = RECIP_DELAY - 1;

  reg [WAIT_W*WAIT_DEPTH-1:0] cap_wait_q;
  wire [WAIT_W-1:0] cap_wait_in = {
    cap_ptr_s6, cap_mark_s6, cap_nman_s6, cap_sh_s6, cap_full_s6, cap_open_s6
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cap_wait_q <= {(WAIT_W * WAIT_DEPTH) {1'b0}};
    else cap_wait_q <= {cap_wait_q[WAIT_W*(WAIT_DEPTH-1)-1:0], cap_wait_in};
  end

  wire [WAIT_W-1:0] cap_wait_s11 = cap_wait_q[WAIT_W*(WAIT_DEPTH-1)+:WAIT_W];
  wire [PTR_W-1:0] cap_ptr_s11 = cap_wait_s11[WAIT_W-1-:PTR_W];
  wire [MARK_W-1:0] cap_mark_s11 = cap_wait_s11[NMAN_W+SH_W+2+:MARK_W];
  wire [NMAN_W-1:0] cap_nman_s11 = cap_wait_s11[SH_W+2+:NMAN_W];
  wire [SH_W-1:0] cap_sh_s11 = cap_wait_s11[2+:SH_W];
  wire cap_full_s11 = cap_wait_s11[1];
  wire cap_open_s11 = cap_wait_s11[0];
  wire [RMAN_W-1:0] cap_rman_s11 = cap_recip_s11[RMAN_LSB+:RMAN_W];
  wire [LVR_RECIP_W-RMAN_W-1:0] unused_recip_bits = {
    cap_recip_s11[LVR_RECIP_W-1:RMAN_LSB+RMAN_W], cap_recip_s11[RMAN_LSB-1:0]
  };

  // Product partial products
  reg [PTR_W-1:0] cap_ptr_s12;
  reg [MARK_W-1:0] cap_mark_s12;
  reg [PP2_W-1:0] cap_pp2_lo_s12;
  reg [PP2_W-1:0] cap_pp2_hi_s12;
  reg [SH_W-1:0] cap_sh_s12;
  reg cap_full_s12;
  reg cap_open_s12;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_ptr_s12    <= {PTR_W{1'b0}};
      cap_mark_s12   <= {MARK_W{1'b0}};
      cap_pp2_lo_s12 <= {PP2_W{1'b0}};
      cap_pp2_hi_s12 <= {PP2_W{1'b0}};
      cap_sh_s12     <= {SH_W{1'b0}};
      cap_full_s12   <= 1'b0;
      cap_open_s12   <= 1'b0;
    end else begin
      cap_ptr_s12    <= cap_ptr_s11;
      cap_mark_s12   <= cap_mark_s11;
      cap_pp2_lo_s12 <= cap_nman_s11 * cap_rman_s11[SPLIT-1:0];
      cap_pp2_hi_s12 <= cap_nman_s11 * cap_rman_s11[RMAN_W-1:SPLIT];
      cap_sh_s12     <= cap_sh_s11;
      cap_full_s12   <= cap_full_s11;
      cap_open_s12   <= cap_open_s11;
    end
  end

  wire [PROD_W-1:0] cap_prod_s12 = {cap_pp2_hi_s12, {SPLIT{1'b0}}} +
      {{(PROD_W - PP2_W) {1'b0}}, cap_pp2_lo_s12};

  reg [PTR_W-1:0] cap_ptr_s13;
  reg [MARK_W-1:0] cap_mark_s13;
  reg [PROD_W-1:0] cap_prod_s13;
  reg [SH_W-1:0] cap_sh_s13;
  reg cap_full_s13;
  reg cap_open_s13;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_ptr_s13  <= {PTR_W{1'b0}};
      cap_mark_s13 <= {MARK_W{1'b0}};
      cap_prod_s13 <= {PROD_W{1'b0}};
      cap_sh_s13   <= {SH_W{1'b0}};
      cap_full_s13 <= 1'b0;
      cap_open_s13 <= 1'b0;
    end else begin
      cap_ptr_s13  <= cap_ptr_s12;
      cap_mark_s13 <= cap_mark_s12;
      cap_prod_s13 <= cap_prod_s12;
      cap_sh_s13   <= cap_sh_s12;
      cap_full_s13 <= cap_full_s12;
      cap_open_s13 <= cap_open_s12;
    end
  end

  wire [PROD_W-1:0] cap_time_s13 = cap_prod_s13 >> cap_sh_s13;
  wire cap_sat_s13 = (cap_time_s13[PROD_W-1:LVR_CAP_W] != {(PROD_W - LVR_CAP_W) {1'b0}});

  reg [PTR_W-1:0] cap_ptr_s14;
  reg [MARK_W-1:0] cap_mark_s14;
  reg [LVR_CAP_W-1:0] cap_time_s14;
  reg cap_full_s14;
  reg cap_open_s14;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_ptr_s14  <= {PTR_W{1'b0}};
      cap_mark_s14 <= {MARK_W{1'b0}};
      cap_time_s14 <= {LVR_CAP_W{1'b0}};
      cap_full_s14 <= 1'b0;
      cap_open_s14 <= 1'b0;
    end else begin
      cap_ptr_s14  <= cap_ptr_s13;
      cap_mark_s14 <= cap_mark_s13;
      cap_time_s14 <= cap_sat_s13 ? CAP_OPEN : cap_time_s13[LVR_CAP_W-1:0];
      cap_full_s14 <= cap_full_s13;
      cap_open_s14 <= cap_open_s13;
    end
  end

  // High time since the entry read the estimate, this cycle included, plus
  // the cycle of lvr_pwm's input register
  reg [MARK_W-1:0] cap_high_s14;
  reg cap_level_s14;
  integer h;

  always @(*) begin
    cap_high_s14  = {MARK_W{1'b0}};
    cap_level_s14 = 1'b0;
    for (h = 0; h < N; h = h + 1) begin
      if (cap_ptr_s14 == h[PTR_W-1:0]) begin
        cap_high_s14  = cap_high_q[h*MARK_W+:MARK_W];
        cap_level_s14 = pwm_level[h];
      end
    end
  end

  wire [MARK_W-1:0] cap_since_s14 = cap_high_s14 - cap_mark_s14 + {{(MARK_W - 1) {1'b0}}, cap_level_s14};
  wire [LVR_CAP_W-1:0] cap_debit_s14 = {
    {(LVR_CAP_W - MARK_W - 6) {1'b0}}, {1'b0, cap_since_s14} + 5'd1, 5'd0
  };

  // Write back; a phase at its limit gets no time at all
  wire [LVR_CAP_W-1:0] cap_base_s14 = cap_full_s14 ? {LVR_CAP_W{1'b0}} :
      (cap_open_s14 ? CAP_OPEN : cap_time_s14);
  wire [LVR_CAP_W:0] cap_left_s14 = {1'b0, cap_base_s14} - {1'b0, cap_debit_s14};
  wire [LVR_CAP_W-1:0] cap_cap_s14 = cap_left_s14[LVR_CAP_W] ? {LVR_CAP_W{1'b0}} :
      cap_left_s14[LVR_CAP_W-1:0];

  // The pipeline leaves reset holding no real entry, so nothing is written
  // back until the entry of the first cycle after reset reaches stage 14.
  localparam integer FILL_W = 4;
  localparam [FILL_W-1:0] FILL_LAST = 4'd14;

  reg [FILL_W-1:0] cap_fill_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cap_fill_q <= {FILL_W{1'b0}};
    else if (cap_fill_q != FILL_LAST) cap_fill_q <= cap_fill_q + 1'b1;
  end

  wire cap_live_s14 = (cap_fill_q == FILL_LAST);

  // Between results a cap loses 32 for every cycle its phase is high
  localparam [LVR_CAP_W-1:0] CYCLE = 16'd32;

  generate
    for (p = 0; p < N; p = p + 1) begin : g_cap
      localparam [PTR_W-1:0] PHASE = p;
      wire [LVR_CAP_W-1:0] cap_now = isn_cap[p*LVR_CAP_W+:LVR_CAP_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) isn_cap[p*LVR_CAP_W+:LVR_CAP_W] <= {LVR_CAP_W{1'b0}};
        else if (cap_live_s14 && (cap_ptr_s14 == PHASE))
          isn_cap[p*LVR_CAP_W+:LVR_CAP_W] <= cap_cap_s14;
        else if (pwm_level[p])
          isn_cap[p*LVR_CAP_W+:LVR_CAP_W] <= (cap_now < CYCLE) ? {LVR_CAP_W{1'b0}} : cap_now - CYCLE;
      end
    end
  endgenerate

endmodule

`default_nettype wire
