`default_nettype none

// One step of the exponential current filter, f + floor(((I << FRAC) - f) / 2^k)
module lvr_filt_step #(
    parameter integer IN_W    = 20,
    parameter integer FRAC    = 15,
    parameter integer ACC_W   = 36,
    parameter integer SHIFT_W = 4
) (
    filt_old,
    filt_total,
    filt_shift,
    filt_new
);

  input wire [ACC_W-1:0] filt_old;
  input wire [IN_W-1:0] filt_total;
  input wire [SHIFT_W-1:0] filt_shift;
  output wire [ACC_W-1:0] filt_new;

  // The scaled total has FRAC zero bits, so for k up to FRAC the floor of
  // the difference splits into (I << FRAC) >>> k, minus f >>> k, minus one
  // more when the low k bits of f are not zero, and the update is one
  // three-input add.
  wire [ACC_W-1:0] filt_wide = {{(ACC_W - IN_W) {filt_total[IN_W-1]}}, filt_total};
  wire signed [ACC_W-1:0] filt_scaled = filt_wide << FRAC;
  wire signed [ACC_W-1:0] filt_in = filt_scaled >>> filt_shift;
  wire signed [ACC_W-1:0] filt_high = $signed(filt_old) >>> filt_shift;
  wire [ACC_W-1:0] filt_low_mask = ~({ACC_W{1'b1}} << filt_shift);
  wire filt_exact = (filt_old & filt_low_mask) == {ACC_W{1'b0}};

  assign filt_new = filt_old + filt_in + ~filt_high + {{(ACC_W - 1) {1'b0}}, filt_exact};

endmodule

`default_nettype wire
