`default_nettype none

// Pulse skipping of one rail. While the rail's command is below the minimum
// on-time, each period start of its phases asks for a decision, and one
// deficit accumulator answers one phase per cycle, lowest index first: the
// phase pulses at exactly the minimum on-time when the accumulated command
// reaches it, and stays low otherwise. Taking the phases in the order of
// their period starts spreads the pulses over the phases.
module lvr_pwm_skip #(
    parameter integer NUM_PHASES = 6
) (
    clk,
    rst_n,
    pwm_ton,
    pwm_min_on,
    pwm_permit,
    pwm_ask,
    pwm_below,
    pwm_pick,
    pwm_pulse_ok,
    pwm_skipping
);

  // Shared include files define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "lvr_params.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer N = NUM_PHASES;
  localparam integer ACC_W = LVR_GUARD_W + LVR_SD_W;

  input wire clk;
  input wire rst_n;
  input wire [LVR_TON_W-1:0] pwm_ton;
  input wire [LVR_GUARD_W-1:0] pwm_min_on;
  input wire pwm_permit;
  input wire [N-1:0] pwm_ask;
  output wire pwm_below;
  output wire [N-1:0] pwm_pick;
  output wire pwm_pulse_ok;
  output reg pwm_skipping;

  // Minimum on-time in command units (1/512 cycle)
  wire [ACC_W-1:0] pwm_min_cmd = {pwm_min_on, {LVR_SD_W{1'b0}}};

  assign pwm_below = pwm_ton < {{(LVR_TON_W - ACC_W) {1'b0}}, pwm_min_cmd};

  // Lowest asking phase
  wire [N-1:0] pwm_ask_lower = pwm_ask - 1'b1;

  assign pwm_pick = pwm_permit ? (pwm_ask & ~pwm_ask_lower) : {N{1'b0}};

  // Deficit accumulator. A phase that asked in an earlier cycle may be
  // answered after the command has risen, so the command counts at most as
  // the minimum.
  reg  [ACC_W-1:0] pwm_acc;
  wire [ACC_W-1:0] pwm_add;
  wire [  ACC_W:0] pwm_acc_sum;
  wire [ACC_W+1:0] pwm_acc_left;
  wire             pwm_decide;

  assign pwm_add      = pwm_below ? pwm_ton[ACC_W-1:0] : pwm_min_cmd;
  assign pwm_acc_sum  = {1'b0, pwm_acc} + {1'b0, pwm_add};
  assign pwm_acc_left = {1'b0, pwm_acc_sum} - {2'b00, pwm_min_cmd};
  assign pwm_pulse_ok = !pwm_acc_left[ACC_W+1];
  assign pwm_decide   = pwm_permit && (pwm_ask != {N{1'b0}});

  // A rail that may not switch starts again from half the minimum, so that
  // its first pulse after a start comes after half the usual wait
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwm_acc <= {ACC_W{1'b0}};
    end else if (!pwm_permit) begin
      pwm_acc <= {1'b0, pwm_min_on, {(LVR_SD_W - 1) {1'b0}}};
    end else if (pwm_decide) begin
      pwm_acc <= pwm_pulse_ok ? pwm_acc_left[ACC_W-1:0] : pwm_acc_sum[ACC_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwm_skipping <= 1'b0;
    end else begin
      pwm_skipping <= pwm_below;
    end
  end

endmodule

`default_nettype wire
