// Bound checker for lvr_cmd_avg
module lvr_cmd_avg_chk #(
    parameter int NUM_RAILS = 1
) (
    input logic        clk,
    input logic        rst_n,
    input logic        comp_valid,
    input logic [ 1:0] comp_rail,
    input logic [17:0] comp_u,
    input logic [17:0] avg_u
);

  localparam int DEPTH = 15;

  // Own history of every record per rail, indexed by the 2-bit channel
  logic [17:0] hist[4][DEPTH];
  logic [21:0] expected;

  always_comb begin
    expected = 22'd8 + 22'(comp_u);
    for (int k = 0; k < DEPTH; k++) begin
      if (int'(comp_rail) < NUM_RAILS) expected = expected + 22'(hist[comp_rail][k]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < 4; r++) begin
        for (int k = 0; k < DEPTH; k++) hist[r][k] <= '0;
      end
    end else if (comp_valid && int'(comp_rail) < NUM_RAILS) begin
      for (int k = DEPTH - 1; k > 0; k--) hist[comp_rail][k] <= hist[comp_rail][k-1];
      hist[comp_rail][0] <= comp_u;
    end
  end

  // Rounded mean of the record and the 15 before it
  a_mean :
  assert property (@(posedge clk) disable iff (!rst_n) comp_valid |-> avg_u == expected[21:4]);

  // Records only name existing rails
  a_rail :
  assert property (@(posedge clk) disable iff (!rst_n) comp_valid |-> int'(comp_rail) < NUM_RAILS);

endmodule

bind lvr_cmd_avg lvr_cmd_avg_chk #(
    .NUM_RAILS(NUM_RAILS)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .comp_valid(comp_valid),
    .comp_rail(comp_rail),
    .comp_u(comp_u),
    .avg_u(avg_u)
);
