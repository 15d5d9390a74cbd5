`default_nettype none

// Sums of one error sample for the load estimate: the slope against the
// output of K samples back, and the sum and difference of the rail totals at
// the slope's two ends. Like lvr_nlt_tests, the module keeps its own
// hierarchy in synthesis so that the adds are mapped for depth: the error
// and the total come from ports that arrive late in the cycle.
(* keep_hierarchy *)
module lvr_nlt_sample (
    e_ref,
    turn_ref,
    total,
    tpast,
    slope,
    tsum,
    tdiff
);

  // Shared include files define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "lvr_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CMP_W = LVR_ERR_W + 1;
  localparam integer REF_W = CMP_W + 1;
  localparam integer TSUM_W = LVR_ITOT_W + 1;

  input wire signed [REF_W-1:0] e_ref;
  input wire signed [REF_W-1:0] turn_ref;
  input wire signed [LVR_ITOT_W-1:0] total;
  input wire signed [LVR_ITOT_W-1:0] tpast;
  output wire signed [REF_W-1:0] slope;
  output wire signed [TSUM_W-1:0] tsum;
  output wire signed [TSUM_W-1:0] tdiff;

  wire signed [TSUM_W-1:0] total_x = {total[LVR_ITOT_W-1], total};
  wire signed [TSUM_W-1:0] tpast_x = {tpast[LVR_ITOT_W-1], tpast};

  assign slope = e_ref - turn_ref;
  assign tsum  = total_x + tpast_x;
  assign tdiff = total_x - tpast_x;

endmodule

`default_nettype wire
