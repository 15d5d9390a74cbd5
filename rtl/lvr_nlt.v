`default_nettype none

// Nonlinear transient response. Each rail watches its calibrated error for a
// load step: a large positive error that is still rising starts an overlap,
// a large negative one that is still falling starts a blank, and the event
// hands back to the loop when the error is back and has turned, or after its
// longest duration. A load that is still moving can pull the output past
// the handback error, so until the error crosses zero such a sample starts
// the same event again at once. At handback
// we send the compensator and the command filter the command that the new
// load needs, and the overlap on-time cap of every phase is kept up to date
// alongside.
module lvr_nlt #(
    parameter integer NUM_RAILS  = 1,
    parameter integer NUM_PHASES = 6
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
    reg_cfg_prot,
    reg_phase_map,
    reg_ph_ind,
    isn_valid,
    isn_phase,
    isn_retire,
    isn_mid,
    isn_ton,
    isn_total,
    ff_vin,
    ff_vin_valid,
    phm_fast,
    phm_count,
    nlt_overlap,
    nlt_blank,
    nlt_hold,
    nlt_fast_add,
    nlt_event,
    nlt_fill,
    nlt_fill_u,
    nlt_cap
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
  localparam integer N = NUM_PHASES;

  // Error history and compares
  localparam integer HIST = 7;
  localparam integer CMP_W = LVR_ERR_W + 1;
  localparam integer TH_PAD = CMP_W - LVR_NLT_TH_W - LVR_ERR_FRAC;
  localparam integer EXIT_PAD = CMP_W - LVR_NLT_EXIT_W - LVR_ERR_FRAC;
  localparam signed [LVR_ERR_W-1:0] FULL_POS = 18'sd4096;
  localparam signed [LVR_ERR_W-1:0] FULL_NEG = -18'sd4096;

  // Quiet samples before a start
  localparam integer QUIET_W = 5;
  localparam [QUIET_W-1:0] SETTLE = 5'd16;
  localparam [LVR_NLT_K_W-1:0] K_ONE = 3'd1;
  localparam [LVR_NLT_DUR_W-1:0] DUR_ONE = 8'd1;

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
  input wire [R*LVR_CPROT_W-1:0] reg_cfg_prot;
  input wire [N-1:0] reg_phase_map;
  input wire [N*LVR_IND_W-1:0] reg_ph_ind;
  input wire isn_valid;
  input wire [LVR_PH_CH_W-1:0] isn_phase;
  input wire isn_retire;
  input wire [LVR_I_W-1:0] isn_mid;
  input wire [LVR_TON_W-1:0] isn_ton;
  input wire [R*LVR_ITOT_W-1:0] isn_total;
  input wire [R*LVR_VIN_W-1:0] ff_vin;
  input wire [R-1:0] ff_vin_valid;
  input wire [R-1:0] phm_fast;
  input wire [R*LVR_CNT_W-1:0] phm_count;
  output reg [R-1:0] nlt_overlap;
  output reg [R-1:0] nlt_blank;
  output reg [R-1:0] nlt_hold;
  output reg [R-1:0] nlt_fast_add;
  output reg [R-1:0] nlt_event;
  output reg [R-1:0] nlt_fill;
  output reg [R*LVR_U_W-1:0] nlt_fill_u;
  output wire [N*LVR_CAP_W-1:0] nlt_cap;

  // The cap pipeline visits every phase in turn, so a new Vin needs no
  // trigger of its own
  wire unused_vin_valid = ^ff_vin_valid;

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
      wire [LVR_NLT_K_W-1:0] nlt_k = (cfg_k == {LVR_NLT_K_W{1'b0}}) ? K_ONE : cfg_k;
      wire [LVR_NLT_DUR_W-1:0] nlt_dur = (cfg_dur == {LVR_NLT_DUR_W{1'b0}}) ? DUR_ONE : cfg_dur;

      // Thresholds in calibrated-error units
      wire signed [CMP_W-1:0] nlt_umag = $signed({{TH_PAD{1'b0}}, cfg_umag, 4'd0});
      wire signed [CMP_W-1:0] nlt_uslope = $signed({{TH_PAD{1'b0}}, cfg_uslope, 4'd0});
      wire signed [CMP_W-1:0] nlt_omag = $signed({{TH_PAD{1'b0}}, cfg_omag, 4'd0});
      wire signed [CMP_W-1:0] nlt_oslope = $signed({{TH_PAD{1'b0}}, cfg_oslope, 4'd0});
      wire signed [CMP_W-1:0] nlt_exit = $signed({{EXIT_PAD{1'b0}}, cfg_exit, 4'd0});

      // Error history, entry j holds e[n-1-j]
      wire nlt_sample = efe_valid && (efe_rail == RAIL);
      reg [HIST*LVR_ERR_W-1:0] nlt_hist_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) nlt_hist_q <= {(HIST * LVR_ERR_W) {1'b0}};
        else if (nlt_sample) nlt_hist_q <= {nlt_hist_q[(HIST-1)*LVR_ERR_W-1:0], nlt_e};
      end

      // References for the next sample. They follow the history one cycle
      // later, so the compare on the sample itself is a single one.
      wire [LVR_NLT_K_W-1:0] nlt_k_index = nlt_k - K_ONE;
      reg [LVR_ERR_W-1:0] nlt_past;
      integer j;

      always @(*) begin
        nlt_past = nlt_hist_q[LVR_ERR_W-1:0];
        for (j = 1; j < HIST; j = j + 1)
        if (nlt_k_index == j[LVR_NLT_K_W-1:0]) nlt_past = nlt_hist_q[j*LVR_ERR_W+:LVR_ERR_W];
      end

      wire signed [CMP_W-1:0] nlt_past_x = $signed({nlt_past[LVR_ERR_W-1], nlt_past});
      reg signed  [CMP_W-1:0] nlt_past_q;
      reg signed  [CMP_W-1:0] nlt_up_ref_q;
      reg signed  [CMP_W-1:0] nlt_dn_ref_q;
      reg signed  [CMP_W-1:0] nlt_omag_q;
      reg signed  [CMP_W-1:0] nlt_exit_lo_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          nlt_past_q    <= {CMP_W{1'b0}};
          nlt_up_ref_q  <= {CMP_W{1'b0}};
          nlt_dn_ref_q  <= {CMP_W{1'b0}};
          nlt_omag_q    <= {CMP_W{1'b0}};
          nlt_exit_lo_q <= {CMP_W{1'b0}};
        end else begin
          nlt_past_q    <= nlt_past_x;
          nlt_up_ref_q  <= nlt_past_x + nlt_uslope;
          nlt_dn_ref_q  <= nlt_past_x - nlt_oslope;
          nlt_omag_q    <= -nlt_omag;
          nlt_exit_lo_q <= -nlt_exit;
        end
      end

      // Trigger and exit tests on the sample
      wire nlt_under = (nlt_ex >= nlt_umag) && (nlt_ex >= nlt_up_ref_q);
      wire nlt_over = (nlt_ex <= nlt_omag_q) && (nlt_ex <= nlt_dn_ref_q);
      wire nlt_back_hi = (nlt_ex <= nlt_exit) && (nlt_ex <= nlt_past_q);
      wire nlt_back_lo = (nlt_ex >= nlt_exit_lo_q) && (nlt_ex >= nlt_past_q);

      // Handback level. After a handback on a turn, a sample further out
      // than the handback sample starts the same event again, until the
      // error crosses zero.
      reg nlt_level_up_q;
      reg nlt_level_dn_q;
      reg signed [CMP_W-1:0] nlt_level_q;
      wire nlt_again_up = nlt_level_up_q && (nlt_ex > nlt_level_q);
      wire nlt_again_dn = nlt_level_dn_q && (nlt_ex < nlt_level_q);
      wire nlt_below = nlt_ex[CMP_W-1] || (nlt_ex == {CMP_W{1'b0}});
      wire nlt_above = !nlt_ex[CMP_W-1];

      // Start conditions and protection
      wire [LVR_RAIL_ST_W-1:0] nlt_prot_st = prot_state[r*LVR_RAIL_ST_W+:LVR_RAIL_ST_W];
      wire [LVR_REF_ST_W-1:0] nlt_ref_st = ref_state[r*LVR_REF_ST_W+:LVR_REF_ST_W];
      wire nlt_abort = !cfg_en || !prot_run[r] || (nlt_prot_st != LVR_RAIL_ON) ||
          prot_shutdown[r] || prot_hold_low[r];
      // A slew's lag runs out after the reference has landed, so the rail
      // counts as slewing until a sample is inside both magnitude
      // thresholds with its slope inside both slope thresholds
      reg nlt_tail_q;
      wire nlt_settled = (nlt_ex <= nlt_umag) && (nlt_ex >= nlt_omag_q) &&
          (nlt_ex <= nlt_up_ref_q) && (nlt_ex >= nlt_dn_ref_q);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) nlt_tail_q <= 1'b0;
        else if (ref_slew[r] || ref_down[r]) nlt_tail_q <= 1'b1;
        else if (nlt_sample && nlt_settled) nlt_tail_q <= 1'b0;
      end

      wire nlt_steady = !nlt_abort && (nlt_ref_st == LVR_REF_REG) && !ref_prebias[r] &&
          !ref_slew[r] && !ref_down[r] && !nlt_tail_q;

      // Event state
      reg [LVR_NLT_ST_W-1:0] nlt_state_q;
      reg [QUIET_W-1:0] nlt_quiet_q;
      reg [LVR_NLT_DUR_W-1:0] nlt_count_q;

      wire nlt_idle = (nlt_state_q == LVR_NLT_NONE);
      wire nlt_armed = nlt_steady && nlt_idle && (nlt_quiet_q == SETTLE);
      wire nlt_rearm = nlt_steady && nlt_idle;
      wire nlt_start_under = nlt_sample && ((nlt_armed && nlt_under) || (nlt_rearm && nlt_again_up));
      wire nlt_start_over = nlt_sample && !nlt_start_under &&
          ((nlt_armed && nlt_over) || (nlt_rearm && nlt_again_dn));
      wire nlt_start = nlt_start_under || nlt_start_over;
      wire nlt_timeout = ({1'b0, nlt_count_q} + 1'b1) >= {1'b0, nlt_dur};
      wire nlt_back = (nlt_state_q == LVR_NLT_OVERLAP) ? nlt_back_hi : nlt_back_lo;
      wire nlt_end = nlt_sample && !nlt_idle && !nlt_abort && (nlt_timeout || nlt_back);
      wire nlt_turn = nlt_end && !nlt_timeout;
      wire [QUIET_W-1:0] nlt_quiet_end = SETTLE - 1'b1 - {{(QUIET_W - LVR_NLT_K_W) {1'b0}}, nlt_k};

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
          nlt_state_q <= LVR_NLT_NONE;
          nlt_quiet_q <= {QUIET_W{1'b0}};
          nlt_count_q <= {LVR_NLT_DUR_W{1'b0}};
        end else begin
          nlt_state_q <= nlt_state_next;

          if (!nlt_steady || nlt_start) nlt_quiet_q <= {QUIET_W{1'b0}};
          else if (nlt_end) nlt_quiet_q <= nlt_quiet_end;
          else if (nlt_sample && nlt_idle && (nlt_quiet_q != SETTLE))
            nlt_quiet_q <= nlt_quiet_q + 1'b1;

          if (nlt_start) nlt_count_q <= {LVR_NLT_DUR_W{1'b0}};
          else if (nlt_sample && !nlt_idle && !nlt_timeout) nlt_count_q <= nlt_count_q + 1'b1;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          nlt_level_up_q <= 1'b0;
          nlt_level_dn_q <= 1'b0;
          nlt_level_q <= {CMP_W{1'b0}};
        end else if (!nlt_steady || nlt_start) begin
          nlt_level_up_q <= 1'b0;
          nlt_level_dn_q <= 1'b0;
        end else if (nlt_turn) begin
          nlt_level_up_q <= (nlt_state_q == LVR_NLT_OVERLAP) && !nlt_below;
          nlt_level_dn_q <= (nlt_state_q == LVR_NLT_BLANK) && !nlt_above;
          nlt_level_q <= nlt_ex;
        end else if (nlt_sample) begin
          if (nlt_below) nlt_level_up_q <= 1'b0;
          if (nlt_above) nlt_level_dn_q <= 1'b0;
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
          nlt_total_s1 <= isn_total[r*LVR_ITOT_W+:LVR_ITOT_W];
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

  // Overlap on-time caps
  lvr_nlt_cap #(
      .NUM_RAILS (NUM_RAILS),
      .NUM_PHASES(NUM_PHASES)
  ) u_cap (
      .clk          (clk),
      .rst_n        (rst_n),
      .ref_dac      (ref_dac),
      .reg_cfg_prot (reg_cfg_prot),
      .reg_phase_map(reg_phase_map),
      .reg_ph_ind   (reg_ph_ind),
      .isn_valid    (isn_valid),
      .isn_phase    (isn_phase),
      .isn_retire   (isn_retire),
      .isn_mid      (isn_mid),
      .isn_ton      (isn_ton),
      .ff_vin       (ff_vin),
      .nlt_cap      (nlt_cap)
  );

endmodule

`default_nettype wire
