`default_nettype none

// Two-pole, two-zero compensator for every rail on one shared 18x18 MAC.
// A calibrated sample waits until the MAC has five free issue cycles, and
// that cycle is the rail's sample boundary. There we add the injection,
// capture the error, the flags and the effective set of the bank in use (the
// other bank when a prepared swap is taken), and the five passes of the
// sample read nothing else. The output record leaves 11 cycles after the
// boundary.
module lvr_comp #(
    parameter integer NUM_RAILS  = 1,
    parameter integer NUM_PHASES = 6
) (
    clk,
    rst_n,
    efe_valid,
    efe_rail,
    efe_err,
    reg_bank,
    reg_bank_gs,
    reg_active_bank,
    reg_swap_pending,
    reg_commit_armed,
    phm_count,
    nlt_hold,
    nlt_fill,
    nlt_fill_u,
    dcm_light,
    dcm_u,
    dcm_load_u,
    dcm_drop_u,
    pwm_capped,
    ff_ceiling,
    prot_run,
    ref_prebias,
    ref_dac,
    ref_de,
    ref_down,
    ref_ramp_end,
    reg_cfg_pwm,
    tel_inj,
    comp_boundary,
    comp_swap_ready,
    comp_swap_taken,
    comp_valid,
    comp_rail,
    comp_u,
    comp_commit,
    comp_swap,
    comp_run,
    comp_start,
    comp_fill,
    comp_preset,
    comp_clamp_hi,
    comp_clamp_lo,
    comp_dcm,
    comp_overrun,
    comp_dsat
);

  // The shared include files define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "lvr_params.vh"
  `include "lvr_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer RAIL_W = LVR_RAIL_CH_W;
  localparam integer NUM_BANKS = 2;
  localparam integer GAINS = 3;
  localparam integer SET_W = GAINS * LVR_COEF_W;
  localparam integer GS_RAIL_W = NUM_BANKS * NUM_PHASES * LVR_GS_W;
  localparam integer PIPE_LEN = 10;
  localparam integer DIFF_W = LVR_ERR_W + 1;
  localparam [LVR_COEF_W-1:0] DLT_MAX = {1'b0, {(LVR_COEF_W - 1) {1'b1}}};
  localparam [LVR_COEF_W-1:0] DLT_MIN = {1'b1, {(LVR_COEF_W - 1) {1'b0}}};

  // Scaled gains of one bank, from bit 0 up
  localparam integer G_KP = 0;
  localparam integer G_KI = LVR_COEF_W;
  localparam integer G_KD = 2 * LVR_COEF_W;

  // Window pipeline taps
  localparam integer P_DLO = 0;
  localparam integer P_DHI = 1;
  localparam integer P_KD = 2;
  localparam integer P_KI = 3;
  localparam integer P_KP = 4;
  localparam integer T_INT = 6;
  localparam integer T_OUT = 9;

  // Preset d * 16777 and slew feed-forward (d - d_prev) * 16777, both
  // built as x * (2^14 + 2^8 + 2^7 + 2^3 + 1) on a signed DAC step
  localparam integer STEP_W = LVR_DAC_W + 1;
  localparam integer PRESET_SCALE_W = 15;
  localparam integer PRESET_W = STEP_W + PRESET_SCALE_W;
  localparam integer PRESET_SH_A = 14;
  localparam integer PRESET_SH_B = 8;
  localparam integer PRESET_SH_C = 7;
  localparam integer PRESET_SH_D = 3;
  localparam integer PRESET_PAD_W = LVR_ACC_W - PRESET_W;
  localparam integer FILL_PAD_W = LVR_ACC_W - LVR_U_W - LVR_ACC_FRAC;
  localparam [LVR_ERR_W-1:0] ERR_MAX = {1'b0, {(LVR_ERR_W - 1) {1'b1}}};
  localparam [LVR_ERR_W-1:0] ERR_MIN = {1'b1, {(LVR_ERR_W - 1) {1'b0}}};

  input wire clk;
  input wire rst_n;
  input wire efe_valid;
  input wire [RAIL_W-1:0] efe_rail;
  input wire [LVR_ERR_W-1:0] efe_err;
  input wire [NUM_BANKS*NUM_RAILS*LVR_BANK_W-1:0] reg_bank;
  input wire [NUM_RAILS*GS_RAIL_W-1:0] reg_bank_gs;
  input wire [NUM_RAILS-1:0] reg_active_bank;
  input wire [NUM_RAILS-1:0] reg_swap_pending;
  input wire [NUM_RAILS-1:0] reg_commit_armed;
  input wire [NUM_RAILS*LVR_CNT_W-1:0] phm_count;
  input wire [NUM_RAILS-1:0] nlt_hold;
  input wire [NUM_RAILS-1:0] nlt_fill;
  input wire [NUM_RAILS*LVR_U_W-1:0] nlt_fill_u;
  input wire [NUM_RAILS-1:0] dcm_light;
  input wire [NUM_RAILS*LVR_U_W-1:0] dcm_u;
  input wire [NUM_RAILS*LVR_U_W-1:0] dcm_load_u;
  input wire [NUM_RAILS*LVR_U_W-1:0] dcm_drop_u;
  input wire [NUM_RAILS-1:0] pwm_capped;
  input wire [NUM_RAILS*LVR_U_W-1:0] ff_ceiling;
  input wire [NUM_RAILS-1:0] prot_run;
  input wire [NUM_RAILS-1:0] ref_prebias;
  input wire [NUM_RAILS*LVR_DAC_W-1:0] ref_dac;
  input wire [NUM_RAILS-1:0] ref_de;
  input wire [NUM_RAILS-1:0] ref_down;
  input wire [NUM_RAILS-1:0] ref_ramp_end;
  input wire [NUM_RAILS*LVR_CPWM_W-1:0] reg_cfg_pwm;
  input wire [NUM_RAILS*LVR_INJ_W-1:0] tel_inj;
  output wire [NUM_RAILS-1:0] comp_boundary;
  output wire [NUM_RAILS-1:0] comp_swap_ready;
  output wire [NUM_RAILS-1:0] comp_swap_taken;
  output wire comp_valid;
  output wire [RAIL_W-1:0] comp_rail;
  output wire [LVR_U_W-1:0] comp_u;
  output wire comp_commit;
  output wire comp_swap;
  output wire comp_run;
  output wire comp_start;
  output wire comp_fill;
  output wire [LVR_U_W-1:0] comp_preset;
  output wire [NUM_RAILS-1:0] comp_clamp_hi;
  output wire [NUM_RAILS-1:0] comp_clamp_lo;
  output wire [NUM_RAILS-1:0] comp_dcm;
  output wire [NUM_RAILS-1:0] comp_overrun;
  output reg [NUM_RAILS-1:0] comp_dsat;

  wire        [                NUM_RAILS-1:0] comp_running;
  wire        [                NUM_RAILS-1:0] sched_go;
  wire        [                NUM_RAILS-1:0] sched_go_nxt;
  reg         [                NUM_RAILS-1:0] swap_taken_q;
  wire        [                NUM_RAILS-1:0] scl_swap_ready_nxt;
  wire        [                   RAIL_W-1:0] sched_rail;
  wire        [                LVR_ERR_W-1:0] sched_err;
  wire                                        sched_run;
  wire        [NUM_RAILS*NUM_BANKS*SET_W-1:0] scl_gain;
  wire        [                NUM_RAILS-1:0] scl_swap_ready;
  wire        [      NUM_RAILS*LVR_ERR_W-1:0] acc_eprev;
  wire        [                NUM_RAILS-1:0] acc_first;
  wire        [      NUM_RAILS*LVR_DST_W-1:0] acc_dstate;

  // Boundary selection
  reg         [               LVR_COEF_W-1:0] bnd_pole_raw;
  reg         [               LVR_ILIM_W-1:0] bnd_int_max;
  reg         [               LVR_ILIM_W-1:0] bnd_int_min;
  reg         [                  LVR_U_W-1:0] bnd_u_max;
  reg         [                  LVR_U_W-1:0] bnd_u_min;
  reg         [                    SET_W-1:0] bnd_gain;
  reg                                         bnd_commit;
  reg                                         bnd_hold;
  reg         [                  LVR_U_W-1:0] bnd_ceiling;
  reg         [                LVR_ERR_W-1:0] bnd_eprev;
  reg                                         bnd_first;
  reg                                         bnd_swap;
  wire signed [                   DIFF_W-1:0] bnd_diff;
  wire                                        bnd_diff_ovf;
  reg signed  [               LVR_COEF_W-1:0] bnd_dlt;
  wire                                        bnd_dsat;
  wire        [               LVR_COEF_W-1:0] bnd_pole;
  wire signed [               LVR_COEF_W-1:0] bnd_ki;
  wire signed [                LVR_ERR_W-1:0] bnd_err;
  wire                                        bnd_ki_zero;
  wire                                        bnd_err_zero;
  reg         [                LVR_DAC_W-1:0] bnd_dac;
  reg         [                LVR_DAC_W-1:0] bnd_dac_last;
  reg                                         bnd_de_req;
  reg                                         bnd_de_last;
  reg                                         bnd_dcm;
  reg                                         bnd_dcm_last;
  reg         [                  LVR_U_W-1:0] bnd_dcm_u;
  reg                                         bnd_capped;
  wire                                        bnd_preset;
  wire                                        bnd_switch;
  reg signed  [                   STEP_W-1:0] bnd_step;
  wire signed [                   STEP_W-1:0] bnd_dac_diff;
  wire        [                NUM_RAILS-1:0] rail_de_req;
  wire        [                NUM_RAILS-1:0] rail_dcm_req;
  reg         [                NUM_RAILS-1:0] rail_de_last;
  reg         [                NUM_RAILS-1:0] rail_dcm_last;
  reg         [      NUM_RAILS*LVR_DAC_W-1:0] rail_dac_last;
  reg         [                NUM_RAILS-1:0] rail_fill;
  reg         [        NUM_RAILS*LVR_U_W-1:0] rail_fill_u;
  reg         [                NUM_RAILS-1:0] rail_ramp;
  reg                                         bnd_ramp_pend;
  reg         [                  LVR_U_W-1:0] bnd_load_u;
  reg         [                  LVR_U_W-1:0] bnd_drop_u;
  wire                                        bnd_ramp;
  reg                                         bnd_fill_pend;
  reg         [                  LVR_U_W-1:0] bnd_fill_u;
  wire                                        bnd_fill;

  // Injected error
  reg signed  [                LVR_INJ_W-1:0] bnd_inj;
  wire signed [                   DIFF_W-1:0] bnd_inj_sum;
  wire                                        bnd_inj_ovf;
  wire        [                LVR_ERR_W-1:0] bnd_err_c;

  // Window context, held from boundary + 1 to boundary + 5
  reg         [                   RAIL_W-1:0] ctx_rail;
  reg                                         ctx_run;
  reg                                         ctx_first;
  reg                                         ctx_commit;
  reg                                         ctx_swap;
  reg                                         ctx_hold;
  reg                                         ctx_q_pos;
  reg                                         ctx_q_neg;
  reg signed  [                LVR_ERR_W-1:0] ctx_err;
  reg signed  [               LVR_COEF_W-1:0] ctx_dlt;
  reg signed  [               LVR_COEF_W-1:0] ctx_kp;
  reg signed  [               LVR_COEF_W-1:0] ctx_ki;
  reg signed  [               LVR_COEF_W-1:0] ctx_kd;
  reg         [               LVR_COEF_W-1:0] ctx_pole;
  reg signed  [               LVR_ILIM_W-1:0] ctx_int_max;
  reg signed  [               LVR_ILIM_W-1:0] ctx_int_min;
  reg         [                  LVR_U_W-1:0] ctx_u_max;
  reg         [                  LVR_U_W-1:0] ctx_u_min;
  reg         [                  LVR_U_W-1:0] ctx_ceiling;
  wire        [                  LVR_U_W-1:0] ctx_u_hi;
  reg         [                 PIPE_LEN-1:0] win_pipe;
  reg                                         ctx_preset;
  reg                                         ctx_switch;
  reg                                         ctx_dcm;
  reg         [                  LVR_U_W-1:0] ctx_dcm_u;
  reg         [                  LVR_U_W-1:0] ctx_drop_u;
  reg                                         ctx_capped;
  reg signed  [                   STEP_W-1:0] ctx_step;
  reg                                         ctx_fill;
  reg         [                  LVR_U_W-1:0] ctx_fill_u;

  // Preset or feed-forward shift-add, valid from boundary + 4 to the last pass
  wire signed [                 PRESET_W-1:0] pre_step;
  reg signed  [                 PRESET_W-1:0] pre_hi_s2;
  reg signed  [                 PRESET_W-1:0] pre_lo_s2;
  reg signed  [                 PRESET_W-1:0] pre_hi_s3;
  reg signed  [                 PRESET_W-1:0] pre_lo_s3;
  reg signed  [                 PRESET_W-1:0] pre_value_s4;
  reg         [                LVR_ACC_W-1:0] pre_ccm_s5;
  wire        [                LVR_ACC_W-1:0] pre_value;
  wire        [                LVR_ACC_W-1:0] pre_start;

  // MAC issue
  reg         [                LVR_DST_W-1:0] mac_dstate;
  reg signed  [               LVR_COEF_W-1:0] mac_coef;
  reg signed  [               LVR_COEF_W-1:0] mac_data;
  wire signed [               LVR_PROD_W-1:0] mac_prod;

  genvar g;

  assign comp_running = prot_run & ~ref_prebias;

  // Sample slots and windows
  lvr_comp_sched #(
      .NUM_RAILS(NUM_RAILS)
  ) u_sched (
      .clk          (clk),
      .rst_n        (rst_n),
      .efe_valid    (efe_valid),
      .efe_rail     (efe_rail),
      .efe_err      (efe_err),
      .sched_running(comp_running),
      .sched_go     (sched_go),
      .sched_go_nxt (sched_go_nxt),
      .sched_rail   (sched_rail),
      .sched_err    (sched_err),
      .sched_run    (sched_run),
      .sched_overrun(comp_overrun)
  );

  // Gain scheduling per rail
  generate
    for (g = 0; g < NUM_RAILS; g = g + 1) begin : g_scale
      wire [NUM_BANKS*SET_W-1:0] scale_raw;
      localparam integer BANK0 = 2 * g * LVR_BANK_W;
      localparam integer BANK1 = (2 * g + 1) * LVR_BANK_W;

      assign scale_raw = {
        reg_bank[BANK1+LVR_BANK_KD+:LVR_COEF_W],
        reg_bank[BANK1+LVR_BANK_KI+:LVR_COEF_W],
        reg_bank[BANK1+LVR_BANK_KP+:LVR_COEF_W],
        reg_bank[BANK0+LVR_BANK_KD+:LVR_COEF_W],
        reg_bank[BANK0+LVR_BANK_KI+:LVR_COEF_W],
        reg_bank[BANK0+LVR_BANK_KP+:LVR_COEF_W]
      };

      lvr_comp_scale #(
          .NUM_PHASES(NUM_PHASES)
      ) u_scale (
          .clk               (clk),
          .rst_n             (rst_n),
          .scl_gain_raw      (scale_raw),
          .scl_gs            (reg_bank_gs[g*GS_RAIL_W+:GS_RAIL_W]),
          .scl_count         (phm_count[g*LVR_CNT_W+:LVR_CNT_W]),
          .scl_swap_pending  (reg_swap_pending[g]),
          .scl_swap_taken    (comp_swap_taken[g]),
          .scl_gain          (scl_gain[g*NUM_BANKS*SET_W+:NUM_BANKS*SET_W]),
          .scl_swap_ready    (scl_swap_ready[g]),
          .scl_swap_ready_nxt(scl_swap_ready_nxt[g])
      );
    end
  endgenerate

  // Applied conduction mode of each rail's last run sample
  assign comp_dcm = rail_dcm_last;

  assign comp_boundary = sched_go;
  assign comp_swap_ready = scl_swap_ready;

  // The swap-taken pulse leaves from a flop loaded with the next boundary
  // and ready state, so it still rises in the boundary cycle that takes the
  // swap.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) swap_taken_q <= {NUM_RAILS{1'b0}};
    else swap_taken_q <= sched_go_nxt & scl_swap_ready_nxt;
  end

  assign comp_swap_taken = swap_taken_q;

  // Bank and rail inputs of the boundary rail. A prepared swap is taken
  // here, so the sample uses the other bank's set from its first pass.
  always @(*) begin : p_bound
    integer r;
    integer b;
    bnd_pole_raw = {LVR_COEF_W{1'b0}};
    bnd_int_max = {LVR_ILIM_W{1'b0}};
    bnd_int_min = {LVR_ILIM_W{1'b0}};
    bnd_u_max = {LVR_U_W{1'b0}};
    bnd_u_min = {LVR_U_W{1'b0}};
    bnd_gain = {SET_W{1'b0}};
    bnd_commit = 1'b0;
    bnd_hold = 1'b0;
    bnd_ceiling = {LVR_U_W{1'b0}};
    bnd_eprev = {LVR_ERR_W{1'b0}};
    bnd_first = 1'b0;
    bnd_dac = {LVR_DAC_W{1'b0}};
    bnd_dac_last = {LVR_DAC_W{1'b0}};
    bnd_inj = {LVR_INJ_W{1'b0}};
    bnd_de_req = 1'b0;
    bnd_de_last = 1'b0;
    bnd_dcm = 1'b0;
    bnd_dcm_last = 1'b0;
    bnd_dcm_u = {LVR_U_W{1'b0}};
    bnd_capped = 1'b0;
    bnd_ramp_pend = 1'b0;
    bnd_load_u = {LVR_U_W{1'b0}};
    bnd_drop_u = {LVR_U_W{1'b0}};
    bnd_fill_pend = 1'b0;
    bnd_fill_u = {LVR_U_W{1'b0}};
    bnd_swap = |comp_swap_taken;
    for (r = 0; r < NUM_RAILS; r = r + 1) begin
      for (b = 0; b < NUM_BANKS; b = b + 1) begin
        if (sched_go[r] && ((reg_active_bank[r] ^ scl_swap_ready[r]) == b[0])) begin
          bnd_pole_raw = bnd_pole_raw | reg_bank[(NUM_BANKS*r+b)*LVR_BANK_W+LVR_BANK_POLE+:LVR_COEF_W];
          bnd_int_max = bnd_int_max | reg_bank[(NUM_BANKS*r+b)*LVR_BANK_W+LVR_BANK_INT_MAX+:LVR_ILIM_W];
          bnd_int_min = bnd_int_min | reg_bank[(NUM_BANKS*r+b)*LVR_BANK_W+LVR_BANK_INT_MIN+:LVR_ILIM_W];
          bnd_u_max = bnd_u_max | reg_bank[(NUM_BANKS*r+b)*LVR_BANK_W+LVR_BANK_U_MAX+:LVR_U_W];
          bnd_u_min = bnd_u_min | reg_bank[(NUM_BANKS*r+b)*LVR_BANK_W+LVR_BANK_U_MIN+:LVR_U_W];
          if (rail_dcm_req[r]) begin
            bnd_gain = bnd_gain | {
              reg_bank[(NUM_BANKS*r+b)*LVR_BANK_W+LVR_BANK_KD_DCM+:LVR_COEF_W],
              reg_bank[(NUM_BANKS*r+b)*LVR_BANK_W+LVR_BANK_KI_DCM+:LVR_COEF_W],
              reg_bank[(NUM_BANKS*r+b)*LVR_BANK_W+LVR_BANK_KP_DCM+:LVR_COEF_W]
            };
          end else begin
            bnd_gain = bnd_gain | scl_gain[(NUM_BANKS*r+b)*SET_W+:SET_W];
          end
        end
      end
      if (sched_go[r]) begin
        bnd_commit = bnd_commit | reg_commit_armed[r];
        bnd_hold = bnd_hold | nlt_hold[r];
        bnd_ceiling = bnd_ceiling | ff_ceiling[r*LVR_U_W+:LVR_U_W];
        bnd_eprev = bnd_eprev | acc_eprev[r*LVR_ERR_W+:LVR_ERR_W];
        bnd_first = bnd_first | acc_first[r];
        bnd_dac = bnd_dac | ref_dac[r*LVR_DAC_W+:LVR_DAC_W];
        bnd_dac_last = bnd_dac_last | rail_dac_last[r*LVR_DAC_W+:LVR_DAC_W];
        bnd_inj = bnd_inj | tel_inj[r*LVR_INJ_W+:LVR_INJ_W];
        bnd_de_req = bnd_de_req | rail_de_req[r];
        bnd_de_last = bnd_de_last | rail_de_last[r];
        bnd_dcm = bnd_dcm | rail_dcm_req[r];
        bnd_dcm_last = bnd_dcm_last | rail_dcm_last[r];
        bnd_dcm_u = bnd_dcm_u | dcm_u[r*LVR_U_W+:LVR_U_W];
        bnd_capped = bnd_capped | pwm_capped[r];
        bnd_ramp_pend = bnd_ramp_pend | rail_ramp[r];
        bnd_load_u = bnd_load_u | dcm_load_u[r*LVR_U_W+:LVR_U_W];
        bnd_drop_u = bnd_drop_u | dcm_drop_u[r*LVR_U_W+:LVR_U_W];
        bnd_fill_pend = bnd_fill_pend | rail_fill[r];
        bnd_fill_u = bnd_fill_u | rail_fill_u[r*LVR_U_W+:LVR_U_W];
      end
    end
  end

  // Context error with the injection added, saturated to 18 bits
  assign bnd_inj_sum = $signed(
      {sched_err[LVR_ERR_W-1], sched_err}
  ) + $signed(
      {bnd_inj[LVR_INJ_W-1], bnd_inj}
  );
  assign bnd_inj_ovf = bnd_inj_sum[DIFF_W-1] != bnd_inj_sum[DIFF_W-2];
  assign bnd_err_c = bnd_inj_ovf ? (bnd_inj_sum[DIFF_W-1] ? ERR_MIN : ERR_MAX) : bnd_inj_sum[LVR_ERR_W-1:0];

  // Error difference, zero for the first sample after a start
  assign bnd_diff = $signed(
      {bnd_err_c[LVR_ERR_W-1], bnd_err_c}
  ) - $signed(
      {bnd_eprev[LVR_ERR_W-1], bnd_eprev}
  );

  // Overflow shows in the top two bits, so no compare after the subtract
  assign bnd_diff_ovf = bnd_diff[DIFF_W-1] != bnd_diff[DIFF_W-2];

  always @(*) begin
    if (bnd_first) bnd_dlt = {LVR_COEF_W{1'b0}};
    else if (bnd_diff_ovf) bnd_dlt = bnd_diff[DIFF_W-1] ? DLT_MIN : DLT_MAX;
    else bnd_dlt = bnd_diff[LVR_COEF_W-1:0];
  end

  assign bnd_dsat = sched_run && ((!bnd_first && bnd_diff_ovf) || bnd_inj_ovf);

  // Pole limit and the sign of Ki * e for conditional integration
  assign bnd_pole = (bnd_pole_raw > LVR_POLE_MAX) ? LVR_POLE_MAX : bnd_pole_raw;
  assign bnd_ki = bnd_gain[G_KI+:LVR_COEF_W];
  assign bnd_err = bnd_err_c;
  assign bnd_ki_zero = (bnd_ki == {LVR_COEF_W{1'b0}});
  assign bnd_err_zero = (bnd_err == {LVR_ERR_W{1'b0}});

  // Diode emulation as lvr_pwm applies it, and the conduction mode: a rail
  // in diode emulation below the critical current conducts discontinuously
  generate
    for (g = 0; g < NUM_RAILS; g = g + 1) begin : g_de
      wire de_enable = reg_cfg_pwm[g*LVR_CPWM_W+LVR_CPWM_DE_EN];

      assign rail_de_req[g]  = ref_de[g] || (de_enable && !ref_down[g]);
      assign rail_dcm_req[g] = rail_de_req[g] && de_enable && dcm_light[g];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rail_de_last[g]  <= 1'b0;
          rail_dcm_last[g] <= 1'b0;
        end else if (!comp_running[g]) begin
          rail_de_last[g]  <= 1'b0;
          rail_dcm_last[g] <= 1'b0;
        end else if (sched_go[g] && sched_run) begin
          rail_de_last[g]  <= rail_de_req[g];
          rail_dcm_last[g] <= rail_dcm_req[g];
        end
      end

      // DAC code of the last run sample, for the slew feed-forward
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) rail_dac_last[g*LVR_DAC_W+:LVR_DAC_W] <= {LVR_DAC_W{1'b0}};
        else if (sched_go[g] && sched_run)
          rail_dac_last[g*LVR_DAC_W+:LVR_DAC_W] <= ref_dac[g*LVR_DAC_W+:LVR_DAC_W];
      end
    end
  endgenerate

  // Hand-back fill from lvr_nlt, kept until the rail's next run sample. A
  // pulse in a boundary cycle is left for the sample after, and a rail that
  // stops drops it, since its next sample is a start anyway.
  generate
    for (g = 0; g < NUM_RAILS; g = g + 1) begin : g_fill
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rail_fill[g] <= 1'b0;
          rail_fill_u[g*LVR_U_W+:LVR_U_W] <= {LVR_U_W{1'b0}};
        end else if (!comp_running[g]) begin
          rail_fill[g] <= 1'b0;
        end else if (nlt_fill[g]) begin
          rail_fill[g] <= 1'b1;
          rail_fill_u[g*LVR_U_W+:LVR_U_W] <= nlt_fill_u[g*LVR_U_W+:LVR_U_W];
        end else if (sched_go[g] && sched_run) begin
          rail_fill[g] <= 1'b0;
        end
      end
    end
  endgenerate

  // End of a ramp, kept until the rail's next run sample like a fill
  generate
    for (g = 0; g < NUM_RAILS; g = g + 1) begin : g_ramp
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) rail_ramp[g] <= 1'b0;
        else if (!comp_running[g]) rail_ramp[g] <= 1'b0;
        else if (ref_ramp_end[g]) rail_ramp[g] <= 1'b1;
        else if (sched_go[g] && sched_run) rail_ramp[g] <= 1'b0;
      end
    end
  endgenerate

  // A start preset wins over a fill
  assign bnd_fill = bnd_fill_pend && !bnd_first;

  // In discontinuous conduction the integrator still holds the command for
  // the ramp's charging current when the ramp ends, and only the load would
  // ever draw that charge away. So the sample presets to the command for
  // the load estimate instead.
  assign bnd_ramp = bnd_ramp_pend && !bnd_first && !bnd_fill && bnd_dcm;

  // Only the diode-emulation enable of each PWM slice is read here
  wire unused_cfg_pwm = ^reg_cfg_pwm;

  // Preset on the first sample after a start, on every change of mode and
  // on leaving diode emulation. The last one ends soft-start and a light
  // load in continuous conduction, whose integrator has followed the ramp
  // without feed-forward.
  assign bnd_switch   = !bnd_first && ((bnd_dcm != bnd_dcm_last) || (bnd_de_last && !bnd_de_req) || bnd_ramp);
  assign bnd_preset = bnd_first || bnd_switch;

  // DAC step that the shift-add scales: the code itself for a preset, its
  // change since the last run sample in forced conduction, else nothing
  assign bnd_dac_diff = $signed({1'b0, bnd_dac}) - $signed({1'b0, bnd_dac_last});

  always @(*) begin
    if (bnd_preset) bnd_step = $signed({1'b0, bnd_dac});
    else if (bnd_de_req) bnd_step = {STEP_W{1'b0}};
    else bnd_step = bnd_dac_diff;
  end

  // Context capture
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_rail <= {RAIL_W{1'b0}};
      ctx_run <= 1'b0;
      ctx_first <= 1'b0;
      ctx_commit <= 1'b0;
      ctx_swap <= 1'b0;
      ctx_hold <= 1'b0;
      ctx_q_pos <= 1'b0;
      ctx_q_neg <= 1'b0;
      ctx_err <= {LVR_ERR_W{1'b0}};
      ctx_dlt <= {LVR_COEF_W{1'b0}};
      ctx_kp <= {LVR_COEF_W{1'b0}};
      ctx_ki <= {LVR_COEF_W{1'b0}};
      ctx_kd <= {LVR_COEF_W{1'b0}};
      ctx_pole <= {LVR_COEF_W{1'b0}};
      ctx_int_max <= {LVR_ILIM_W{1'b0}};
      ctx_int_min <= {LVR_ILIM_W{1'b0}};
      ctx_u_max <= {LVR_U_W{1'b0}};
      ctx_u_min <= {LVR_U_W{1'b0}};
      ctx_ceiling <= {LVR_U_W{1'b0}};
      ctx_preset <= 1'b0;
      ctx_switch <= 1'b0;
      ctx_dcm <= 1'b0;
      ctx_dcm_u <= {LVR_U_W{1'b0}};
      ctx_drop_u <= {LVR_U_W{1'b0}};
      ctx_capped <= 1'b0;
      ctx_step <= {STEP_W{1'b0}};
      ctx_fill <= 1'b0;
      ctx_fill_u <= {LVR_U_W{1'b0}};
    end else if (|sched_go) begin
      ctx_rail <= sched_rail;
      ctx_run <= sched_run;
      ctx_first <= bnd_first;
      ctx_commit <= bnd_commit;
      ctx_swap <= bnd_swap;
      ctx_hold <= bnd_hold;
      ctx_q_pos <= !bnd_ki_zero && !bnd_err_zero && (bnd_ki[LVR_COEF_W-1] == bnd_err[LVR_ERR_W-1]);
      ctx_q_neg <= !bnd_ki_zero && !bnd_err_zero && (bnd_ki[LVR_COEF_W-1] != bnd_err[LVR_ERR_W-1]);
      ctx_err <= bnd_err;
      ctx_dlt <= bnd_dlt;
      ctx_kp <= bnd_gain[G_KP+:LVR_COEF_W];
      ctx_ki <= bnd_ki;
      ctx_kd <= bnd_gain[G_KD+:LVR_COEF_W];
      ctx_pole <= bnd_pole;
      ctx_int_max <= bnd_int_max;
      ctx_int_min <= bnd_int_min;
      ctx_u_max <= bnd_u_max;
      ctx_u_min <= bnd_u_min;
      ctx_ceiling <= bnd_ceiling;
      ctx_preset <= bnd_preset;
      ctx_switch <= bnd_switch && !bnd_fill;
      ctx_dcm <= bnd_dcm;
      ctx_dcm_u <= bnd_ramp ? bnd_load_u : bnd_dcm_u;
      ctx_drop_u <= bnd_first ? {LVR_U_W{1'b0}} : bnd_drop_u;
      ctx_capped <= bnd_capped;
      ctx_step <= bnd_step;
      ctx_fill <= bnd_fill;
      ctx_fill_u <= bnd_fill_u;
    end
  end

  assign ctx_u_hi = (ctx_u_max < ctx_ceiling) ? ctx_u_max : ctx_ceiling;
  assign pre_step = {{(PRESET_W - STEP_W) {ctx_step[STEP_W-1]}}, ctx_step};

  // The context holds the step through the window, so the three stages
  // settle by boundary + 4 and stay valid until the last pass reads them.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_hi_s2 <= {PRESET_W{1'b0}};
      pre_lo_s2 <= {PRESET_W{1'b0}};
      pre_hi_s3 <= {PRESET_W{1'b0}};
      pre_lo_s3 <= {PRESET_W{1'b0}};
      pre_value_s4 <= {PRESET_W{1'b0}};
      pre_ccm_s5 <= {LVR_ACC_W{1'b0}};
    end else begin
      pre_hi_s2 <= (pre_step <<< PRESET_SH_A) + (pre_step <<< PRESET_SH_B);
      pre_lo_s2 <= (pre_step <<< PRESET_SH_C) + (pre_step <<< PRESET_SH_D);
      pre_hi_s3 <= pre_hi_s2;
      pre_lo_s3 <= pre_lo_s2 + pre_step;
      pre_value_s4 <= pre_hi_s3 + pre_lo_s3;
      pre_ccm_s5 <= pre_value + {{FILL_PAD_W{1'b0}}, ctx_drop_u, {LVR_ACC_FRAC{1'b0}}};
    end
  end

  assign pre_value = {{PRESET_PAD_W{pre_value_s4[PRESET_W-1]}}, pre_value_s4};

  // Start and switch presets take the command of the applied mode. A
  // switch into continuous conduction adds the path drop of the averaged
  // load, which settles in the last cycle before the last pass reads it.
  assign pre_start = ctx_dcm ? {{FILL_PAD_W{1'b0}}, ctx_dcm_u, {LVR_ACC_FRAC{1'b0}}} : pre_ccm_s5;

  // Window pipeline: win_pipe[k] is high in boundary + 1 + k
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_pipe  <= {PIPE_LEN{1'b0}};
      comp_dsat <= {NUM_RAILS{1'b0}};
    end else begin
      win_pipe  <= {win_pipe[PIPE_LEN-2:0], |sched_go};
      comp_dsat <= bnd_dsat ? sched_go : {NUM_RAILS{1'b0}};
    end
  end

  // Pass operands. The derivative state is read after the boundary, so
  // the previous window of the same rail has already written it.
  always @(*) begin : p_state
    integer r;
    mac_dstate = {LVR_DST_W{1'b0}};
    for (r = 0; r < NUM_RAILS; r = r + 1) begin
      if (!ctx_first && (ctx_rail == r[RAIL_W-1:0])) begin
        mac_dstate = mac_dstate | acc_dstate[r*LVR_DST_W+:LVR_DST_W];
      end
    end
  end

  always @(*) begin
    mac_coef = {LVR_COEF_W{1'b0}};
    mac_data = {LVR_COEF_W{1'b0}};
    if (win_pipe[P_DLO]) begin
      mac_coef = ctx_pole;
      mac_data = {1'b0, mac_dstate[LVR_DST_LO_W-1:0]};
    end
    if (win_pipe[P_DHI]) begin
      mac_coef = ctx_pole;
      mac_data = mac_dstate[LVR_DST_W-1:LVR_DST_LO_W];
    end
    if (win_pipe[P_KD]) begin
      mac_coef = ctx_kd;
      mac_data = ctx_dlt;
    end
    if (win_pipe[P_KI]) begin
      mac_coef = ctx_ki;
      mac_data = ctx_err;
    end
    if (win_pipe[P_KP]) begin
      mac_coef = ctx_kp;
      mac_data = ctx_err;
    end
  end

  lvr_comp_mac u_mac (
      .clk     (clk),
      .rst_n   (rst_n),
      .mac_coef(mac_coef),
      .mac_data(mac_data),
      .mac_prod(mac_prod)
  );

  lvr_comp_acc #(
      .NUM_RAILS(NUM_RAILS)
  ) u_acc (
      .clk          (clk),
      .rst_n        (rst_n),
      .acc_running  (comp_running),
      .acc_last_pass(win_pipe[P_KP]),
      .acc_int_stage(win_pipe[T_INT]),
      .acc_out_stage(win_pipe[T_OUT]),
      .acc_prod     (mac_prod),
      .acc_take     (sched_run),
      .acc_take_rail(sched_rail),
      .acc_take_err (bnd_err_c),
      .acc_eprev    (acc_eprev),
      .acc_first    (acc_first),
      .acc_dstate   (acc_dstate),
      .ctx_rail     (ctx_rail),
      .ctx_run      (ctx_run),
      .ctx_first    (ctx_first),
      .ctx_preset   (ctx_preset),
      .ctx_switch   (ctx_switch),
      .ctx_pre_start(pre_start),
      .ctx_pre_value(pre_value),
      .ctx_fill     (ctx_fill),
      .ctx_fill_u   (ctx_fill_u),
      .ctx_commit   (ctx_commit),
      .ctx_swap     (ctx_swap),
      .ctx_hold     (ctx_hold),
      .ctx_q_pos    (ctx_q_pos),
      .ctx_q_neg    (ctx_q_neg),
      .ctx_capped   (ctx_capped),
      .ctx_int_max  (ctx_int_max),
      .ctx_int_min  (ctx_int_min),
      .ctx_u_hi     (ctx_u_hi),
      .ctx_u_min    (ctx_u_min),
      .comp_valid   (comp_valid),
      .comp_rail    (comp_rail),
      .comp_u       (comp_u),
      .comp_commit  (comp_commit),
      .comp_swap    (comp_swap),
      .comp_run     (comp_run),
      .comp_start   (comp_start),
      .comp_fill    (comp_fill),
      .comp_preset  (comp_preset),
      .comp_clamp_hi(comp_clamp_hi),
      .comp_clamp_lo(comp_clamp_lo)
  );

endmodule

`default_nettype wire
