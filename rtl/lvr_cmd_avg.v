`default_nettype none

// Command average between the compensator and feed-forward. Each record's u
// is replaced by the rounded mean of it and the rail's 15 previous values, so
// that a phase latching one command per period sees the mean of the last 256
// cycles rather than a single sample. We keep per rail the sum of the 15
// previous values plus the rounding constant, and one cycle after each record
// the same sum without its oldest entry, so each step needs one add.
module lvr_cmd_avg #(
    parameter integer NUM_RAILS = 1
) (
    clk,
    rst_n,
    comp_valid,
    comp_rail,
    comp_u,
    avg_u
);

  // The shared include file defines more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "lvr_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DEPTH = 15;
  localparam integer HIST_W = DEPTH * LVR_U_W;
  localparam integer SUM_W = LVR_U_W + 4;
  localparam integer AVG_SHIFT = 4;
  localparam [SUM_W-1:0] ROUND = 8;

  input wire clk;
  input wire rst_n;

  input wire comp_valid;
  input wire [LVR_RAIL_CH_W-1:0] comp_rail;
  input wire [LVR_U_W-1:0] comp_u;

  output wire [LVR_U_W-1:0] avg_u;

  genvar rail;

  wire [NUM_RAILS*SUM_W-1:0] avg_sum;

  generate
    for (rail = 0; rail < NUM_RAILS; rail = rail + 1) begin : g_rail
      reg  [ HIST_W-1:0] avg_hist_q;
      reg  [  SUM_W-1:0] avg_sum_q;
      reg  [  SUM_W-1:0] avg_trim_q;
      reg                avg_step_q;
      wire               avg_hit = comp_valid && (comp_rail == rail);
      wire [LVR_U_W-1:0] avg_oldest = avg_hist_q[HIST_W-1-:LVR_U_W];

      // Take the record, then drop the new oldest entry
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          avg_hist_q <= {HIST_W{1'b0}};
          avg_sum_q  <= ROUND;
          avg_trim_q <= ROUND;
          avg_step_q <= 1'b0;
        end else begin
          avg_step_q <= avg_hit;
          if (avg_hit) begin
            avg_hist_q <= {avg_hist_q[HIST_W-LVR_U_W-1:0], comp_u};
            avg_sum_q  <= avg_trim_q + {{(SUM_W - LVR_U_W) {1'b0}}, comp_u};
          end
          if (avg_step_q) begin
            avg_trim_q <= avg_sum_q - {{(SUM_W - LVR_U_W) {1'b0}}, avg_oldest};
          end
        end
      end

      assign avg_sum[rail*SUM_W+:SUM_W] = avg_sum_q;
    end
  endgenerate

  // Mean of this record and the 15 before it
  wire [SUM_W-1:0] avg_base = avg_sum[comp_rail*SUM_W+:SUM_W];
  wire [SUM_W-1:0] avg_total = avg_base + {{(SUM_W - LVR_U_W) {1'b0}}, comp_u};

  assign avg_u = avg_total[SUM_W-1:AVG_SHIFT];

  wire [AVG_SHIFT-1:0] avg_unused_frac = avg_total[AVG_SHIFT-1:0];

endmodule

`default_nettype wire
