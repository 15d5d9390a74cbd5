`default_nettype none

// Shared 18x18 signed multiplier of the compensator, two stages
module lvr_comp_mac (
    clk,
    rst_n,
    mac_coef,
    mac_data,
    mac_prod
);

  // The shared include file defines more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "lvr_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer HALF_W = LVR_COEF_W / 2;
  localparam integer PP_W = LVR_COEF_W + HALF_W + 1;

  input wire clk;
  input wire rst_n;
  input wire [LVR_COEF_W-1:0] mac_coef;
  input wire [LVR_COEF_W-1:0] mac_data;
  output reg signed [LVR_PROD_W-1:0] mac_prod;

  reg signed  [PP_W-1:0] mac_pp_hi_s1;
  reg signed  [PP_W-1:0] mac_pp_lo_s1;
  wire signed [PP_W-1:0] mac_pp_hi;
  wire signed [PP_W-1:0] mac_pp_lo;

  // Partial products over the signed upper and unsigned lower half
  assign mac_pp_hi = $signed(
      mac_coef
  ) * $signed(
      {mac_data[LVR_COEF_W-1], mac_data[LVR_COEF_W-1:HALF_W]}
  );
  assign mac_pp_lo = $signed(mac_coef) * $signed({1'b0, mac_data[HALF_W-1:0]});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_pp_hi_s1 <= {PP_W{1'b0}};
      mac_pp_lo_s1 <= {PP_W{1'b0}};
      mac_prod <= {LVR_PROD_W{1'b0}};
    end else begin
      mac_pp_hi_s1 <= mac_pp_hi;
      mac_pp_lo_s1 <= mac_pp_lo;
      mac_prod <= ($signed(
          {{(LVR_PROD_W - PP_W) {mac_pp_hi_s1[PP_W-1]}}, mac_pp_hi_s1}
      ) <<< HALF_W) + $signed(
          {{(LVR_PROD_W - PP_W) {mac_pp_lo_s1[PP_W-1]}}, mac_pp_lo_s1}
      );
    end
  end

endmodule

`default_nettype wire
