`default_nettype none

// One rail's transient block: the shadows of the nonlinear transient
// response, the load line and the automatic phase count, their committed
// copies and the live event status. The shadows commit together with the
// rail block's shadows, on the same boundary, so one COMMIT moves both.
module lvr_reg_trans (
    clk,
    rst_n,
    rd_word,
    rd_data,
    rd_mapped,
    rd_ro,
    wr_en,
    wr_word,
    wr_data,
    commit_apply,
    nlt_overlap,
    nlt_blank,
    nlt_event,
    event_clear,
    phm_count,
    cfg_nlt,
    cfg_ll,
    cfg_phm_auto
);

  // Shared include files define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "lvr_params.vh"
  `include "lvr_cfg.vh"
  `include "lvr_states.vh"
  `include "lvr_regmap.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DW = LVR_APB_DW;
  localparam integer WORD_W = 4;
  localparam integer LL_W = LVR_CFF_W - LVR_CFF_LL_R;
  localparam integer AUTO_W = LVR_CPHM_W - LVR_CPHM_AUTO_EN;
  localparam integer COUNT_W = 8;

  // Word indices within the block
  localparam [WORD_W-1:0] W_NLT_CTRL = LVR_T_NLT_CTRL[5:2];
  localparam [WORD_W-1:0] W_NLT_UNDER = LVR_T_NLT_UNDER[5:2];
  localparam [WORD_W-1:0] W_NLT_OVER = LVR_T_NLT_OVER[5:2];
  localparam [WORD_W-1:0] W_NLT_RPATH = LVR_T_NLT_RPATH[5:2];
  localparam [WORD_W-1:0] W_LL_CTRL = LVR_T_LL_CTRL[5:2];
  localparam [WORD_W-1:0] W_PHM_AUTO = LVR_T_PHM_AUTO[5:2];
  localparam [WORD_W-1:0] W_PHM_THR = LVR_T_PHM_THR[5:2];
  localparam [WORD_W-1:0] W_PHM_CAP = LVR_T_PHM_CAP[5:2];
  localparam [WORD_W-1:0] W_NLT_STATUS = LVR_T_NLT_STATUS[5:2];
  localparam [WORD_W-1:0] W_NLT_COUT = LVR_T_NLT_COUT[5:2];

  // Field positions inside the register words
  localparam integer F_K = 1;
  localparam integer F_MAXDUR = 8;
  localparam integer F_EXIT = 16;
  localparam integer F_LATE = 24;
  localparam integer F_SLOPE = 16;
  localparam integer F_LL_FILT = 16;
  localparam integer F_MIN = 4;
  localparam integer F_MAX = 12;
  localparam integer F_DWELL = 20;
  localparam integer F_SHED = 16;
  localparam integer F_CAP_FILT = 16;
  localparam integer F_STATE = 0;
  localparam integer F_EVENTS = 8;
  localparam integer F_COUNT = 16;
  localparam integer F_TAU = 16;

  // Reset values
  localparam [DW-1:0] CTRL_INIT = 32'h00FF_FF04;
  localparam [DW-1:0] UNDER_INIT = 32'h0005_0028;
  localparam [DW-1:0] OVER_INIT = 32'h0005_0028;
  localparam [DW-1:0] RPATH_INIT = 32'h0000_1893;
  localparam [DW-1:0] COUT_INIT = 32'h0000_0096;
  localparam [DW-1:0] LL_INIT = 32'h0004_0000;
  localparam [DW-1:0] AUTO_INIT = 32'h0401_0010;
  localparam [DW-1:0] THR_INIT = 32'h1400_1E00;
  localparam [DW-1:0] CAP_INIT = 32'h0006_3000;

  // Committed buses cut from the register words
  /* verilator lint_off UNUSEDSIGNAL */
  function [LVR_CNLT_W-1:0] nlt_fields;
    input [DW-1:0] ctrl;
    input [DW-1:0] under;
    input [DW-1:0] over;
    input [DW-1:0] path;
    input [DW-1:0] cout;
    begin
      nlt_fields[LVR_CNLT_EN] = ctrl[0];
      nlt_fields[LVR_CNLT_K+:LVR_NLT_K_W] = ctrl[F_K+:LVR_NLT_K_W];
      nlt_fields[LVR_CNLT_MAXDUR+:LVR_NLT_DUR_W] = ctrl[F_MAXDUR+:LVR_NLT_DUR_W];
      nlt_fields[LVR_CNLT_EXIT+:LVR_NLT_EXIT_W] = ctrl[F_EXIT+:LVR_NLT_EXIT_W];
      nlt_fields[LVR_CNLT_UMAG+:LVR_NLT_TH_W] = under[0+:LVR_NLT_TH_W];
      nlt_fields[LVR_CNLT_USLOPE+:LVR_NLT_TH_W] = under[F_SLOPE+:LVR_NLT_TH_W];
      nlt_fields[LVR_CNLT_OMAG+:LVR_NLT_TH_W] = over[0+:LVR_NLT_TH_W];
      nlt_fields[LVR_CNLT_OSLOPE+:LVR_NLT_TH_W] = over[F_SLOPE+:LVR_NLT_TH_W];
      nlt_fields[LVR_CNLT_RPATH+:LVR_RPATH_W] = path[0+:LVR_RPATH_W];
      nlt_fields[LVR_CNLT_LATE+:LVR_NLT_LATE_W] = ctrl[F_LATE+:LVR_NLT_LATE_W];
      nlt_fields[LVR_CNLT_COUT+:LVR_COUT_W] = cout[0+:LVR_COUT_W];
      nlt_fields[LVR_CNLT_TAU+:LVR_TAU_W] = cout[F_TAU+:LVR_TAU_W];
    end
  endfunction

  function [LL_W-1:0] ll_fields;
    input [DW-1:0] ll;
    begin
      ll_fields[LVR_CFF_LL_R-LVR_CFF_LL_R+:LVR_LL_R_W] = ll[0+:LVR_LL_R_W];
      ll_fields[LVR_CFF_LL_FILT-LVR_CFF_LL_R+:LVR_LL_FILT_W] = ll[F_LL_FILT+:LVR_LL_FILT_W];
    end
  endfunction

  function [AUTO_W-1:0] auto_fields;
    input [DW-1:0] auto;
    input [DW-1:0] thr;
    input [DW-1:0] limit;
    begin
      auto_fields[LVR_CPHM_AUTO_EN-LVR_CPHM_AUTO_EN] = auto[0];
      auto_fields[LVR_CPHM_MIN-LVR_CPHM_AUTO_EN+:LVR_CNT_W] = auto[F_MIN+:LVR_CNT_W];
      auto_fields[LVR_CPHM_MAX-LVR_CPHM_AUTO_EN+:LVR_CNT_W] = auto[F_MAX+:LVR_CNT_W];
      auto_fields[LVR_CPHM_DWELL-LVR_CPHM_AUTO_EN+:LVR_PHM_DWELL_W] =
          auto[F_DWELL+:LVR_PHM_DWELL_W];
      auto_fields[LVR_CPHM_ADD-LVR_CPHM_AUTO_EN+:LVR_PHM_TH_W] = thr[0+:LVR_PHM_TH_W];
      auto_fields[LVR_CPHM_SHED-LVR_CPHM_AUTO_EN+:LVR_PHM_TH_W] = thr[F_SHED+:LVR_PHM_TH_W];
      auto_fields[LVR_CPHM_CAP-LVR_CPHM_AUTO_EN+:LVR_PHM_TH_W] = limit[0+:LVR_PHM_TH_W];
      auto_fields[LVR_CPHM_FILT-LVR_CPHM_AUTO_EN+:LVR_PHM_FILT_W] =
          limit[F_CAP_FILT+:LVR_PHM_FILT_W];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Shadow words, writable bits only
  reg [LVR_NLT_K_W-1:0] nlt_k;
  reg nlt_en;
  reg [LVR_NLT_DUR_W-1:0] nlt_maxdur;
  reg [LVR_NLT_EXIT_W-1:0] nlt_exit;
  reg [LVR_NLT_LATE_W-1:0] nlt_late;
  reg [LVR_NLT_TH_W-1:0] under_mag;
  reg [LVR_NLT_TH_W-1:0] under_slope;
  reg [LVR_NLT_TH_W-1:0] over_mag;
  reg [LVR_NLT_TH_W-1:0] over_slope;
  reg [LVR_RPATH_W-1:0] rpath;
  reg [LVR_COUT_W-1:0] cout;
  reg [LVR_TAU_W-1:0] tau;
  reg [LVR_LL_R_W-1:0] ll_r;
  reg [LVR_LL_FILT_W-1:0] ll_filt;
  reg auto_en;
  reg [LVR_CNT_W-1:0] auto_min;
  reg [LVR_CNT_W-1:0] auto_max;
  reg [LVR_PHM_DWELL_W-1:0] auto_dwell;
  reg [LVR_PHM_TH_W-1:0] thr_add;
  reg [LVR_PHM_TH_W-1:0] thr_shed;
  reg [LVR_PHM_TH_W-1:0] cap;
  reg [LVR_PHM_FILT_W-1:0] cap_filt;

  input wire clk;
  input wire rst_n;

  // Read port, setup phase
  input wire [WORD_W-1:0] rd_word;
  output reg [DW-1:0] rd_data;
  output reg rd_mapped;
  output reg rd_ro;

  // Write port, access phase
  input wire wr_en;
  input wire [WORD_W-1:0] wr_word;
  input wire [DW-1:0] wr_data;

  // Commit of the rail block, and the NLT_EVENT clear of its STATUS
  input wire commit_apply;
  input wire event_clear;

  // Live status
  input wire nlt_overlap;
  input wire nlt_blank;
  input wire nlt_event;
  input wire [LVR_CNT_W-1:0] phm_count;

  // Committed copies
  output reg [LVR_CNLT_W-1:0] cfg_nlt;
  output reg [LL_W-1:0] cfg_ll;
  output reg [AUTO_W-1:0] cfg_phm_auto;

  reg [COUNT_W-1:0] trans_events;
  wire [DW-1:0] trans_ctrl_word;
  wire [DW-1:0] trans_under_word;
  wire [DW-1:0] trans_over_word;
  wire [DW-1:0] trans_rpath_word;
  wire [DW-1:0] trans_cout_word;
  wire [DW-1:0] trans_ll_word;
  wire [DW-1:0] trans_auto_word;
  wire [DW-1:0] trans_thr_word;
  wire [DW-1:0] trans_cap_word;
  wire [LVR_NLT_ST_W-1:0] trans_state;

  // Shadow writes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nlt_en      <= CTRL_INIT[0];
      nlt_k       <= CTRL_INIT[F_K+:LVR_NLT_K_W];
      nlt_maxdur  <= CTRL_INIT[F_MAXDUR+:LVR_NLT_DUR_W];
      nlt_exit    <= CTRL_INIT[F_EXIT+:LVR_NLT_EXIT_W];
      nlt_late    <= CTRL_INIT[F_LATE+:LVR_NLT_LATE_W];
      under_mag   <= UNDER_INIT[0+:LVR_NLT_TH_W];
      under_slope <= UNDER_INIT[F_SLOPE+:LVR_NLT_TH_W];
      over_mag    <= OVER_INIT[0+:LVR_NLT_TH_W];
      over_slope  <= OVER_INIT[F_SLOPE+:LVR_NLT_TH_W];
      rpath       <= RPATH_INIT[0+:LVR_RPATH_W];
      cout        <= COUT_INIT[0+:LVR_COUT_W];
      tau         <= COUT_INIT[F_TAU+:LVR_TAU_W];
      ll_r        <= LL_INIT[0+:LVR_LL_R_W];
      ll_filt     <= LL_INIT[F_LL_FILT+:LVR_LL_FILT_W];
      auto_en     <= AUTO_INIT[0];
      auto_min    <= AUTO_INIT[F_MIN+:LVR_CNT_W];
      auto_max    <= AUTO_INIT[F_MAX+:LVR_CNT_W];
      auto_dwell  <= AUTO_INIT[F_DWELL+:LVR_PHM_DWELL_W];
      thr_add     <= THR_INIT[0+:LVR_PHM_TH_W];
      thr_shed    <= THR_INIT[F_SHED+:LVR_PHM_TH_W];
      cap         <= CAP_INIT[0+:LVR_PHM_TH_W];
      cap_filt    <= CAP_INIT[F_CAP_FILT+:LVR_PHM_FILT_W];
    end else if (wr_en) begin
      case (wr_word)
        W_NLT_CTRL: begin
          nlt_en     <= wr_data[0];
          nlt_k      <= wr_data[F_K+:LVR_NLT_K_W];
          nlt_maxdur <= wr_data[F_MAXDUR+:LVR_NLT_DUR_W];
          nlt_exit   <= wr_data[F_EXIT+:LVR_NLT_EXIT_W];
          nlt_late   <= wr_data[F_LATE+:LVR_NLT_LATE_W];
        end
        W_NLT_UNDER: begin
          under_mag   <= wr_data[0+:LVR_NLT_TH_W];
          under_slope <= wr_data[F_SLOPE+:LVR_NLT_TH_W];
        end
        W_NLT_OVER: begin
          over_mag   <= wr_data[0+:LVR_NLT_TH_W];
          over_slope <= wr_data[F_SLOPE+:LVR_NLT_TH_W];
        end
        W_NLT_RPATH: rpath <= wr_data[0+:LVR_RPATH_W];
        W_NLT_COUT: begin
          cout <= wr_data[0+:LVR_COUT_W];
          tau  <= wr_data[F_TAU+:LVR_TAU_W];
        end
        W_LL_CTRL: begin
          ll_r    <= wr_data[0+:LVR_LL_R_W];
          ll_filt <= wr_data[F_LL_FILT+:LVR_LL_FILT_W];
        end
        W_PHM_AUTO: begin
          auto_en    <= wr_data[0];
          auto_min   <= wr_data[F_MIN+:LVR_CNT_W];
          auto_max   <= wr_data[F_MAX+:LVR_CNT_W];
          auto_dwell <= wr_data[F_DWELL+:LVR_PHM_DWELL_W];
        end
        W_PHM_THR: begin
          thr_add  <= wr_data[0+:LVR_PHM_TH_W];
          thr_shed <= wr_data[F_SHED+:LVR_PHM_TH_W];
        end
        W_PHM_CAP: begin
          cap      <= wr_data[0+:LVR_PHM_TH_W];
          cap_filt <= wr_data[F_CAP_FILT+:LVR_PHM_FILT_W];
        end
        default:     ;
      endcase
    end
  end

  // Register words
  assign trans_ctrl_word = {
    {DW - F_LATE - LVR_NLT_LATE_W{1'b0}},
    nlt_late,
    nlt_exit,
    nlt_maxdur,
    {F_MAXDUR - F_K - LVR_NLT_K_W{1'b0}},
    nlt_k,
    nlt_en
  };
  assign trans_under_word = {
    {DW - F_SLOPE - LVR_NLT_TH_W{1'b0}}, under_slope, {F_SLOPE - LVR_NLT_TH_W{1'b0}}, under_mag
  };
  assign trans_over_word = {
    {DW - F_SLOPE - LVR_NLT_TH_W{1'b0}}, over_slope, {F_SLOPE - LVR_NLT_TH_W{1'b0}}, over_mag
  };
  assign trans_rpath_word = {{DW - LVR_RPATH_W{1'b0}}, rpath};
  assign trans_cout_word = {tau, cout};
  assign trans_ll_word = {{DW - F_LL_FILT - LVR_LL_FILT_W{1'b0}}, ll_filt, ll_r};
  assign trans_auto_word = {
    auto_dwell,
    {F_DWELL - F_MAX - LVR_CNT_W{1'b0}},
    auto_max,
    {F_MAX - F_MIN - LVR_CNT_W{1'b0}},
    auto_min,
    {F_MIN - 1{1'b0}},
    auto_en
  };
  assign trans_thr_word = {thr_shed, thr_add};
  assign trans_cap_word = {{DW - F_CAP_FILT - LVR_PHM_FILT_W{1'b0}}, cap_filt, cap};

  // Committed copies
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_nlt <= nlt_fields(CTRL_INIT, UNDER_INIT, OVER_INIT, RPATH_INIT, COUT_INIT);
      cfg_ll <= ll_fields(LL_INIT);
      cfg_phm_auto <= auto_fields(AUTO_INIT, THR_INIT, CAP_INIT);
    end else if (commit_apply) begin
      cfg_nlt <= nlt_fields(
          trans_ctrl_word, trans_under_word, trans_over_word, trans_rpath_word, trans_cout_word
      );
      cfg_ll <= ll_fields(trans_ll_word);
      cfg_phm_auto <= auto_fields(trans_auto_word, trans_thr_word, trans_cap_word);
    end
  end

  // Event count restarts at one when an event meets its clear
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trans_events <= {COUNT_W{1'b0}};
    end else if (event_clear) begin
      trans_events <= {{COUNT_W - 1{1'b0}}, nlt_event};
    end else if (nlt_event & ~&trans_events) begin
      trans_events <= trans_events + 1'b1;
    end
  end

  // Read view
  assign trans_state = nlt_blank ? LVR_NLT_BLANK : nlt_overlap ? LVR_NLT_OVERLAP : LVR_NLT_NONE;

  always @(*) begin
    rd_data = {DW{1'b0}};
    rd_mapped = 1'b1;
    rd_ro = 1'b0;
    case (rd_word)
      W_NLT_CTRL: rd_data = trans_ctrl_word;
      W_NLT_UNDER: rd_data = trans_under_word;
      W_NLT_OVER: rd_data = trans_over_word;
      W_NLT_RPATH: rd_data = trans_rpath_word;
      W_NLT_COUT: rd_data = trans_cout_word;
      W_LL_CTRL: rd_data = trans_ll_word;
      W_PHM_AUTO: rd_data = trans_auto_word;
      W_PHM_THR: rd_data = trans_thr_word;
      W_PHM_CAP: rd_data = trans_cap_word;
      W_NLT_STATUS: begin
        rd_data[F_STATE+:LVR_NLT_ST_W] = trans_state;
        rd_data[F_EVENTS+:COUNT_W] = trans_events;
        rd_data[F_COUNT+:LVR_CNT_W] = phm_count;
        rd_ro = 1'b1;
      end
      default: rd_mapped = 1'b0;
    endcase
  end

endmodule

`default_nettype wire
