`default_nettype none

// Sum of the balance integrators of each rail, as a four-level adder tree
// with a register after every level
module lvr_bal_sum #(
    parameter integer NUM_RAILS  = 1,
    parameter integer NUM_PHASES = 6,
    parameter integer IN_W       = 23
) (
    clk,
    rst_n,
    phase_rail,
    value,
    sum
);

  localparam integer R = NUM_RAILS;
  localparam integer N = NUM_PHASES;
  localparam integer LEAVES = 16;
  localparam integer SUM_W = IN_W + 4;

  input wire clk;
  input wire rst_n;
  input wire [N-1:0] phase_rail;
  input wire [N*IN_W-1:0] value;
  output wire [R*SUM_W-1:0] sum;

  genvar r;
  genvar i;
  generate
    for (r = 0; r < R; r = r + 1) begin : g_rail
      wire [LEAVES*SUM_W-1:0] leaf;
      reg [8*SUM_W-1:0] level1;
      reg [4*SUM_W-1:0] level2;
      reg [2*SUM_W-1:0] level3;
      reg [SUM_W-1:0] level4;

      // Phases of this rail, sign-extended, zero elsewhere
      for (i = 0; i < LEAVES; i = i + 1) begin : g_leaf
        if (i < N) begin : g_phase
          wire on_rail = (phase_rail[i] ? 1 : 0) == r;
          wire [IN_W-1:0] phase_value = value[i*IN_W+:IN_W];
          assign leaf[i*SUM_W+:SUM_W] = on_rail ?
              {{(SUM_W - IN_W) {phase_value[IN_W-1]}}, phase_value} : {SUM_W{1'b0}};
        end else begin : g_pad
          assign leaf[i*SUM_W+:SUM_W] = {SUM_W{1'b0}};
        end
      end

      always @(posedge clk or negedge rst_n) begin : tree
        integer k;
        if (!rst_n) begin
          level1 <= {(8 * SUM_W) {1'b0}};
          level2 <= {(4 * SUM_W) {1'b0}};
          level3 <= {(2 * SUM_W) {1'b0}};
          level4 <= {SUM_W{1'b0}};
        end else begin
          for (k = 0; k < 8; k = k + 1) begin
            level1[k*SUM_W+:SUM_W] <= leaf[2*k*SUM_W+:SUM_W] + leaf[(2*k+1)*SUM_W+:SUM_W];
          end
          for (k = 0; k < 4; k = k + 1) begin
            level2[k*SUM_W+:SUM_W] <= level1[2*k*SUM_W+:SUM_W] + level1[(2*k+1)*SUM_W+:SUM_W];
          end
          for (k = 0; k < 2; k = k + 1) begin
            level3[k*SUM_W+:SUM_W] <= level2[2*k*SUM_W+:SUM_W] + level2[(2*k+1)*SUM_W+:SUM_W];
          end
          level4 <= level3[SUM_W-1:0] + level3[2*SUM_W-1:SUM_W];
        end
      end

      assign sum[r*SUM_W+:SUM_W] = level4;
    end
  endgenerate

endmodule

`default_nettype wire
