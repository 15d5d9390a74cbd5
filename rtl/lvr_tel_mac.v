`default_nettype none

// Telemetry multiplier: 18x18 signed in two stages, rounding constant added
// in the second
module lvr_tel_mac (
    clk,
    rst_n,
    mac_a,
    mac_b,
    mac_round,
    mac_prod
);

  localparam integer OP_W = 18;
  localparam integer HALF_W = OP_W / 2;
  localparam integer PP_W = OP_W + HALF_W + 1;
  localparam integer PROD_W = 2 * OP_W;

  input wire clk;
  input wire rst_n;
  input wire [OP_W-1:0] mac_a;
  input wire [OP_W-1:0] mac_b;
  input wire [PROD_W-1:0] mac_round;
  output reg signed [PROD_W-1:0] mac_prod;

  reg signed  [  PP_W-1:0] mac_pp_hi_s1;
  reg signed  [  PP_W-1:0] mac_pp_lo_s1;
  reg         [PROD_W-1:0] mac_round_s1;
  wire signed [  PP_W-1:0] mac_pp_hi;
  wire signed [  PP_W-1:0] mac_pp_lo;

  // Partial products over the signed upper and unsigned lower half
  assign mac_pp_hi = $signed(mac_a) * $signed({mac_b[OP_W-1], mac_b[OP_W-1:HALF_W]});
  assign mac_pp_lo = $signed(mac_a) * $signed({1'b0, mac_b[HALF_W-1:0]});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_pp_hi_s1 <= {PP_W{1'b0}};
      mac_pp_lo_s1 <= {PP_W{1'b0}};
      mac_round_s1 <= {PROD_W{1'b0}};
      mac_prod <= {PROD_W{1'b0}};
    end else begin
      mac_pp_hi_s1 <= mac_pp_hi;
      mac_pp_lo_s1 <= mac_pp_lo;
      mac_round_s1 <= mac_round;
      mac_prod <= ($signed(
          {{(PROD_W - PP_W) {mac_pp_hi_s1[PP_W-1]}}, mac_pp_hi_s1}
      ) <<< HALF_W) + $signed(
          {{(PROD_W - PP_W) {mac_pp_lo_s1[PP_W-1]}}, mac_pp_lo_s1}
      ) + $signed(
          mac_round_s1
      );
    end
  end

endmodule

`default_nettype wire
