`default_nettype none

// One phase of lvr_pwm: request pipeline and pulse guard. Every output to
// the pins and to the other units is a register, so the slice can be laid
// out once and placed per phase.
module lvr_pwm_slice (
    clk,
    rst_n,
    pwm_count,
    pwm_wrap,
    pwm_period,
    pwm_last,
    pwm_next_last,
    pwm_taken_last,
    pwm_ton,
    pwm_min_on_s4,
    pwm_min_on_s5,
    pwm_min_off_s5,
    pwm_dmax_digit,
    pwm_below,
    pwm_pick,
    pwm_pulse_ok,
    pwm_offset_in,
    pwm_active,
    pwm_track,
    pwm_overlap,
    pwm_blank,
    pwm_cap,
    pwm_hand,
    pwm_trim,
    pwm_ramping,
    pwm_ramp_scale,
    pwm_permit,
    pwm_active_run,
    pwm_hold,
    pwm_fault,
    pwm_oc_cut,
    pwm_de,
    pwm_level,
    pwm_drive,
    pwm_stage_en,
    pwm_fine_code,
    pwm_istrobe,
    pwm_ton_valid,
    pwm_ton_out,
    pwm_strobe_ton,
    pwm_strobe_de,
    pwm_ask,
    pwm_skipped,
    pwm_capped,
    pwm_start_s5,
    pwm_lim_s5
);

  // Shared include files define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "lvr_params.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LEN_W = LVR_PER_W + 1;
  localparam integer REQ_W = LVR_TON_W - LVR_SD_W + 1;

  input wire clk;
  input wire rst_n;

  // Rail
  input wire [LVR_PER_W-1:0] pwm_count;
  input wire pwm_wrap;
  input wire [LVR_PER_W-1:0] pwm_period;
  input wire [LVR_PER_W-1:0] pwm_last;
  input wire [LVR_PER_W-1:0] pwm_next_last;
  input wire [LVR_PER_W-1:0] pwm_taken_last;
  input wire [LVR_TON_W-1:0] pwm_ton;
  input wire [LVR_GUARD_W-1:0] pwm_min_on_s4;
  input wire [LVR_GUARD_W-1:0] pwm_min_on_s5;
  input wire [LVR_GUARD_W-1:0] pwm_min_off_s5;
  input wire [LVR_DUTY_W-1:0] pwm_dmax_digit;

  // Phase
  input wire [LVR_PER_W-1:0] pwm_offset_in;
  input wire pwm_active;
  input wire pwm_track;
  input wire pwm_overlap;
  input wire pwm_blank;
  input wire [LVR_CAP_W-1:0] pwm_cap;
  input wire pwm_hand;
  input wire [LVR_TRIM_W-1:0] pwm_trim;
  input wire pwm_ramping;
  input wire [LVR_RAMP_W-1:0] pwm_ramp_scale;
  input wire pwm_permit;
  input wire pwm_active_run;
  input wire pwm_hold;
  input wire pwm_fault;
  input wire pwm_oc_cut;
  input wire pwm_de;

  output wire pwm_level;
  output wire pwm_drive;
  output wire pwm_stage_en;
  output wire [LVR_FINE_W-1:0] pwm_fine_code;
  output wire pwm_istrobe;
  output wire pwm_ton_valid;
  output wire [LVR_TON_W-1:0] pwm_ton_out;
  output wire [LVR_TON_W-1:0] pwm_strobe_ton;
  output wire pwm_strobe_de;

  // Skip decision and cap
  input wire pwm_below;
  input wire pwm_pick;
  input wire pwm_pulse_ok;
  output wire pwm_ask;
  output wire pwm_skipped;
  output wire pwm_capped;

  // Request at the guard, for the bound checker
  output wire pwm_start_s5;
  output wire [REQ_W-1:0] pwm_lim_s5;

  wire pwm_ready;
  wire pwm_settled;
  wire [REQ_W-1:0] pwm_req_s5;
  wire [LEN_W-1:0] pwm_left;

  lvr_pwm_channel u_channel (
      .clk           (clk),
      .rst_n         (rst_n),
      .pwm_count     (pwm_count),
      .pwm_wrap      (pwm_wrap),
      .pwm_period    (pwm_period),
      .pwm_last      (pwm_last),
      .pwm_next_last (pwm_next_last),
      .pwm_taken_last(pwm_taken_last),
      .pwm_offset_in (pwm_offset_in),
      .pwm_active    (pwm_active),
      .pwm_track     (pwm_track),
      .pwm_level     (pwm_level),
      .pwm_permit    (pwm_permit),
      .pwm_ton       (pwm_ton),
      .pwm_trim      (pwm_trim),
      .pwm_ramping   (pwm_ramping),
      .pwm_ramp_scale(pwm_ramp_scale),
      .pwm_min_on_s4 (pwm_min_on_s4),
      .pwm_dmax_digit(pwm_dmax_digit),
      .pwm_below     (pwm_below),
      .pwm_pick      (pwm_pick),
      .pwm_pulse_ok  (pwm_pulse_ok),
      .pwm_ask       (pwm_ask),
      .pwm_skipped   (pwm_skipped),
      .pwm_ready     (pwm_ready),
      .pwm_settled   (pwm_settled),
      .pwm_start_s5  (pwm_start_s5),
      .pwm_req_s5    (pwm_req_s5),
      .pwm_lim_s5    (pwm_lim_s5),
      .pwm_left      (pwm_left)
  );

  lvr_pwm_guard u_guard (
      .clk           (clk),
      .rst_n         (rst_n),
      .pwm_start_s5  (pwm_start_s5),
      .pwm_req_s5    (pwm_req_s5),
      .pwm_lim_s5    (pwm_lim_s5),
      .pwm_left      (pwm_left),
      .pwm_min_on_s5 (pwm_min_on_s5),
      .pwm_min_off_s5(pwm_min_off_s5),
      .pwm_ready     (pwm_ready),
      .pwm_settled   (pwm_settled),
      .pwm_overlap   (pwm_overlap),
      .pwm_blank     (pwm_blank),
      .pwm_cap       (pwm_cap),
      .pwm_hand      (pwm_hand),
      .pwm_hand_on   ({1'b0, pwm_ton[LVR_TON_W-1:LVR_SD_W]}),
      .pwm_permit    (pwm_permit),
      .pwm_active_run(pwm_active_run),
      .pwm_hold      (pwm_hold),
      .pwm_fault     (pwm_fault),
      .pwm_oc_cut    (pwm_oc_cut),
      .pwm_de        (pwm_de),
      .pwm_level     (pwm_level),
      .pwm_drive     (pwm_drive),
      .pwm_stage_en  (pwm_stage_en),
      .pwm_fine_code (pwm_fine_code),
      .pwm_istrobe   (pwm_istrobe),
      .pwm_ton_valid (pwm_ton_valid),
      .pwm_ton       (pwm_ton_out),
      .pwm_strobe_ton(pwm_strobe_ton),
      .pwm_strobe_de (pwm_strobe_de),
      .pwm_capped    (pwm_capped)
  );

endmodule

`default_nettype wire
