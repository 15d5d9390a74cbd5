`default_nettype none

// Converter channel check
module lvr_cvt_gate #(
    parameter integer CH_W   = 2,
    parameter integer NUM_CH = 1
) (
    input  wire            valid,
    input  wire [CH_W-1:0] chan,
    output wire            ok,
    output wire            drop
);

  // Compare at integer width so that NUM_CH = 2**CH_W still fits
  localparam integer INT_W = 32;
  localparam integer PAD_W = INT_W - CH_W;

  wire [INT_W-1:0] chan_wide;
  wire             chan_in_range;

  assign chan_wide = {{PAD_W{1'b0}}, chan};
  assign chan_in_range = chan_wide < NUM_CH;
  assign ok = valid & chan_in_range;
  assign drop = valid & ~chan_in_range;

endmodule

`default_nettype wire
