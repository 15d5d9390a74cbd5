`default_nettype none

// Compensator sample slots and MAC window scheduling. Each rail keeps its
// latest calibrated sample until the MAC has a free window of five issue
// cycles, and the oldest waiting sample gets the window. A newer sample for
// the same rail replaces a waiting one and flags an overrun.
module lvr_comp_sched #(
    parameter integer NUM_RAILS = 1
) (
    clk,
    rst_n,
    efe_valid,
    efe_rail,
    efe_err,
    sched_running,
    sched_go,
    sched_go_nxt,
    sched_rail,
    sched_err,
    sched_run,
    sched_overrun
);

  // The shared include file defines more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "lvr_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer RAIL_W = LVR_RAIL_CH_W;
  localparam integer PASSES = 5;
  localparam integer WAIT_W = 3;
  localparam integer WAIT_WINDOW = PASSES - 1;
  localparam integer AGE_W = NUM_RAILS * NUM_RAILS;

  input wire clk;
  input wire rst_n;
  input wire efe_valid;
  input wire [RAIL_W-1:0] efe_rail;
  input wire [LVR_ERR_W-1:0] efe_err;
  input wire [NUM_RAILS-1:0] sched_running;
  output reg [NUM_RAILS-1:0] sched_go;
  output wire [NUM_RAILS-1:0] sched_go_nxt;
  output reg [RAIL_W-1:0] sched_rail;
  output reg [LVR_ERR_W-1:0] sched_err;
  output wire sched_run;
  output reg [NUM_RAILS-1:0] sched_overrun;

  reg [          NUM_RAILS-1:0] pend_valid;
  reg [          NUM_RAILS-1:0] pend_fresh;
  reg [NUM_RAILS*LVR_ERR_W-1:0] pend_err;
  // pend_older[i*NUM_RAILS+j] is set when rail i has waited longer than j
  reg [              AGE_W-1:0] pend_older;
  reg [             WAIT_W-1:0] sched_wait;

  reg [          NUM_RAILS-1:0] arrive;
  reg [          NUM_RAILS-1:0] pend_valid_nxt;
  reg [          NUM_RAILS-1:0] pend_fresh_nxt;
  reg [              AGE_W-1:0] pend_older_nxt;
  reg [          NUM_RAILS-1:0] go_nxt;
  reg [             RAIL_W-1:0] rail_nxt;
  reg [          NUM_RAILS-1:0] overrun_nxt;
  reg                           window_free;
  genvar g;

  // Arrivals and slot update
  always @(*) begin : p_arrive
    integer i;
    for (i = 0; i < NUM_RAILS; i = i + 1) begin
      arrive[i] = efe_valid && (efe_rail == i[RAIL_W-1:0]);
      pend_valid_nxt[i] = arrive[i] || (pend_valid[i] && !sched_go[i]);
      pend_fresh_nxt[i] = arrive[i] ? sched_running[i] : (pend_fresh[i] && sched_running[i]);
      overrun_nxt[i] = arrive[i] && pend_valid[i] && !sched_go[i];
    end
  end

  // A new sample is the youngest
  always @(*) begin : p_age
    integer i;
    integer j;
    pend_older_nxt = pend_older;
    for (i = 0; i < NUM_RAILS; i = i + 1) begin
      for (j = 0; j < NUM_RAILS; j = j + 1) begin
        if (arrive[i]) begin
          pend_older_nxt[i*NUM_RAILS+j] = 1'b0;
          if (j != i) pend_older_nxt[j*NUM_RAILS+i] = 1'b1;
        end
      end
    end
  end

  assign sched_go_nxt = go_nxt;

  // Oldest waiting sample takes the next free window
  always @(*) begin : p_pick
    integer i;
    integer j;
    window_free = (sched_wait == {WAIT_W{1'b0}});
    rail_nxt = {RAIL_W{1'b0}};
    for (i = 0; i < NUM_RAILS; i = i + 1) begin
      go_nxt[i] = window_free && pend_valid_nxt[i];
      for (j = 0; j < NUM_RAILS; j = j + 1) begin
        if (j != i && pend_valid_nxt[j] && !pend_older_nxt[i*NUM_RAILS+j]) go_nxt[i] = 1'b0;
      end
      if (go_nxt[i]) rail_nxt = rail_nxt | i[RAIL_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid <= {NUM_RAILS{1'b0}};
      pend_fresh <= {NUM_RAILS{1'b0}};
      pend_older <= {AGE_W{1'b0}};
      sched_wait <= {WAIT_W{1'b0}};
      sched_go <= {NUM_RAILS{1'b0}};
      sched_rail <= {RAIL_W{1'b0}};
      sched_overrun <= {NUM_RAILS{1'b0}};
    end else begin
      pend_valid <= pend_valid_nxt;
      pend_fresh <= pend_fresh_nxt;
      pend_older <= pend_older_nxt;
      sched_go <= go_nxt;
      sched_rail <= rail_nxt;
      sched_overrun <= overrun_nxt;
      if (|go_nxt) sched_wait <= WAIT_WINDOW[WAIT_W-1:0];
      else if (!window_free) sched_wait <= sched_wait - 1'b1;
    end
  end

  // Sample data
  generate
    for (g = 0; g < NUM_RAILS; g = g + 1) begin : g_slot
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) pend_err[g*LVR_ERR_W+:LVR_ERR_W] <= {LVR_ERR_W{1'b0}};
        else if (arrive[g]) pend_err[g*LVR_ERR_W+:LVR_ERR_W] <= efe_err;
      end
    end
  endgenerate

  // Sample of the rail at its boundary
  always @(*) begin : p_sample
    integer i;
    sched_err = {LVR_ERR_W{1'b0}};
    for (i = 0; i < NUM_RAILS; i = i + 1) begin
      if (sched_go[i]) sched_err = sched_err | pend_err[i*LVR_ERR_W+:LVR_ERR_W];
    end
  end

  assign sched_run = |(sched_go & pend_fresh & sched_running);

endmodule

`default_nettype wire
