`default_nettype none

// Reset synchronizer: asserts asynchronously, releases after two rising
// edges of clk. This is the only synchronizer in the block.
module lvr_rst_sync (
    input  wire clk,
    input  wire rst_n,
    output wire rst_sync_n
);

  reg rst_meta_s1;
  reg rst_hold_s2;

  // The first flop may go metastable on release, so its output is only
  // ever sampled by the second flop.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_meta_s1 <= 1'b0;
      rst_hold_s2 <= 1'b0;
    end else begin
      rst_meta_s1 <= 1'b1;
      rst_hold_s2 <= rst_meta_s1;
    end
  end

  assign rst_sync_n = rst_hold_s2;

endmodule

`default_nettype wire
