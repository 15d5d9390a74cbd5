// Converter channel gate checks
module lvr_cvt_gate_chk #(
    parameter int CH_W   = 2,
    parameter int NUM_CH = 1
) (
    input logic            valid,
    input logic [CH_W-1:0] chan,
    input logic            ok,
    input logic            drop
);

  // The gate has no clock, so these are immediate assertions. Each output is
  // checked against the channel limit, and together they split valid.
  always_comb begin
    a_ok : assert (ok == (valid && int'(chan) < NUM_CH))
    else $error("ok %0b for valid %0b chan %0d", ok, valid, chan);
    a_drop : assert (drop == (valid && int'(chan) >= NUM_CH))
    else $error("drop %0b for valid %0b chan %0d", drop, valid, chan);
    a_split : assert (!(ok && drop) && ((ok || drop) == valid))
    else $error("ok and drop do not split valid");
  end

endmodule

bind lvr_cvt_gate lvr_cvt_gate_chk #(
    .CH_W  (CH_W),
    .NUM_CH(NUM_CH)
) u_chk (
    .valid(valid),
    .chan (chan),
    .ok   (ok),
    .drop (drop)
);
