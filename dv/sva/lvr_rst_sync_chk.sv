// Reset synchronizer checks
module lvr_rst_sync_chk (
    input logic clk,
    input logic rst_n,
    input logic rst_sync_n
);

  // The first edge may come before any reset has been seen, so the checks
  // start one edge in. The flag needs its declared value for that.
  /* verilator lint_off PROCASSINIT */
  bit started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) started <= 1'b1;

  // Assertion follows rst_n at once
  a_assert_async :
  assert property (@(posedge clk) disable iff (!started) !rst_n |-> !rst_sync_n)
  else $error("rst_sync_n high while rst_n is low");

  // Release after exactly two rising edges
  a_release_two :
  assert property (@(posedge clk) disable iff (!started)
      $past(rst_n, 2) && $past(rst_n) && rst_n |-> rst_sync_n)
  else $error("rst_sync_n still low two edges after rst_n rose");

  a_release_not_early :
  assert property (@(posedge clk) disable iff (!started)
      rst_sync_n |-> $past(rst_n) && $past(rst_n, 2))
  else $error("rst_sync_n released before two edges of rst_n high");

  c_release :
  cover property (@(posedge clk) disable iff (!started) $rose(rst_sync_n));

endmodule

bind lvr_rst_sync lvr_rst_sync_chk u_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .rst_sync_n(rst_sync_n)
);
