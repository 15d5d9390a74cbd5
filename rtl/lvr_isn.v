`default_nettype none

// Current sense. Each current sample is matched with its phase's strobe,
// then calibrated, compensated and scaled in one shared pipeline, and the
// record it produces updates the phase's value and its rail's total. A phase
// that stops switching gets a retirement record through the same pipeline, so
// the total has one writer and never keeps a stale current. Beside the
// samples, every phase carries a current estimate from its own pins, and the
// cycle-by-cycle cap of its next pulse comes from that estimate.
module lvr_isn #(
    parameter integer NUM_RAILS  = 1,
    parameter integer NUM_PHASES = 6
) (
    clk,
    rst_n,
    iadc_ok,
    iadc_data,
    iadc_chan,
    tadc_ok,
    tadc_data,
    tadc_chan,
    istrobe,
    pwm_strobe_ton,
    pwm_strobe_de,
    pwm_period,
    pwm_period_start,
    pwm_ph_skip,
    phm_active,
    prot_phase_fault,
    prot_run,
    pwm_level,
    pwm_drive,
    reg_phase_map,
    reg_cfg_isn,
    reg_cfg_prot,
    reg_isn_cal,
    reg_ph_ind,
    ff_vin,
    ref_dac,
    isn_valid,
    isn_rail,
    isn_phase,
    isn_retire,
    isn_mid,
    isn_avg,
    isn_ton,
    isn_duty,
    isn_de,
    isn_phase_i,
    isn_total,
    isn_count,
    isn_total_valid,
    isn_unexp,
    isn_overrun,
    isn_temp_err,
    isn_est,
    isn_est_total,
    isn_cap
);

  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "lvr_params.vh"
  `include "lvr_cfg.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer R = NUM_RAILS;
  localparam integer N = NUM_PHASES;
  localparam integer FACT_Q_W = 25;
  localparam integer FACT_A_W = 24;
  localparam integer AGE_W = 5;
  localparam integer DELTA_W = LVR_I_W + 1;
  localparam [LVR_TADC_W-1:0] TEMP_LOW = 10'd0;
  localparam [LVR_TADC_W-1:0] TEMP_HIGH = 10'd1023;
  localparam [AGE_W-1:0] AGE_MAX = 5'd31;

  input wire clk;
  input wire rst_n;
  input wire iadc_ok;
  input wire [LVR_IADC_W-1:0] iadc_data;
  input wire [LVR_PH_CH_W-1:0] iadc_chan;
  input wire tadc_ok;
  input wire [LVR_TADC_W-1:0] tadc_data;
  input wire [LVR_PH_CH_W-1:0] tadc_chan;
  input wire [N-1:0] istrobe;
  input wire [N*LVR_TON_W-1:0] pwm_strobe_ton;
  input wire [N-1:0] pwm_strobe_de;
  input wire [R*LVR_PER_W-1:0] pwm_period;
  input wire [R-1:0] pwm_period_start;
  input wire [N-1:0] pwm_ph_skip;
  input wire [N-1:0] phm_active;
  input wire [N-1:0] prot_phase_fault;
  input wire [R-1:0] prot_run;
  input wire [N-1:0] reg_phase_map;
  input wire [N-1:0] pwm_level;
  input wire [N-1:0] pwm_drive;
  input wire [R*LVR_CISN_W-1:0] reg_cfg_isn;
  input wire [R*LVR_CPROT_W-1:0] reg_cfg_prot;
  input wire [N*LVR_IND_W-1:0] reg_ph_ind;
  input wire [N*LVR_ISN_CAL_W-1:0] reg_isn_cal;
  input wire [R*LVR_VIN_W-1:0] ff_vin;
  input wire [R*LVR_DAC_W-1:0] ref_dac;
  output wire isn_valid;
  output wire [LVR_RAIL_CH_W-1:0] isn_rail;
  output wire [LVR_PH_CH_W-1:0] isn_phase;
  output wire isn_retire;
  output wire [LVR_I_W-1:0] isn_mid;
  output wire [LVR_I_W-1:0] isn_avg;
  output wire [LVR_TON_W-1:0] isn_ton;
  output wire [LVR_DUTYQ_W-1:0] isn_duty;
  output wire isn_de;
  output reg [N*LVR_I_W-1:0] isn_phase_i;
  output reg [R*LVR_ITOT_W-1:0] isn_total;
  output reg [R*LVR_ICNT_W-1:0] isn_count;
  output reg [R-1:0] isn_total_valid;
  output reg [R-1:0] isn_unexp;
  output reg [R-1:0] isn_overrun;
  output reg [R-1:0] isn_temp_err;
  output wire [N*LVR_I_W-1:0] isn_est;
  output wire [R*LVR_ITOT_W-1:0] isn_est_total;
  output wire [N*LVR_CAP_W-1:0] isn_cap;

  // Rail of each phase
  wire [N*LVR_RAIL_CH_W-1:0] isn_map;

  genvar p;
  generate
    for (p = 0; p < N; p = p + 1) begin : g_map
      if (R > 1) begin : g_two
        assign isn_map[p*LVR_RAIL_CH_W+:LVR_RAIL_CH_W] = {1'b0, reg_phase_map[p]};
      end else begin : g_one
        assign isn_map[p*LVR_RAIL_CH_W+:LVR_RAIL_CH_W] = {LVR_RAIL_CH_W{1'b0}};
      end
    end
    if (R == 1) begin : g_one_rail
      wire unused_map = ^reg_phase_map;
    end
  endgenerate

  // Per-phase state
  reg [N-1:0] isn_pending;
  reg [N*LVR_TON_W-1:0] isn_ton_latch;
  reg [N-1:0] isn_de_latch;
  reg [N*LVR_TADC_W-1:0] isn_temp;
  reg [N-1:0] isn_temp_ok;
  reg [N-1:0] isn_claimed;
  reg [N*LVR_RAIL_CH_W-1:0] isn_claim_rail;
  reg [N*AGE_W-1:0] isn_age;
  reg [N-1:0] isn_in;

  wire [N-1:0] isn_stop;
  wire [N-1:0] isn_expired;
  wire [N-1:0] isn_ask;
  wire [N-1:0] isn_overrun_ph;

  // Selection of the arriving sample's phase
  reg [N-1:0] isn_hit;
  reg isn_sel_pending;
  reg isn_sel_stop;
  reg isn_sel_claimed;
  reg [LVR_RAIL_CH_W-1:0] isn_sel_rail;
  reg [LVR_RAIL_CH_W-1:0] isn_sel_claim_rail;
  reg [LVR_TON_W-1:0] isn_sel_ton;
  reg isn_sel_de;
  reg [LVR_TADC_W-1:0] isn_sel_temp;
  reg isn_sel_temp_ok;
  reg [LVR_ISN_CAL_W-1:0] isn_sel_cal;
  integer q;

  always @(*) begin
    isn_hit = {N{1'b0}};
    isn_sel_pending = 1'b0;
    isn_sel_stop = 1'b0;
    isn_sel_claimed = 1'b0;
    isn_sel_rail = {LVR_RAIL_CH_W{1'b0}};
    isn_sel_claim_rail = {LVR_RAIL_CH_W{1'b0}};
    isn_sel_ton = {LVR_TON_W{1'b0}};
    isn_sel_de = 1'b0;
    isn_sel_temp = {LVR_TADC_W{1'b0}};
    isn_sel_temp_ok = 1'b0;
    isn_sel_cal = {LVR_ISN_CAL_W{1'b0}};
    for (q = 0; q < N; q = q + 1) begin
      if (iadc_chan == q[LVR_PH_CH_W-1:0]) begin
        isn_hit[q] = iadc_ok;
        isn_sel_pending = isn_pending[q];
        isn_sel_stop = isn_stop[q];
        isn_sel_claimed = isn_claimed[q];
        isn_sel_rail = isn_map[q*LVR_RAIL_CH_W+:LVR_RAIL_CH_W];
        isn_sel_claim_rail = isn_claim_rail[q*LVR_RAIL_CH_W+:LVR_RAIL_CH_W];
        isn_sel_ton = isn_ton_latch[q*LVR_TON_W+:LVR_TON_W];
        isn_sel_de = isn_de_latch[q];
        isn_sel_temp = isn_temp[q*LVR_TADC_W+:LVR_TADC_W];
        isn_sel_temp_ok = isn_temp_ok[q];
        isn_sel_cal = reg_isn_cal[q*LVR_ISN_CAL_W+:LVR_ISN_CAL_W];
      end
    end
  end

  // Sample classification
  wire isn_taken = iadc_ok && isn_sel_pending;
  wire isn_unexpected = iadc_ok && !isn_sel_pending;
  wire isn_enter_sample = isn_taken && !isn_sel_stop;
  wire isn_enter_convert = isn_taken && isn_sel_stop && isn_sel_claimed;

  // Retirement pick: lowest asking phase, in a cycle without a sample
  reg [N-1:0] isn_pick;
  reg [LVR_PH_CH_W-1:0] isn_pick_phase;
  reg [LVR_RAIL_CH_W-1:0] isn_pick_rail;
  reg isn_pick_any;
  integer k;

  always @(*) begin
    isn_pick = {N{1'b0}};
    isn_pick_phase = {LVR_PH_CH_W{1'b0}};
    isn_pick_rail = {LVR_RAIL_CH_W{1'b0}};
    isn_pick_any = 1'b0;
    for (k = N - 1; k >= 0; k = k - 1) begin
      if (isn_ask[k]) begin
        isn_pick = {N{1'b0}};
        isn_pick[k] = 1'b1;
        isn_pick_phase = k[LVR_PH_CH_W-1:0];
        isn_pick_rail = isn_claim_rail[k*LVR_RAIL_CH_W+:LVR_RAIL_CH_W];
        isn_pick_any = 1'b1;
      end
    end
  end

  wire isn_enter_retire = !iadc_ok && isn_pick_any;
  wire [N-1:0] isn_retire_ph = isn_enter_retire ? isn_pick : (isn_enter_convert ? isn_hit : {N{1'b0}});
  wire [N-1:0] isn_sample_ph = isn_enter_sample ? isn_hit : {N{1'b0}};
  wire [N-1:0] isn_taken_ph = isn_taken ? isn_hit : {N{1'b0}};

  // Record into the pipeline
  wire isn_in_valid = isn_enter_sample || isn_enter_convert || isn_enter_retire;
  wire isn_in_retire = isn_enter_convert || isn_enter_retire;
  wire [LVR_PH_CH_W-1:0] isn_in_phase = iadc_ok ? iadc_chan : isn_pick_phase;
  wire [LVR_RAIL_CH_W-1:0] isn_in_rail = isn_enter_retire ? isn_pick_rail :
      isn_enter_convert ? isn_sel_claim_rail : isn_sel_rail;

  reg [LVR_TC_W-1:0] isn_sel_tc;
  reg [LVR_TREF_W-1:0] isn_sel_tref;
  reg [FACT_Q_W-1:0] isn_sel_fq;
  reg [FACT_A_W-1:0] isn_sel_fa;
  integer f;
  wire [R*FACT_Q_W-1:0] isn_factor_q;
  wire [R*FACT_A_W-1:0] isn_factor_a;

  always @(*) begin
    isn_sel_tc   = {LVR_TC_W{1'b0}};
    isn_sel_tref = {LVR_TREF_W{1'b0}};
    isn_sel_fq   = {FACT_Q_W{1'b0}};
    isn_sel_fa   = {FACT_A_W{1'b0}};
    for (f = 0; f < R; f = f + 1) begin
      if (isn_sel_rail == f[LVR_RAIL_CH_W-1:0]) begin
        isn_sel_tc   = reg_cfg_isn[f*LVR_CISN_W+LVR_CISN_TC+:LVR_TC_W];
        isn_sel_tref = reg_cfg_isn[f*LVR_CISN_W+LVR_CISN_TREF+:LVR_TREF_W];
        isn_sel_fq   = isn_factor_q[f*FACT_Q_W+:FACT_Q_W];
        isn_sel_fa   = isn_factor_a[f*FACT_A_W+:FACT_A_W];
      end
    end
  end

  lvr_isn_factor #(
      .NUM_RAILS(R)
  ) u_factor (
      .clk        (clk),
      .rst_n      (rst_n),
      .pwm_period (pwm_period),
      .ff_vin     (ff_vin),
      .ref_dac    (ref_dac),
      .reg_cfg_isn(reg_cfg_isn),
      .factor_q   (isn_factor_q),
      .factor_a   (isn_factor_a)
  );

  lvr_isn_path u_path (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (isn_in_valid),
      .in_retire (isn_in_retire),
      .in_phase  (isn_in_phase),
      .in_rail   (isn_in_rail),
      .in_code   (iadc_data),
      .in_ofs    (isn_sel_cal[LVR_CAL_OFS+:LVR_ISN_OFS_W]),
      .in_gain   (isn_sel_cal[LVR_CAL_GAIN+:LVR_ISN_GAIN_W]),
      .in_temp   (isn_sel_temp),
      .in_temp_ok(isn_sel_temp_ok),
      .in_tc     (isn_sel_tc),
      .in_tref   (isn_sel_tref),
      .in_ton    (isn_sel_ton),
      .in_de     (isn_sel_de),
      .in_fq     (isn_sel_fq),
      .in_fa     (isn_sel_fa),
      .out_valid (isn_valid),
      .out_retire(isn_retire),
      .out_phase (isn_phase),
      .out_rail  (isn_rail),
      .out_mid   (isn_mid),
      .out_avg   (isn_avg),
      .out_ton   (isn_ton),
      .out_duty  (isn_duty),
      .out_de    (isn_de)
  );

  // Strobes, temperatures, claims and sample age per phase
  generate
    for (p = 0; p < N; p = p + 1) begin : g_phase
      wire [LVR_RAIL_CH_W-1:0] isn_rail_p = isn_map[p*LVR_RAIL_CH_W+:LVR_RAIL_CH_W];
      wire [LVR_RAIL_CH_W-1:0] isn_claim_rail_p = isn_claim_rail[p*LVR_RAIL_CH_W+:LVR_RAIL_CH_W];
      wire [AGE_W-1:0] isn_age_p = isn_age[p*AGE_W+:AGE_W];
      reg [LVR_RETIRE_W-1:0] isn_retire_lim;
      reg isn_run_p;
      reg isn_start_p;
      integer j;
      wire [AGE_W-1:0] isn_age_lim;
      wire isn_temp_here = tadc_ok && tadc_chan == p;
      wire isn_temp_range = tadc_data != TEMP_LOW && tadc_data != TEMP_HIGH;

      always @(*) begin
        isn_retire_lim = {LVR_RETIRE_W{1'b0}};
        isn_run_p = 1'b0;
        isn_start_p = 1'b0;
        for (j = 0; j < R; j = j + 1) begin
          if (isn_rail_p == j[LVR_RAIL_CH_W-1:0]) begin
            isn_retire_lim = reg_cfg_isn[j*LVR_CISN_W+LVR_CISN_RETIRE+:LVR_RETIRE_W];
            isn_run_p = prot_run[j];
            isn_start_p = pwm_period_start[j];
          end
        end
      end

      assign isn_age_lim = (isn_retire_lim == {LVR_RETIRE_W{1'b0}}) ? {{(AGE_W - 1) {1'b0}}, 1'b1} :
          {{(AGE_W - LVR_RETIRE_W) {1'b0}}, isn_retire_lim};
      assign isn_stop[p] = !phm_active[p] || prot_phase_fault[p] || !isn_run_p ||
          (isn_claimed[p] && isn_claim_rail_p != isn_rail_p);
      assign isn_expired[p] = isn_age_p > isn_age_lim;
      assign isn_ask[p] = isn_claimed[p] && (isn_stop[p] || isn_expired[p]);
      assign isn_overrun_ph[p] = istrobe[p] && isn_pending[p] && !isn_hit[p];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          isn_pending[p] <= 1'b0;
          isn_ton_latch[p*LVR_TON_W+:LVR_TON_W] <= {LVR_TON_W{1'b0}};
          isn_de_latch[p] <= 1'b0;
          isn_temp[p*LVR_TADC_W+:LVR_TADC_W] <= {LVR_TADC_W{1'b0}};
          isn_temp_ok[p] <= 1'b0;
          isn_claimed[p] <= 1'b0;
          isn_claim_rail[p*LVR_RAIL_CH_W+:LVR_RAIL_CH_W] <= {LVR_RAIL_CH_W{1'b0}};
          isn_age[p*AGE_W+:AGE_W] <= {AGE_W{1'b0}};
        end else begin
          if (istrobe[p]) begin
            isn_pending[p] <= 1'b1;
            isn_ton_latch[p*LVR_TON_W+:LVR_TON_W] <= pwm_strobe_ton[p*LVR_TON_W+:LVR_TON_W];
            isn_de_latch[p] <= pwm_strobe_de[p];
          end else if (isn_taken_ph[p]) begin
            isn_pending[p] <= 1'b0;
          end

          if (isn_temp_here) begin
            isn_temp_ok[p] <= isn_temp_range;
            if (isn_temp_range) begin
              isn_temp[p*LVR_TADC_W+:LVR_TADC_W] <= tadc_data;
            end
          end

          if (isn_sample_ph[p]) begin
            isn_claimed[p] <= 1'b1;
            isn_claim_rail[p*LVR_RAIL_CH_W+:LVR_RAIL_CH_W] <= isn_rail_p;
          end else if (isn_retire_ph[p]) begin
            isn_claimed[p] <= 1'b0;
          end

          // A period skipped below the minimum on-time has no sample but
          // shows that the phase still switches
          if (isn_taken_ph[p] || pwm_ph_skip[p]) begin
            isn_age[p*AGE_W+:AGE_W] <= {AGE_W{1'b0}};
          end else if (isn_start_p && isn_age_p != AGE_MAX) begin
            isn_age[p*AGE_W+:AGE_W] <= isn_age_p + 1'b1;
          end
        end
      end
    end
  endgenerate

  // Events, one cycle after their cause
  reg [R-1:0] isn_overrun_rail;
  integer e;
  integer er;
  integer ev;

  always @(*) begin
    isn_overrun_rail = {R{1'b0}};
    for (e = 0; e < N; e = e + 1) begin
      for (er = 0; er < R; er = er + 1) begin
        if (isn_overrun_ph[e] && isn_map[e*LVR_RAIL_CH_W+:LVR_RAIL_CH_W] == er[LVR_RAIL_CH_W-1:0]) begin
          isn_overrun_rail[er] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      isn_unexp <= {R{1'b0}};
      isn_overrun <= {R{1'b0}};
      isn_temp_err <= {R{1'b0}};
    end else begin
      for (ev = 0; ev < R; ev = ev + 1) begin
        isn_unexp[ev] <= isn_unexpected && isn_sel_rail == ev[LVR_RAIL_CH_W-1:0];
        isn_temp_err[ev] <= isn_enter_sample && !isn_sel_temp_ok && isn_sel_rail == ev[LVR_RAIL_CH_W-1:0];
      end
      isn_overrun <= isn_overrun_rail;
    end
  end

  // Phase values: the only writer, one record per cycle
  reg signed [LVR_I_W-1:0] isn_old;
  reg isn_old_in;
  integer w;
  integer u;

  always @(*) begin
    isn_old = {LVR_I_W{1'b0}};
    isn_old_in = 1'b0;
    for (w = 0; w < N; w = w + 1) begin
      if (isn_phase == w[LVR_PH_CH_W-1:0]) begin
        isn_old = isn_phase_i[w*LVR_I_W+:LVR_I_W];
        isn_old_in = isn_in[w];
      end
    end
  end

  wire signed [DELTA_W-1:0] isn_delta = $signed(
      {isn_avg[LVR_I_W-1], isn_avg}
  ) - $signed(
      {isn_old[LVR_I_W-1], isn_old}
  );
  wire isn_new_in = !isn_retire;

  reg isn_upd_valid;
  reg [LVR_RAIL_CH_W-1:0] isn_upd_rail;
  reg signed [DELTA_W-1:0] isn_upd_delta;
  reg isn_upd_join;
  reg isn_upd_leave;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      isn_phase_i <= {(N * LVR_I_W) {1'b0}};
      isn_in <= {N{1'b0}};
      isn_upd_valid <= 1'b0;
      isn_upd_rail <= {LVR_RAIL_CH_W{1'b0}};
      isn_upd_delta <= {DELTA_W{1'b0}};
      isn_upd_join <= 1'b0;
      isn_upd_leave <= 1'b0;
      isn_total_valid <= {R{1'b0}};
    end else begin
      isn_upd_valid <= isn_valid;
      for (u = 0; u < R; u = u + 1) begin
        isn_total_valid[u] <= isn_valid && isn_rail == u[LVR_RAIL_CH_W-1:0];
      end
      if (isn_valid) begin
        for (u = 0; u < N; u = u + 1) begin
          if (isn_phase == u[LVR_PH_CH_W-1:0]) begin
            isn_phase_i[u*LVR_I_W+:LVR_I_W] <= isn_avg;
            isn_in[u] <= isn_new_in;
          end
        end
        isn_upd_rail  <= isn_rail;
        isn_upd_delta <= isn_delta;
        isn_upd_join  <= isn_new_in && !isn_old_in;
        isn_upd_leave <= !isn_new_in && isn_old_in;
      end
    end
  end

  // Totals and counts
  genvar r;
  generate
    for (r = 0; r < R; r = r + 1) begin : g_total
      wire isn_here = isn_upd_valid && isn_upd_rail == r;
      wire [LVR_ITOT_W-1:0] isn_total_r = isn_total[r*LVR_ITOT_W+:LVR_ITOT_W];
      wire [LVR_ICNT_W-1:0] isn_count_r = isn_count[r*LVR_ICNT_W+:LVR_ICNT_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          isn_total[r*LVR_ITOT_W+:LVR_ITOT_W] <= {LVR_ITOT_W{1'b0}};
          isn_count[r*LVR_ICNT_W+:LVR_ICNT_W] <= {LVR_ICNT_W{1'b0}};
        end else if (isn_here) begin
          isn_total[r*LVR_ITOT_W+:LVR_ITOT_W] <= isn_total_r +
              {{(LVR_ITOT_W - DELTA_W) {isn_upd_delta[DELTA_W-1]}}, isn_upd_delta};
          if (isn_upd_join) begin
            isn_count[r*LVR_ICNT_W+:LVR_ICNT_W] <= isn_count_r + 1'b1;
          end else if (isn_upd_leave) begin
            isn_count[r*LVR_ICNT_W+:LVR_ICNT_W] <= isn_count_r - 1'b1;
          end
        end
      end
    end
  endgenerate

  // Estimate and cap
  lvr_isn_est #(
      .NUM_RAILS (R),
      .NUM_PHASES(N)
  ) u_est (
      .clk             (clk),
      .rst_n           (rst_n),
      .pwm_level       (pwm_level),
      .pwm_drive       (pwm_drive),
      .istrobe         (istrobe),
      .phm_active      (phm_active),
      .prot_phase_fault(prot_phase_fault),
      .prot_run        (prot_run),
      .reg_phase_map   (reg_phase_map),
      .reg_ph_ind      (reg_ph_ind),
      .reg_cfg_isn     (reg_cfg_isn),
      .ff_vin          (ff_vin),
      .ref_dac         (ref_dac),
      .take_valid      (isn_enter_sample),
      .take_phase      (iadc_chan),
      .isn_valid       (isn_valid),
      .isn_retire      (isn_retire),
      .isn_phase       (isn_phase),
      .isn_mid         (isn_mid),
      .isn_est         (isn_est),
      .isn_est_total   (isn_est_total)
  );

  lvr_isn_cap #(
      .NUM_RAILS (R),
      .NUM_PHASES(N)
  ) u_cap (
      .clk          (clk),
      .rst_n        (rst_n),
      .ref_dac      (ref_dac),
      .reg_cfg_prot (reg_cfg_prot),
      .reg_phase_map(reg_phase_map),
      .reg_ph_ind   (reg_ph_ind),
      .isn_est      (isn_est),
      .pwm_level    (pwm_level),
      .ff_vin       (ff_vin),
      .isn_cap      (isn_cap)
  );

endmodule

`default_nettype wire
