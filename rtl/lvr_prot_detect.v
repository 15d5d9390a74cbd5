`default_nettype none

// Voltage, temperature and feedback detectors of every rail. Each input event
// (error sample, Vin sample, temperature sample) runs through two register
// stages, so every class presents its candidate in the same cycle after its
// input and the sequencer can decide all classes of a rail together. The
// overcurrent candidates come in ready from lvr_prot_oc. This block also
// keeps the overvoltage tracking reference, the per-phase hot flags and the
// loss-of-feedback counters. During an up-slew the undervoltage threshold
// is held at the reference of the last good sample, and during a down-slew
// the overvoltage threshold likewise, until the output is back in its window
// or the slew's length at the minimum board rate PROT_SLEW has passed.
module lvr_prot_detect #(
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
    ref_prebias,
    ref_abs_check,
    ff_vin,
    ff_vin_valid,
    tadc_ok,
    tadc_data,
    tadc_chan,
    prot_member,
    prot_ov_th,
    prot_ov_rel,
    prot_uv_th,
    prot_slew,
    prot_vin_th,
    prot_ot_th,
    prot_ot_rel,
    prot_lof_time,
    prot_oc_cand,
    prot_oc_value,
    prot_oc_phase,
    prot_toc_cand,
    prot_toc_value,
    prot_rword,
    prot_oc_rword,
    prot_toc_rword,
    prot_run,
    prot_uv_en,
    prot_start,
    prot_cand,
    prot_cand_value,
    prot_cand_phase,
    prot_cand_rword,
    prot_release,
    prot_hot
);

  // The shared includes carry constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "lvr_params.vh"
  `include "lvr_cfg.vh"
  `include "lvr_states.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NC = LVR_NCLASS;
  localparam integer TH_SHIFT = LVR_ERR_FRAC;
  localparam integer OVTH_W = LVR_ERR_W + 1;
  localparam integer DIFF_W = LVR_DAC_W + 1;
  localparam integer DNEG_W = DIFF_W + 3;
  localparam integer ERR_W = LVR_ERR_W;
  localparam integer VAL_W = LVR_CAPV_W;
  localparam integer PH_W = LVR_PH_CH_W;
  localparam integer CNT_W = LVR_LOF_W;
  // Response word: PROT_RESP code and the PROT_RETRY count
  localparam integer RWORD_W = LVR_RWORD_W;
  localparam signed [ERR_W-1:0] VAL_MAX = (1 <<< (VAL_W - 1)) - 1;
  localparam signed [ERR_W-1:0] VAL_MIN = -(1 <<< (VAL_W - 1));

  // Held thresholds: the gap to the held reference in DAC codes, its size in
  // error units, and the slew allowance in 1/256 DAC code
  localparam integer GAP_W = LVR_DAC_W + 1;
  localparam integer GAP8_W = LVR_DAC_W + 3;
  localparam integer ALLOW_W = LVR_DAC_W + 9;
  localparam signed [OVTH_W-1:0] ADC_FULL = 19'sd4096;

  input wire clk;
  input wire rst_n;

  input wire efe_valid;
  input wire [LVR_RAIL_CH_W-1:0] efe_rail;
  input wire [LVR_ERR_W-1:0] efe_err;
  input wire efe_sat;
  input wire [NUM_RAILS*LVR_DAC_W-1:0] ref_dac;
  input wire [NUM_RAILS-1:0] ref_prebias;
  input wire [NUM_RAILS-1:0] ref_abs_check;
  input wire [NUM_RAILS*LVR_VIN_W-1:0] ff_vin;
  input wire [NUM_RAILS-1:0] ff_vin_valid;
  input wire tadc_ok;
  input wire [LVR_TADC_W-1:0] tadc_data;
  input wire [LVR_PH_CH_W-1:0] tadc_chan;
  input wire [NUM_RAILS*NUM_PHASES-1:0] prot_member;
  input wire [NUM_RAILS*LVR_VTH_W-1:0] prot_ov_th;
  input wire [NUM_RAILS*LVR_VTH_W-1:0] prot_ov_rel;
  input wire [NUM_RAILS*LVR_VTH_W-1:0] prot_uv_th;
  input wire [NUM_RAILS*LVR_PROT_SLEW_W-1:0] prot_slew;
  input wire [NUM_RAILS*LVR_VIN_W-1:0] prot_vin_th;
  input wire [NUM_RAILS*LVR_TADC_W-1:0] prot_ot_th;
  input wire [NUM_RAILS*LVR_TADC_W-1:0] prot_ot_rel;
  input wire [NUM_RAILS*LVR_LOF_W-1:0] prot_lof_time;
  input wire [NUM_RAILS-1:0] prot_oc_cand;
  input wire [NUM_RAILS*VAL_W-1:0] prot_oc_value;
  input wire [NUM_RAILS*PH_W-1:0] prot_oc_phase;
  input wire [NUM_RAILS-1:0] prot_toc_cand;
  input wire [NUM_RAILS*VAL_W-1:0] prot_toc_value;
  input wire [NUM_RAILS*NC*RWORD_W-1:0] prot_rword;
  input wire [NUM_RAILS*RWORD_W-1:0] prot_oc_rword;
  input wire [NUM_RAILS*RWORD_W-1:0] prot_toc_rword;
  input wire [NUM_RAILS-1:0] prot_run;
  input wire [NUM_RAILS-1:0] prot_uv_en;
  input wire [NUM_RAILS-1:0] prot_start;

  output reg [NUM_RAILS*NC-1:0] prot_cand;
  output reg [NUM_RAILS*NC*VAL_W-1:0] prot_cand_value;
  output reg [NUM_RAILS*NC*PH_W-1:0] prot_cand_phase;
  output reg [NUM_RAILS*NC*RWORD_W-1:0] prot_cand_rword;
  output reg [NUM_RAILS-1:0] prot_release;
  output reg [NUM_RAILS-1:0] prot_hot;

  genvar gp;

  // Error sample, cycle T: pick the rail's reference and thresholds. A sample
  // that straddles a start is converted before ref_prebias rises, so
  // prot_start blanks the tracking check here, in T+1 and again in D. The
  // responses and the slew rate are taken with the thresholds and ride down
  // the pipeline, so a commit landing before D does not answer this sample.
  reg [NUM_RAILS-1:0] prot_smp_sel;
  reg [LVR_DAC_W-1:0] prot_smp_dac;
  reg [LVR_DAC_W-1:0] prot_smp_ovref;
  reg [LVR_VTH_W-1:0] prot_smp_ov_th;
  reg [LVR_VTH_W-1:0] prot_smp_ov_rel;
  reg [LVR_VTH_W-1:0] prot_smp_uv_th;
  reg prot_smp_blank;
  reg prot_smp_abs;
  reg prot_smp_uv_ok;
  reg [LVR_RAIL_CH_W-1:0] prot_smp_rail;
  reg [LVR_DAC_W-1:0] prot_smp_uvref;
  reg [ALLOW_W-1:0] prot_smp_ov_allow;
  reg [ALLOW_W-1:0] prot_smp_uv_allow;
  reg [RWORD_W-1:0] prot_smp_ov_rword;
  reg [RWORD_W-1:0] prot_smp_uv_rword;
  reg [LVR_PROT_SLEW_W-1:0] prot_smp_slew;
  reg [NUM_RAILS*LVR_DAC_W-1:0] prot_ov_ref;
  reg [NUM_RAILS*LVR_DAC_W-1:0] prot_uv_ref;
  reg [NUM_RAILS*ALLOW_W-1:0] prot_ov_allow;
  reg [NUM_RAILS*ALLOW_W-1:0] prot_uv_allow;

  always @* begin : b_smp_pick
    integer r;
    prot_smp_dac = {LVR_DAC_W{1'b0}};
    prot_smp_ovref = {LVR_DAC_W{1'b0}};
    prot_smp_ov_th = {LVR_VTH_W{1'b0}};
    prot_smp_ov_rel = {LVR_VTH_W{1'b0}};
    prot_smp_uv_th = {LVR_VTH_W{1'b0}};
    prot_smp_blank = 1'b0;
    prot_smp_abs = 1'b0;
    prot_smp_uv_ok = 1'b0;
    prot_smp_rail = {LVR_RAIL_CH_W{1'b0}};
    prot_smp_uvref = {LVR_DAC_W{1'b0}};
    prot_smp_ov_allow = {ALLOW_W{1'b0}};
    prot_smp_uv_allow = {ALLOW_W{1'b0}};
    prot_smp_ov_rword = {RWORD_W{1'b0}};
    prot_smp_uv_rword = {RWORD_W{1'b0}};
    prot_smp_slew = {LVR_PROT_SLEW_W{1'b0}};
    for (r = 0; r < NUM_RAILS; r = r + 1) begin
      prot_smp_sel[r] = efe_valid && (efe_rail == r[LVR_RAIL_CH_W-1:0]);
      if (prot_smp_sel[r]) begin
        prot_smp_dac = ref_dac[r*LVR_DAC_W+:LVR_DAC_W];
        prot_smp_ovref = prot_ov_ref[r*LVR_DAC_W+:LVR_DAC_W];
        prot_smp_ov_th = prot_ov_th[r*LVR_VTH_W+:LVR_VTH_W];
        prot_smp_ov_rel = prot_ov_rel[r*LVR_VTH_W+:LVR_VTH_W];
        prot_smp_uv_th = prot_uv_th[r*LVR_VTH_W+:LVR_VTH_W];
        prot_smp_blank = ref_prebias[r] || prot_start[r];
        prot_smp_abs = ref_abs_check[r];
        prot_smp_uv_ok = prot_uv_en[r] && !ref_prebias[r];
        prot_smp_rail = r[LVR_RAIL_CH_W-1:0];
        prot_smp_uvref = prot_uv_ref[r*LVR_DAC_W+:LVR_DAC_W];
        prot_smp_ov_allow = prot_ov_allow[r*ALLOW_W+:ALLOW_W];
        prot_smp_uv_allow = prot_uv_allow[r*ALLOW_W+:ALLOW_W];
        prot_smp_ov_rword = prot_rword[(r*NC+LVR_FC_OV)*RWORD_W+:RWORD_W];
        prot_smp_uv_rword = prot_rword[(r*NC+LVR_FC_UV)*RWORD_W+:RWORD_W];
        prot_smp_slew = prot_slew[r*LVR_PROT_SLEW_W+:LVR_PROT_SLEW_W];
      end
    end
  end

  wire signed [ERR_W-1:0] prot_smp_err = efe_err;
  wire signed [OVTH_W-1:0] prot_smp_err_x = {prot_smp_err[ERR_W-1], prot_smp_err};
  wire signed [OVTH_W-1:0] prot_smp_ovth = prot_smp_err_x + $signed(
      {{(OVTH_W - LVR_VTH_W - TH_SHIFT) {1'b0}}, prot_smp_ov_th, {TH_SHIFT{1'b0}}}
  );
  wire signed [OVTH_W-1:0] prot_smp_relth = prot_smp_err_x + $signed(
      {{(OVTH_W - LVR_VTH_W - TH_SHIFT) {1'b0}}, prot_smp_ov_rel, {TH_SHIFT{1'b0}}}
  );
  wire signed [OVTH_W-1:0] prot_smp_uvth = $signed(
      {{(OVTH_W - LVR_VTH_W - TH_SHIFT) {1'b0}}, prot_smp_uv_th, {TH_SHIFT{1'b0}}}
  );
  wire signed [OVTH_W-1:0] prot_smp_ovth_only = $signed(
      {{(OVTH_W - LVR_VTH_W - TH_SHIFT) {1'b0}}, prot_smp_ov_th, {TH_SHIFT{1'b0}}}
  );
  wire signed [OVTH_W-1:0] prot_smp_uvex = prot_smp_err_x - prot_smp_uvth;
  wire signed [OVTH_W-1:0] prot_smp_uv_room = ADC_FULL - prot_smp_uvth;
  wire signed [OVTH_W-1:0] prot_smp_ov_room = ADC_FULL - prot_smp_ovth_only;
  wire prot_smp_neg = prot_smp_err[ERR_W-1];
  wire prot_smp_uv_follow = !efe_sat && (prot_smp_err_x <= prot_smp_uvth);
  wire prot_smp_at_abs = prot_smp_neg || (prot_smp_err == {ERR_W{1'b0}});

  reg prot_smp_valid_s1;
  reg [LVR_RAIL_CH_W-1:0] prot_smp_rail_s1;
  reg signed [ERR_W-1:0] prot_smp_err_s1;
  reg prot_smp_sat_s1;
  reg [LVR_DAC_W-1:0] prot_smp_dac_s1;
  reg signed [DIFF_W-1:0] prot_smp_diff_s1;
  reg signed [OVTH_W-1:0] prot_smp_ovth_s1;
  reg signed [OVTH_W-1:0] prot_smp_relth_s1;
  reg prot_smp_blank_s1;
  reg prot_smp_abs_s1;
  reg prot_smp_pos_s1;
  reg prot_smp_uv_ok_s1;
  reg signed [GAP_W-1:0] prot_smp_ugap_s1;
  reg signed [GAP_W-1:0] prot_smp_ogap_s1;
  reg signed [OVTH_W-1:0] prot_smp_uvex_s1;
  reg signed [OVTH_W-1:0] prot_smp_uv_room_s1;
  reg signed [OVTH_W-1:0] prot_smp_ov_room_s1;
  reg prot_smp_uv_follow_s1;
  reg [ALLOW_W-1:0] prot_smp_ov_allow_s1;
  reg [ALLOW_W-1:0] prot_smp_uv_allow_s1;
  reg [RWORD_W-1:0] prot_smp_ov_rword_s1;
  reg [RWORD_W-1:0] prot_smp_uv_rword_s1;
  reg [LVR_PROT_SLEW_W-1:0] prot_smp_slew_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prot_smp_valid_s1 <= 1'b0;
      prot_smp_rail_s1 <= {LVR_RAIL_CH_W{1'b0}};
      prot_smp_err_s1 <= {ERR_W{1'b0}};
      prot_smp_sat_s1 <= 1'b0;
      prot_smp_dac_s1 <= {LVR_DAC_W{1'b0}};
      prot_smp_diff_s1 <= {DIFF_W{1'b0}};
      prot_smp_ovth_s1 <= {OVTH_W{1'b0}};
      prot_smp_relth_s1 <= {OVTH_W{1'b0}};
      prot_smp_blank_s1 <= 1'b0;
      prot_smp_abs_s1 <= 1'b0;
      prot_smp_pos_s1 <= 1'b0;
      prot_smp_uv_ok_s1 <= 1'b0;
      prot_smp_ugap_s1 <= {GAP_W{1'b0}};
      prot_smp_ogap_s1 <= {GAP_W{1'b0}};
      prot_smp_uvex_s1 <= {OVTH_W{1'b0}};
      prot_smp_uv_room_s1 <= {OVTH_W{1'b0}};
      prot_smp_ov_room_s1 <= {OVTH_W{1'b0}};
      prot_smp_uv_follow_s1 <= 1'b0;
      prot_smp_ov_allow_s1 <= {ALLOW_W{1'b0}};
      prot_smp_uv_allow_s1 <= {ALLOW_W{1'b0}};
      prot_smp_ov_rword_s1 <= {RWORD_W{1'b0}};
      prot_smp_uv_rword_s1 <= {RWORD_W{1'b0}};
      prot_smp_slew_s1 <= {LVR_PROT_SLEW_W{1'b0}};
    end else begin
      prot_smp_valid_s1 <= |prot_smp_sel;
      prot_smp_rail_s1 <= prot_smp_rail;
      prot_smp_err_s1 <= prot_smp_err;
      prot_smp_sat_s1 <= efe_sat;
      prot_smp_dac_s1 <= prot_smp_dac;
      prot_smp_diff_s1 <= $signed({1'b0, prot_smp_dac}) - $signed({1'b0, prot_smp_ovref});
      prot_smp_ovth_s1 <= prot_smp_ovth;
      prot_smp_relth_s1 <= prot_smp_relth;
      prot_smp_blank_s1 <= prot_smp_blank;
      prot_smp_abs_s1 <= prot_smp_abs && prot_smp_at_abs;
      prot_smp_pos_s1 <= !prot_smp_at_abs;
      prot_smp_uv_ok_s1 <= prot_smp_uv_ok;
      prot_smp_ugap_s1 <= $signed({1'b0, prot_smp_dac}) - $signed({1'b0, prot_smp_uvref});
      prot_smp_ogap_s1 <= $signed({1'b0, prot_smp_ovref}) - $signed({1'b0, prot_smp_dac});
      prot_smp_uvex_s1 <= prot_smp_uvex;
      prot_smp_uv_room_s1 <= prot_smp_uv_room;
      prot_smp_ov_room_s1 <= prot_smp_ov_room;
      prot_smp_uv_follow_s1 <= prot_smp_uv_follow;
      prot_smp_ov_allow_s1 <= prot_smp_ov_allow;
      prot_smp_uv_allow_s1 <= prot_smp_uv_allow;
      prot_smp_ov_rword_s1 <= prot_smp_ov_rword;
      prot_smp_uv_rword_s1 <= prot_smp_uv_rword;
      prot_smp_slew_s1 <= prot_smp_slew;
    end
  end

  // Error sample, cycle T+1: compare with the tracking reference
  wire signed [DNEG_W-1:0] prot_smp_dneg = prot_smp_diff_s1[DIFF_W-1] ?
      {prot_smp_diff_s1, 3'b000} : {DNEG_W{1'b0}};
  wire signed [OVTH_W-1:0] prot_smp_dneg_x = {
    {(OVTH_W - DNEG_W) {prot_smp_dneg[DNEG_W-1]}}, prot_smp_dneg
  };
  wire prot_smp_neg_s1 = prot_smp_err_s1[ERR_W-1];

  // Overvoltage gap below the tracking reference, and a saturated sample
  // counts only while the held bound is inside the ADC's range
  wire [GAP_W-2:0] prot_smp_ogap = prot_smp_ogap_s1[GAP_W-1] ? {(GAP_W - 1) {1'b0}} :
      prot_smp_ogap_s1[GAP_W-2:0];
  wire prot_smp_ov_fits = $signed({{(OVTH_W - GAP8_W) {1'b0}}, prot_smp_ogap, 3'b000}) <
      prot_smp_ov_room_s1;
  wire prot_smp_ov_expire = prot_smp_ov_allow_s1 >= {1'b0, prot_smp_ogap, 8'd0};
  wire prot_smp_track = (prot_smp_dneg_x > prot_smp_ovth_s1) ||
      (prot_smp_sat_s1 && prot_smp_neg_s1 && prot_smp_ov_fits);
  // A sample saturated positive is below any overvoltage bound, so it releases
  wire prot_smp_rel = (!prot_smp_sat_s1 && (prot_smp_dneg_x < prot_smp_relth_s1)) ||
      (prot_smp_sat_s1 && prot_smp_pos_s1);
  wire prot_smp_follow = !prot_smp_sat_s1 && !prot_smp_ovth_s1[OVTH_W-1];

  // Undervoltage against the held reference
  wire [GAP_W-2:0] prot_smp_ugap = prot_smp_ugap_s1[GAP_W-1] ? {(GAP_W - 1) {1'b0}} :
      prot_smp_ugap_s1[GAP_W-2:0];
  wire signed [OVTH_W-1:0] prot_smp_ugap8 = $signed(
      {{(OVTH_W - GAP8_W) {1'b0}}, prot_smp_ugap, 3'b000}
  );
  wire prot_smp_uv_fits = prot_smp_ugap8 < prot_smp_uv_room_s1;
  wire prot_smp_uv_expire = prot_smp_uv_allow_s1 >= {1'b0, prot_smp_ugap, 8'd0};
  wire prot_smp_uv = (prot_smp_uvex_s1 > prot_smp_ugap8) ||
      (prot_smp_sat_s1 && !prot_smp_neg_s1 && prot_smp_uv_fits);

  reg prot_smp_uv_ok_now;
  reg prot_smp_start_now;
  always @* begin : b_smp_now
    integer r;
    prot_smp_uv_ok_now = 1'b0;
    prot_smp_start_now = 1'b0;
    for (r = 0; r < NUM_RAILS; r = r + 1) begin
      if (prot_smp_rail_s1 == r[LVR_RAIL_CH_W-1:0]) begin
        prot_smp_uv_ok_now = prot_uv_en[r] && !ref_prebias[r];
        prot_smp_start_now = prot_start[r];
      end
    end
  end

  reg [VAL_W-1:0] prot_smp_val;
  always @* begin
    if (prot_smp_err_s1 > VAL_MAX) prot_smp_val = VAL_MAX[VAL_W-1:0];
    else if (prot_smp_err_s1 < VAL_MIN) prot_smp_val = VAL_MIN[VAL_W-1:0];
    else prot_smp_val = prot_smp_err_s1[VAL_W-1:0];
  end

  reg prot_smp_valid_s2;
  reg [LVR_RAIL_CH_W-1:0] prot_smp_rail_s2;
  reg [LVR_DAC_W-1:0] prot_smp_dac_s2;
  reg prot_smp_track_s2;
  reg prot_smp_abs_s2;
  reg prot_smp_uv_s2;
  reg prot_smp_rel_s2;
  reg prot_smp_follow_s2;
  reg prot_smp_ov_expire_s2;
  reg prot_smp_uv_follow_s2;
  reg prot_smp_uv_expire_s2;
  reg [ALLOW_W-1:0] prot_smp_ov_allow_s2;
  reg [ALLOW_W-1:0] prot_smp_uv_allow_s2;
  reg [VAL_W-1:0] prot_smp_val_s2;
  reg [RWORD_W-1:0] prot_smp_ov_rword_s2;
  reg [RWORD_W-1:0] prot_smp_uv_rword_s2;
  reg [LVR_PROT_SLEW_W-1:0] prot_smp_slew_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prot_smp_valid_s2 <= 1'b0;
      prot_smp_rail_s2 <= {LVR_RAIL_CH_W{1'b0}};
      prot_smp_dac_s2 <= {LVR_DAC_W{1'b0}};
      prot_smp_track_s2 <= 1'b0;
      prot_smp_abs_s2 <= 1'b0;
      prot_smp_uv_s2 <= 1'b0;
      prot_smp_rel_s2 <= 1'b0;
      prot_smp_follow_s2 <= 1'b0;
      prot_smp_ov_expire_s2 <= 1'b0;
      prot_smp_uv_follow_s2 <= 1'b0;
      prot_smp_uv_expire_s2 <= 1'b0;
      prot_smp_ov_allow_s2 <= {ALLOW_W{1'b0}};
      prot_smp_uv_allow_s2 <= {ALLOW_W{1'b0}};
      prot_smp_val_s2 <= {VAL_W{1'b0}};
      prot_smp_ov_rword_s2 <= {RWORD_W{1'b0}};
      prot_smp_uv_rword_s2 <= {RWORD_W{1'b0}};
      prot_smp_slew_s2 <= {LVR_PROT_SLEW_W{1'b0}};
    end else begin
      prot_smp_valid_s2 <= prot_smp_valid_s1;
      prot_smp_rail_s2 <= prot_smp_rail_s1;
      prot_smp_dac_s2 <= prot_smp_dac_s1;
      prot_smp_track_s2 <= prot_smp_track && !prot_smp_blank_s1 && !prot_smp_start_now;
      prot_smp_abs_s2 <= prot_smp_abs_s1;
      prot_smp_uv_s2 <= prot_smp_uv && prot_smp_uv_ok_s1 && prot_smp_uv_ok_now;
      prot_smp_rel_s2 <= prot_smp_rel;
      prot_smp_follow_s2 <= prot_smp_follow;
      prot_smp_ov_expire_s2 <= prot_smp_ov_expire;
      prot_smp_uv_follow_s2 <= prot_smp_uv_follow_s1;
      prot_smp_uv_expire_s2 <= prot_smp_uv_expire;
      prot_smp_ov_allow_s2 <= prot_smp_ov_allow_s1;
      prot_smp_uv_allow_s2 <= prot_smp_uv_allow_s1;
      prot_smp_val_s2 <= prot_smp_val;
      prot_smp_ov_rword_s2 <= prot_smp_ov_rword_s1;
      prot_smp_uv_rword_s2 <= prot_smp_uv_rword_s1;
      prot_smp_slew_s2 <= prot_smp_slew_s1;
    end
  end

  // Tracking references. The overvoltage one goes up at once and down on a
  // follow sample or when the allowance expires; the undervoltage one is the
  // mirror, and it sits on the DAC code while undervoltage is not judged.
  reg [NUM_RAILS-1:0] prot_smp_dec;
  reg [NUM_RAILS-1:0] prot_ov_let;
  reg [NUM_RAILS-1:0] prot_uv_let;
  reg [NUM_RAILS-1:0] prot_uv_free;

  always @* begin : b_ref_let
    integer r;
    for (r = 0; r < NUM_RAILS; r = r + 1) begin
      prot_smp_dec[r] = prot_smp_valid_s2 && (prot_smp_rail_s2 == r[LVR_RAIL_CH_W-1:0]);
      prot_ov_let[r]  = prot_smp_dec[r] && (prot_smp_follow_s2 || prot_smp_ov_expire_s2);
      prot_uv_let[r]  = prot_smp_dec[r] && (prot_smp_uv_follow_s2 || prot_smp_uv_expire_s2);
      prot_uv_free[r] = !prot_uv_en[r] || ref_prebias[r];
    end
  end

  always @(posedge clk or negedge rst_n) begin : b_ov_ref
    integer r;
    if (!rst_n) begin
      prot_ov_ref <= {NUM_RAILS * LVR_DAC_W{1'b0}};
      prot_uv_ref <= {NUM_RAILS * LVR_DAC_W{1'b0}};
    end else begin
      for (r = 0; r < NUM_RAILS; r = r + 1) begin
        prot_ov_ref[r*LVR_DAC_W+:LVR_DAC_W] <= prot_ov_next(
            prot_ov_ref[r*LVR_DAC_W+:LVR_DAC_W],
            prot_smp_dac_s2,
            ref_dac[r*LVR_DAC_W+:LVR_DAC_W],
            prot_ov_let[r]
        );
        if (prot_uv_free[r]) begin
          prot_uv_ref[r*LVR_DAC_W+:LVR_DAC_W] <= ref_dac[r*LVR_DAC_W+:LVR_DAC_W];
        end else begin
          prot_uv_ref[r*LVR_DAC_W+:LVR_DAC_W] <= prot_uv_next(
              prot_uv_ref[r*LVR_DAC_W+:LVR_DAC_W],
              prot_smp_dac_s2,
              ref_dac[r*LVR_DAC_W+:LVR_DAC_W],
              prot_uv_let[r]
          );
        end
      end
    end
  end

  // Slew allowances: PROT_SLEW of the sample's cycle T per held sample,
  // cleared when the hold ends
  always @(posedge clk or negedge rst_n) begin : b_allow
    integer r;
    if (!rst_n) begin
      prot_ov_allow <= {NUM_RAILS * ALLOW_W{1'b0}};
      prot_uv_allow <= {NUM_RAILS * ALLOW_W{1'b0}};
    end else begin
      for (r = 0; r < NUM_RAILS; r = r + 1) begin
        if (prot_ov_let[r]) begin
          prot_ov_allow[r*ALLOW_W+:ALLOW_W] <= {ALLOW_W{1'b0}};
        end else if (prot_smp_dec[r]) begin
          prot_ov_allow[r*ALLOW_W+:ALLOW_W] <= prot_smp_ov_allow_s2 +
              {{(ALLOW_W - LVR_PROT_SLEW_W) {1'b0}}, prot_smp_slew_s2};
        end

        if (prot_uv_free[r] || prot_uv_let[r]) begin
          prot_uv_allow[r*ALLOW_W+:ALLOW_W] <= {ALLOW_W{1'b0}};
        end else if (prot_smp_dec[r]) begin
          prot_uv_allow[r*ALLOW_W+:ALLOW_W] <= prot_smp_uv_allow_s2 +
              {{(ALLOW_W - LVR_PROT_SLEW_W) {1'b0}}, prot_smp_slew_s2};
        end
      end
    end
  end

  function [LVR_DAC_W-1:0] prot_uv_next;
    input [LVR_DAC_W-1:0] current;
    input [LVR_DAC_W-1:0] sample_dac;
    input [LVR_DAC_W-1:0] dac_now;
    input follow;
    reg [LVR_DAC_W-1:0] base;
    begin
      base = follow ? sample_dac : current;
      prot_uv_next = (dac_now < base) ? dac_now : base;
    end
  endfunction

  function [LVR_DAC_W-1:0] prot_ov_next;
    input [LVR_DAC_W-1:0] current;
    input [LVR_DAC_W-1:0] sample_dac;
    input [LVR_DAC_W-1:0] dac_now;
    input follow;
    reg [LVR_DAC_W-1:0] base;
    begin
      base = follow ? sample_dac : current;
      prot_ov_next = (dac_now > base) ? dac_now : base;
    end
  endfunction

  // Input voltage samples
  reg [NUM_RAILS-1:0] prot_vin_hit_s1;
  reg [NUM_RAILS-1:0] prot_vin_hit_s2;
  reg [NUM_RAILS*LVR_VIN_W-1:0] prot_vin_val_s1;
  reg [NUM_RAILS*LVR_VIN_W-1:0] prot_vin_val_s2;
  reg [NUM_RAILS*RWORD_W-1:0] prot_vin_rword_s1;
  reg [NUM_RAILS*RWORD_W-1:0] prot_vin_rword_s2;

  always @(posedge clk or negedge rst_n) begin : b_vin
    integer r;
    if (!rst_n) begin
      prot_vin_hit_s1 <= {NUM_RAILS{1'b0}};
      prot_vin_hit_s2 <= {NUM_RAILS{1'b0}};
      prot_vin_val_s1 <= {NUM_RAILS * LVR_VIN_W{1'b0}};
      prot_vin_val_s2 <= {NUM_RAILS * LVR_VIN_W{1'b0}};
      prot_vin_rword_s1 <= {NUM_RAILS * RWORD_W{1'b0}};
      prot_vin_rword_s2 <= {NUM_RAILS * RWORD_W{1'b0}};
    end else begin
      for (r = 0; r < NUM_RAILS; r = r + 1) begin
        prot_vin_hit_s1[r] <= ff_vin_valid[r] &&
            (ff_vin[r*LVR_VIN_W+:LVR_VIN_W] < prot_vin_th[r*LVR_VIN_W+:LVR_VIN_W]);
        prot_vin_rword_s1[r*RWORD_W+:RWORD_W] <= prot_rword[(r*NC+LVR_FC_VIN_UV)*RWORD_W+:RWORD_W];
      end
      prot_vin_rword_s2 <= prot_vin_rword_s1;
      prot_vin_hit_s2 <= prot_vin_hit_s1;
      prot_vin_val_s1 <= ff_vin;
      prot_vin_val_s2 <= prot_vin_val_s1;
    end
  end

  // Temperature samples: sensor p is phase p
  wire [NUM_PHASES-1:0] prot_ot_sel;
  generate
    for (gp = 0; gp < NUM_PHASES; gp = gp + 1) begin : g_ot_sel
      assign prot_ot_sel[gp] = tadc_ok && (tadc_chan == gp[LVR_PH_CH_W-1:0]);
    end
  endgenerate

  reg [NUM_RAILS-1:0] prot_ot_rail_sel;
  reg [NUM_RAILS-1:0] prot_ot_over;
  reg [NUM_RAILS-1:0] prot_ot_warm;
  always @* begin : b_ot_cmp
    integer r;
    for (r = 0; r < NUM_RAILS; r = r + 1) begin
      prot_ot_rail_sel[r] = |(prot_ot_sel & prot_member[r*NUM_PHASES+:NUM_PHASES]);
      prot_ot_over[r] = tadc_data >= prot_ot_th[r*LVR_TADC_W+:LVR_TADC_W];
      prot_ot_warm[r] = tadc_data >= prot_ot_rel[r*LVR_TADC_W+:LVR_TADC_W];
    end
  end

  reg [NUM_RAILS-1:0] prot_ot_hit_s1;
  reg [NUM_RAILS-1:0] prot_ot_hit_s2;
  reg [LVR_TADC_W-1:0] prot_ot_data_s1;
  reg [LVR_TADC_W-1:0] prot_ot_data_s2;
  reg [PH_W-1:0] prot_ot_chan_s1;
  reg [PH_W-1:0] prot_ot_chan_s2;
  reg [NUM_PHASES-1:0] prot_ot_hot;
  reg [NUM_RAILS*RWORD_W-1:0] prot_ot_rword_s1;
  reg [NUM_RAILS*RWORD_W-1:0] prot_ot_rword_s2;

  always @(posedge clk or negedge rst_n) begin : b_ot
    integer p;
    integer r;
    if (!rst_n) begin
      prot_ot_hit_s1 <= {NUM_RAILS{1'b0}};
      prot_ot_hit_s2 <= {NUM_RAILS{1'b0}};
      prot_ot_data_s1 <= {LVR_TADC_W{1'b0}};
      prot_ot_data_s2 <= {LVR_TADC_W{1'b0}};
      prot_ot_chan_s1 <= {PH_W{1'b0}};
      prot_ot_chan_s2 <= {PH_W{1'b0}};
      prot_ot_hot <= {NUM_PHASES{1'b0}};
      prot_ot_rword_s1 <= {NUM_RAILS * RWORD_W{1'b0}};
      prot_ot_rword_s2 <= {NUM_RAILS * RWORD_W{1'b0}};
    end else begin
      prot_ot_hit_s1  <= prot_ot_rail_sel & prot_ot_over;
      prot_ot_hit_s2  <= prot_ot_hit_s1;
      prot_ot_data_s1 <= tadc_data;
      prot_ot_data_s2 <= prot_ot_data_s1;
      prot_ot_chan_s1 <= tadc_chan;
      prot_ot_chan_s2 <= prot_ot_chan_s1;
      for (r = 0; r < NUM_RAILS; r = r + 1) begin
        prot_ot_rword_s1[r*RWORD_W+:RWORD_W] <= prot_rword[(r*NC+LVR_FC_OT)*RWORD_W+:RWORD_W];
      end
      prot_ot_rword_s2 <= prot_ot_rword_s1;
      for (p = 0; p < NUM_PHASES; p = p + 1) begin
        if (prot_ot_sel[p]) begin
          prot_ot_hot[p] <= |(prot_ot_warm & prot_rail_of(p));
        end
      end
    end
  end

  function [NUM_RAILS-1:0] prot_rail_of;
    input integer phase;
    integer k;
    begin
      for (k = 0; k < NUM_RAILS; k = k + 1) begin
        prot_rail_of[k] = prot_member[k*NUM_PHASES+phase];
      end
    end
  endfunction

  always @* begin : b_hot
    integer r;
    for (r = 0; r < NUM_RAILS; r = r + 1) begin
      prot_hot[r] = |(prot_ot_hot & prot_member[r*NUM_PHASES+:NUM_PHASES]);
    end
  end

  // Loss of feedback: cycles in a row with the rail running and no sample
  reg [NUM_RAILS*CNT_W-1:0] prot_lof_cnt;
  reg [NUM_RAILS-1:0] prot_lof_hit;

  always @* begin : b_lof_hit
    integer r;
    for (r = 0; r < NUM_RAILS; r = r + 1) begin
      prot_lof_hit[r] = prot_run[r] &&
          (prot_lof_time[r*CNT_W+:CNT_W] != {CNT_W{1'b0}}) &&
          (prot_lof_cnt[r*CNT_W+:CNT_W] == prot_lof_time[r*CNT_W+:CNT_W]);
    end
  end

  always @(posedge clk or negedge rst_n) begin : b_lof_cnt
    integer r;
    if (!rst_n) begin
      prot_lof_cnt <= {NUM_RAILS * CNT_W{1'b0}};
    end else begin
      for (r = 0; r < NUM_RAILS; r = r + 1) begin
        if (!prot_run[r] || prot_smp_sel[r]) begin
          prot_lof_cnt[r*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
        end else if (prot_lof_cnt[r*CNT_W+:CNT_W] != {CNT_W{1'b1}}) begin
          prot_lof_cnt[r*CNT_W+:CNT_W] <= prot_lof_cnt[r*CNT_W+:CNT_W] + 1'b1;
        end
      end
    end
  end

  // Candidates of every rail in the decision cycle, each with the response
  // of its read cycle
  always @* begin : b_cand
    integer r;
    prot_cand = {NUM_RAILS * NC{1'b0}};
    prot_cand_rword = {NUM_RAILS * NC * RWORD_W{1'b0}};
    prot_cand_value = {NUM_RAILS * NC * VAL_W{1'b0}};
    prot_cand_phase = {NUM_RAILS * NC * PH_W{1'b0}};
    prot_release = {NUM_RAILS{1'b0}};
    for (r = 0; r < NUM_RAILS; r = r + 1) begin
      prot_cand[r*NC+LVR_FC_PHASE_OC] = prot_oc_cand[r];
      prot_cand_value[(r*NC+LVR_FC_PHASE_OC)*VAL_W+:VAL_W] = prot_oc_value[r*VAL_W+:VAL_W];
      prot_cand_phase[(r*NC+LVR_FC_PHASE_OC)*PH_W+:PH_W] = prot_oc_phase[r*PH_W+:PH_W];
      prot_cand_rword[(r*NC+LVR_FC_PHASE_OC)*RWORD_W+:RWORD_W] = prot_oc_rword[r*RWORD_W+:RWORD_W];

      prot_cand[r*NC+LVR_FC_TOTAL_OC] = prot_toc_cand[r];
      prot_cand_value[(r*NC+LVR_FC_TOTAL_OC)*VAL_W+:VAL_W] = prot_toc_value[r*VAL_W+:VAL_W];
      prot_cand_rword[(r*NC+LVR_FC_TOTAL_OC)*RWORD_W+:RWORD_W] = prot_toc_rword[r*RWORD_W+:RWORD_W];

      if (prot_smp_valid_s2 && (prot_smp_rail_s2 == r[LVR_RAIL_CH_W-1:0])) begin
        prot_cand[r*NC+LVR_FC_OV] = (prot_smp_track_s2 && !prot_start[r]) || prot_smp_abs_s2;
        prot_cand[r*NC+LVR_FC_UV] = prot_smp_uv_s2;
        prot_release[r] = prot_smp_rel_s2;
      end
      prot_cand_value[(r*NC+LVR_FC_OV)*VAL_W+:VAL_W] = prot_smp_val_s2;
      prot_cand_value[(r*NC+LVR_FC_UV)*VAL_W+:VAL_W] = prot_smp_val_s2;
      prot_cand_rword[(r*NC+LVR_FC_OV)*RWORD_W+:RWORD_W] = prot_smp_ov_rword_s2;
      prot_cand_rword[(r*NC+LVR_FC_UV)*RWORD_W+:RWORD_W] = prot_smp_uv_rword_s2;

      prot_cand[r*NC+LVR_FC_OT] = prot_ot_hit_s2[r];
      prot_cand_value[(r*NC+LVR_FC_OT)*VAL_W+:VAL_W] = {
        {(VAL_W - LVR_TADC_W) {1'b0}}, prot_ot_data_s2
      };
      prot_cand_phase[(r*NC+LVR_FC_OT)*PH_W+:PH_W] = prot_ot_chan_s2;
      prot_cand_rword[(r*NC+LVR_FC_OT)*RWORD_W+:RWORD_W] = prot_ot_rword_s2[r*RWORD_W+:RWORD_W];

      prot_cand[r*NC+LVR_FC_VIN_UV] = prot_vin_hit_s2[r];
      prot_cand_value[(r*NC+LVR_FC_VIN_UV)*VAL_W+:VAL_W] = {
        {(VAL_W - LVR_VIN_W) {1'b0}}, prot_vin_val_s2[r*LVR_VIN_W+:LVR_VIN_W]
      };
      prot_cand_rword[(r*NC+LVR_FC_VIN_UV)*RWORD_W+:RWORD_W] =
          prot_vin_rword_s2[r*RWORD_W+:RWORD_W];

      prot_cand[r*NC+LVR_FC_LOF] = prot_lof_hit[r];
      prot_cand_value[(r*NC+LVR_FC_LOF)*VAL_W+:VAL_W] = {
        {(VAL_W - LVR_DAC_W) {1'b0}}, ref_dac[r*LVR_DAC_W+:LVR_DAC_W]
      };
      prot_cand_rword[(r*NC+LVR_FC_LOF)*RWORD_W+:RWORD_W] =
          prot_rword[(r*NC+LVR_FC_LOF)*RWORD_W+:RWORD_W];
    end
  end

endmodule

`default_nettype wire
