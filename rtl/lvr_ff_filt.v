`default_nettype none

// Command filter of lvr_ff: the rounded mean of a rail's last L commands,
// L = 1, 2, 4, 8 or 16. We keep per rail the 15 newest run commands, the sum
// of the newest L - 1 for the next record and, one cycle after each record,
// the sum of the newest L - 2, so each record needs one add. A start, a
// pending fill or a length change fills the history with one value. Records
// of one rail must come at least two cycles apart, as lvr_comp sends them.
module lvr_ff_filt #(
    parameter integer NUM_RAILS = 1
) (
    clk,
    rst_n,
    comp_valid,
    comp_rail,
    comp_u,
    comp_commit,
    comp_run,
    comp_start,
    comp_fill,
    comp_preset,
    nlt_fill,
    nlt_fill_u,
    filt_bus,
    filt_load,
    ff_filt_u
);

  // The shared include file defines more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "lvr_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DEPTH = 15;
  localparam integer HIST_W = DEPTH * LVR_U_W;
  localparam integer SUM_W = LVR_U_W + 4;
  localparam integer LEN_W = 3;
  localparam [LEN_W-1:0] LEN_MAX = 3'd4;

  input wire clk;
  input wire rst_n;

  input wire comp_valid;
  input wire [LVR_RAIL_CH_W-1:0] comp_rail;
  input wire [LVR_U_W-1:0] comp_u;
  input wire comp_commit;
  input wire comp_run;
  input wire comp_start;
  input wire comp_fill;
  input wire [LVR_U_W-1:0] comp_preset;
  input wire [NUM_RAILS-1:0] nlt_fill;
  input wire [NUM_RAILS*LVR_U_W-1:0] nlt_fill_u;
  // Committed FILT field of every rail, taken when filt_load is high
  input wire [NUM_RAILS*LEN_W-1:0] filt_bus;
  input wire filt_load;

  output wire [LVR_U_W-1:0] ff_filt_u;

  genvar rail;

  wire [NUM_RAILS*LVR_U_W-1:0] filt_out;

  generate
    for (rail = 0; rail < NUM_RAILS; rail = rail + 1) begin : g_rail
      reg [HIST_W-1:0] filt_hist_q;
      reg [SUM_W-1:0] filt_sum_q;
      reg [SUM_W-1:0] filt_trim_q;
      reg filt_step_q;
      reg [LEN_W-1:0] filt_len_q;
      reg filt_refill_q;
      reg filt_pend_q;
      reg [LVR_U_W-1:0] filt_pend_u_q;

      wire filt_hit = comp_valid && (comp_rail == rail);
      wire filt_load_here = filt_load || (filt_hit && comp_commit);
      wire [LEN_W-1:0] filt_bus_raw = filt_bus[rail*LEN_W+:LEN_W];
      wire [LEN_W-1:0] filt_bus_len = (filt_bus_raw > LEN_MAX) ? LEN_MAX : filt_bus_raw;

      // Length of this record: a commit record already uses the new one
      wire [LEN_W-1:0] filt_len = (filt_hit && comp_commit) ? filt_bus_len : filt_len_q;
      wire filt_len_change = filt_hit && comp_commit && (filt_bus_len != filt_len_q);

      // Fill value in order of priority
      wire filt_preset = comp_start || comp_fill;
      wire filt_fill = filt_preset || filt_pend_q || filt_refill_q || filt_len_change;
      wire [LVR_U_W-1:0] filt_fill_u = filt_preset ? comp_preset : (filt_pend_q ? filt_pend_u_q : comp_u);

      // (L - 1) V and (L - 2) V, and the rounding constant L / 2
      wire [SUM_W-1:0] filt_v = {{(SUM_W - LVR_U_W) {1'b0}}, filt_fill_u};
      wire [SUM_W-1:0] filt_v_len = filt_v << filt_len;
      wire [SUM_W-1:0] filt_round = {{(SUM_W - 1) {1'b0}}, 1'b1} << filt_len >> 1;
      wire [SUM_W-1:0] filt_fill_sum = filt_v_len - filt_v;
      wire [SUM_W-1:0] filt_fill_trim = filt_v_len - (filt_v << 1);

      // A length of 1 passes u through, and its sums are never read
      reg [SUM_W-1:0] filt_base;

      always @(*) begin
        if (filt_len == {LEN_W{1'b0}}) filt_base = {SUM_W{1'b0}};
        else if (filt_fill) filt_base = filt_fill_sum;
        else filt_base = filt_sum_q;
      end

      wire [SUM_W-1:0] filt_total = filt_base + {{(SUM_W - LVR_U_W) {1'b0}}, comp_u} + filt_round;
      wire [SUM_W-1:0] filt_mean = filt_total >> filt_len;
      wire [SUM_W-LVR_U_W-1:0] filt_unused_mean = filt_mean[SUM_W-1:LVR_U_W];

      // Entry L - 2, the oldest one the next window keeps
      reg [LVR_U_W-1:0] filt_drop;

      always @(*) begin
        case (filt_len_q)
          3'd2: filt_drop = filt_hist_q[2*LVR_U_W+:LVR_U_W];
          3'd3: filt_drop = filt_hist_q[6*LVR_U_W+:LVR_U_W];
          3'd4: filt_drop = filt_hist_q[14*LVR_U_W+:LVR_U_W];
          default: filt_drop = filt_hist_q[0+:LVR_U_W];
        endcase
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          filt_hist_q <= {HIST_W{1'b0}};
          filt_sum_q  <= {SUM_W{1'b0}};
          filt_trim_q <= {SUM_W{1'b0}};
          filt_step_q <= 1'b0;
        end else begin
          filt_step_q <= filt_hit && comp_run;
          if (filt_hit && comp_run) begin
            if (filt_fill) begin
              filt_hist_q <= {{(DEPTH - 1) {filt_fill_u}}, comp_u};
              filt_sum_q  <= filt_fill_trim + {{(SUM_W - LVR_U_W) {1'b0}}, comp_u};
            end else begin
              filt_hist_q <= {filt_hist_q[HIST_W-LVR_U_W-1:0], comp_u};
              filt_sum_q  <= filt_trim_q + {{(SUM_W - LVR_U_W) {1'b0}}, comp_u};
            end
          end
          if (filt_step_q) begin
            filt_trim_q <= filt_sum_q - {{(SUM_W - LVR_U_W) {1'b0}}, filt_drop};
          end
        end
      end

      // Length in use, its refill and the fill port
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          filt_len_q <= {LEN_W{1'b0}};
          filt_refill_q <= 1'b0;
          filt_pend_q <= 1'b0;
          filt_pend_u_q <= {LVR_U_W{1'b0}};
        end else begin
          if (filt_load_here) filt_len_q <= filt_bus_len;

          if (filt_hit && comp_run) filt_refill_q <= 1'b0;
          else if (filt_len_change) filt_refill_q <= 1'b1;

          if (nlt_fill[rail]) begin
            filt_pend_q   <= 1'b1;
            filt_pend_u_q <= nlt_fill_u[rail*LVR_U_W+:LVR_U_W];
          end else if (filt_hit && comp_run) begin
            filt_pend_q <= 1'b0;
          end
        end
      end

      assign filt_out[rail*LVR_U_W+:LVR_U_W] = comp_run ? filt_mean[LVR_U_W-1:0] : {LVR_U_W{1'b0}};
    end
  endgenerate

  assign ff_filt_u = filt_out[comp_rail*LVR_U_W+:LVR_U_W];

endmodule

`default_nettype wire
