`default_nettype none

// Arithmetic of one current record: offset and gain calibration, DCR
// temperature compensation and the diode-emulation scaling to the period
// average, plus the duty of the sampled pulse. A record goes in every cycle
// if need be and comes out ten cycles later. Each multiply is split into two
// partial products in one stage and their sum in the next.
module lvr_isn_path (
    clk,
    rst_n,
    in_valid,
    in_retire,
    in_phase,
    in_rail,
    in_code,
    in_ofs,
    in_gain,
    in_temp,
    in_temp_ok,
    in_tc,
    in_tref,
    in_ton,
    in_de,
    in_fq,
    in_fa,
    out_valid,
    out_retire,
    out_phase,
    out_rail,
    out_mid,
    out_avg,
    out_ton,
    out_duty,
    out_de
);

  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "lvr_params.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer FACT_Q_W = 25;
  localparam integer FACT_A_W = 24;
  localparam integer DIFF_W = LVR_IADC_W + 1;
  localparam integer TDIFF_W = LVR_TADC_W + 1;
  localparam integer PG_W = DIFF_W + LVR_ISN_GAIN_W;
  localparam integer PT_W = TDIFF_W + LVR_TC_W + 1;
  localparam integer K_W = 17;
  localparam integer K_LO_W = 9;
  localparam integer K_HI_W = K_W - K_LO_W;
  localparam integer Q_LO_W = 13;
  localparam integer Q_HI_W = FACT_Q_W - Q_LO_W;
  localparam integer DLO_W = LVR_TON_W + Q_LO_W;
  localparam integer DHI_W = LVR_TON_W + Q_HI_W;
  localparam integer DSUM_W = LVR_TON_W + FACT_Q_W + 1;
  localparam integer DSHIFT = 25;
  localparam integer DQ_W = DSUM_W - DSHIFT;
  localparam integer A_LO_W = 12;
  localparam integer A_HI_W = FACT_A_W - A_LO_W;
  localparam integer FLO_W = LVR_DUTYQ_W + A_LO_W;
  localparam integer FHI_W = LVR_DUTYQ_W + A_HI_W;
  localparam integer FSUM_W = LVR_DUTYQ_W + FACT_A_W;
  localparam integer FQ_W = FSUM_W - 16;
  localparam integer F_W = 17;
  localparam integer PLO_W = LVR_I_W + K_LO_W + 1;
  localparam integer PHI_W = LVR_I_W + K_HI_W + 1;
  localparam integer PSUM_W = LVR_I_W + K_W + 2;
  localparam integer PQ_W = PSUM_W - 16;
  localparam integer TAG_W = 1 + 1 + LVR_PH_CH_W + LVR_RAIL_CH_W + 1 + LVR_TON_W;
  localparam integer STAGES = 9;
  localparam [K_W-1:0] K_ONE = 17'd65536;
  localparam [F_W-1:0] F_ONE = 17'd65536;
  localparam signed [PT_W:0] K_TOP = 131071;
  localparam [DSUM_W-1:0] D_ROUND = 46'd16777216;
  localparam signed [PSUM_W-1:0] P_ROUND = 32768;
  localparam signed [PG_W:0] CAL_ROUND = 32;
  localparam signed [LVR_I_W-1:0] I_MAX = 16'sh7FFF;
  localparam signed [LVR_I_W-1:0] I_MIN = -16'sh8000;
  localparam [LVR_DUTYQ_W-1:0] D_MAX = 16'hFFFF;

  input wire clk;
  input wire rst_n;

  input wire in_valid;
  input wire in_retire;
  input wire [LVR_PH_CH_W-1:0] in_phase;
  input wire [LVR_RAIL_CH_W-1:0] in_rail;
  input wire [LVR_IADC_W-1:0] in_code;
  input wire [LVR_ISN_OFS_W-1:0] in_ofs;
  input wire [LVR_ISN_GAIN_W-1:0] in_gain;
  input wire [LVR_TADC_W-1:0] in_temp;
  input wire in_temp_ok;
  input wire [LVR_TC_W-1:0] in_tc;
  input wire [LVR_TREF_W-1:0] in_tref;
  input wire [LVR_TON_W-1:0] in_ton;
  input wire in_de;
  input wire [FACT_Q_W-1:0] in_fq;
  input wire [FACT_A_W-1:0] in_fa;

  output reg out_valid;
  output reg out_retire;
  output reg [LVR_PH_CH_W-1:0] out_phase;
  output reg [LVR_RAIL_CH_W-1:0] out_rail;
  output reg [LVR_I_W-1:0] out_mid;
  output reg [LVR_I_W-1:0] out_avg;
  output reg [LVR_TON_W-1:0] out_ton;
  output reg [LVR_DUTYQ_W-1:0] out_duty;
  output reg out_de;

  // Record tag, carried unchanged through every stage
  reg [STAGES*TAG_W-1:0] isn_tag;
  wire [TAG_W-1:0] isn_tag_in = {in_valid, in_retire, in_phase, in_rail, in_de, in_ton};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      isn_tag <= {(STAGES * TAG_W) {1'b0}};
    end else begin
      isn_tag <= {isn_tag[(STAGES-1)*TAG_W-1:0], isn_tag_in};
    end
  end

  wire [LVR_TON_W-1:0] isn_ton_s1 = isn_tag[LVR_TON_W-1:0];
  wire isn_de_s6 = isn_tag[5*TAG_W+LVR_TON_W];
  wire [TAG_W-1:0] isn_tag_s9 = isn_tag[(STAGES-1)*TAG_W+:TAG_W];

  // Stage 1: input registers
  reg [LVR_IADC_W-1:0] isn_code_s1;
  reg [LVR_ISN_OFS_W-1:0] isn_ofs_s1;
  reg [LVR_ISN_GAIN_W-1:0] isn_gain_s1;
  reg [LVR_TADC_W-1:0] isn_temp_s1;
  reg isn_temp_ok_s1;
  reg [LVR_TC_W-1:0] isn_tc_s1;
  reg [LVR_TREF_W-1:0] isn_tref_s1;
  reg [FACT_Q_W-1:0] isn_fq_s1;
  reg [FACT_A_W-1:0] isn_fa_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      isn_code_s1    <= {LVR_IADC_W{1'b0}};
      isn_ofs_s1     <= {LVR_ISN_OFS_W{1'b0}};
      isn_gain_s1    <= {LVR_ISN_GAIN_W{1'b0}};
      isn_temp_s1    <= {LVR_TADC_W{1'b0}};
      isn_temp_ok_s1 <= 1'b0;
      isn_tc_s1      <= {LVR_TC_W{1'b0}};
      isn_tref_s1    <= {LVR_TREF_W{1'b0}};
      isn_fq_s1      <= {FACT_Q_W{1'b0}};
      isn_fa_s1      <= {FACT_A_W{1'b0}};
    end else begin
      isn_code_s1    <= in_code;
      isn_ofs_s1     <= in_ofs;
      isn_gain_s1    <= in_gain;
      isn_temp_s1    <= in_temp;
      isn_temp_ok_s1 <= in_temp_ok;
      isn_tc_s1      <= in_tc;
      isn_tref_s1    <= in_tref;
      isn_fq_s1      <= in_fq;
      isn_fa_s1      <= in_fa;
    end
  end

  // Differences and the duty partial products
  reg signed [DIFF_W-1:0] isn_cdiff_s2;
  reg signed [TDIFF_W-1:0] isn_tdiff_s2;
  reg [LVR_ISN_GAIN_W-1:0] isn_gain_s2;
  reg [LVR_TC_W-1:0] isn_tc_s2;
  reg isn_temp_ok_s2;
  reg [FACT_A_W-1:0] isn_fa_s2;
  reg [DLO_W-1:0] isn_dlo_s2;
  reg [DHI_W-1:0] isn_dhi_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      isn_cdiff_s2   <= {DIFF_W{1'b0}};
      isn_tdiff_s2   <= {TDIFF_W{1'b0}};
      isn_gain_s2    <= {LVR_ISN_GAIN_W{1'b0}};
      isn_tc_s2      <= {LVR_TC_W{1'b0}};
      isn_temp_ok_s2 <= 1'b0;
      isn_fa_s2      <= {FACT_A_W{1'b0}};
      isn_dlo_s2     <= {DLO_W{1'b0}};
      isn_dhi_s2     <= {DHI_W{1'b0}};
    end else begin
      isn_cdiff_s2   <= $signed({1'b0, isn_code_s1}) - $signed({1'b0, isn_ofs_s1});
      isn_tdiff_s2   <= $signed({1'b0, isn_temp_s1}) - $signed({1'b0, isn_tref_s1});
      isn_gain_s2    <= isn_gain_s1;
      isn_tc_s2      <= isn_tc_s1;
      isn_temp_ok_s2 <= isn_temp_ok_s1;
      isn_fa_s2      <= isn_fa_s1;
      isn_dlo_s2     <= isn_ton_s1 * isn_fq_s1[Q_LO_W-1:0];
      isn_dhi_s2     <= isn_ton_s1 * isn_fq_s1[FACT_Q_W-1:Q_LO_W];
    end
  end

  // Gain and temperature products, duty sum
  wire [DSUM_W-1:0] isn_dsum_s2 = {1'b0, isn_dhi_s2, {Q_LO_W{1'b0}}} +
      {{(DSUM_W - DLO_W) {1'b0}}, isn_dlo_s2} + D_ROUND;
  wire [DSHIFT-1:0] isn_unused_dsum_s2 = isn_dsum_s2[DSHIFT-1:0];

  reg signed [PG_W-1:0] isn_pg_s3;
  reg signed [PT_W-1:0] isn_pt_s3;
  reg isn_temp_ok_s3;
  reg [FACT_A_W-1:0] isn_fa_s3;
  reg [DQ_W-1:0] isn_dq_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      isn_pg_s3      <= {PG_W{1'b0}};
      isn_pt_s3      <= {PT_W{1'b0}};
      isn_temp_ok_s3 <= 1'b0;
      isn_fa_s3      <= {FACT_A_W{1'b0}};
      isn_dq_s3      <= {DQ_W{1'b0}};
    end else begin
      isn_pg_s3      <= isn_cdiff_s2 * $signed({1'b0, isn_gain_s2});
      isn_pt_s3      <= $signed({1'b0, isn_tc_s2}) * isn_tdiff_s2;
      isn_temp_ok_s3 <= isn_temp_ok_s2;
      isn_fa_s3      <= isn_fa_s2;
      isn_dq_s3      <= isn_dsum_s2[DSUM_W-1:DSHIFT];
    end
  end

  // i_cal, k and d
  wire signed [PG_W:0] isn_cal_wide_s3 = ($signed(
      {isn_pg_s3[PG_W-1], isn_pg_s3}
  ) + CAL_ROUND) >>> 6;
  wire isn_cal_hi_s3 = isn_cal_wide_s3 > $signed({{(PG_W + 1 - LVR_I_W) {1'b0}}, I_MAX});
  wire isn_cal_lo_s3 = isn_cal_wide_s3 < $signed({{(PG_W + 1 - LVR_I_W) {1'b1}}, I_MIN});
  wire [LVR_I_W-1:0] isn_cal_s3 = isn_cal_hi_s3 ? I_MAX : isn_cal_lo_s3 ? I_MIN :
      isn_cal_wide_s3[LVR_I_W-1:0];
  wire [PG_W-LVR_I_W:0] isn_unused_cal_s3 = isn_cal_wide_s3[PG_W:LVR_I_W];

  wire signed [PT_W:0] isn_kraw_s3 = $signed(
      {{(PT_W + 1 - K_W) {1'b0}}, K_ONE}
  ) - $signed(
      {isn_pt_s3[PT_W-1], isn_pt_s3}
  );
  reg [K_W-1:0] isn_k_s3;

  always @(*) begin
    if (!isn_temp_ok_s3) begin
      isn_k_s3 = K_ONE;
    end else if (isn_kraw_s3[PT_W]) begin
      isn_k_s3 = {K_W{1'b0}};
    end else if (isn_kraw_s3 > K_TOP) begin
      isn_k_s3 = {K_W{1'b1}};
    end else begin
      isn_k_s3 = isn_kraw_s3[K_W-1:0];
    end
  end

  wire [LVR_DUTYQ_W-1:0] isn_d_s3 = (|isn_dq_s3[DQ_W-1:LVR_DUTYQ_W]) ? D_MAX :
      isn_dq_s3[LVR_DUTYQ_W-1:0];

  reg signed [LVR_I_W-1:0] isn_cal_s4;
  reg [K_W-1:0] isn_k_s4;
  reg [LVR_DUTYQ_W-1:0] isn_d_s4;
  reg [FACT_A_W-1:0] isn_fa_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      isn_cal_s4 <= {LVR_I_W{1'b0}};
      isn_k_s4   <= {K_W{1'b0}};
      isn_d_s4   <= {LVR_DUTYQ_W{1'b0}};
      isn_fa_s4  <= {FACT_A_W{1'b0}};
    end else begin
      isn_cal_s4 <= isn_cal_s3;
      isn_k_s4   <= isn_k_s3;
      isn_d_s4   <= isn_d_s3;
      isn_fa_s4  <= isn_fa_s3;
    end
  end

  // i_cal * k and d * A, partial products
  reg signed [PLO_W-1:0] isn_klo_s5;
  reg signed [PHI_W-1:0] isn_khi_s5;
  reg [FLO_W-1:0] isn_flo_s5;
  reg [FHI_W-1:0] isn_fhi_s5;
  reg [LVR_DUTYQ_W-1:0] isn_d_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      isn_klo_s5 <= {PLO_W{1'b0}};
      isn_khi_s5 <= {PHI_W{1'b0}};
      isn_flo_s5 <= {FLO_W{1'b0}};
      isn_fhi_s5 <= {FHI_W{1'b0}};
      isn_d_s5   <= {LVR_DUTYQ_W{1'b0}};
    end else begin
      isn_klo_s5 <= isn_cal_s4 * $signed({1'b0, isn_k_s4[K_LO_W-1:0]});
      isn_khi_s5 <= isn_cal_s4 * $signed({1'b0, isn_k_s4[K_W-1:K_LO_W]});
      isn_flo_s5 <= isn_d_s4 * isn_fa_s4[A_LO_W-1:0];
      isn_fhi_s5 <= isn_d_s4 * isn_fa_s4[FACT_A_W-1:A_LO_W];
      isn_d_s5   <= isn_d_s4;
    end
  end

  // Sums, rounded for i_t and floored for f
  wire signed [PSUM_W-1:0] isn_ksum_s5 = $signed(
      {{(PSUM_W - PHI_W - K_LO_W) {isn_khi_s5[PHI_W-1]}}, isn_khi_s5, {K_LO_W{1'b0}}}
  ) + $signed(
      {{(PSUM_W - PLO_W) {isn_klo_s5[PLO_W-1]}}, isn_klo_s5}
  ) + P_ROUND;
  wire [FSUM_W-1:0] isn_fsum_s5 = {isn_fhi_s5, {A_LO_W{1'b0}}} +
      {{(FSUM_W - FLO_W) {1'b0}}, isn_flo_s5};
  wire [15:0] isn_unused_ksum_s5 = isn_ksum_s5[15:0];
  wire [15:0] isn_unused_fsum_s5 = isn_fsum_s5[15:0];

  reg signed [PQ_W-1:0] isn_kq_s6;
  reg [FQ_W-1:0] isn_fq_s6;
  reg [LVR_DUTYQ_W-1:0] isn_d_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      isn_kq_s6 <= {PQ_W{1'b0}};
      isn_fq_s6 <= {FQ_W{1'b0}};
      isn_d_s6  <= {LVR_DUTYQ_W{1'b0}};
    end else begin
      isn_kq_s6 <= isn_ksum_s5[PSUM_W-1:16];
      isn_fq_s6 <= isn_fsum_s5[FSUM_W-1:16];
      isn_d_s6  <= isn_d_s5;
    end
  end

  // i_t and f
  wire isn_it_hi_s6 = isn_kq_s6 > $signed({{(PQ_W - LVR_I_W) {1'b0}}, I_MAX});
  wire isn_it_lo_s6 = isn_kq_s6 < $signed({{(PQ_W - LVR_I_W) {1'b1}}, I_MIN});
  wire [LVR_I_W-1:0] isn_it_s6 = isn_it_hi_s6 ? I_MAX : isn_it_lo_s6 ? I_MIN :
      isn_kq_s6[LVR_I_W-1:0];
  wire isn_f_over_s6 = isn_fq_s6 >= {{(FQ_W - F_W) {1'b0}}, F_ONE};
  wire [F_W-1:0] isn_f_s6 = (!isn_de_s6 || isn_f_over_s6) ? F_ONE : isn_fq_s6[F_W-1:0];

  reg signed [LVR_I_W-1:0] isn_it_s7;
  reg [F_W-1:0] isn_f_s7;
  reg [LVR_DUTYQ_W-1:0] isn_d_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      isn_it_s7 <= {LVR_I_W{1'b0}};
      isn_f_s7  <= {F_W{1'b0}};
      isn_d_s7  <= {LVR_DUTYQ_W{1'b0}};
    end else begin
      isn_it_s7 <= isn_it_s6;
      isn_f_s7  <= isn_f_s6;
      isn_d_s7  <= isn_d_s6;
    end
  end

  // i_t * f, partial products
  reg signed [PLO_W-1:0] isn_alo_s8;
  reg signed [PHI_W-1:0] isn_ahi_s8;
  reg signed [LVR_I_W-1:0] isn_it_s8;
  reg [LVR_DUTYQ_W-1:0] isn_d_s8;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      isn_alo_s8 <= {PLO_W{1'b0}};
      isn_ahi_s8 <= {PHI_W{1'b0}};
      isn_it_s8  <= {LVR_I_W{1'b0}};
      isn_d_s8   <= {LVR_DUTYQ_W{1'b0}};
    end else begin
      isn_alo_s8 <= isn_it_s7 * $signed({1'b0, isn_f_s7[K_LO_W-1:0]});
      isn_ahi_s8 <= isn_it_s7 * $signed({1'b0, isn_f_s7[F_W-1:K_LO_W]});
      isn_it_s8  <= isn_it_s7;
      isn_d_s8   <= isn_d_s7;
    end
  end

  wire signed [PSUM_W-1:0] isn_asum_s8 = $signed(
      {{(PSUM_W - PHI_W - K_LO_W) {isn_ahi_s8[PHI_W-1]}}, isn_ahi_s8, {K_LO_W{1'b0}}}
  ) + $signed(
      {{(PSUM_W - PLO_W) {isn_alo_s8[PLO_W-1]}}, isn_alo_s8}
  ) + P_ROUND;
  wire [15:0] isn_unused_asum_s8 = isn_asum_s8[15:0];

  reg signed [PQ_W-1:0] isn_aq_s9;
  reg signed [LVR_I_W-1:0] isn_it_s9;
  reg [LVR_DUTYQ_W-1:0] isn_d_s9;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      isn_aq_s9 <= {PQ_W{1'b0}};
      isn_it_s9 <= {LVR_I_W{1'b0}};
      isn_d_s9  <= {LVR_DUTYQ_W{1'b0}};
    end else begin
      isn_aq_s9 <= isn_asum_s8[PSUM_W-1:16];
      isn_it_s9 <= isn_it_s8;
      isn_d_s9  <= isn_d_s8;
    end
  end

  // i_avg and the record
  wire isn_av_hi_s9 = isn_aq_s9 > $signed({{(PQ_W - LVR_I_W) {1'b0}}, I_MAX});
  wire isn_av_lo_s9 = isn_aq_s9 < $signed({{(PQ_W - LVR_I_W) {1'b1}}, I_MIN});
  wire [LVR_I_W-1:0] isn_avg_s9 = isn_av_hi_s9 ? I_MAX : isn_av_lo_s9 ? I_MIN :
      isn_aq_s9[LVR_I_W-1:0];

  wire isn_valid_s9 = isn_tag_s9[TAG_W-1];
  wire isn_retire_s9 = isn_tag_s9[TAG_W-2];
  wire [LVR_PH_CH_W-1:0] isn_phase_s9 = isn_tag_s9[TAG_W-3-:LVR_PH_CH_W];
  wire [LVR_RAIL_CH_W-1:0] isn_rail_s9 = isn_tag_s9[LVR_TON_W+1+:LVR_RAIL_CH_W];
  wire isn_de_s9 = isn_tag_s9[LVR_TON_W];
  wire [LVR_TON_W-1:0] isn_ton_s9 = isn_tag_s9[LVR_TON_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      out_retire <= 1'b0;
      out_phase  <= {LVR_PH_CH_W{1'b0}};
      out_rail   <= {LVR_RAIL_CH_W{1'b0}};
      out_mid    <= {LVR_I_W{1'b0}};
      out_avg    <= {LVR_I_W{1'b0}};
      out_ton    <= {LVR_TON_W{1'b0}};
      out_duty   <= {LVR_DUTYQ_W{1'b0}};
      out_de     <= 1'b0;
    end else begin
      out_valid <= isn_valid_s9;
      if (isn_valid_s9) begin
        out_retire <= isn_retire_s9;
        out_phase  <= isn_phase_s9;
        out_rail   <= isn_rail_s9;
        if (isn_retire_s9) begin
          out_mid  <= {LVR_I_W{1'b0}};
          out_avg  <= {LVR_I_W{1'b0}};
          out_ton  <= {LVR_TON_W{1'b0}};
          out_duty <= {LVR_DUTYQ_W{1'b0}};
          out_de   <= 1'b0;
        end else begin
          out_mid  <= isn_it_s9;
          out_avg  <= isn_avg_s9;
          out_ton  <= isn_ton_s9;
          out_duty <= isn_d_s9;
          out_de   <= isn_de_s9;
        end
      end
    end
  end

endmodule

`default_nettype wire
