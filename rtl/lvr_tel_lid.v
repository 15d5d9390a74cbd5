`default_nettype none

// Loop identification of one selected rail. An NCO steps once per error
// sample of the rail; each sample loads the injection computed for it into
// tel_inj and asks lvr_tel's datapath for the four correlator terms and the
// next sample's injection. Settle periods, the measured periods and every
// abort are counted here, and the correlator sums are kept here.
module lvr_tel_lid #(
    parameter integer NUM_RAILS = 1
) (
    clk,
    rst_n,
    efe_valid,
    efe_rail,
    efe_err,
    prot_run,
    prot_fault_status,
    comp_swap_taken,
    nlt_hold,
    wr_cfg,
    wr_freq,
    wr_amp,
    wr_data,
    cmd_start,
    cmd_abort,
    acc_sel,
    acc_sum,
    acc_base,
    lid_job,
    lid_job_inj,
    lid_job_corr,
    lid_c,
    lid_e,
    lid_k,
    lid_k_next,
    lid_amp,
    lid_cfg,
    lid_freq,
    lid_state,
    lid_rail,
    lid_corr,
    lid_cause,
    lid_count,
    lid_sums,
    lid_done,
    lid_abort,
    tel_inj
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lvr_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer R = NUM_RAILS;
  localparam integer RAIL_W = 1;
  localparam integer RMAX = 2;
  localparam integer DW = LVR_APB_DW;
  localparam integer ACC_W = LVR_ACC_W;
  localparam integer ERR_W = LVR_ERR_W;
  localparam integer PH_W = 24;
  localparam integer K_W = 10;
  localparam integer PER_W = 8;
  localparam integer WRAP_W = PER_W + 1;
  localparam integer AMP_W = 16;
  localparam integer CFG_W = 17;
  localparam integer RUN_W = 22;
  localparam integer ARM_W = 3;
  localparam integer GUARD_W = 3;
  localparam integer CAUSE_W = 3;
  localparam [CFG_W-1:0] CFG_RESET = 17'h00204;
  localparam [PH_W-1:0] FREQ_RESET = 24'h010000;
  localparam [AMP_W-1:0] AMP_RESET = 16'h00A0;
  localparam [GUARD_W-1:0] GUARD_SAMPLE = 3'd5;

  // States
  localparam [1:0] S_IDLE = 2'd0;
  localparam [1:0] S_ARM = 2'd1;
  localparam [1:0] S_RUN = 2'd2;
  localparam [1:0] S_STOP = 2'd3;

  // Abort causes
  localparam [CAUSE_W-1:0] C_FAULT = 3'd1;
  localparam [CAUSE_W-1:0] C_STOP = 3'd2;
  localparam [CAUSE_W-1:0] C_SWAP = 3'd3;
  localparam [CAUSE_W-1:0] C_NLT = 3'd4;
  localparam [CAUSE_W-1:0] C_SOFTWARE = 3'd5;
  localparam [CAUSE_W-1:0] C_LENGTH = 3'd6;
  localparam [CAUSE_W-1:0] C_OVERRUN = 3'd7;

  // Datapath targets, one-hot in acc_sel: injection, then the four sums
  localparam integer A_INJ = 0;
  localparam integer NSUM = 4;

  input wire clk;
  input wire rst_n;
  input wire efe_valid;
  input wire [LVR_RAIL_CH_W-1:0] efe_rail;
  input wire [ERR_W-1:0] efe_err;
  input wire [R-1:0] prot_run;
  input wire [R*LVR_NCLASS-1:0] prot_fault_status;
  input wire [R-1:0] comp_swap_taken;
  input wire [R-1:0] nlt_hold;
  input wire wr_cfg;
  input wire wr_freq;
  input wire wr_amp;
  input wire [DW-1:0] wr_data;
  input wire cmd_start;
  input wire cmd_abort;
  input wire [NSUM:0] acc_sel;
  input wire [ACC_W-1:0] acc_sum;
  output reg [ACC_W-1:0] acc_base;
  output reg lid_job;
  output reg lid_job_inj;
  output reg lid_job_corr;
  output reg [ERR_W-1:0] lid_c;
  output reg [ERR_W-1:0] lid_e;
  output reg [K_W-1:0] lid_k;
  output reg [K_W-1:0] lid_k_next;
  output reg [AMP_W-1:0] lid_amp;
  output reg [CFG_W-1:0] lid_cfg;
  output reg [PH_W-1:0] lid_freq;
  output reg [1:0] lid_state;
  output reg [RAIL_W-1:0] lid_rail;
  output wire lid_corr;
  output reg [CAUSE_W-1:0] lid_cause;
  output reg [RUN_W-1:0] lid_count;
  output wire [NSUM*ACC_W-1:0] lid_sums;
  output reg lid_done;
  output reg lid_abort;
  output reg [R*ERR_W-1:0] tel_inj;

  // Configuration
  wire [PER_W-1:0] lid_periods = lid_cfg[PER_W-1:0];
  wire [PER_W-1:0] lid_settle = lid_cfg[2*PER_W-1:PER_W];
  wire [WRAP_W-1:0] lid_end = {1'b0, lid_settle} +
      ((lid_periods == {PER_W{1'b0}}) ? {{(WRAP_W - 1) {1'b0}}, 1'b1} : {1'b0, lid_periods});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lid_cfg  <= CFG_RESET;
      lid_freq <= FREQ_RESET;
      lid_amp  <= AMP_RESET;
    end else begin
      if (wr_cfg) lid_cfg <= wr_data[CFG_W-1:0];
      if (wr_freq) lid_freq <= wr_data[PH_W-1:0];
      if (wr_amp) lid_amp <= wr_data[AMP_W-1:0];
    end
  end

  wire unused_ok = &{1'b0, wr_data[DW-1:PH_W]};

  // Measured rail's view of the inputs
  // A rail that the build does not have never runs, so a start on it aborts
  wire [RMAX-1:0] run_all;
  wire [RMAX*LVR_NCLASS-1:0] fault_all;
  wire [RMAX-1:0] swap_all;
  wire [RMAX-1:0] nlt_all;

  generate
    if (R < RMAX) begin : g_pad
      assign run_all   = {{(RMAX - R) {1'b0}}, prot_run};
      assign fault_all = {{((RMAX - R) * LVR_NCLASS) {1'b0}}, prot_fault_status};
      assign swap_all  = {{(RMAX - R) {1'b0}}, comp_swap_taken};
      assign nlt_all   = {{(RMAX - R) {1'b0}}, nlt_hold};
    end else begin : g_full
      assign run_all   = prot_run;
      assign fault_all = prot_fault_status;
      assign swap_all  = comp_swap_taken;
      assign nlt_all   = nlt_hold;
    end
  endgenerate
  wire [RAIL_W-1:0] cfg_rail = lid_cfg[CFG_W-1];
  wire [LVR_RAIL_CH_W-1:0] lid_rail_ch = {{(LVR_RAIL_CH_W - RAIL_W) {1'b0}}, lid_rail};
  wire lid_sample = efe_valid && (efe_rail == lid_rail_ch);
  wire lid_fault = |fault_all[lid_rail*LVR_NCLASS+:LVR_NCLASS];
  wire lid_stop = !run_all[lid_rail];
  wire lid_swap = swap_all[lid_rail];
  wire lid_nlt = nlt_all[lid_rail];

  // NCO and counts
  reg [PH_W-1:0] lid_ph;
  reg [WRAP_W-1:0] lid_wraps;
  reg [RUN_W-1:0] lid_run_cnt;
  reg [ARM_W-1:0] lid_arm_cnt;
  reg [GUARD_W-1:0] lid_guard;
  reg [ERR_W-1:0] lid_inj_next;
  wire [PH_W:0] lid_ph_step = {1'b0, lid_ph} + {1'b0, lid_freq};
  wire [WRAP_W-1:0] lid_wraps_next = lid_wraps + {{(WRAP_W - 1) {1'b0}}, lid_ph_step[PH_W]};
  wire lid_armed = (lid_state == S_ARM) && (&lid_arm_cnt);
  wire lid_go = lid_sample && ((lid_state == S_RUN) || lid_armed);
  wire lid_active = (lid_state == S_ARM) || (lid_state == S_RUN);

  assign lid_corr = (lid_state == S_RUN) && (lid_wraps >= {1'b0, lid_settle});

  // Compensator input of the sample, as lvr_comp forms it
  wire signed [ERR_W:0] lid_c_raw = $signed(
      {efe_err[ERR_W-1], efe_err}
  ) + $signed(
      {lid_inj_next[ERR_W-1], lid_inj_next}
  );
  wire [ERR_W-1:0] lid_c_sat = (lid_c_raw[ERR_W] != lid_c_raw[ERR_W-1]) ?
      {lid_c_raw[ERR_W], {(ERR_W - 1) {~lid_c_raw[ERR_W]}}} : lid_c_raw[ERR_W-1:0];

  // Abort conditions, first in priority order gives the cause
  wire lid_length = lid_go && (lid_state == S_RUN) && (&lid_run_cnt);
  wire lid_overrun = lid_go && (lid_state == S_RUN) && (lid_guard != {GUARD_W{1'b0}});
  reg [CAUSE_W-1:0] lid_why;

  always @(*) begin
    if (lid_fault) lid_why = C_FAULT;
    else if (lid_stop) lid_why = C_STOP;
    else if (lid_swap) lid_why = C_SWAP;
    else if (lid_nlt) lid_why = C_NLT;
    else if (cmd_abort) lid_why = C_SOFTWARE;
    else if (lid_length) lid_why = C_LENGTH;
    else if (lid_overrun) lid_why = C_OVERRUN;
    else lid_why = {CAUSE_W{1'b0}};
  end

  wire lid_kill = lid_active && (lid_why != {CAUSE_W{1'b0}});
  wire lid_finish = lid_go && !lid_kill && (lid_wraps == lid_end);
  wire lid_step = lid_go && !lid_kill && !lid_finish;
  wire lid_first = lid_step && (lid_state == S_ARM);
  wire lid_keep = lid_wraps >= {1'b0, lid_settle};
  wire lid_last_next = lid_wraps_next == lid_end;

  // Sequencer state and NCO
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lid_state <= S_IDLE;
      lid_rail <= {RAIL_W{1'b0}};
      lid_ph <= {PH_W{1'b0}};
      lid_wraps <= {WRAP_W{1'b0}};
      lid_run_cnt <= {RUN_W{1'b0}};
      lid_arm_cnt <= {ARM_W{1'b0}};
      lid_guard <= {GUARD_W{1'b0}};
      lid_cause <= {CAUSE_W{1'b0}};
      lid_done <= 1'b0;
      lid_abort <= 1'b0;
    end else begin
      lid_done  <= 1'b0;
      lid_abort <= 1'b0;
      if (lid_guard != {GUARD_W{1'b0}}) lid_guard <= lid_guard - 1'b1;
      if (!(&lid_arm_cnt)) lid_arm_cnt <= lid_arm_cnt + 1'b1;

      if (lid_kill) begin
        lid_abort <= 1'b1;
        lid_cause <= lid_why;
        lid_state <= ((lid_state == S_ARM) || lid_sample) ? S_IDLE : S_STOP;
      end else begin
        case (lid_state)
          S_IDLE: begin
            if (cmd_start) begin
              lid_state <= S_ARM;
              lid_rail <= cfg_rail;
              lid_ph <= {PH_W{1'b0}};
              lid_wraps <= {WRAP_W{1'b0}};
              lid_arm_cnt <= {ARM_W{1'b0}};
            end
          end
          S_STOP: begin
            if (lid_sample) lid_state <= S_IDLE;
          end
          default: begin
            if (lid_finish) begin
              lid_state <= S_IDLE;
              lid_done  <= 1'b1;
            end else if (lid_step) begin
              lid_state <= S_RUN;
              lid_ph <= lid_ph_step[PH_W-1:0];
              lid_wraps <= lid_wraps_next;
              lid_run_cnt <= lid_first ? {{(RUN_W - 1) {1'b0}}, 1'b1} : lid_run_cnt + 1'b1;
              lid_guard <= GUARD_SAMPLE;
            end
          end
        endcase
      end
    end
  end

  // Datapath requests: the start computes inj(0), each sample the terms and
  // the next injection
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lid_job <= 1'b0;
      lid_job_inj <= 1'b0;
      lid_job_corr <= 1'b0;
      lid_c <= {ERR_W{1'b0}};
      lid_e <= {ERR_W{1'b0}};
      lid_k <= {K_W{1'b0}};
      lid_k_next <= {K_W{1'b0}};
    end else begin
      lid_job <= 1'b0;
      lid_job_inj <= 1'b0;
      lid_job_corr <= 1'b0;
      if ((lid_state == S_IDLE) && cmd_start) begin
        lid_job <= 1'b1;
        lid_job_inj <= 1'b1;
        lid_k_next <= {K_W{1'b0}};
      end else if (lid_step) begin
        lid_job <= 1'b1;
        lid_job_inj <= !lid_last_next;
        lid_job_corr <= lid_keep;
        lid_c <= lid_c_sat;
        lid_e <= efe_err;
        lid_k <= lid_ph[PH_W-1-:K_W];
        lid_k_next <= lid_ph_step[PH_W-1-:K_W];
      end
    end
  end

  // Injection: the value for the next sample waits in lid_inj_next and is
  // loaded into tel_inj only at the rail's samples
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lid_inj_next <= {ERR_W{1'b0}};
    end else if (lid_kill || lid_finish || (lid_step && lid_last_next)) begin
      lid_inj_next <= {ERR_W{1'b0}};
    end else if (acc_sel[A_INJ] && lid_active) begin
      lid_inj_next <= acc_sum[ERR_W-1:0];
    end
  end

  genvar r;
  generate
    for (r = 0; r < R; r = r + 1) begin : g_inj
      wire rail_sample = efe_valid && (efe_rail == r) && (lid_rail == r);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tel_inj[r*ERR_W+:ERR_W] <= {ERR_W{1'b0}};
        end else if (rail_sample) begin
          if (lid_kill || (lid_state == S_STOP) || lid_finish || !lid_go) begin
            tel_inj[r*ERR_W+:ERR_W] <= {ERR_W{1'b0}};
          end else begin
            tel_inj[r*ERR_W+:ERR_W] <= lid_inj_next;
          end
        end
      end
    end
  endgenerate

  // Correlator sums CS, CC, ES, EC and the count, cleared at sample 0
  reg [NSUM*ACC_W-1:0] lid_sum;
  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lid_sum   <= {NSUM * ACC_W{1'b0}};
      lid_count <= {RUN_W{1'b0}};
    end else if (lid_first) begin
      lid_sum   <= {NSUM * ACC_W{1'b0}};
      lid_count <= lid_keep ? {{(RUN_W - 1) {1'b0}}, 1'b1} : {RUN_W{1'b0}};
    end else begin
      for (i = 0; i < NSUM; i = i + 1) begin
        if (acc_sel[i+1]) lid_sum[i*ACC_W+:ACC_W] <= acc_sum;
      end
      if (lid_step && lid_keep) lid_count <= lid_count + 1'b1;
    end
  end

  always @(*) begin
    acc_base = {ACC_W{1'b0}};
    for (i = 0; i < NSUM; i = i + 1) begin
      if (acc_sel[i+1]) acc_base = acc_base | lid_sum[i*ACC_W+:ACC_W];
    end
  end

  assign lid_sums = lid_sum;

endmodule

`default_nettype wire
