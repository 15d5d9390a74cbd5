`default_nettype none

// Protection and rail sequencing. Every fault class of every rail decides in
// the second cycle after its input event, except phase overcurrent, whose two
// wide products put its decision in the fourth. Each class takes its response
// word (PROT_RESP code and the PROT_RETRY count that budgets a retry) in the
// cycle in which it reads its thresholds, so a commit never splits a decision
// or its answer. In the decision cycle each rail's sequencer gates the
// candidates by state and picks the response, and the rail's log updates the
// status, captures, loss counts and first fault.
module lvr_prot #(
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
    ref_ss_done,
    ref_stop_done,
    ff_vin,
    ff_vin_valid,
    tadc_ok,
    tadc_data,
    tadc_chan,
    reg_phase_map,
    reg_cfg_prot,
    reg_rail_en,
    reg_fault_clr,
    reg_timestamp,
    isn_valid,
    isn_rail,
    isn_phase,
    isn_retire,
    isn_mid,
    isn_ton,
    isn_total,
    isn_total_valid,
    reg_ph_ind,
    prot_state,
    prot_start,
    prot_run,
    prot_shutdown,
    prot_hold_low,
    prot_phase_fault,
    prot_fault_status,
    prot_first_fault,
    prot_lost,
    prot_cap_value,
    prot_cap_time,
    prot_retry_count,
    prot_oc_cut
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
  localparam integer VAL_W = LVR_CAPV_W;
  localparam integer PH_W = LVR_PH_CH_W;
  localparam integer WORD_W = LVR_APB_DW;
  localparam integer RESP_FIELD_W = NC * LVR_RESP_W;
  localparam integer RWORD_W = LVR_RWORD_W;

  input wire clk;
  input wire rst_n;

  input wire efe_valid;
  input wire [LVR_RAIL_CH_W-1:0] efe_rail;
  input wire [LVR_ERR_W-1:0] efe_err;
  input wire efe_sat;
  input wire [NUM_RAILS*LVR_DAC_W-1:0] ref_dac;
  input wire [NUM_RAILS-1:0] ref_prebias;
  input wire [NUM_RAILS-1:0] ref_abs_check;
  input wire [NUM_RAILS-1:0] ref_ss_done;
  input wire [NUM_RAILS-1:0] ref_stop_done;
  input wire [NUM_RAILS*LVR_VIN_W-1:0] ff_vin;
  input wire [NUM_RAILS-1:0] ff_vin_valid;
  input wire tadc_ok;
  input wire [LVR_TADC_W-1:0] tadc_data;
  input wire [LVR_PH_CH_W-1:0] tadc_chan;
  input wire [NUM_PHASES-1:0] reg_phase_map;
  input wire [NUM_RAILS*LVR_CPROT_W-1:0] reg_cfg_prot;
  input wire [NUM_RAILS-1:0] reg_rail_en;
  input wire [NUM_RAILS*NC-1:0] reg_fault_clr;
  input wire [LVR_TS_W-1:0] reg_timestamp;
  input wire isn_valid;
  input wire [LVR_RAIL_CH_W-1:0] isn_rail;
  input wire [LVR_PH_CH_W-1:0] isn_phase;
  input wire isn_retire;
  input wire [LVR_I_W-1:0] isn_mid;
  input wire [LVR_TON_W-1:0] isn_ton;
  input wire [NUM_RAILS*LVR_ITOT_W-1:0] isn_total;
  input wire [NUM_RAILS-1:0] isn_total_valid;
  input wire [NUM_PHASES*LVR_IND_W-1:0] reg_ph_ind;

  output wire [NUM_RAILS*LVR_RAIL_ST_W-1:0] prot_state;
  output wire [NUM_RAILS-1:0] prot_start;
  output wire [NUM_RAILS-1:0] prot_run;
  output wire [NUM_RAILS-1:0] prot_shutdown;
  output wire [NUM_RAILS-1:0] prot_hold_low;
  output reg [NUM_PHASES-1:0] prot_phase_fault;
  output wire [NUM_RAILS*NC-1:0] prot_fault_status;
  output wire [NUM_RAILS*NC-1:0] prot_first_fault;
  output wire [NUM_RAILS*NC*LVR_LOST_W-1:0] prot_lost;
  output wire [NUM_RAILS*NC*WORD_W-1:0] prot_cap_value;
  output wire [NUM_RAILS*NC*LVR_TS_W-1:0] prot_cap_time;
  output wire [NUM_RAILS*LVR_RETRY_W-1:0] prot_retry_count;
  output wire [NUM_PHASES-1:0] prot_oc_cut;

  integer p;
  integer r;
  genvar gr;
  genvar gp;
  genvar gc;

  // Phase to rail
  wire [NUM_RAILS*NUM_PHASES-1:0] prot_member;

  generate
    if (NUM_RAILS == 1) begin : g_one_rail
      // A one-rail build has every phase on rail 0 and no phase map
      wire prot_map_unused = |reg_phase_map;
      assign prot_member = {NUM_PHASES{1'b1}};
    end else begin : g_two_rails
      for (gr = 0; gr < NUM_RAILS; gr = gr + 1) begin : g_rail
        for (gp = 0; gp < NUM_PHASES; gp = gp + 1) begin : g_phase
          assign prot_member[gr*NUM_PHASES+gp] = (gr == 0) ? !reg_phase_map[gp] : reg_phase_map[gp];
        end
      end
    end
  endgenerate

  // Configuration fields
  wire [NUM_RAILS*LVR_VTH_W-1:0] prot_ov_th;
  wire [NUM_RAILS*LVR_VTH_W-1:0] prot_ov_rel;
  wire [NUM_RAILS*LVR_VTH_W-1:0] prot_uv_th;
  wire [NUM_RAILS*LVR_VIN_W-1:0] prot_vin_th;
  wire [NUM_RAILS*LVR_VIN_W-1:0] prot_vin_rel;
  wire [NUM_RAILS*LVR_LOF_W-1:0] prot_lof_time;
  wire [NUM_RAILS*RESP_FIELD_W-1:0] prot_resp;
  wire [NUM_RAILS*NC*RWORD_W-1:0] prot_rword;
  wire [NUM_RAILS*LVR_WAIT_W-1:0] prot_wait;
  wire [NUM_RAILS*LVR_RETRY_W-1:0] prot_retries;
  wire [NUM_RAILS*LVR_TADC_W-1:0] prot_ot_th;
  wire [NUM_RAILS*LVR_TADC_W-1:0] prot_ot_rel;
  wire [NUM_RAILS*LVR_DAC_W-1:0] prot_abs_unused;
  wire [NUM_RAILS*LVR_OC_LIM_W-1:0] prot_oc_lim;
  wire [NUM_RAILS*LVR_OC_CNT_W-1:0] prot_oc_cnt;
  wire [NUM_RAILS*LVR_TOC_LIM_W-1:0] prot_toc_lim;
  wire [NUM_RAILS*LVR_OV_HOLD_W-1:0] prot_ov_hold;
  wire [NUM_RAILS*LVR_PROT_SLEW_W-1:0] prot_slew;
  wire [NUM_RAILS*RWORD_W-1:0] prot_oc_rword_cfg;
  wire [NUM_RAILS*RWORD_W-1:0] prot_toc_rword_cfg;

  generate
    for (gr = 0; gr < NUM_RAILS; gr = gr + 1) begin : g_cfg
      localparam integer BASE = gr * LVR_CPROT_W;
      assign prot_ov_th[gr*LVR_VTH_W+:LVR_VTH_W] = reg_cfg_prot[BASE+LVR_CPROT_OV_TH+:LVR_VTH_W];
      assign prot_ov_rel[gr*LVR_VTH_W+:LVR_VTH_W] = reg_cfg_prot[BASE+LVR_CPROT_OV_REL+:LVR_VTH_W];
      assign prot_uv_th[gr*LVR_VTH_W+:LVR_VTH_W] = reg_cfg_prot[BASE+LVR_CPROT_UV_TH+:LVR_VTH_W];
      assign prot_vin_th[gr*LVR_VIN_W+:LVR_VIN_W] = reg_cfg_prot[BASE+LVR_CPROT_VIN_UV+:LVR_VIN_W];
      assign prot_vin_rel[gr*LVR_VIN_W+:LVR_VIN_W] =
          reg_cfg_prot[BASE+LVR_CPROT_VIN_REL+:LVR_VIN_W];
      assign prot_lof_time[gr*LVR_LOF_W+:LVR_LOF_W] = reg_cfg_prot[BASE+LVR_CPROT_LOF+:LVR_LOF_W];
      assign prot_resp[gr*RESP_FIELD_W+:RESP_FIELD_W] =
          reg_cfg_prot[BASE+LVR_CPROT_RESP+:RESP_FIELD_W];
      assign prot_wait[gr*LVR_WAIT_W+:LVR_WAIT_W] = reg_cfg_prot[BASE+LVR_CPROT_WAIT+:LVR_WAIT_W];
      assign prot_retries[gr*LVR_RETRY_W+:LVR_RETRY_W] =
          reg_cfg_prot[BASE+LVR_CPROT_RETRIES+:LVR_RETRY_W];
      assign prot_ot_th[gr*LVR_TADC_W+:LVR_TADC_W] = reg_cfg_prot[BASE+LVR_CPROT_OT_TH+:LVR_TADC_W];
      assign prot_ot_rel[gr*LVR_TADC_W+:LVR_TADC_W] =
          reg_cfg_prot[BASE+LVR_CPROT_OT_REL+:LVR_TADC_W];
      assign prot_oc_lim[gr*LVR_OC_LIM_W+:LVR_OC_LIM_W] =
          reg_cfg_prot[BASE+LVR_CPROT_OC_LIM+:LVR_OC_LIM_W];
      assign prot_oc_cnt[gr*LVR_OC_CNT_W+:LVR_OC_CNT_W] =
          reg_cfg_prot[BASE+LVR_CPROT_OC_CNT+:LVR_OC_CNT_W];
      assign prot_toc_lim[gr*LVR_TOC_LIM_W+:LVR_TOC_LIM_W] =
          reg_cfg_prot[BASE+LVR_CPROT_TOC_LIM+:LVR_TOC_LIM_W];
      assign prot_ov_hold[gr*LVR_OV_HOLD_W+:LVR_OV_HOLD_W] =
          reg_cfg_prot[BASE+LVR_CPROT_OV_HOLD+:LVR_OV_HOLD_W];
      assign prot_slew[gr*LVR_PROT_SLEW_W+:LVR_PROT_SLEW_W] =
          reg_cfg_prot[BASE+LVR_CPROT_SLEW+:LVR_PROT_SLEW_W];
      // The absolute limit is applied by the reference generator
      assign prot_abs_unused[gr*LVR_DAC_W+:LVR_DAC_W] =
          reg_cfg_prot[BASE+LVR_CPROT_OV_ABS+:LVR_DAC_W];
      // Each class's response word pairs its PROT_RESP code with the
      // PROT_RETRY count of the same committed copy
      for (gc = 0; gc < NC; gc = gc + 1) begin : g_rword
        assign prot_rword[(gr*NC+gc)*RWORD_W+:RWORD_W] = {
          prot_retries[gr*LVR_RETRY_W+:LVR_RETRY_W],
          prot_resp[gr*RESP_FIELD_W+gc*LVR_RESP_W+:LVR_RESP_W]
        };
      end
      assign prot_oc_rword_cfg[gr*RWORD_W+:RWORD_W] =
          prot_rword[(gr*NC+LVR_FC_PHASE_OC)*RWORD_W+:RWORD_W];
      assign prot_toc_rword_cfg[gr*RWORD_W+:RWORD_W] =
          prot_rword[(gr*NC+LVR_FC_TOTAL_OC)*RWORD_W+:RWORD_W];
    end
  endgenerate

  // Overcurrent
  wire [NUM_RAILS-1:0] prot_rail_clear;
  wire [NUM_RAILS-1:0] prot_oc_cand;
  wire [NUM_RAILS*VAL_W-1:0] prot_oc_value;
  wire [NUM_RAILS*PH_W-1:0] prot_oc_phase;
  wire [NUM_PHASES-1:0] prot_oc_onehot;
  wire [NUM_RAILS-1:0] prot_toc_cand;
  wire [NUM_RAILS*VAL_W-1:0] prot_toc_value;
  wire [NUM_RAILS*RWORD_W-1:0] prot_oc_rword;
  wire [NUM_RAILS*RWORD_W-1:0] prot_toc_rword;

  lvr_prot_oc #(
      .NUM_RAILS (NUM_RAILS),
      .NUM_PHASES(NUM_PHASES)
  ) u_oc (
      .clk            (clk),
      .rst_n          (rst_n),
      .isn_valid      (isn_valid),
      .isn_rail       (isn_rail),
      .isn_phase      (isn_phase),
      .isn_retire     (isn_retire),
      .isn_mid        (isn_mid),
      .isn_ton        (isn_ton),
      .isn_total      (isn_total),
      .isn_total_valid(isn_total_valid),
      .reg_ph_ind     (reg_ph_ind),
      .ff_vin         (ff_vin),
      .ref_dac        (ref_dac),
      .prot_member    (prot_member),
      .prot_oc_lim    (prot_oc_lim),
      .prot_oc_cnt    (prot_oc_cnt),
      .prot_toc_lim   (prot_toc_lim),
      .prot_oc_rword_cfg (prot_oc_rword_cfg),
      .prot_toc_rword_cfg(prot_toc_rword_cfg),
      .prot_rail_clear(prot_rail_clear),
      .prot_oc_cut    (prot_oc_cut),
      .prot_oc_cand   (prot_oc_cand),
      .prot_oc_value  (prot_oc_value),
      .prot_oc_phase  (prot_oc_phase),
      .prot_oc_onehot (prot_oc_onehot),
      .prot_oc_rword  (prot_oc_rword),
      .prot_toc_cand  (prot_toc_cand),
      .prot_toc_value (prot_toc_value),
      .prot_toc_rword (prot_toc_rword)
  );

  // Detectors
  wire [NUM_RAILS*NC-1:0] prot_cand;
  wire [NUM_RAILS*NC*VAL_W-1:0] prot_cand_value;
  wire [NUM_RAILS*NC*PH_W-1:0] prot_cand_phase;
  wire [NUM_RAILS*NC*RWORD_W-1:0] prot_cand_rword;
  wire [NUM_RAILS-1:0] prot_release;
  wire [NUM_RAILS-1:0] prot_hot;
  wire [NUM_RAILS-1:0] prot_uv_en;

  lvr_prot_detect #(
      .NUM_RAILS (NUM_RAILS),
      .NUM_PHASES(NUM_PHASES)
  ) u_detect (
      .clk            (clk),
      .rst_n          (rst_n),
      .efe_valid      (efe_valid),
      .efe_rail       (efe_rail),
      .efe_err        (efe_err),
      .efe_sat        (efe_sat),
      .ref_dac        (ref_dac),
      .ref_prebias    (ref_prebias),
      .ref_abs_check  (ref_abs_check),
      .ff_vin         (ff_vin),
      .ff_vin_valid   (ff_vin_valid),
      .tadc_ok        (tadc_ok),
      .tadc_data      (tadc_data),
      .tadc_chan      (tadc_chan),
      .prot_member    (prot_member),
      .prot_ov_th     (prot_ov_th),
      .prot_ov_rel    (prot_ov_rel),
      .prot_uv_th     (prot_uv_th),
      .prot_slew      (prot_slew),
      .prot_vin_th    (prot_vin_th),
      .prot_ot_th     (prot_ot_th),
      .prot_ot_rel    (prot_ot_rel),
      .prot_lof_time  (prot_lof_time),
      .prot_oc_cand   (prot_oc_cand),
      .prot_oc_value  (prot_oc_value),
      .prot_oc_phase  (prot_oc_phase),
      .prot_toc_cand  (prot_toc_cand),
      .prot_toc_value (prot_toc_value),
      .prot_rword     (prot_rword),
      .prot_oc_rword  (prot_oc_rword),
      .prot_toc_rword (prot_toc_rword),
      .prot_run       (prot_run),
      .prot_uv_en     (prot_uv_en),
      .prot_start     (prot_start),
      .prot_cand      (prot_cand),
      .prot_cand_value(prot_cand_value),
      .prot_cand_phase(prot_cand_phase),
      .prot_cand_rword(prot_cand_rword),
      .prot_release   (prot_release),
      .prot_hot       (prot_hot)
  );

  // Per-rail sequencer and fault record
  wire [NUM_RAILS*NC-1:0] prot_fire;

  generate
    for (gr = 0; gr < NUM_RAILS; gr = gr + 1) begin : g_rail
      lvr_prot_seq u_seq (
          .clk             (clk),
          .rst_n           (rst_n),
          .prot_cand       (prot_cand[gr*NC+:NC]),
          .prot_release    (prot_release[gr]),
          .reg_rail_en     (reg_rail_en[gr]),
          .ref_prebias     (ref_prebias[gr]),
          .ref_ss_done     (ref_ss_done[gr]),
          .ref_stop_done   (ref_stop_done[gr]),
          .ff_vin          (ff_vin[gr*LVR_VIN_W+:LVR_VIN_W]),
          .prot_hot        (prot_hot[gr]),
          .prot_vin_rel    (prot_vin_rel[gr*LVR_VIN_W+:LVR_VIN_W]),
          .prot_cand_rword (prot_cand_rword[gr*NC*RWORD_W+:NC*RWORD_W]),
          .prot_wait       (prot_wait[gr*LVR_WAIT_W+:LVR_WAIT_W]),
          .prot_ov_hold    (prot_ov_hold[gr*LVR_OV_HOLD_W+:LVR_OV_HOLD_W]),
          .prot_fire       (prot_fire[gr*NC+:NC]),
          .prot_rail_clear (prot_rail_clear[gr]),
          .prot_state      (prot_state[gr*LVR_RAIL_ST_W+:LVR_RAIL_ST_W]),
          .prot_run        (prot_run[gr]),
          .prot_uv_en      (prot_uv_en[gr]),
          .prot_start      (prot_start[gr]),
          .prot_shutdown   (prot_shutdown[gr]),
          .prot_hold_low   (prot_hold_low[gr]),
          .prot_retry_count(prot_retry_count[gr*LVR_RETRY_W+:LVR_RETRY_W])
      );

      lvr_prot_log u_log (
          .clk              (clk),
          .rst_n            (rst_n),
          .prot_fire        (prot_fire[gr*NC+:NC]),
          .prot_fire_value  (prot_cand_value[gr*NC*VAL_W+:NC*VAL_W]),
          .prot_fire_phase  (prot_cand_phase[gr*NC*PH_W+:NC*PH_W]),
          .reg_fault_clr    (reg_fault_clr[gr*NC+:NC]),
          .reg_timestamp    (reg_timestamp),
          .prot_fault_status(prot_fault_status[gr*NC+:NC]),
          .prot_first_fault (prot_first_fault[gr*NC+:NC]),
          .prot_lost        (prot_lost[gr*NC*LVR_LOST_W+:NC*LVR_LOST_W]),
          .prot_cap_value   (prot_cap_value[gr*NC*WORD_W+:NC*WORD_W]),
          .prot_cap_time    (prot_cap_time[gr*NC*LVR_TS_W+:NC*LVR_TS_W])
      );
    end
  endgenerate

  // Phase faults: set by phase overcurrent, cleared by a start or by OFF
  reg [NUM_PHASES-1:0] prot_pf_set;
  reg [NUM_PHASES-1:0] prot_pf_clear;
  always @* begin
    prot_pf_set   = {NUM_PHASES{1'b0}};
    prot_pf_clear = {NUM_PHASES{1'b0}};
    for (r = 0; r < NUM_RAILS; r = r + 1) begin
      if (prot_fire[r*NC+LVR_FC_PHASE_OC]) begin
        prot_pf_set = prot_pf_set | prot_oc_onehot;
      end
      if (prot_rail_clear[r]) begin
        prot_pf_clear = prot_pf_clear | prot_member[r*NUM_PHASES+:NUM_PHASES];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prot_phase_fault <= {NUM_PHASES{1'b0}};
    end else begin
      for (p = 0; p < NUM_PHASES; p = p + 1) begin
        prot_phase_fault[p] <= prot_pf_set[p] || (prot_phase_fault[p] && !prot_pf_clear[p]);
      end
    end
  end

endmodule

`default_nettype wire
