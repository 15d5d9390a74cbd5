`default_nettype none

// Trigger and turn tests of one rail's error sample: magnitude against the
// thresholds and slope against the references of K samples back. The tests
// run on the raw code and on both full-scale codes at once, and the
// saturation clamp only picks a result.
//
// The module keeps its own hierarchy in synthesis. The error port arrives
// late in the cycle, which the mapper cannot see in the flattened unit, and
// there it turns these compares into ripple chains to save area. Kept apart,
// the compares are the module's longest paths and are mapped for depth.
(* keep_hierarchy *)
module lvr_nlt_tests (
    err,
    lift,
    drop,
    umag,
    omag_neg,
    exit_hi,
    exit_lo,
    up_ref,
    dn_ref,
    turn_ref,
    under,
    over,
    back_hi,
    back_lo
);

  // Shared include files define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "lvr_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CMP_W = LVR_ERR_W + 1;
  localparam integer REF_W = CMP_W + 1;
  localparam signed [CMP_W-1:0] FULL_POS_X = 19'sd4096;
  localparam signed [CMP_W-1:0] FULL_NEG_X = -19'sd4096;
  localparam integer TEST_W = 4;
  localparam integer TEST_UNDER = 0;
  localparam integer TEST_OVER = 1;
  localparam integer TEST_BACK_HI = 2;
  localparam integer TEST_BACK_LO = 3;

  input wire [LVR_ERR_W-1:0] err;
  input wire lift;
  input wire drop;
  input wire signed [CMP_W-1:0] umag;
  input wire signed [CMP_W-1:0] omag_neg;
  input wire signed [CMP_W-1:0] exit_hi;
  input wire signed [CMP_W-1:0] exit_lo;
  input wire signed [REF_W-1:0] up_ref;
  input wire signed [REF_W-1:0] dn_ref;
  input wire signed [REF_W-1:0] turn_ref;
  output wire under;
  output wire over;
  output wire back_hi;
  output wire back_lo;

  // All four tests on one code
  function [TEST_W-1:0] tests_of;
    input signed [CMP_W-1:0] code;
    reg signed [REF_W-1:0] code_ref;
    begin
      code_ref = {code[CMP_W-1], code};
      tests_of[TEST_UNDER] = (code >= umag) && (code_ref >= up_ref);
      tests_of[TEST_OVER] = (code <= omag_neg) && (code_ref <= dn_ref);
      tests_of[TEST_BACK_HI] = (code <= exit_hi) && (code_ref <= turn_ref);
      tests_of[TEST_BACK_LO] = (code >= exit_lo) && (code_ref >= turn_ref);
    end
  endfunction

  wire signed [CMP_W-1:0] raw_x = $signed({err[LVR_ERR_W-1], err});
  wire [TEST_W-1:0] test_raw = tests_of(raw_x);
  wire [TEST_W-1:0] test_pos = tests_of(FULL_POS_X);
  wire [TEST_W-1:0] test_neg = tests_of(FULL_NEG_X);
  wire [TEST_W-1:0] test = lift ? test_pos : (drop ? test_neg : test_raw);

  assign under = test[TEST_UNDER];
  assign over = test[TEST_OVER];
  assign back_hi = test[TEST_BACK_HI];
  assign back_lo = test[TEST_BACK_LO];

endmodule

`default_nettype wire
