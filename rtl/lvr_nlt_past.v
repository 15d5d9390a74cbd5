`default_nettype none

// Output and total K samples back, picked from the histories, and the
// output plus and minus the slope thresholds. Like lvr_nlt_tests, the module
// keeps its own hierarchy in synthesis so that its pick and adds are mapped
// for depth: K and the thresholds come from register ports that arrive late
// in the cycle.
(* keep_hierarchy *)
module lvr_nlt_past #(
    parameter integer HIST = 7
) (
    hist,
    thist,
    k_index,
    uslope,
    oslope,
    past,
    up_pre,
    dn_pre,
    tpast
);

  // Shared include files define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "lvr_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CMP_W = LVR_ERR_W + 1;
  localparam integer REF_W = CMP_W + 1;

  input wire [HIST*CMP_W-1:0] hist;
  input wire [HIST*LVR_ITOT_W-1:0] thist;
  input wire [LVR_NLT_K_W-1:0] k_index;
  input wire signed [REF_W-1:0] uslope;
  input wire signed [REF_W-1:0] oslope;
  output wire signed [REF_W-1:0] past;
  output wire signed [REF_W-1:0] up_pre;
  output wire signed [REF_W-1:0] dn_pre;
  output reg [LVR_ITOT_W-1:0] tpast;

  // Entry j holds sample n-1-j
  reg [CMP_W-1:0] past_w;
  integer j;

  always @(*) begin
    past_w = hist[CMP_W-1:0];
    tpast  = thist[LVR_ITOT_W-1:0];
    for (j = 1; j < HIST; j = j + 1) begin
      if (k_index == j[LVR_NLT_K_W-1:0]) begin
        past_w = hist[j*CMP_W+:CMP_W];
        tpast  = thist[j*LVR_ITOT_W+:LVR_ITOT_W];
      end
    end
  end

  assign past   = $signed({past_w[CMP_W-1], past_w});
  assign up_pre = past + uslope;
  assign dn_pre = past - oslope;

endmodule

`default_nettype wire
