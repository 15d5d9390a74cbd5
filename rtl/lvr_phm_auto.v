`default_nettype none

// Automatic phase count. One filter stage serves the rails' current totals,
// and one decision pipeline visits the rails in turn, compares the filtered
// and the latest total with the thresholds of the rail's active count, and
// asks lvr_phm for an add, a shed or a fast add. The dwell timers, the fast
// add from lvr_nlt and the phm_fast pulse live here too.
module lvr_phm_auto #(
    parameter integer NUM_RAILS = 1
) (
    clk,
    rst_n,
    reg_cfg_phm,
    isn_total,
    isn_total_valid,
    nlt_fast_add,
    prot_state,
    prot_run,
    phm_count,
    phm_tracked,
    phm_spare,
    phm_pending,
    auto_add,
    auto_shed,
    auto_fast,
    phm_fast
);

  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "lvr_params.vh"
  `include "lvr_cfg.vh"
  `include "lvr_states.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer R = NUM_RAILS;
  localparam integer FRAC = 15;
  localparam integer FILT_W = LVR_ITOT_W + FRAC + 1;
  localparam integer THR_W = LVR_PHM_TH_W + LVR_CNT_W;
  localparam integer CMP_W = THR_W + FRAC + 2;
  localparam integer ICMP_W = THR_W + 1;
  localparam integer DWELL_UNIT_W = 8;
  localparam integer TIMER_W = LVR_PHM_DWELL_W + DWELL_UNIT_W;
  localparam integer PTR_W = LVR_RAIL_CH_W;
  localparam integer GEN_W = 2;
  localparam integer RAIL_LAST = R - 1;
  localparam [PTR_W-1:0] PTR_LAST = RAIL_LAST[PTR_W-1:0];
  localparam [LVR_CNT_W-1:0] COUNT_ONE = 5'd1;

  // Settings of a turn: PHM_AUTO, PHM_THR and PHM_CAP
  localparam integer SET_EN = 0;
  localparam integer SET_MIN = SET_EN + 1;
  localparam integer SET_MAX = SET_MIN + LVR_CNT_W;
  localparam integer SET_DWELL = SET_MAX + LVR_CNT_W;
  localparam integer SET_ADD = SET_DWELL + LVR_PHM_DWELL_W;
  localparam integer SET_SHED = SET_ADD + LVR_PHM_TH_W;
  localparam integer SET_CAP = SET_SHED + LVR_PHM_TH_W;
  localparam integer SET_FILT = SET_CAP + LVR_PHM_TH_W;
  localparam integer SET_W = SET_FILT + LVR_PHM_FILT_W;

  input wire clk;
  input wire rst_n;
  input wire [R*LVR_CPHM_W-1:0] reg_cfg_phm;
  input wire [R*LVR_ITOT_W-1:0] isn_total;
  input wire [R-1:0] isn_total_valid;
  input wire [R-1:0] nlt_fast_add;
  input wire [R*LVR_RAIL_ST_W-1:0] prot_state;
  input wire [R-1:0] prot_run;
  input wire [R*LVR_CNT_W-1:0] phm_count;
  input wire [R*LVR_CNT_W-1:0] phm_tracked;
  input wire [R-1:0] phm_spare;
  input wire [R-1:0] phm_pending;
  output reg [R-1:0] auto_add;
  output reg [R-1:0] auto_shed;
  output reg [R-1:0] auto_fast;
  output reg [R-1:0] phm_fast;

  function [SET_W-1:0] auto_set;
    input [LVR_CPHM_W-1:0] cfg;
    begin
      auto_set = {
        cfg[LVR_CPHM_FILT+:LVR_PHM_FILT_W],
        cfg[LVR_CPHM_CAP+:LVR_PHM_TH_W],
        cfg[LVR_CPHM_SHED+:LVR_PHM_TH_W],
        cfg[LVR_CPHM_ADD+:LVR_PHM_TH_W],
        cfg[LVR_CPHM_DWELL+:LVR_PHM_DWELL_W],
        cfg[LVR_CPHM_MAX+:LVR_CNT_W],
        cfg[LVR_CPHM_MIN+:LVR_CNT_W],
        cfg[LVR_CPHM_AUTO_EN]
      };
    end
  endfunction

  // Filter: f += (I - f) >>> FILT with 15 fraction bits, one rail a cycle
  reg filt_valid_f1;
  reg [PTR_W-1:0] filt_rail_f1;
  reg [R*FILT_W-1:0] phm_filt;
  reg [PTR_W-1:0] filt_pick;

  always @(*) begin : b_filt_pick
    integer k;
    filt_pick = {PTR_W{1'b0}};
    for (k = R - 1; k >= 0; k = k - 1) begin
      if (isn_total_valid[k]) filt_pick = k[PTR_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filt_valid_f1 <= 1'b0;
      filt_rail_f1  <= {PTR_W{1'b0}};
    end else begin
      filt_valid_f1 <= |isn_total_valid;
      filt_rail_f1  <= filt_pick;
    end
  end

  reg [LVR_PHM_FILT_W-1:0] filt_shift;
  reg [LVR_ITOT_W-1:0] filt_total;
  reg [FILT_W-1:0] filt_old;

  always @(*) begin : b_filt_sel
    integer k;
    filt_shift = {LVR_PHM_FILT_W{1'b0}};
    filt_total = {LVR_ITOT_W{1'b0}};
    filt_old   = {FILT_W{1'b0}};
    for (k = 0; k < R; k = k + 1) begin
      if (filt_rail_f1 == k[PTR_W-1:0]) begin
        filt_shift = reg_cfg_phm[k*LVR_CPHM_W+LVR_CPHM_FILT+:LVR_PHM_FILT_W];
        filt_total = isn_total[k*LVR_ITOT_W+:LVR_ITOT_W];
        filt_old   = phm_filt[k*FILT_W+:FILT_W];
      end
    end
  end

  wire [FILT_W-1:0] filt_new;

  lvr_filt_step #(
      .IN_W   (LVR_ITOT_W),
      .FRAC   (FRAC),
      .ACC_W  (FILT_W),
      .SHIFT_W(LVR_PHM_FILT_W)
  ) u_filt (
      .filt_old  (filt_old),
      .filt_total(filt_total),
      .filt_shift(filt_shift),
      .filt_new  (filt_new)
  );

  genvar r;
  generate
    for (r = 0; r < R; r = r + 1) begin : g_filt
      localparam [PTR_W-1:0] RAIL_ID = r;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          phm_filt[r*FILT_W+:FILT_W] <= {FILT_W{1'b0}};
        end else if (!prot_run[r]) begin
          phm_filt[r*FILT_W+:FILT_W] <= {FILT_W{1'b0}};
        end else if (filt_valid_f1 && (filt_rail_f1 == RAIL_ID)) begin
          phm_filt[r*FILT_W+:FILT_W] <= filt_new;
        end
      end
    end
  endgenerate

  // Change generation per rail, so a decision sampled before a change is dropped
  reg [R*GEN_W-1:0] phm_gen;
  wire [R-1:0] phm_change = auto_add | auto_shed | auto_fast;

  // Decision step 1: sample the rail of the turn
  reg [PTR_W-1:0] dec_ptr;
  reg dec_valid_d1;
  reg [PTR_W-1:0] dec_rail_d1;
  reg [LVR_CNT_W-1:0] dec_count_d1;
  reg [LVR_CNT_W-1:0] dec_tracked_d1;
  reg [GEN_W-1:0] dec_gen_d1;
  reg signed [FILT_W-1:0] dec_filt_d1;
  reg signed [LVR_ITOT_W-1:0] dec_total_d1;
  reg [SET_W-1:0] dec_set_d1;

  reg [SET_W-1:0] sel_set;
  reg [LVR_CNT_W-1:0] sel_count;
  reg [LVR_CNT_W-1:0] sel_tracked;
  reg [GEN_W-1:0] sel_gen;
  reg [FILT_W-1:0] sel_filt;
  reg [LVR_ITOT_W-1:0] sel_total;

  always @(*) begin : b_select
    integer k;
    sel_set = {SET_W{1'b0}};
    sel_count = {LVR_CNT_W{1'b0}};
    sel_tracked = {LVR_CNT_W{1'b0}};
    sel_gen = {GEN_W{1'b0}};
    sel_filt = {FILT_W{1'b0}};
    sel_total = {LVR_ITOT_W{1'b0}};
    for (k = 0; k < R; k = k + 1) begin
      if (dec_ptr == k[PTR_W-1:0]) begin
        sel_set = auto_set(reg_cfg_phm[k*LVR_CPHM_W+:LVR_CPHM_W]);
        sel_count = phm_count[k*LVR_CNT_W+:LVR_CNT_W];
        sel_tracked = phm_tracked[k*LVR_CNT_W+:LVR_CNT_W];
        sel_gen = phm_gen[k*GEN_W+:GEN_W];
        sel_filt = phm_filt[k*FILT_W+:FILT_W];
        sel_total = isn_total[k*LVR_ITOT_W+:LVR_ITOT_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_ptr <= {PTR_W{1'b0}};
      dec_valid_d1 <= 1'b0;
      dec_rail_d1 <= {PTR_W{1'b0}};
      dec_count_d1 <= {LVR_CNT_W{1'b0}};
      dec_tracked_d1 <= {LVR_CNT_W{1'b0}};
      dec_gen_d1 <= {GEN_W{1'b0}};
      dec_filt_d1 <= {FILT_W{1'b0}};
      dec_total_d1 <= {LVR_ITOT_W{1'b0}};
      dec_set_d1 <= {SET_W{1'b0}};
    end else begin
      dec_ptr <= (dec_ptr == PTR_LAST) ? {PTR_W{1'b0}} : dec_ptr + 1'b1;
      dec_valid_d1 <= 1'b1;
      dec_rail_d1 <= dec_ptr;
      dec_count_d1 <= sel_count;
      dec_tracked_d1 <= sel_tracked;
      dec_gen_d1 <= sel_gen;
      dec_filt_d1 <= sel_filt;
      dec_total_d1 <= sel_total;
      dec_set_d1 <= sel_set;
    end
  end

  wire [LVR_PHM_TH_W-1:0] dec_add_d1 = dec_set_d1[SET_ADD+:LVR_PHM_TH_W];
  wire [LVR_PHM_TH_W-1:0] dec_shed_d1 = dec_set_d1[SET_SHED+:LVR_PHM_TH_W];
  wire [LVR_PHM_TH_W-1:0] dec_cap_d1 = dec_set_d1[SET_CAP+:LVR_PHM_TH_W];
  wire [LVR_CNT_W-1:0] dec_min_raw_d1 = dec_set_d1[SET_MIN+:LVR_CNT_W];
  wire [LVR_CNT_W-1:0] dec_max_raw_d1 = dec_set_d1[SET_MAX+:LVR_CNT_W];

  // MIN and MAX of 0 act as 1
  wire [LVR_CNT_W-1:0] dec_min_d1 = (dec_min_raw_d1 == {LVR_CNT_W{1'b0}}) ? COUNT_ONE : dec_min_raw_d1;
  wire [LVR_CNT_W-1:0] dec_max_d1 = (dec_max_raw_d1 == {LVR_CNT_W{1'b0}}) ? COUNT_ONE : dec_max_raw_d1;

  // Decision step 2: thresholds of the count, n x ADD, (n - 1) x SHED and
  // n x CAP, each a 5 x 16 bit product
  wire [LVR_CNT_W-1:0] dec_less_d1 = (dec_count_d1 == {LVR_CNT_W{1'b0}}) ?
      {LVR_CNT_W{1'b0}} : dec_count_d1 - 1'b1;

  reg dec_valid_d2;
  reg [PTR_W-1:0] dec_rail_d2;
  reg [LVR_CNT_W-1:0] dec_count_d2;
  reg [GEN_W-1:0] dec_gen_d2;
  reg [SET_W-1:0] dec_set_d2;
  reg signed [FILT_W-1:0] dec_filt_d2;
  reg signed [LVR_ITOT_W-1:0] dec_total_d2;
  reg [THR_W-1:0] dec_add_thr_d2;
  reg [THR_W-1:0] dec_shed_thr_d2;
  reg [THR_W-1:0] dec_cap_thr_d2;
  reg dec_room_d2;
  reg dec_above_min_d2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid_d2 <= 1'b0;
      dec_rail_d2 <= {PTR_W{1'b0}};
      dec_count_d2 <= {LVR_CNT_W{1'b0}};
      dec_gen_d2 <= {GEN_W{1'b0}};
      dec_set_d2 <= {SET_W{1'b0}};
      dec_filt_d2 <= {FILT_W{1'b0}};
      dec_total_d2 <= {LVR_ITOT_W{1'b0}};
      dec_add_thr_d2 <= {THR_W{1'b0}};
      dec_shed_thr_d2 <= {THR_W{1'b0}};
      dec_cap_thr_d2 <= {THR_W{1'b0}};
      dec_room_d2 <= 1'b0;
      dec_above_min_d2 <= 1'b0;
    end else begin
      dec_valid_d2 <= dec_valid_d1;
      dec_rail_d2 <= dec_rail_d1;
      dec_count_d2 <= dec_count_d1;
      dec_gen_d2 <= dec_gen_d1;
      dec_set_d2 <= dec_set_d1;
      dec_filt_d2 <= dec_filt_d1;
      dec_total_d2 <= dec_total_d1;
      dec_add_thr_d2 <= dec_count_d1 * dec_add_d1;
      dec_shed_thr_d2 <= dec_less_d1 * dec_shed_d1;
      dec_cap_thr_d2 <= dec_count_d1 * dec_cap_d1;
      dec_room_d2 <= (dec_count_d1 < dec_max_d1) && (dec_count_d1 < dec_tracked_d1);
      dec_above_min_d2 <= dec_count_d1 > dec_min_d1;
    end
  end

  // Decision step 3: compares, f against the thresholds at 15 fraction bits
  wire signed [CMP_W-1:0] dec_filt_ext = {{(CMP_W - FILT_W) {dec_filt_d2[FILT_W-1]}}, dec_filt_d2};
  wire signed [CMP_W-1:0] dec_add_ext = {2'b00, dec_add_thr_d2, {FRAC{1'b0}}};
  wire signed [CMP_W-1:0] dec_shed_ext = {2'b00, dec_shed_thr_d2, {FRAC{1'b0}}};
  wire signed [ICMP_W-1:0] dec_total_ext = {
    {(ICMP_W - LVR_ITOT_W) {dec_total_d2[LVR_ITOT_W-1]}}, dec_total_d2
  };
  wire signed [ICMP_W-1:0] dec_cap_ext = {1'b0, dec_cap_thr_d2};

  reg dec_valid_d3;
  reg [PTR_W-1:0] dec_rail_d3;
  reg [LVR_CNT_W-1:0] dec_count_d3;
  reg [GEN_W-1:0] dec_gen_d3;
  reg [SET_W-1:0] dec_set_d3;
  reg dec_add_d3;
  reg dec_shed_d3;
  reg dec_over_cap_d3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid_d3 <= 1'b0;
      dec_rail_d3 <= {PTR_W{1'b0}};
      dec_count_d3 <= {LVR_CNT_W{1'b0}};
      dec_gen_d3 <= {GEN_W{1'b0}};
      dec_set_d3 <= {SET_W{1'b0}};
      dec_add_d3 <= 1'b0;
      dec_shed_d3 <= 1'b0;
      dec_over_cap_d3 <= 1'b0;
    end else begin
      dec_valid_d3 <= dec_valid_d2;
      dec_rail_d3 <= dec_rail_d2;
      dec_count_d3 <= dec_count_d2;
      dec_gen_d3 <= dec_gen_d2;
      dec_set_d3 <= dec_set_d2;
      dec_add_d3 <= dec_room_d2 && (dec_filt_ext > dec_add_ext);
      dec_shed_d3 <= dec_above_min_d2 && (dec_filt_ext < dec_shed_ext);
      dec_over_cap_d3 <= dec_total_ext > dec_cap_ext;
    end
  end

  // Decision step 4: the rail's gates of this cycle, then add, shed or fast
  // add. A fast add needs no dwell and wins over the others. A decision
  // whose settings were replaced by a commit since its turn is dropped, so
  // no decision mixes two commits.
  reg [R*TIMER_W-1:0] phm_dwell;

  generate
    for (r = 0; r < R; r = r + 1) begin : g_decide
      localparam [PTR_W-1:0] RAIL_ID = r;
      wire [LVR_CPHM_W-1:0] cfg = reg_cfg_phm[r*LVR_CPHM_W+:LVR_CPHM_W];
      wire auto_en = cfg[LVR_CPHM_AUTO_EN];
      wire [LVR_PHM_DWELL_W-1:0] dwell_len = cfg[LVR_CPHM_DWELL+:LVR_PHM_DWELL_W];
      wire [TIMER_W-1:0] dwell = phm_dwell[r*TIMER_W+:TIMER_W];
      wire [GEN_W-1:0] gen = phm_gen[r*GEN_W+:GEN_W];
      wire rail_on = prot_state[r*LVR_RAIL_ST_W+:LVR_RAIL_ST_W] == LVR_RAIL_ON;
      wire same_set = auto_set(cfg) == dec_set_d3;
      wire turn = dec_valid_d3 && (dec_rail_d3 == RAIL_ID) && (dec_gen_d3 == gen) &&
          (dec_count_d3 == phm_count[r*LVR_CNT_W+:LVR_CNT_W]) && same_set;
      wire may_fast = auto_en && prot_run[r] && phm_spare[r];
      wire fast = may_fast && (nlt_fast_add[r] || (turn && dec_over_cap_d3));
      wire may_step = turn && auto_en && rail_on && (dwell == {TIMER_W{1'b0}}) && !phm_pending[r];

      always @(*) begin
        auto_fast[r] = fast;
        auto_add[r]  = !fast && may_step && dec_add_d3;
        auto_shed[r] = !fast && may_step && !dec_add_d3 && dec_shed_d3;
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          phm_dwell[r*TIMER_W+:TIMER_W] <= {TIMER_W{1'b0}};
          phm_gen[r*GEN_W+:GEN_W] <= {GEN_W{1'b0}};
          phm_fast[r] <= 1'b0;
        end else begin
          if (!prot_run[r]) begin
            phm_dwell[r*TIMER_W+:TIMER_W] <= {TIMER_W{1'b0}};
          end else if (phm_change[r]) begin
            phm_dwell[r*TIMER_W+:TIMER_W] <= {dwell_len, {DWELL_UNIT_W{1'b0}}};
          end else if (dwell != {TIMER_W{1'b0}}) begin
            phm_dwell[r*TIMER_W+:TIMER_W] <= dwell - 1'b1;
          end
          if (phm_change[r]) phm_gen[r*GEN_W+:GEN_W] <= gen + 1'b1;
          phm_fast[r] <= fast;
        end
      end
    end
  endgenerate

endmodule

`default_nettype wire
