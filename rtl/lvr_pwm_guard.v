`default_nettype none

// Pulse guard and pin drivers of one phase, the last stage before the pins.
// We keep every time in 1/32-cycle units as the delay line will place the
// edges: a rise is always on a clock edge, a fall is a clock edge plus the
// fine code shown in the cycle before it. A request rises only after the
// minimum off-time, never runs past the end of its own period or the
// cycle-by-cycle cap, and a lost permission or an overcurrent event ends the
// pulse at the first moment the minimum on-time allows. During an overlap
// the phase may add one pulse per period at any cycle, as long as the duty
// left in the period and the cap allow, and at the handback such a pulse
// ends at the on-time of the handback command.
module lvr_pwm_guard (
    clk,
    rst_n,
    pwm_start_s5,
    pwm_req_s5,
    pwm_lim_s5,
    pwm_left,
    pwm_min_on_s5,
    pwm_min_off_s5,
    pwm_ready,
    pwm_settled,
    pwm_overlap,
    pwm_blank,
    pwm_cap,
    pwm_hand,
    pwm_hand_on,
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
    pwm_ton,
    pwm_strobe_ton,
    pwm_strobe_de,
    pwm_capped
);

  // Shared include files define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "lvr_params.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LEN_W = LVR_PER_W + 1;
  localparam integer REQ_W = LVR_TON_W - LVR_SD_W + 1;
  localparam integer OFF_W = LVR_GUARD_W + 1;
  localparam [OFF_W-1:0] OFF_MAX = {OFF_W{1'b1}};
  localparam [OFF_W-1:0] CYCLE = 13'd32;
  localparam [REQ_W-1:0] TWO_CYCLES = 17'd64;
  localparam [LVR_TON_W-1:0] TON_MAX = {LVR_TON_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire pwm_start_s5;
  input wire [REQ_W-1:0] pwm_req_s5;
  input wire [REQ_W-1:0] pwm_lim_s5;
  input wire [LEN_W-1:0] pwm_left;
  input wire [LVR_GUARD_W-1:0] pwm_min_on_s5;
  input wire [LVR_GUARD_W-1:0] pwm_min_off_s5;
  input wire pwm_ready;
  input wire pwm_settled;
  input wire pwm_overlap;
  input wire pwm_blank;
  input wire [LVR_CAP_W-1:0] pwm_cap;
  input wire pwm_hand;
  input wire [REQ_W-1:0] pwm_hand_on;
  input wire pwm_permit;
  input wire pwm_active_run;
  input wire pwm_hold;
  input wire pwm_fault;
  input wire pwm_oc_cut;
  input wire pwm_de;
  output reg pwm_level;
  output reg pwm_drive;
  output reg pwm_stage_en;
  output reg [LVR_FINE_W-1:0] pwm_fine_code;
  output reg pwm_istrobe;
  output reg pwm_ton_valid;
  output reg [LVR_TON_W-1:0] pwm_ton;
  output reg [LVR_TON_W-1:0] pwm_strobe_ton;
  output reg pwm_strobe_de;
  output reg pwm_capped;

  // Cap of this cycle, registered to end the path from lvr_isn here
  reg [LVR_CAP_W-1:0] pwm_cap_eff;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pwm_cap_eff <= {LVR_CAP_W{1'b0}};
    else pwm_cap_eff <= pwm_cap;
  end

  // Waiting request, replaced at every period start and cut there to the
  // period's duty limit. Blanking drops it, so that normal pulses come back
  // only with a period that starts after the blank.
  reg  [      REQ_W-1:0] pwm_pend_on;
  reg  [LVR_GUARD_W-1:0] pwm_pend_min_on;
  reg  [LVR_GUARD_W-1:0] pwm_pend_min_off;

  wire [      REQ_W-1:0] pwm_planned;
  wire [      REQ_W-1:0] pwm_normal_on;
  wire [      REQ_W-1:0] pwm_want_on;
  wire [LVR_GUARD_W-1:0] pwm_want_min_on;
  wire [LVR_GUARD_W-1:0] pwm_want_min_off;
  wire [      REQ_W-1:0] pwm_room;
  wire [      REQ_W-1:0] pwm_rise_on;
  wire [      REQ_W-1:0] pwm_want_min_on_ext;
  wire                   pwm_rise_ok;
  wire                   pwm_rise;

  assign pwm_planned   = (pwm_req_s5 > pwm_lim_s5) ? pwm_lim_s5 : pwm_req_s5;
  assign pwm_normal_on = pwm_start_s5 ? pwm_planned : pwm_pend_on;

  // On-time before the room check. An overlap pulse takes the duty left in
  // the period, a normal one its planned on-time, and both are capped.
  reg  [REQ_W-1:0] pwm_budget;
  reg              pwm_ov_used;
  wire [REQ_W-1:0] pwm_duty_left;
  wire [REQ_W-1:0] pwm_cap_ext;
  wire [REQ_W-1:0] pwm_free_on;
  wire             pwm_ov_now;

  assign pwm_duty_left = pwm_start_s5 ? pwm_lim_s5 : pwm_budget;
  assign pwm_cap_ext = {{(REQ_W - LVR_CAP_W) {1'b0}}, pwm_cap_eff};
  assign pwm_ov_now = pwm_overlap && (pwm_start_s5 || !pwm_ov_used);
  assign pwm_free_on = pwm_ov_now ? pwm_duty_left : pwm_normal_on;
  assign pwm_want_on = (pwm_cap_ext < pwm_free_on) ? pwm_cap_ext : pwm_free_on;
  assign pwm_want_min_on = pwm_start_s5 ? pwm_min_on_s5 : pwm_pend_min_on;
  assign pwm_want_min_off = pwm_start_s5 ? pwm_min_off_s5 : pwm_pend_min_off;
  assign pwm_want_min_on_ext = {{(REQ_W - LVR_GUARD_W) {1'b0}}, pwm_want_min_on};

  // Time left to the end of the period caps a late pulse
  assign pwm_room = {pwm_left, {LVR_FINE_W{1'b0}}};
  assign pwm_rise_on = (pwm_want_on > pwm_room) ? pwm_room : pwm_want_on;

  // Off-time at the coming edge, 1/32 cycle, saturating
  reg [OFF_W-1:0] pwm_off_time;

  assign pwm_rise_ok = pwm_permit && pwm_ready && !pwm_level && (pwm_want_on != {REQ_W{1'b0}}) &&
                       (pwm_off_time >= {1'b0, pwm_want_min_off}) &&
                       (pwm_rise_on >= pwm_want_min_on_ext);

  // Skip after an overcurrent event with no pulse in flight. The request
  // that would rise next is dropped as if it had risen.
  reg  pwm_skip;
  wire pwm_skip_now;

  assign pwm_skip_now = pwm_skip || (pwm_oc_cut && !pwm_level);
  assign pwm_rise = pwm_rise_ok && !pwm_skip_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwm_skip <= 1'b0;
    end else begin
      pwm_skip <= pwm_skip_now && pwm_ready && !pwm_rise_ok;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwm_pend_on <= {REQ_W{1'b0}};
      pwm_pend_min_on <= {LVR_GUARD_W{1'b0}};
      pwm_pend_min_off <= {LVR_GUARD_W{1'b0}};
    end else begin
      pwm_pend_min_on  <= pwm_want_min_on;
      pwm_pend_min_off <= pwm_want_min_off;
      if (pwm_rise_ok || (pwm_left <= 1) || !pwm_ready || pwm_blank) begin
        pwm_pend_on <= {REQ_W{1'b0}};
      end else begin
        pwm_pend_on <= pwm_normal_on;
      end
    end
  end

  // Pulse in flight. A pulse never reaches into the next request's period
  // start except in its last cycle, where no cut can move it, so its
  // minimum on-time is still the pending one.
  reg  [REQ_W-1:0] pwm_on_target;
  reg  [REQ_W-1:0] pwm_rise_target;
  reg  [LEN_W-1:0] pwm_cycle;

  reg              pwm_ov_pulse;
  wire             pwm_hard_cut;
  wire             pwm_hand_cut;
  wire [REQ_W-1:0] pwm_hand_to;
  wire [REQ_W-1:0] pwm_stop_to;

  wire             pwm_cut;
  wire [LEN_W-1:0] pwm_strobe_at;
  wire [LEN_W-1:0] pwm_strobe_rise;
  wire [REQ_W-1:0] pwm_soonest;
  wire [REQ_W-1:0] pwm_pulse_min_on_ext;
  wire [REQ_W-1:0] pwm_cut_to;
  wire [REQ_W-1:0] pwm_on_next;
  wire [LEN_W-1:0] pwm_last_high;
  wire             pwm_fall;
  wire             pwm_level_next;
  wire [LEN_W-1:0] pwm_cycle_next;
  wire [LEN_W-1:0] pwm_strobe_next;

  // Strobe cycle nearest the middle of an on-time, floor((on + 32) / 64).
  // Below two cycles that would be the fall edge, so we take the rise cycle.
  function [LEN_W-1:0] pwm_strobe_mid;
    input [REQ_W-1:0] on;
    begin
      if (on[REQ_W-1:LVR_FINE_W+1] == {(REQ_W - LVR_FINE_W - 1) {1'b0}}) begin
        pwm_strobe_mid = {LEN_W{1'b0}};
      end else begin
        pwm_strobe_mid = {1'b0, on[REQ_W-1:LVR_FINE_W+1]} + {{(LEN_W - 1) {1'b0}}, on[LVR_FINE_W]};
      end
    end
  endfunction

  assign pwm_fall = pwm_level && (pwm_on_target[REQ_W-1:LVR_FINE_W] == pwm_cycle + 1'b1);

  // A cut falls no earlier than two edges ahead, so that the new fine code
  // is shown for one full cycle before it
  assign pwm_soonest = {pwm_cycle, {LVR_FINE_W{1'b0}}} + TWO_CYCLES;
  assign pwm_pulse_min_on_ext = {{(REQ_W - LVR_GUARD_W) {1'b0}}, pwm_pend_min_on};
  assign pwm_hard_cut = !pwm_permit || pwm_oc_cut;
  assign pwm_cut_to = (pwm_soonest < pwm_pulse_min_on_ext) ? pwm_pulse_min_on_ext : pwm_soonest;

  // At the handback command an overlap pulse ends at that command's on-time,
  // or as soon as a cut can if it is already past it
  assign pwm_hand_cut = pwm_hand && pwm_ov_pulse && !pwm_overlap;
  assign pwm_hand_to = (pwm_cut_to < pwm_hand_on) ? pwm_hand_on : pwm_cut_to;
  assign pwm_cut = pwm_hard_cut || pwm_hand_cut;
  assign pwm_stop_to = pwm_hard_cut ? pwm_cut_to : pwm_hand_to;
  assign pwm_on_next = (pwm_cut && (pwm_stop_to < pwm_on_target)) ? pwm_stop_to : pwm_on_target;

  assign pwm_last_high = pwm_on_next[REQ_W-1:LVR_FINE_W] - 1'b1;
  assign pwm_level_next = pwm_level ? !pwm_fall : pwm_rise;
  assign pwm_cycle_next = pwm_level ? pwm_cycle + 1'b1 : {LEN_W{1'b0}};
  assign pwm_strobe_at = pwm_strobe_mid(pwm_rise_target);
  assign pwm_strobe_rise = pwm_strobe_mid(pwm_rise_on);
  assign pwm_strobe_next = !pwm_level ? pwm_strobe_rise :
                           (pwm_last_high < pwm_strobe_at) ? pwm_last_high : pwm_strobe_at;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwm_level <= 1'b0;
      pwm_cycle <= {LEN_W{1'b0}};
      pwm_on_target <= {REQ_W{1'b0}};
      pwm_rise_target <= {REQ_W{1'b0}};
      pwm_fine_code <= {LVR_FINE_W{1'b0}};
      pwm_istrobe <= 1'b0;
    end else begin
      pwm_level   <= pwm_level_next;
      pwm_cycle   <= pwm_cycle_next;
      pwm_istrobe <= pwm_level_next && (pwm_cycle_next == pwm_strobe_next);
      if (pwm_level) begin
        pwm_on_target <= pwm_on_next;
        pwm_fine_code <= pwm_fall ? {LVR_FINE_W{1'b0}} : pwm_on_next[LVR_FINE_W-1:0];
      end else if (pwm_rise) begin
        pwm_on_target   <= pwm_rise_on;
        pwm_rise_target <= pwm_rise_on;
        pwm_fine_code   <= pwm_rise_on[LVR_FINE_W-1:0];
      end
    end
  end

  // Kind of the pulse in flight, fixed at its rise
  reg pwm_pulse_capped;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwm_ov_pulse     <= 1'b0;
      pwm_pulse_capped <= 1'b0;
    end else if (pwm_rise) begin
      pwm_ov_pulse     <= pwm_ov_now;
      pwm_pulse_capped <= (pwm_want_on < pwm_free_on) && (pwm_want_on <= pwm_room);
    end
  end

  // Capped: a pulse whose on-time the cap set, or a request that the cap
  // keeps below its minimum on-time
  wire pwm_cap_wait;

  assign pwm_cap_wait = !pwm_level && pwm_permit && pwm_ready &&
                        (pwm_free_on >= pwm_want_min_on_ext) && (pwm_want_on < pwm_want_min_on_ext);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwm_capped <= 1'b0;
    end else begin
      pwm_capped <= (pwm_level && pwm_pulse_capped) || pwm_cap_wait;
    end
  end

  // Duty limit left in the period at the guard. A fall in the cycle of a
  // period start belongs to the period before. A phase that is not settled
  // has no period, so it has no room for an overlap pulse either.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwm_budget  <= {REQ_W{1'b0}};
      pwm_ov_used <= 1'b0;
    end else begin
      if (!pwm_settled) begin
        pwm_budget <= {REQ_W{1'b0}};
      end else if (pwm_start_s5) begin
        pwm_budget <= pwm_lim_s5;
      end else if (pwm_fall) begin
        pwm_budget <= pwm_budget - pwm_on_target;
      end
      pwm_ov_used <= (pwm_ov_used && !pwm_start_s5) || (pwm_ov_now && pwm_rise_ok);
    end
  end

  // Off-time since the last fall, which landed fine_code after its edge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwm_off_time <= OFF_MAX;
    end else if (pwm_fall) begin
      pwm_off_time <= CYCLE - {{(OFF_W - LVR_FINE_W) {1'b0}}, pwm_on_target[LVR_FINE_W-1:0]};
    end else if (!pwm_level) begin
      pwm_off_time <= (pwm_off_time > OFF_MAX - CYCLE) ? OFF_MAX : pwm_off_time + CYCLE;
    end
  end

  // Applied on-time of each pulse, reported in the cycle after its fall
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwm_ton_valid <= 1'b0;
      pwm_ton <= {LVR_TON_W{1'b0}};
    end else begin
      pwm_ton_valid <= pwm_fall;
      if (pwm_fall) begin
        pwm_ton <= pwm_on_target[REQ_W-1] ? TON_MAX :
                   {pwm_on_target[LVR_TON_W-LVR_SD_W-1:0], {LVR_SD_W{1'b0}}};
      end
    end
  end

  // On-time at the rise and mode of the pulse of each strobe, shown from the
  // strobe cycle
  wire [REQ_W-1:0] pwm_strobe_on;

  assign pwm_strobe_on = pwm_level ? pwm_rise_target : pwm_rise_on;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwm_strobe_ton <= {LVR_TON_W{1'b0}};
      pwm_strobe_de  <= 1'b0;
    end else if (pwm_level_next && (pwm_cycle_next == pwm_strobe_next)) begin
      pwm_strobe_ton <= pwm_strobe_on[REQ_W-1] ? TON_MAX :
                        {pwm_strobe_on[LVR_TON_W-LVR_SD_W-1:0], {LVR_SD_W{1'b0}}};
      pwm_strobe_de <= pwm_de;
    end
  end

  // Output mode. The drive and the stage enable stay on for the cycle after
  // a fall, because the fall lands up to 31/32 cycle after its edge and an
  // earlier release would cut the pulse short.
  wire pwm_keep_low;

  assign pwm_keep_low = pwm_hold && pwm_stage_en && !pwm_fault;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwm_drive <= 1'b0;
      pwm_stage_en <= 1'b0;
    end else begin
      pwm_drive <= pwm_level_next || pwm_fall || pwm_keep_low || (pwm_permit && !pwm_de);
      pwm_stage_en <= pwm_active_run || pwm_keep_low || pwm_level_next || pwm_fall;
    end
  end

endmodule

`default_nettype wire
