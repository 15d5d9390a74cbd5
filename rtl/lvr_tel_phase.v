`default_nettype none

// Telemetry storage of one phase: its latest current record, window sum,
// average and snapshot
module lvr_tel_phase #(
    parameter integer NUM_RAILS = 1
) (
    clk,
    rst_n,
    rec_en,
    rec_rail,
    rec_retire,
    rec_mid,
    rec_duty,
    rail_restart,
    rail_restart_round,
    rail_round,
    snap_take,
    acc_sel,
    acc_last,
    acc_sum,
    acc_base,
    win_sel,
    win_value,
    ph_mid,
    ph_duty,
    ph_rail,
    ph_snap
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lvr_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer R = NUM_RAILS;
  localparam integer RAIL_W = (R > 1) ? $clog2(R) : 1;
  localparam integer ACC_W = LVR_ACC_W;
  localparam integer SUM_W = LVR_I_W + 12;

  input wire clk;
  input wire rst_n;
  input wire rec_en;
  input wire [LVR_RAIL_CH_W-1:0] rec_rail;
  input wire rec_retire;
  input wire [LVR_I_W-1:0] rec_mid;
  input wire [LVR_DUTYQ_W-1:0] rec_duty;
  input wire [R-1:0] rail_restart;
  input wire [R*ACC_W-1:0] rail_restart_round;
  input wire [R*ACC_W-1:0] rail_round;
  input wire snap_take;
  input wire acc_sel;
  input wire acc_last;
  input wire [ACC_W-1:0] acc_sum;
  output wire [ACC_W-1:0] acc_base;
  input wire win_sel;
  input wire [LVR_I_W-1:0] win_value;
  output reg [LVR_I_W-1:0] ph_mid;
  output reg [LVR_DUTYQ_W-1:0] ph_duty;
  output reg [RAIL_W-1:0] ph_rail;
  output reg [LVR_I_W-1:0] ph_snap;

  // Latest record; a retirement leaves nothing for Pin
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ph_mid  <= {LVR_I_W{1'b0}};
      ph_duty <= {LVR_DUTYQ_W{1'b0}};
      ph_rail <= {RAIL_W{1'b0}};
    end else if (rec_en) begin
      ph_mid  <= rec_retire ? {LVR_I_W{1'b0}} : rec_mid;
      ph_duty <= rec_retire ? {LVR_DUTYQ_W{1'b0}} : rec_duty;
      ph_rail <= (R > 1) ? rec_rail[RAIL_W-1:0] : {RAIL_W{1'b0}};
    end
  end

  // Window sum and average
  reg  [  SUM_W-1:0] ph_sum;
  reg  [LVR_I_W-1:0] ph_avg;
  wire [  ACC_W-1:0] ph_restart_round = rail_restart_round[ph_rail*ACC_W+:ACC_W];
  wire [  ACC_W-1:0] ph_round = rail_round[ph_rail*ACC_W+:ACC_W];

  assign acc_base = acc_sel ? {{(ACC_W - SUM_W) {ph_sum[SUM_W-1]}}, ph_sum} : {ACC_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ph_sum <= {SUM_W{1'b0}};
    end else if (rail_restart[ph_rail]) begin
      ph_sum <= ph_restart_round[SUM_W-1:0];
    end else if (acc_sel) begin
      ph_sum <= acc_last ? ph_round[SUM_W-1:0] : acc_sum[SUM_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ph_avg <= {LVR_I_W{1'b0}};
    end else if (win_sel) begin
      ph_avg <= win_value;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ph_snap <= {LVR_I_W{1'b0}};
    end else if (snap_take) begin
      ph_snap <= ph_avg;
    end
  end

  wire unused_ok = &{
    1'b0, rec_rail, acc_sum[ACC_W-1:SUM_W], ph_restart_round[ACC_W-1:SUM_W], ph_round[ACC_W-1:SUM_W]
  };

endmodule

`default_nettype wire
