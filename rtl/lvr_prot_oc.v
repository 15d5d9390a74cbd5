`default_nettype none

// Overcurrent detectors. Each current record runs through four stages that
// compare the predicted peak with the phase limit without a divide: operands,
// partial products, the two products, then the compare and the per-phase
// count of consecutive events. One record enters per cycle at most, so a
// single datapath serves every phase. The rail totals take the usual two
// stages.
module lvr_prot_oc #(
    parameter integer NUM_RAILS  = 1,
    parameter integer NUM_PHASES = 6
) (
    clk,
    rst_n,
    isn_valid,
    isn_rail,
    isn_phase,
    isn_retire,
    isn_mid,
    isn_ton,
    isn_total,
    isn_total_valid,
    reg_ph_ind,
    ff_vin,
    ref_dac,
    prot_member,
    prot_oc_lim,
    prot_oc_cnt,
    prot_toc_lim,
    prot_oc_rword_cfg,
    prot_toc_rword_cfg,
    prot_rail_clear,
    prot_oc_cut,
    prot_oc_cand,
    prot_oc_value,
    prot_oc_phase,
    prot_oc_onehot,
    prot_oc_rword,
    prot_toc_cand,
    prot_toc_value,
    prot_toc_rword
);

  // The shared includes carry constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "lvr_params.vh"
  `include "lvr_states.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer R = NUM_RAILS;
  localparam integer N = NUM_PHASES;
  localparam integer PH_W = LVR_PH_CH_W;
  localparam integer VAL_W = LVR_CAPV_W;
  localparam integer CNT_W = LVR_OC_CNT_W;
  localparam integer IND_W = LVR_IND_W;
  localparam integer I_W = LVR_I_W;
  localparam integer TOT_W = LVR_ITOT_W;
  // Response word: PROT_RESP code and the PROT_RETRY count
  localparam integer RWORD_W = LVR_RWORD_W;
  localparam integer VIN20_W = LVR_VIN_W + 5;
  localparam integer V_W = VIN20_W + 1;
  localparam integer VPOS_W = VIN20_W;
  localparam integer IND25_W = IND_W + 5;
  localparam integer DIFF_W = I_W + 2;
  localparam integer DLO_W = 9;
  localparam integer DHI_W = DIFF_W - DLO_W;
  localparam integer ALO_W = IND25_W + DLO_W;
  localparam integer AHI_W = IND25_W + DHI_W + 1;
  localparam integer A_W = IND25_W + DIFF_W + 1;
  localparam integer TLO_W = 10;
  localparam integer THI_W = LVR_TON_W - TLO_W;
  localparam integer BLO_W = VPOS_W + TLO_W;
  localparam integer BHI_W = VPOS_W + THI_W;
  localparam integer B_W = VPOS_W + LVR_TON_W;
  localparam integer SCALE_LOG2 = 8;
  localparam integer CMP_W = A_W + SCALE_LOG2;
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};

  input wire clk;
  input wire rst_n;

  input wire isn_valid;
  input wire [LVR_RAIL_CH_W-1:0] isn_rail;
  input wire [PH_W-1:0] isn_phase;
  input wire isn_retire;
  input wire [I_W-1:0] isn_mid;
  input wire [LVR_TON_W-1:0] isn_ton;
  input wire [R*TOT_W-1:0] isn_total;
  input wire [R-1:0] isn_total_valid;
  input wire [N*IND_W-1:0] reg_ph_ind;
  input wire [R*LVR_VIN_W-1:0] ff_vin;
  input wire [R*LVR_DAC_W-1:0] ref_dac;
  input wire [R*N-1:0] prot_member;
  input wire [R*LVR_OC_LIM_W-1:0] prot_oc_lim;
  input wire [R*CNT_W-1:0] prot_oc_cnt;
  input wire [R*LVR_TOC_LIM_W-1:0] prot_toc_lim;
  input wire [R*RWORD_W-1:0] prot_oc_rword_cfg;
  input wire [R*RWORD_W-1:0] prot_toc_rword_cfg;
  input wire [R-1:0] prot_rail_clear;

  output reg [N-1:0] prot_oc_cut;
  output reg [R-1:0] prot_oc_cand;
  output reg [R*VAL_W-1:0] prot_oc_value;
  output reg [R*PH_W-1:0] prot_oc_phase;
  output reg [N-1:0] prot_oc_onehot;
  output reg [R*RWORD_W-1:0] prot_oc_rword;
  output reg [R-1:0] prot_toc_cand;
  output reg [R*VAL_W-1:0] prot_toc_value;
  output reg [R*RWORD_W-1:0] prot_toc_rword;

  // Rail and phase of the record
  reg [R-1:0] prot_rec_rail;
  reg [LVR_VIN_W-1:0] prot_rec_vin;
  reg [LVR_DAC_W-1:0] prot_rec_dac;
  reg [LVR_OC_LIM_W-1:0] prot_rec_lim;
  reg [CNT_W-1:0] prot_rec_cnt;
  reg [IND_W-1:0] prot_rec_ind;
  reg [RWORD_W-1:0] prot_rec_rword;

  always @* begin : b_rec_pick
    integer r;
    integer p;
    prot_rec_vin = {LVR_VIN_W{1'b0}};
    prot_rec_dac = {LVR_DAC_W{1'b0}};
    prot_rec_lim = {LVR_OC_LIM_W{1'b0}};
    prot_rec_cnt = {CNT_W{1'b0}};
    prot_rec_ind = {IND_W{1'b0}};
    prot_rec_rword = {RWORD_W{1'b0}};
    for (r = 0; r < R; r = r + 1) begin
      prot_rec_rail[r] = (R == 1) || (isn_rail == r[LVR_RAIL_CH_W-1:0]);
      if (prot_rec_rail[r]) begin
        prot_rec_vin = ff_vin[r*LVR_VIN_W+:LVR_VIN_W];
        prot_rec_dac = ref_dac[r*LVR_DAC_W+:LVR_DAC_W];
        prot_rec_lim = prot_oc_lim[r*LVR_OC_LIM_W+:LVR_OC_LIM_W];
        prot_rec_cnt = prot_oc_cnt[r*CNT_W+:CNT_W];
        prot_rec_rword = prot_oc_rword_cfg[r*RWORD_W+:RWORD_W];
      end
    end
    for (p = 0; p < N; p = p + 1) begin
      if (isn_phase == p[PH_W-1:0]) prot_rec_ind = reg_ph_ind[p*IND_W+:IND_W];
    end
  end

  // Stage 1 operands: Vin - Vout floored at zero, 25 l (6400 l is 256 x 25 l)
  // and I_lim - i. With no inductance the ripple is not predicted, so 25 l is
  // forced to 1 and v to zero, which leaves the sign of I_lim - i.
  wire [VIN20_W-1:0] prot_vin20 = {prot_rec_vin, 4'b0000} + {2'b00, prot_rec_vin, 2'b00};
  wire signed [V_W-1:0] prot_v = $signed(
      {1'b0, prot_vin20}
  ) - $signed(
      {{(V_W - LVR_DAC_W) {1'b0}}, prot_rec_dac}
  );
  wire prot_no_ind = (prot_rec_ind == {IND_W{1'b0}});
  wire [IND25_W-1:0] prot_ind25 = {prot_rec_ind, 4'b0000} + {1'b0, prot_rec_ind, 3'b000} +
      {5'b00000, prot_rec_ind};
  wire signed [DIFF_W-1:0] prot_diff = $signed(
      {{(DIFF_W - LVR_OC_LIM_W) {1'b0}}, prot_rec_lim}
  ) - $signed(
      {{(DIFF_W - I_W) {isn_mid[I_W-1]}}, isn_mid}
  );

  reg prot_valid_s1;
  reg prot_retire_s1;
  reg [R-1:0] prot_rail_s1;
  reg [PH_W-1:0] prot_phase_s1;
  reg [I_W-1:0] prot_mid_s1;
  reg [CNT_W-1:0] prot_cnt_s1;
  reg [RWORD_W-1:0] prot_rword_s1;
  reg [VPOS_W-1:0] prot_v_s1;
  reg [IND25_W-1:0] prot_ind25_s1;
  reg signed [DIFF_W-1:0] prot_diff_s1;
  reg [LVR_TON_W-1:0] prot_ton_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prot_valid_s1 <= 1'b0;
      prot_retire_s1 <= 1'b0;
      prot_rail_s1 <= {R{1'b0}};
      prot_phase_s1 <= {PH_W{1'b0}};
      prot_mid_s1 <= {I_W{1'b0}};
      prot_cnt_s1 <= {CNT_W{1'b0}};
      prot_rword_s1 <= {RWORD_W{1'b0}};
      prot_v_s1 <= {VPOS_W{1'b0}};
      prot_ind25_s1 <= {IND25_W{1'b0}};
      prot_diff_s1 <= {DIFF_W{1'b0}};
      prot_ton_s1 <= {LVR_TON_W{1'b0}};
    end else begin
      prot_valid_s1 <= isn_valid;
      prot_retire_s1 <= isn_retire;
      prot_rail_s1 <= prot_rec_rail;
      prot_phase_s1 <= isn_phase;
      prot_mid_s1 <= isn_mid;
      prot_cnt_s1 <= prot_rec_cnt;
      prot_rword_s1 <= prot_rec_rword;
      prot_v_s1 <= (prot_v[V_W-1] || prot_no_ind) ? {VPOS_W{1'b0}} : prot_v[VPOS_W-1:0];
      prot_ind25_s1 <= prot_no_ind ? {{(IND25_W - 1) {1'b0}}, 1'b1} : prot_ind25;
      prot_diff_s1 <= prot_diff;
      prot_ton_s1 <= isn_ton;
    end
  end

  // Stage 2 partial products
  wire [DLO_W-1:0] prot_diff_lo = prot_diff_s1[DLO_W-1:0];
  wire signed [DHI_W-1:0] prot_diff_hi = prot_diff_s1[DIFF_W-1:DLO_W];
  wire signed [IND25_W:0] prot_ind25_x = $signed({1'b0, prot_ind25_s1});

  reg prot_valid_s2;
  reg prot_retire_s2;
  reg [R-1:0] prot_rail_s2;
  reg [PH_W-1:0] prot_phase_s2;
  reg [I_W-1:0] prot_mid_s2;
  reg [CNT_W-1:0] prot_cnt_s2;
  reg [RWORD_W-1:0] prot_rword_s2;
  reg [ALO_W-1:0] prot_alo_s2;
  reg signed [AHI_W-1:0] prot_ahi_s2;
  reg [BLO_W-1:0] prot_blo_s2;
  reg [BHI_W-1:0] prot_bhi_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prot_valid_s2 <= 1'b0;
      prot_retire_s2 <= 1'b0;
      prot_rail_s2 <= {R{1'b0}};
      prot_phase_s2 <= {PH_W{1'b0}};
      prot_mid_s2 <= {I_W{1'b0}};
      prot_cnt_s2 <= {CNT_W{1'b0}};
      prot_rword_s2 <= {RWORD_W{1'b0}};
      prot_alo_s2 <= {ALO_W{1'b0}};
      prot_ahi_s2 <= {AHI_W{1'b0}};
      prot_blo_s2 <= {BLO_W{1'b0}};
      prot_bhi_s2 <= {BHI_W{1'b0}};
    end else begin
      prot_valid_s2 <= prot_valid_s1;
      prot_retire_s2 <= prot_retire_s1;
      prot_rail_s2 <= prot_rail_s1;
      prot_phase_s2 <= prot_phase_s1;
      prot_mid_s2 <= prot_mid_s1;
      prot_cnt_s2 <= prot_cnt_s1;
      prot_rword_s2 <= prot_rword_s1;
      prot_alo_s2 <= prot_ind25_s1 * prot_diff_lo;
      prot_ahi_s2 <= prot_ind25_x * prot_diff_hi;
      prot_blo_s2 <= prot_v_s1 * prot_ton_s1[TLO_W-1:0];
      prot_bhi_s2 <= prot_v_s1 * prot_ton_s1[LVR_TON_W-1:TLO_W];
    end
  end

  // Stage 3 products: A = 25 l (I_lim - i), B = v ton
  wire signed [A_W-1:0] prot_a = $signed(
      {prot_ahi_s2, {DLO_W{1'b0}}}
  ) + $signed(
      {{(A_W - ALO_W) {1'b0}}, prot_alo_s2}
  );
  wire [B_W-1:0] prot_b = {prot_bhi_s2, {TLO_W{1'b0}}} + {{(B_W - BLO_W) {1'b0}}, prot_blo_s2};

  reg prot_valid_s3;
  reg prot_retire_s3;
  reg [R-1:0] prot_rail_s3;
  reg [PH_W-1:0] prot_phase_s3;
  reg [I_W-1:0] prot_mid_s3;
  reg [CNT_W-1:0] prot_cnt_s3;
  reg [RWORD_W-1:0] prot_rword_s3;
  reg signed [A_W-1:0] prot_a_s3;
  reg [B_W-1:0] prot_b_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prot_valid_s3 <= 1'b0;
      prot_retire_s3 <= 1'b0;
      prot_rail_s3 <= {R{1'b0}};
      prot_phase_s3 <= {PH_W{1'b0}};
      prot_mid_s3 <= {I_W{1'b0}};
      prot_cnt_s3 <= {CNT_W{1'b0}};
      prot_rword_s3 <= {RWORD_W{1'b0}};
      prot_a_s3 <= {A_W{1'b0}};
      prot_b_s3 <= {B_W{1'b0}};
    end else begin
      prot_valid_s3 <= prot_valid_s2;
      prot_retire_s3 <= prot_retire_s2;
      prot_rail_s3 <= prot_rail_s2;
      prot_phase_s3 <= prot_phase_s2;
      prot_mid_s3 <= prot_mid_s2;
      prot_cnt_s3 <= prot_cnt_s2;
      prot_rword_s3 <= prot_rword_s2;
      prot_a_s3 <= prot_a;
      prot_b_s3 <= prot_b;
    end
  end

  // Stage 4: 256 A < B is the event, then the phase's run of events
  wire signed [CMP_W-1:0] prot_left = $signed({prot_a_s3, {SCALE_LOG2{1'b0}}});
  wire signed [CMP_W-1:0] prot_right = $signed({{(CMP_W - B_W) {1'b0}}, prot_b_s3});
  wire prot_event = prot_valid_s3 && !prot_retire_s3 && (prot_left < prot_right);

  reg [N*CNT_W-1:0] prot_run_cnt;
  reg [CNT_W-1:0] prot_cnt_old;
  reg [N-1:0] prot_rec_onehot;

  always @* begin : b_cnt_pick
    integer p;
    prot_cnt_old = {CNT_W{1'b0}};
    for (p = 0; p < N; p = p + 1) begin
      prot_rec_onehot[p] = prot_valid_s3 && (prot_phase_s3 == p[PH_W-1:0]);
      if (prot_rec_onehot[p]) prot_cnt_old = prot_run_cnt[p*CNT_W+:CNT_W];
    end
  end

  wire [CNT_W-1:0] prot_cnt_new = !prot_event ? {CNT_W{1'b0}} :
      (prot_cnt_old == CNT_MAX) ? CNT_MAX : prot_cnt_old + 1'b1;
  wire prot_cand_now = prot_event && (prot_cnt_new >= prot_cnt_s3);

  reg [N-1:0] prot_cnt_clear;
  always @* begin : b_cnt_clear
    integer r;
    prot_cnt_clear = {N{1'b0}};
    for (r = 0; r < R; r = r + 1) begin
      if (prot_rail_clear[r]) prot_cnt_clear = prot_cnt_clear | prot_member[r*N+:N];
    end
  end

  always @(posedge clk or negedge rst_n) begin : b_cnt
    integer p;
    if (!rst_n) begin
      prot_run_cnt <= {N * CNT_W{1'b0}};
    end else begin
      for (p = 0; p < N; p = p + 1) begin
        if (prot_cnt_clear[p]) prot_run_cnt[p*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
        else if (prot_rec_onehot[p]) prot_run_cnt[p*CNT_W+:CNT_W] <= prot_cnt_new;
      end
    end
  end

  // Cut pulse and the class candidate
  always @(posedge clk or negedge rst_n) begin : b_oc_out
    integer r;
    if (!rst_n) begin
      prot_oc_cut <= {N{1'b0}};
      prot_oc_cand <= {R{1'b0}};
      prot_oc_value <= {R * VAL_W{1'b0}};
      prot_oc_phase <= {R * PH_W{1'b0}};
      prot_oc_onehot <= {N{1'b0}};
      prot_oc_rword <= {R * RWORD_W{1'b0}};
    end else begin
      prot_oc_cut <= prot_event ? prot_rec_onehot : {N{1'b0}};
      prot_oc_onehot <= prot_cand_now ? prot_rec_onehot : {N{1'b0}};
      for (r = 0; r < R; r = r + 1) begin
        prot_oc_cand[r] <= prot_cand_now && prot_rail_s3[r];
        prot_oc_value[r*VAL_W+:VAL_W] <= prot_mid_s3;
        prot_oc_phase[r*PH_W+:PH_W] <= prot_phase_s3;
        prot_oc_rword[r*RWORD_W+:RWORD_W] <= prot_rword_s3;
      end
    end
  end

  // Rail totals: the new total is visible the cycle after its valid pulse,
  // and its limit and response are taken in that cycle
  reg [R-1:0] prot_toc_pend;
  reg [R-1:0] prot_toc_over;

  always @* begin : b_toc_cmp
    integer r;
    for (r = 0; r < R; r = r + 1) begin
      prot_toc_over[r] = $signed({isn_total[r*TOT_W+TOT_W-1], isn_total[r*TOT_W+:TOT_W]}) >
          $signed({1'b0, prot_toc_lim[r*LVR_TOC_LIM_W+:LVR_TOC_LIM_W]});
    end
  end

  always @(posedge clk or negedge rst_n) begin : b_toc
    integer r;
    if (!rst_n) begin
      prot_toc_pend  <= {R{1'b0}};
      prot_toc_cand  <= {R{1'b0}};
      prot_toc_value <= {R * VAL_W{1'b0}};
      prot_toc_rword  <= {R * RWORD_W{1'b0}};
    end else begin
      prot_toc_pend <= isn_total_valid;
      prot_toc_cand <= prot_toc_pend & prot_toc_over;
      prot_toc_rword <= prot_toc_rword_cfg;
      for (r = 0; r < R; r = r + 1) begin
        prot_toc_value[r*VAL_W+:VAL_W] <= isn_total[r*TOT_W+TOT_W-VAL_W+:VAL_W];
      end
    end
  end

endmodule

`default_nettype wire
