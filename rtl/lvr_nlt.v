`default_nettype none

// Nonlinear transient response. Each rail watches its calibrated error and
// the output's own slope, the error's change less the reference's: an output
// far below the reference and still falling starts an overlap, one far above
// and still rising starts a blank. The event hands back at the first sample
// after the output has turned (LATE samples later in test), or after its
// longest duration, and the fill is the command for the load estimate, the
// estimated total less the capacitor's current.
module lvr_nlt #(
    parameter integer NUM_RAILS = 1
) (
    clk,
    rst_n,
    efe_valid,
    efe_rail,
    efe_err,
    efe_sat,
    ref_dac,
    ref_state,
    ref_slew,
    ref_down,
    ref_prebias,
    prot_state,
    prot_run,
    prot_shutdown,
    prot_hold_low,
    reg_cfg_nlt,
    isn_est_total,
    phm_fast,
    phm_count,
    nlt_overlap,
    nlt_blank,
    nlt_hold,
    nlt_fast_add,
    nlt_event,
    nlt_fill,
    nlt_fill_u,
    nlt_load_est,
    nlt_load_valid
);

  // Shared include files define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "lvr_params.vh"
  `include "lvr_cfg.vh"
  `include "lvr_states.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer R = NUM_RAILS;

  // Output history and compares. w = e - 8 d is the output, negated, in
  // error units, and REF_W holds w plus a threshold and 8 d.
  localparam integer HIST = 7;
  localparam integer CMP_W = LVR_ERR_W + 1;
  localparam integer REF_W = CMP_W + 1;
  localparam integer DX8_W = LVR_DAC_W + 3;
  localparam integer TH_PAD = REF_W - LVR_NLT_TH_W - LVR_ERR_FRAC;
  localparam integer EXIT_PAD = CMP_W - LVR_NLT_EXIT_W - LVR_ERR_FRAC;
  localparam signed [LVR_ERR_W-1:0] FULL_POS = 18'sd4096;
  localparam signed [LVR_ERR_W-1:0] FULL_NEG = -18'sd4096;
  localparam [LVR_NLT_K_W-1:0] K_ONE = 3'd1;
  localparam [LVR_NLT_DUR_W-1:0] DUR_ONE = 8'd1;

  // Load estimate
  localparam integer RK_W = 17;
  localparam integer RK_SPLIT = 9;
  localparam integer SPP_LO_W = REF_W + RK_SPLIT + 1;
  localparam integer SPP_HI_W = REF_W + RK_W - RK_SPLIT + 1;
  localparam integer SP_W = SPP_HI_W + RK_SPLIT;
  localparam integer RK_SHIFT = 16;
  localparam integer V_W = REF_W;
  localparam integer C_SLICE = 8;
  localparam integer CPP_W = V_W + C_SLICE + 1;
  localparam integer EST_W = 40;
  localparam integer TSUM_W = LVR_ITOT_W + 1;
  localparam [SP_W-1:0] ROUND_RK = 38'h8000;
  localparam signed [LVR_ITOT_W-1:0] ITOT_MAX = {1'b0, {(LVR_ITOT_W - 1) {1'b1}}};
  localparam signed [LVR_ITOT_W-1:0] ITOT_MIN = {1'b1, {(LVR_ITOT_W - 1) {1'b0}}};

  // ESR term of the load estimate
  localparam integer RT_W = 17;
  localparam integer RT_SPLIT = 9;
  localparam integer GPP_LO_W = LVR_TAU_W + RT_SPLIT;
  localparam integer GPP_HI_W = LVR_TAU_W + RT_W - RT_SPLIT;
  localparam integer GSUM_W = LVR_TAU_W + RT_W + 1;
  localparam integer G_SHIFT = 15;
  localparam integer G_W = 18;
  localparam integer G_SPLIT = 9;
  localparam integer DT_W = LVR_ITOT_W + 1;
  localparam integer EPP_LO_W = DT_W + G_SPLIT + 1;
  localparam integer EPP_HI_W = DT_W + G_W - G_SPLIT + 1;
  localparam integer ESUM_W = DT_W + G_W + 1;
  localparam integer E_SHIFT = 7;
  localparam integer CORR_W = ESUM_W - E_SHIFT;
  localparam integer MEAN_W = CORR_W + 1;
  localparam [GSUM_W-1:0] ROUND_G = 34'h4000;
  localparam [ESUM_W-1:0] ROUND_E = 40'h40;

  // Handback command
  localparam integer DAC_A_W = LVR_DAC_W + 15;
  localparam integer DAC_B_W = LVR_DAC_W + 4;
  localparam integer UREF_W = DAC_A_W + 1 - LVR_ACC_FRAC;
  localparam integer RECIP_W = 17;
  localparam integer RC_SPLIT = 9;
  localparam integer RPP_LO_W = LVR_RPATH_W + RC_SPLIT;
  localparam integer RPP_HI_W = LVR_RPATH_W + RECIP_W - RC_SPLIT;
  localparam integer RR_W = 32;
  localparam integer RR_SLICE = 8;
  localparam integer IPP_W = LVR_ITOT_W + RR_SLICE + 1;
  localparam integer HALF_W = LVR_ITOT_W + 2 * RR_SLICE + 2;
  localparam integer HALF_SHIFT = 2 * RR_SLICE;
  localparam integer LOR_W = HALF_W - HALF_SHIFT;
  localparam integer FSUM_W = HALF_W + 1;
  localparam integer FAST_DELAY = 6;
  localparam [DAC_B_W-1:0] ROUND_REF = 17'd2048;
  localparam [HALF_W-1:0] ROUND_DROP = 38'h80000000;
  localparam [LVR_CNT_W-1:0] CNT_ONE = 5'd1;
  localparam [LVR_U_W-1:0] U_TOP = {LVR_U_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire efe_valid;
  input wire [LVR_RAIL_CH_W-1:0] efe_rail;
  input wire [LVR_ERR_W-1:0] efe_err;
  input wire efe_sat;
  input wire [R*LVR_DAC_W-1:0] ref_dac;
  input wire [R*LVR_REF_ST_W-1:0] ref_state;
  input wire [R-1:0] ref_slew;
  input wire [R-1:0] ref_down;
  input wire [R-1:0] ref_prebias;
  input wire [R*LVR_RAIL_ST_W-1:0] prot_state;
  input wire [R-1:0] prot_run;
  input wire [R-1:0] prot_shutdown;
  input wire [R-1:0] prot_hold_low;
  input wire [R*LVR_CNLT_W-1:0] reg_cfg_nlt;
  input wire [R*LVR_ITOT_W-1:0] isn_est_total;
  input wire [R-1:0] phm_fast;
  input wire [R*LVR_CNT_W-1:0] phm_count;
  output reg [R-1:0] nlt_overlap;
  output reg [R-1:0] nlt_blank;
  output reg [R-1:0] nlt_hold;
  output reg [R-1:0] nlt_fast_add;
  output reg [R-1:0] nlt_event;
  output reg [R-1:0] nlt_fill;
  output reg [R*LVR_U_W-1:0] nlt_fill_u;
  output reg [R*LVR_ITOT_W-1:0] nlt_load_est;
  output reg [R-1:0] nlt_load_valid;

  // A saturated sample counts as at least full scale in its direction
  wire nlt_neg = efe_err[LVR_ERR_W-1];
  wire nlt_lift = efe_sat && !nlt_neg && ($signed(efe_err) < FULL_POS);
  wire nlt_drop = efe_sat && nlt_neg && ($signed(efe_err) > FULL_NEG);
  wire [LVR_ERR_W-1:0] nlt_e = nlt_lift ? FULL_POS : (nlt_drop ? FULL_NEG : efe_err);
  wire signed [CMP_W-1:0] nlt_ex = $signed({nlt_e[LVR_ERR_W-1], nlt_e});

  genvar r;
  generate
    for (r = 0; r < R; r = r + 1) begin : g_rail
      localparam [LVR_RAIL_CH_W-1:0] RAIL = r;

      // Committed fields
      wire [LVR_CNLT_W-1:0] cfg = reg_cfg_nlt[r*LVR_CNLT_W+:LVR_CNLT_W];
      wire cfg_en = cfg[LVR_CNLT_EN];
      wire [LVR_NLT_K_W-1:0] cfg_k = cfg[LVR_CNLT_K+:LVR_NLT_K_W];
      wire [LVR_NLT_DUR_W-1:0] cfg_dur = cfg[LVR_CNLT_MAXDUR+:LVR_NLT_DUR_W];
      wire [LVR_NLT_EXIT_W-1:0] cfg_exit = cfg[LVR_CNLT_EXIT+:LVR_NLT_EXIT_W];
      wire [LVR_NLT_TH_W-1:0] cfg_umag = cfg[LVR_CNLT_UMAG+:LVR_NLT_TH_W];
      wire [LVR_NLT_TH_W-1:0] cfg_uslope = cfg[LVR_CNLT_USLOPE+:LVR_NLT_TH_W];
      wire [LVR_NLT_TH_W-1:0] cfg_omag = cfg[LVR_CNLT_OMAG+:LVR_NLT_TH_W];
      wire [LVR_NLT_TH_W-1:0] cfg_oslope = cfg[LVR_CNLT_OSLOPE+:LVR_NLT_TH_W];
      wire [LVR_RPATH_W-1:0] cfg_rpath = cfg[LVR_CNLT_RPATH+:LVR_RPATH_W];
      wire [LVR_NLT_LATE_W-1:0] cfg_late = cfg[LVR_CNLT_LATE+:LVR_NLT_LATE_W];
      wire [LVR_COUT_W-1:0] cfg_cout = cfg[LVR_CNLT_COUT+:LVR_COUT_W];
      wire [LVR_TAU_W-1:0] cfg_tau = cfg[LVR_CNLT_TAU+:LVR_TAU_W];
      wire [LVR_NLT_K_W-1:0] nlt_k = (cfg_k == {LVR_NLT_K_W{1'b0}}) ? K_ONE : cfg_k;
      wire [LVR_NLT_DUR_W-1:0] nlt_dur = (cfg_dur == {LVR_NLT_DUR_W{1'b0}}) ? DUR_ONE : cfg_dur;

      // Thresholds in calibrated-error units
      wire signed [CMP_W-1:0] nlt_umag = $signed({{(TH_PAD - 1) {1'b0}}, cfg_umag, 4'd0});
      wire signed [REF_W-1:0] nlt_uslope = $signed({{TH_PAD{1'b0}}, cfg_uslope, 4'd0});
      wire signed [CMP_W-1:0] nlt_omag = $signed({{(TH_PAD - 1) {1'b0}}, cfg_omag, 4'd0});
      wire signed [REF_W-1:0] nlt_oslope = $signed({{TH_PAD{1'b0}}, cfg_oslope, 4'd0});
      wire signed [CMP_W-1:0] nlt_exit = $signed({{EXIT_PAD{1'b0}}, cfg_exit, 4'd0});

      // Output and total histories, entry j holds sample n-1-j
      wire nlt_sample = efe_valid && (efe_rail == RAIL);
      wire signed [LVR_ITOT_W-1:0] nlt_total = $signed(isn_est_total[r*LVR_ITOT_W+:LVR_ITOT_W]);
      reg [DX8_W-1:0] nlt_dx8_q1;
      reg [DX8_W-1:0] nlt_dx8_q2;
      reg [HIST*CMP_W-1:0] nlt_hist_q;
      reg [HIST*LVR_ITOT_W-1:0] nlt_thist_q;
      wire signed [REF_W-1:0] nlt_e_ref = $signed({nlt_ex[CMP_W-1], nlt_ex});
      wire signed [REF_W-1:0] nlt_w = nlt_e_ref - $signed({{(REF_W - DX8_W) {1'b0}}, nlt_dx8_q2});
      wire unused_w_sign = nlt_w[REF_W-1];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          nlt_dx8_q1  <= {DX8_W{1'b0}};
          nlt_dx8_q2  <= {DX8_W{1'b0}};
          nlt_hist_q  <= {(HIST * CMP_W) {1'b0}};
          nlt_thist_q <= {(HIST * LVR_ITOT_W) {1'b0}};
        end else begin
          nlt_dx8_q1 <= {ref_dac[r*LVR_DAC_W+:LVR_DAC_W], 3'd0};
          nlt_dx8_q2 <= nlt_dx8_q1;
          if (nlt_sample) begin
            nlt_hist_q  <= {nlt_hist_q[(HIST-1)*CMP_W-1:0], nlt_w[CMP_W-1:0]};
            nlt_thist_q <= {nlt_thist_q[(HIST-1)*LVR_ITOT_W-1:0], nlt_total};
          end
        end
      end

      // Values K samples back, for the next sample, and the slope
      // references two stages ahead of the sample so that the tests on it
      // are single compares: s >= USLOPE is e >= w[n-K] + USLOPE + 8 d
      wire [LVR_NLT_K_W-1:0] nlt_k_index = nlt_k - K_ONE;
      wire signed [REF_W-1:0] nlt_past_x;
      wire signed [REF_W-1:0] nlt_up_pre;
      wire signed [REF_W-1:0] nlt_dn_pre;
      wire [LVR_ITOT_W-1:0] nlt_tpast;

      lvr_nlt_past #(
          .HIST(HIST)
      ) u_past (
          .hist   (nlt_hist_q),
          .thist  (nlt_thist_q),
          .k_index(nlt_k_index),
          .uslope (nlt_uslope),
          .oslope (nlt_oslope),
          .past   (nlt_past_x),
          .up_pre (nlt_up_pre),
          .dn_pre (nlt_dn_pre),
          .tpast  (nlt_tpast)
      );

      wire signed [REF_W-1:0] nlt_dx8_x = $signed({{(REF_W - DX8_W) {1'b0}}, nlt_dx8_q1});
      reg signed [REF_W-1:0] nlt_up_pre_q;
      reg signed [REF_W-1:0] nlt_dn_pre_q;
      reg signed [REF_W-1:0] nlt_turn_pre_q;
      reg signed [REF_W-1:0] nlt_up_ref_q;
      reg signed [REF_W-1:0] nlt_dn_ref_q;
      reg signed [REF_W-1:0] nlt_turn_ref_q;
      reg signed [CMP_W-1:0] nlt_omag_q;
      reg signed [CMP_W-1:0] nlt_exit_lo_q;
      reg signed [LVR_ITOT_W-1:0] nlt_tpast_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          nlt_up_pre_q   <= {REF_W{1'b0}};
          nlt_dn_pre_q   <= {REF_W{1'b0}};
          nlt_turn_pre_q <= {REF_W{1'b0}};
          nlt_up_ref_q   <= {REF_W{1'b0}};
          nlt_dn_ref_q   <= {REF_W{1'b0}};
          nlt_turn_ref_q <= {REF_W{1'b0}};
          nlt_omag_q     <= {CMP_W{1'b0}};
          nlt_exit_lo_q  <= {CMP_W{1'b0}};
          nlt_tpast_q    <= {LVR_ITOT_W{1'b0}};
        end else begin
          nlt_up_pre_q   <= nlt_up_pre;
          nlt_dn_pre_q   <= nlt_dn_pre;
          nlt_turn_pre_q <= nlt_past_x;
          nlt_up_ref_q   <= nlt_up_pre_q + nlt_dx8_x;
          nlt_dn_ref_q   <= nlt_dn_pre_q + nlt_dx8_x;
          nlt_turn_ref_q <= nlt_turn_pre_q + nlt_dx8_x;
          nlt_omag_q     <= -nlt_omag;
          nlt_exit_lo_q  <= -nlt_exit;
          nlt_tpast_q    <= $signed(nlt_tpast);
        end
      end

      // Trigger and turn tests on the sample
      wire nlt_under;
      wire nlt_over;
      wire nlt_back_hi;
      wire nlt_back_lo;

      lvr_nlt_tests u_tests (
          .err     (efe_err),
          .lift    (nlt_lift),
          .drop    (nlt_drop),
          .umag    (nlt_umag),
          .omag_neg(nlt_omag_q),
          .exit_hi (nlt_exit),
          .exit_lo (nlt_exit_lo_q),
          .up_ref  (nlt_up_ref_q),
          .dn_ref  (nlt_dn_ref_q),
          .turn_ref(nlt_turn_ref_q),
          .under   (nlt_under),
          .over    (nlt_over),
          .back_hi (nlt_back_hi),
          .back_lo (nlt_back_lo)
      );

      // Start conditions and protection
      wire [LVR_RAIL_ST_W-1:0] nlt_prot_st = prot_state[r*LVR_RAIL_ST_W+:LVR_RAIL_ST_W];
      wire [LVR_REF_ST_W-1:0] nlt_ref_st = ref_state[r*LVR_REF_ST_W+:LVR_REF_ST_W];
      wire nlt_abort = !cfg_en || !prot_run[r] || (nlt_prot_st != LVR_RAIL_ON) ||
          prot_shutdown[r] || prot_hold_low[r];
      wire nlt_steady = !nlt_abort && (nlt_ref_st == LVR_REF_REG) && !ref_prebias[r];

      // Slews only show in the slope, so the flags are not needed here
      wire unused_ref_moving = ref_slew[r] ^ ref_down[r];

      // Event state
      reg [LVR_NLT_ST_W-1:0] nlt_state_q;
      reg [LVR_NLT_DUR_W-1:0] nlt_count_q;
      reg nlt_turned_q;
      reg [LVR_NLT_LATE_W-1:0] nlt_late_q;

      wire nlt_idle = (nlt_state_q == LVR_NLT_NONE);
      wire nlt_start_under = nlt_sample && nlt_steady && nlt_idle && nlt_under;
      wire nlt_start_over = nlt_sample && nlt_steady && nlt_idle && !nlt_under && nlt_over;
      wire nlt_start = nlt_start_under || nlt_start_over;
      wire nlt_timeout = ({1'b0, nlt_count_q} + 1'b1) >= {1'b0, nlt_dur};
      wire nlt_back = (nlt_state_q == LVR_NLT_OVERLAP) ? nlt_back_hi : nlt_back_lo;
      wire nlt_turn = !nlt_turned_q && nlt_back;
      wire nlt_late_done = (nlt_turn && (cfg_late == {LVR_NLT_LATE_W{1'b0}})) ||
          (nlt_turned_q && (({1'b0, nlt_late_q} + 1'b1) >= {1'b0, cfg_late}));
      wire nlt_end = nlt_sample && !nlt_idle && !nlt_abort && (nlt_timeout || nlt_late_done);

      reg [LVR_NLT_ST_W-1:0] nlt_state_next;

      always @(*) begin
        if (nlt_abort) nlt_state_next = LVR_NLT_NONE;
        else if (nlt_start_under) nlt_state_next = LVR_NLT_OVERLAP;
        else if (nlt_start_over) nlt_state_next = LVR_NLT_BLANK;
        else if (nlt_end) nlt_state_next = LVR_NLT_NONE;
        else nlt_state_next = nlt_state_q;
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          nlt_state_q  <= LVR_NLT_NONE;
          nlt_count_q  <= {LVR_NLT_DUR_W{1'b0}};
          nlt_turned_q <= 1'b0;
          nlt_late_q   <= {LVR_NLT_LATE_W{1'b0}};
        end else begin
          nlt_state_q <= nlt_state_next;

          if (nlt_start) nlt_count_q <= {LVR_NLT_DUR_W{1'b0}};
          else if (nlt_sample && !nlt_idle && !nlt_timeout) nlt_count_q <= nlt_count_q + 1'b1;

          if (nlt_start) begin
            nlt_turned_q <= 1'b0;
            nlt_late_q   <= {LVR_NLT_LATE_W{1'b0}};
          end else if (nlt_sample && !nlt_idle) begin
            if (nlt_turn) nlt_turned_q <= 1'b1;
            if (nlt_turned_q && !(&nlt_late_q)) nlt_late_q <= nlt_late_q + 1'b1;
          end
        end
      end

      // Load estimate: mean of the totals at the slope's two ends plus
      // 2 c v, with v the output's fall per sample, plus the ESR term
      reg [RK_W-1:0] nlt_rk;

      always @(*) begin
        case (nlt_k)
          3'd2: nlt_rk = 17'd32768;
          3'd3: nlt_rk = 17'd21845;
          3'd4: nlt_rk = 17'd16384;
          3'd5: nlt_rk = 17'd13107;
          3'd6: nlt_rk = 17'd10923;
          3'd7: nlt_rk = 17'd9362;
          default: nlt_rk = 17'd65536;
        endcase
      end

      // ESR coefficient g = (tau x RT[K] + 2^14) >> 15, formed every cycle
      // and three cycles behind the fields. A commit lands at least ten
      // cycles before a sample, so g always matches the sample's fields.
      reg [RT_W-1:0] nlt_rt;

      always @(*) begin
        case (nlt_k)
          3'd2: nlt_rt = 17'd52429;
          3'd3: nlt_rt = 17'd34953;
          3'd4: nlt_rt = 17'd26214;
          3'd5: nlt_rt = 17'd20972;
          3'd6: nlt_rt = 17'd17476;
          3'd7: nlt_rt = 17'd14980;
          default: nlt_rt = 17'd104858;
        endcase
      end

      reg [LVR_TAU_W-1:0] nlt_tau_g1;
      reg [RT_W-1:0] nlt_rt_g1;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          nlt_tau_g1 <= {LVR_TAU_W{1'b0}};
          nlt_rt_g1  <= {RT_W{1'b0}};
        end else begin
          nlt_tau_g1 <= cfg_tau;
          nlt_rt_g1  <= nlt_rt;
        end
      end

      wire [GPP_LO_W-1:0] nlt_gpp_lo_g1 = nlt_tau_g1 * nlt_rt_g1[RT_SPLIT-1:0];
      wire [GPP_HI_W-1:0] nlt_gpp_hi_g1 = nlt_tau_g1 * nlt_rt_g1[RT_W-1:RT_SPLIT];

      reg  [GPP_LO_W-1:0] nlt_gpp_lo_g2;
      reg  [GPP_HI_W-1:0] nlt_gpp_hi_g2;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          nlt_gpp_lo_g2 <= {GPP_LO_W{1'b0}};
          nlt_gpp_hi_g2 <= {GPP_HI_W{1'b0}};
        end else begin
          nlt_gpp_lo_g2 <= nlt_gpp_lo_g1;
          nlt_gpp_hi_g2 <= nlt_gpp_hi_g1;
        end
      end

      wire [GSUM_W-1:0] nlt_gsum_g2 = {1'b0, nlt_gpp_hi_g2, {RT_SPLIT{1'b0}}} +
          {{(GSUM_W - GPP_LO_W) {1'b0}}, nlt_gpp_lo_g2} + ROUND_G;

      reg [G_W-1:0] nlt_gain_g3;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) nlt_gain_g3 <= {G_W{1'b0}};
        else nlt_gain_g3 <= nlt_gsum_g2[G_SHIFT+G_W-1:G_SHIFT];
      end

      // tau < 2^16 keeps g below 2^18
      wire [G_SHIFT-1:0] unused_gsum_frac = nlt_gsum_g2[G_SHIFT-1:0];
      wire unused_gsum_top = nlt_gsum_g2[GSUM_W-1];

      wire signed [REF_W-1:0] nlt_slope;
      wire signed [TSUM_W-1:0] nlt_tsum;
      wire signed [DT_W-1:0] nlt_tdiff;

      lvr_nlt_sample u_sample (
          .e_ref   (nlt_e_ref),
          .turn_ref(nlt_turn_ref_q),
          .total   (nlt_total),
          .tpast   (nlt_tpast_q),
          .slope   (nlt_slope),
          .tsum    (nlt_tsum),
          .tdiff   (nlt_tdiff)
      );

      reg signed [REF_W-1:0] nlt_slope_l1;
      reg signed [TSUM_W-1:0] nlt_tsum_l1;
      reg signed [DT_W-1:0] nlt_tdiff_l1;
      reg [RK_W-1:0] nlt_rk_l1;
      reg [LVR_COUT_W-1:0] nlt_cout_l1;
      reg nlt_valid_l1;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          nlt_slope_l1 <= {REF_W{1'b0}};
          nlt_tsum_l1  <= {TSUM_W{1'b0}};
          nlt_tdiff_l1 <= {DT_W{1'b0}};
          nlt_rk_l1    <= {RK_W{1'b0}};
          nlt_cout_l1  <= {LVR_COUT_W{1'b0}};
          nlt_valid_l1 <= 1'b0;
        end else begin
          nlt_valid_l1 <= nlt_sample;
          if (nlt_sample) begin
            nlt_slope_l1 <= nlt_slope;
            nlt_tsum_l1  <= nlt_tsum;
            nlt_tdiff_l1 <= nlt_tdiff;
            nlt_rk_l1 <= nlt_rk;
            nlt_cout_l1 <= cfg_cout;
          end
        end
      end

      // s x RK in two partial products
      wire signed [SPP_LO_W-1:0] nlt_spp_lo_l1 = nlt_slope_l1 * $signed(
          {1'b0, nlt_rk_l1[RK_SPLIT-1:0]}
      );
      wire signed [SPP_HI_W-1:0] nlt_spp_hi_l1 = nlt_slope_l1 * $signed(
          {1'b0, nlt_rk_l1[RK_W-1:RK_SPLIT]}
      );

      // dT x g in two partial products
      wire signed [EPP_LO_W-1:0] nlt_epp_lo_l1 = nlt_tdiff_l1 * $signed(
          {1'b0, nlt_gain_g3[G_SPLIT-1:0]}
      );
      wire signed [EPP_HI_W-1:0] nlt_epp_hi_l1 = nlt_tdiff_l1 * $signed(
          {1'b0, nlt_gain_g3[G_W-1:G_SPLIT]}
      );

      reg signed [SPP_LO_W-1:0] nlt_spp_lo_l2;
      reg signed [SPP_HI_W-1:0] nlt_spp_hi_l2;
      reg signed [EPP_LO_W-1:0] nlt_epp_lo_l2;
      reg signed [EPP_HI_W-1:0] nlt_epp_hi_l2;
      reg signed [LVR_ITOT_W-1:0] nlt_mean_l2;
      reg [LVR_COUT_W-1:0] nlt_cout_l2;
      reg nlt_valid_l2;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          nlt_spp_lo_l2 <= {SPP_LO_W{1'b0}};
          nlt_spp_hi_l2 <= {SPP_HI_W{1'b0}};
          nlt_epp_lo_l2 <= {EPP_LO_W{1'b0}};
          nlt_epp_hi_l2 <= {EPP_HI_W{1'b0}};
          nlt_mean_l2   <= {LVR_ITOT_W{1'b0}};
          nlt_cout_l2   <= {LVR_COUT_W{1'b0}};
          nlt_valid_l2  <= 1'b0;
        end else begin
          nlt_spp_lo_l2 <= nlt_spp_lo_l1;
          nlt_spp_hi_l2 <= nlt_spp_hi_l1;
          nlt_epp_lo_l2 <= nlt_epp_lo_l1;
          nlt_epp_hi_l2 <= nlt_epp_hi_l1;
          nlt_mean_l2   <= nlt_tsum_l1[TSUM_W-1:1];
          nlt_cout_l2   <= nlt_cout_l1;
          nlt_valid_l2  <= nlt_valid_l1;
        end
      end

      wire unused_tsum_lsb = nlt_tsum_l1[0];
      wire signed [SP_W-1:0] nlt_sp_l2 = $signed(
          {nlt_spp_hi_l2, {RK_SPLIT{1'b0}}}
      ) + $signed(
          {{(SP_W - SPP_LO_W) {nlt_spp_lo_l2[SPP_LO_W-1]}}, nlt_spp_lo_l2}
      ) + $signed(
          ROUND_RK
      );

      wire signed [ESUM_W-1:0] nlt_esum_l2 = $signed(
          {{(ESUM_W - EPP_HI_W - G_SPLIT) {nlt_epp_hi_l2[EPP_HI_W-1]}}, nlt_epp_hi_l2, {G_SPLIT{1'b0}}}
      ) + $signed(
          {{(ESUM_W - EPP_LO_W) {nlt_epp_lo_l2[EPP_LO_W-1]}}, nlt_epp_lo_l2}
      ) + $signed(
          ROUND_E
      );

      reg signed [V_W-1:0] nlt_fall_l3;
      reg signed [CORR_W-1:0] nlt_corr_l3;
      reg signed [LVR_ITOT_W-1:0] nlt_mean_l3;
      reg [LVR_COUT_W-1:0] nlt_cout_l3;
      reg nlt_valid_l3;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          nlt_fall_l3  <= {V_W{1'b0}};
          nlt_corr_l3  <= {CORR_W{1'b0}};
          nlt_mean_l3  <= {LVR_ITOT_W{1'b0}};
          nlt_cout_l3  <= {LVR_COUT_W{1'b0}};
          nlt_valid_l3 <= 1'b0;
        end else begin
          nlt_fall_l3  <= nlt_sp_l2[RK_SHIFT+V_W-1:RK_SHIFT];
          nlt_corr_l3  <= nlt_esum_l2[ESUM_W-1:E_SHIFT];
          nlt_mean_l3  <= nlt_mean_l2;
          nlt_cout_l3  <= nlt_cout_l2;
          nlt_valid_l3 <= nlt_valid_l2;
        end
      end

      // |s| < 2^19, so v fits in the width of s and the top bits are sign
      wire [RK_SHIFT-1:0] unused_sp_frac = nlt_sp_l2[RK_SHIFT-1:0];
      wire [SP_W-RK_SHIFT-V_W-1:0] unused_sp_top = nlt_sp_l2[SP_W-1:RK_SHIFT+V_W];
      wire [E_SHIFT-1:0] unused_esum_frac = nlt_esum_l2[E_SHIFT-1:0];

      // Mean plus the ESR term, so the final sum keeps three terms
      wire signed [MEAN_W-1:0] nlt_mean_x_l3 = $signed(
          {{(MEAN_W - LVR_ITOT_W) {nlt_mean_l3[LVR_ITOT_W-1]}}, nlt_mean_l3}
      ) + $signed(
          {nlt_corr_l3[CORR_W-1], nlt_corr_l3}
      );

      // v x c in two partial products
      wire signed [CPP_W-1:0] nlt_cpp_lo_l3 = nlt_fall_l3 * $signed(
          {1'b0, nlt_cout_l3[C_SLICE-1:0]}
      );
      wire signed [CPP_W-1:0] nlt_cpp_hi_l3 = nlt_fall_l3 * $signed(
          {1'b0, nlt_cout_l3[LVR_COUT_W-1:C_SLICE]}
      );

      reg signed [CPP_W-1:0] nlt_cpp_lo_l4;
      reg signed [CPP_W-1:0] nlt_cpp_hi_l4;
      reg signed [MEAN_W-1:0] nlt_mean_l4;
      reg nlt_valid_l4;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          nlt_cpp_lo_l4 <= {CPP_W{1'b0}};
          nlt_cpp_hi_l4 <= {CPP_W{1'b0}};
          nlt_mean_l4   <= {MEAN_W{1'b0}};
          nlt_valid_l4  <= 1'b0;
        end else begin
          nlt_cpp_lo_l4 <= nlt_cpp_lo_l3;
          nlt_cpp_hi_l4 <= nlt_cpp_hi_l3;
          nlt_mean_l4   <= nlt_mean_x_l3;
          nlt_valid_l4  <= nlt_valid_l3;
        end
      end

      // m + 2 c v + ESR term, exact
      wire signed [EST_W-1:0] nlt_est_l4 = $signed(
          {{(EST_W - CPP_W - C_SLICE - 1) {nlt_cpp_hi_l4[CPP_W-1]}}, nlt_cpp_hi_l4, {(C_SLICE + 1) {1'b0}}}
      ) + $signed(
          {{(EST_W - CPP_W - 1) {nlt_cpp_lo_l4[CPP_W-1]}}, nlt_cpp_lo_l4, 1'b0}
      ) + $signed(
          {{(EST_W - MEAN_W) {nlt_mean_l4[MEAN_W-1]}}, nlt_mean_l4}
      );

      reg signed [EST_W-1:0] nlt_est_l5;
      reg nlt_valid_l5;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          nlt_est_l5   <= {EST_W{1'b0}};
          nlt_valid_l5 <= 1'b0;
        end else begin
          nlt_est_l5   <= nlt_est_l4;
          nlt_valid_l5 <= nlt_valid_l4;
        end
      end

      wire nlt_est_high = (nlt_est_l5 > $signed({{(EST_W - LVR_ITOT_W) {1'b0}}, ITOT_MAX}));
      wire nlt_est_low = (nlt_est_l5 < $signed({{(EST_W - LVR_ITOT_W) {1'b1}}, ITOT_MIN}));
      wire [LVR_ITOT_W-1:0] nlt_est_sat_l5 = nlt_est_high ? ITOT_MAX :
          (nlt_est_low ? ITOT_MIN : nlt_est_l5[LVR_ITOT_W-1:0]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          nlt_load_est[r*LVR_ITOT_W+:LVR_ITOT_W] <= {LVR_ITOT_W{1'b0}};
          nlt_load_valid[r] <= 1'b0;
        end else begin
          nlt_load_valid[r] <= nlt_valid_l5;
          if (nlt_valid_l5) nlt_load_est[r*LVR_ITOT_W+:LVR_ITOT_W] <= nlt_est_sat_l5;
        end
      end

      // Handback command, computed every cycle from inputs seven cycles old.
      // A count of 0 reads as 1 so the table never gives 0.
      wire [LVR_CNT_W-1:0] nlt_count_in = phm_count[r*LVR_CNT_W+:LVR_CNT_W];
      wire [LVR_CNT_W-1:0] nlt_count_eff = (nlt_count_in == {LVR_CNT_W{1'b0}}) ? CNT_ONE :
          nlt_count_in;
      wire [RECIP_W-1:0] nlt_recip;

      lvr_recip_tab u_recip (
          .count(nlt_count_eff),
          .recip(nlt_recip)
      );

      reg [LVR_DAC_W-1:0] nlt_dac_s1;
      reg signed [LVR_ITOT_W-1:0] nlt_total_s1;
      reg [LVR_RPATH_W-1:0] nlt_rpath_s1;
      reg [RECIP_W-1:0] nlt_recip_s1;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          nlt_dac_s1   <= {LVR_DAC_W{1'b0}};
          nlt_total_s1 <= {LVR_ITOT_W{1'b0}};
          nlt_rpath_s1 <= {LVR_RPATH_W{1'b0}};
          nlt_recip_s1 <= {RECIP_W{1'b0}};
        end else begin
          nlt_dac_s1   <= ref_dac[r*LVR_DAC_W+:LVR_DAC_W];
          nlt_total_s1 <= nlt_load_est[r*LVR_ITOT_W+:LVR_ITOT_W];
          nlt_rpath_s1 <= cfg_rpath;
          nlt_recip_s1 <= nlt_recip;
        end
      end

      // d x 16777 as shifts, 16777 = 2^14 + 2^8 + 2^7 + 2^3 + 1
      wire [DAC_A_W-1:0] nlt_ref_a_s1 = {1'b0, nlt_dac_s1, 14'd0} + {7'd0, nlt_dac_s1, 8'd0} +
          {8'd0, nlt_dac_s1, 7'd0};
      wire [DAC_B_W-1:0] nlt_ref_b_s1 = {1'b0, nlt_dac_s1, 3'd0} + {4'd0, nlt_dac_s1} + ROUND_REF;

      // RPATH x RECIP in two partial products
      wire [RPP_LO_W-1:0] nlt_rpp_lo_s1 = nlt_rpath_s1 * nlt_recip_s1[RC_SPLIT-1:0];
      wire [RPP_HI_W-1:0] nlt_rpp_hi_s1 = nlt_rpath_s1 * nlt_recip_s1[RECIP_W-1:RC_SPLIT];

      reg [DAC_A_W-1:0] nlt_ref_a_s2;
      reg [DAC_B_W-1:0] nlt_ref_b_s2;
      reg [RPP_LO_W-1:0] nlt_rpp_lo_s2;
      reg [RPP_HI_W-1:0] nlt_rpp_hi_s2;
      reg signed [LVR_ITOT_W-1:0] nlt_total_s2;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          nlt_ref_a_s2  <= {DAC_A_W{1'b0}};
          nlt_ref_b_s2  <= {DAC_B_W{1'b0}};
          nlt_rpp_lo_s2 <= {RPP_LO_W{1'b0}};
          nlt_rpp_hi_s2 <= {RPP_HI_W{1'b0}};
          nlt_total_s2  <= {LVR_ITOT_W{1'b0}};
        end else begin
          nlt_ref_a_s2  <= nlt_ref_a_s1;
          nlt_ref_b_s2  <= nlt_ref_b_s1;
          nlt_rpp_lo_s2 <= nlt_rpp_lo_s1;
          nlt_rpp_hi_s2 <= nlt_rpp_hi_s1;
          nlt_total_s2  <= nlt_total_s1;
        end
      end

      // RPATH x RECIP is below 2^32 for every count
      wire [DAC_A_W:0] nlt_ref_sum_s2 = {1'b0, nlt_ref_a_s2} +
          {{(DAC_A_W + 1 - DAC_B_W) {1'b0}}, nlt_ref_b_s2};
      wire [RR_W:0] nlt_rr_sum_s2 = {nlt_rpp_hi_s2, {RC_SPLIT{1'b0}}} +
          {{(RR_W + 1 - RPP_LO_W) {1'b0}}, nlt_rpp_lo_s2};

      reg [UREF_W-1:0] nlt_uref_s3;
      reg [RR_W-1:0] nlt_rr_s3;
      reg signed [LVR_ITOT_W-1:0] nlt_total_s3;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          nlt_uref_s3  <= {UREF_W{1'b0}};
          nlt_rr_s3    <= {RR_W{1'b0}};
          nlt_total_s3 <= {LVR_ITOT_W{1'b0}};
        end else begin
          nlt_uref_s3  <= nlt_ref_sum_s2[DAC_A_W:LVR_ACC_FRAC];
          nlt_rr_s3    <= nlt_rr_sum_s2[RR_W-1:0];
          nlt_total_s3 <= nlt_total_s2;
        end
      end

      wire [LVR_ACC_FRAC-1:0] unused_ref_frac = nlt_ref_sum_s2[LVR_ACC_FRAC-1:0];
      wire unused_rr_top = nlt_rr_sum_s2[RR_W];

      // I x RPATH x RECIP in four partial products
      wire signed [IPP_W-1:0] nlt_ipp0_s3 = nlt_total_s3 * $signed({1'b0, nlt_rr_s3[7:0]});
      wire signed [IPP_W-1:0] nlt_ipp1_s3 = nlt_total_s3 * $signed({1'b0, nlt_rr_s3[15:8]});
      wire signed [IPP_W-1:0] nlt_ipp2_s3 = nlt_total_s3 * $signed({1'b0, nlt_rr_s3[23:16]});
      wire signed [IPP_W-1:0] nlt_ipp3_s3 = nlt_total_s3 * $signed({1'b0, nlt_rr_s3[31:24]});

      reg signed [IPP_W-1:0] nlt_ipp0_s4;
      reg signed [IPP_W-1:0] nlt_ipp1_s4;
      reg signed [IPP_W-1:0] nlt_ipp2_s4;
      reg signed [IPP_W-1:0] nlt_ipp3_s4;
      reg [UREF_W-1:0] nlt_uref_s4;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          nlt_ipp0_s4 <= {IPP_W{1'b0}};
          nlt_ipp1_s4 <= {IPP_W{1'b0}};
          nlt_ipp2_s4 <= {IPP_W{1'b0}};
          nlt_ipp3_s4 <= {IPP_W{1'b0}};
          nlt_uref_s4 <= {UREF_W{1'b0}};
        end else begin
          nlt_ipp0_s4 <= nlt_ipp0_s3;
          nlt_ipp1_s4 <= nlt_ipp1_s3;
          nlt_ipp2_s4 <= nlt_ipp2_s3;
          nlt_ipp3_s4 <= nlt_ipp3_s3;
          nlt_uref_s4 <= nlt_uref_s3;
        end
      end

      // Low half rounded and shifted first, which leaves the final floor exact
      wire signed [HALF_W-1:0] nlt_lo_sum_s4 = $signed(
          {{(HALF_W - IPP_W - RR_SLICE) {nlt_ipp1_s4[IPP_W-1]}}, nlt_ipp1_s4, {RR_SLICE{1'b0}}}
      ) + $signed(
          {{(HALF_W - IPP_W) {nlt_ipp0_s4[IPP_W-1]}}, nlt_ipp0_s4}
      ) + $signed(
          ROUND_DROP
      );
      wire signed [HALF_W-1:0] nlt_hi_sum_s4 = $signed(
          {{(HALF_W - IPP_W - RR_SLICE) {nlt_ipp3_s4[IPP_W-1]}}, nlt_ipp3_s4, {RR_SLICE{1'b0}}}
      ) + $signed(
          {{(HALF_W - IPP_W) {nlt_ipp2_s4[IPP_W-1]}}, nlt_ipp2_s4}
      );

      reg signed [LOR_W-1:0] nlt_lo_s5;
      reg signed [HALF_W-1:0] nlt_hi_s5;
      reg [UREF_W-1:0] nlt_uref_s5;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          nlt_lo_s5   <= {LOR_W{1'b0}};
          nlt_hi_s5   <= {HALF_W{1'b0}};
          nlt_uref_s5 <= {UREF_W{1'b0}};
        end else begin
          nlt_lo_s5   <= nlt_lo_sum_s4[HALF_W-1:HALF_SHIFT];
          nlt_hi_s5   <= nlt_hi_sum_s4;
          nlt_uref_s5 <= nlt_uref_s4;
        end
      end

      wire [HALF_SHIFT-1:0] unused_lo_frac = nlt_lo_sum_s4[HALF_SHIFT-1:0];

      // u_ref + drop, with u_ref placed above the 16 bits that the final shift drops
      wire signed [FSUM_W-1:0] nlt_fsum_s5 = $signed(
          {{(FSUM_W - HALF_W) {nlt_hi_s5[HALF_W-1]}}, nlt_hi_s5}
      ) + $signed(
          {{(FSUM_W - LOR_W) {nlt_lo_s5[LOR_W-1]}}, nlt_lo_s5}
      ) + $signed(
          {{(FSUM_W - UREF_W - HALF_SHIFT) {1'b0}}, nlt_uref_s5, {HALF_SHIFT{1'b0}}}
      );

      reg signed [FSUM_W-HALF_SHIFT-1:0] nlt_fsum_s6;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) nlt_fsum_s6 <= {(FSUM_W - HALF_SHIFT) {1'b0}};
        else nlt_fsum_s6 <= nlt_fsum_s5[FSUM_W-1:HALF_SHIFT];
      end

      wire [HALF_SHIFT-1:0] unused_fsum_frac = nlt_fsum_s5[HALF_SHIFT-1:0];

      wire nlt_fneg_s6 = nlt_fsum_s6[FSUM_W-HALF_SHIFT-1];
      wire nlt_fbig_s6 = (nlt_fsum_s6[FSUM_W-HALF_SHIFT-2:LVR_U_W] !=
          {(FSUM_W - HALF_SHIFT - 1 - LVR_U_W) {1'b0}});
      wire [LVR_U_W-1:0] nlt_fill_s6 = nlt_fneg_s6 ? {LVR_U_W{1'b0}} :
          (nlt_fbig_s6 ? U_TOP : nlt_fsum_s6[LVR_U_W-1:0]);

      // Fill after a fast add outside an event. The pulse waits until the
      // pipeline has seen the new count, and an event start cancels it
      // because its own handback fills.
      reg [FAST_DELAY-1:0] nlt_fast_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) nlt_fast_q <= {FAST_DELAY{1'b0}};
        else if (nlt_start) nlt_fast_q <= {FAST_DELAY{1'b0}};
        else nlt_fast_q <= {nlt_fast_q[FAST_DELAY-2:0], phm_fast[r] && nlt_idle};
      end

      wire nlt_fast_fill = nlt_fast_q[FAST_DELAY-1] && !nlt_start && prot_run[r] &&
          !prot_shutdown[r] && !prot_hold_low[r];
      wire nlt_fill_next = nlt_end || nlt_fast_fill;

      // Outputs
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          nlt_overlap[r] <= 1'b0;
          nlt_blank[r] <= 1'b0;
          nlt_hold[r] <= 1'b0;
          nlt_fast_add[r] <= 1'b0;
          nlt_event[r] <= 1'b0;
          nlt_fill[r] <= 1'b0;
          nlt_fill_u[r*LVR_U_W+:LVR_U_W] <= {LVR_U_W{1'b0}};
        end else begin
          nlt_overlap[r] <= (nlt_state_next == LVR_NLT_OVERLAP);
          nlt_blank[r] <= (nlt_state_next == LVR_NLT_BLANK);
          nlt_hold[r] <= (nlt_state_next != LVR_NLT_NONE);
          nlt_fast_add[r] <= nlt_start_under;
          nlt_event[r] <= nlt_start;
          nlt_fill[r] <= nlt_fill_next;
          if (nlt_fill_next) nlt_fill_u[r*LVR_U_W+:LVR_U_W] <= nlt_fill_s6;
        end
      end
    end
  endgenerate

endmodule

`default_nettype wire
