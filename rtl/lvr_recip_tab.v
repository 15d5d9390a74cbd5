`default_nettype none

// Reciprocal of a phase count, round(2^16 / n) for n = 1 to 16, else 0
module lvr_recip_tab (
    count,
    recip
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lvr_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer RECIP_W = 17;

  input wire [LVR_CNT_W-1:0] count;
  output reg [RECIP_W-1:0] recip;

  always @(*) begin
    case (count)
      5'd1: recip = 17'd65536;
      5'd2: recip = 17'd32768;
      5'd3: recip = 17'd21845;
      5'd4: recip = 17'd16384;
      5'd5: recip = 17'd13107;
      5'd6: recip = 17'd10923;
      5'd7: recip = 17'd9362;
      5'd8: recip = 17'd8192;
      5'd9: recip = 17'd7282;
      5'd10: recip = 17'd6554;
      5'd11: recip = 17'd5958;
      5'd12: recip = 17'd5461;
      5'd13: recip = 17'd5041;
      5'd14: recip = 17'd4681;
      5'd15: recip = 17'd4369;
      5'd16: recip = 17'd4096;
      default: recip = {RECIP_W{1'b0}};
    endcase
  end

endmodule

`default_nettype wire
