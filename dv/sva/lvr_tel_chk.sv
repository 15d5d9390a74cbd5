// Telemetry and loop identification checks
module lvr_tel_chk #(
    parameter int NUM_RAILS  = 1,
    parameter int NUM_PHASES = 6
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   efe_valid,
    input logic [            1:0] efe_rail,
    input logic [  NUM_RAILS-1:0] prot_run,
    input logic [NUM_RAILS*7-1:0] prot_fault_status,
    input logic [  NUM_RAILS-1:0] comp_swap_taken,
    input logic [  NUM_RAILS-1:0] nlt_hold,
    input logic                   reg_tel_wr,
    input logic [           11:0] reg_tel_addr,
    input logic [           31:0] reg_tel_wdata,
    input logic [NUM_RAILS*18-1:0] tel_inj,
    input logic                   tel_irq,
    input logic [            1:0] lid_state,
    input logic                   lid_rail,
    input logic [            2:0] lid_cause,
    input logic [            3:0] tel_status,
    input logic [            3:0] tel_mask,
    input logic                   frame_start,
    input logic [            1:0] seq_stage,
    input logic                   op_valid_s1,
    input logic [            3:0] op_kind_s1,
    input logic                   op_valid_s2,
    input logic [            3:0] op_kind_s2,
    input logic                   op_valid_s3,
    input logic [            3:0] op_kind_s3,
    input logic [            3:0] op_kind_s4,
    input logic                   we_valid_s5
);

  localparam int INJ_W = 18;
  localparam logic [1:0] S_IDLE = 2'd0;
  localparam logic [1:0] S_ARM = 2'd1;
  localparam logic [1:0] S_RUN = 2'd2;
  localparam logic [1:0] S_STOP = 2'd3;
  localparam logic [1:0] L_DONE = 2'd3;
  localparam logic [3:0] K_INJ = 4'd9;
  localparam int ST_ABORT = 1;

  // Abort conditions of the measured rail, from the unit's inputs
  wire active = (lid_state == S_ARM) || (lid_state == S_RUN);
  wire sample = efe_valid && (efe_rail == 2'(lid_rail));
  // A rail the build does not have reads as stopped
  wire [13:0] fault_all = 14'(prot_fault_status);
  wire [1:0] run_all = 2'(prot_run);
  wire [1:0] swap_all = 2'(comp_swap_taken);
  wire [1:0] nlt_all = 2'(nlt_hold);
  wire fault = |fault_all[lid_rail*7+:7];
  wire stop = !run_all[lid_rail];
  logic sw_abort;

  // A software abort acts in the cycle after its write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sw_abort <= 1'b0;
    else sw_abort <= reg_tel_wr && (reg_tel_addr[11:2] == 10'h010) && reg_tel_wdata[2];
  end

  wire any_abort = fault || stop || swap_all[lid_rail] || nlt_all[lid_rail] || sw_abort;

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    wire [INJ_W-1:0] inj = tel_inj[r*INJ_W+:INJ_W];
    logic [INJ_W-1:0] inj_q;
    logic sample_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        inj_q <= '0;
        sample_q <= 1'b0;
      end else begin
        inj_q <= inj;
        sample_q <= efe_valid && (efe_rail == 2'(r));
      end
    end

    // The injection of a rail changes only after a sample of that rail
    assert property (@(posedge clk) disable iff (!rst_n) (inj != inj_q) |-> sample_q)
    else $error("rail %0d: tel_inj changed without a sample", r);

    // Only the measured rail, and only while measuring or stopping
    assert property (@(posedge clk) disable iff (!rst_n)
        ((lid_state == S_IDLE) || (32'(lid_rail) != r)) |-> (inj == '0))
    else $error("rail %0d: injection %0d outside a measurement", r, $signed(inj));
  end

  // Every abort condition ends ARM and RUN in the next cycle and raises
  // LID_ABORT one cycle later
  assert property (@(posedge clk) disable iff (!rst_n)
      active && any_abort |=> (lid_state == S_IDLE) || (lid_state == S_STOP))
  else $error("abort condition did not stop the measurement");

  assert property (@(posedge clk) disable iff (!rst_n)
      active && any_abort |=> ##1 tel_status[ST_ABORT])
  else $error("abort condition did not set LID_ABORT");

  assert property (@(posedge clk) disable iff (!rst_n)
      active && fault |=> (lid_cause == 3'd1))
  else $error("fault abort with cause %0d", lid_cause);

  // STOP removes the injection at the rail's next sample
  assert property (@(posedge clk) disable iff (!rst_n)
      (lid_state == S_STOP) && sample |=> (lid_state == S_IDLE) &&
      (tel_inj[lid_rail*INJ_W+:INJ_W] == '0))
  else $error("STOP did not zero the injection at the sample");

  // The frame list and its pipeline are empty when the next frame starts
  wire list_s1 = op_valid_s1 && (op_kind_s1 < K_INJ);
  wire list_s2 = op_valid_s2 && (op_kind_s2 < K_INJ);
  wire list_s3 = op_valid_s3 && (op_kind_s3 < K_INJ);
  wire list_s4 = op_kind_s4 < K_INJ;

  assert property (@(posedge clk) disable iff (!rst_n)
      frame_start |-> (seq_stage == L_DONE) && !list_s1 && !list_s2 && !list_s3 && !list_s4 &&
      !we_valid_s5)
  else $error("frame list still running at the frame start");

  assert property (@(posedge clk) disable iff (!rst_n) tel_irq == |(tel_status & tel_mask))
  else $error("tel_irq does not follow TEL_STATUS and TEL_IRQ_MASK");

  cover property (@(posedge clk) disable iff (!rst_n) tel_status[0]);
  cover property (@(posedge clk) disable iff (!rst_n) active && fault);
  cover property (@(posedge clk) disable iff (!rst_n) active && stop);
  cover property (@(posedge clk) disable iff (!rst_n) (lid_state == S_STOP) && sample);

endmodule

// Energy of one rail: every completed addition equals the saturated sum
module lvr_tel_rail_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 7:0] acc_sel,
    input logic [63:0] tel_energy,
    input logic [25:0] tel_pin,
    input logic        tel_esat
);

  localparam int ELO = 6;
  localparam int EHI = 7;

  logic [63:0] e_start;
  logic [25:0] pin;
  logic signed [64:0] sum;
  logic [63:0] e_expect;
  logic sat_expect;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e_start <= '0;
      pin <= '0;
    end else if (acc_sel[ELO]) begin
      e_start <= tel_energy;
      pin <= tel_pin;
    end
  end

  always_comb begin
    sum = $signed({e_start[63], e_start}) + 65'($signed(pin));
    sat_expect = sum[64] != sum[63];
    e_expect = !sat_expect ? sum[63:0] : sum[64] ? {1'b1, 63'd0} : {1'b0, {63{1'b1}}};
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      acc_sel[EHI] |=> (tel_energy == $past(e_expect)) && (tel_esat == $past(sat_expect)))
  else $error("energy %0d after adding %0d to %0d", $signed(tel_energy), $signed(pin), $signed(e_start));

  assert property (@(posedge clk) disable iff (!rst_n) tel_esat |-> $past(acc_sel[EHI]))
  else $error("E_SAT without an energy addition");

  cover property (@(posedge clk) disable iff (!rst_n) acc_sel[EHI]);

endmodule

bind lvr_tel lvr_tel_chk #(
    .NUM_RAILS (NUM_RAILS),
    .NUM_PHASES(NUM_PHASES)
) u_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .efe_valid        (efe_valid),
    .efe_rail         (efe_rail),
    .prot_run         (prot_run),
    .prot_fault_status(prot_fault_status),
    .comp_swap_taken  (comp_swap_taken),
    .nlt_hold         (nlt_hold),
    .reg_tel_wr       (reg_tel_wr),
    .reg_tel_addr     (reg_tel_addr),
    .reg_tel_wdata    (reg_tel_wdata),
    .tel_inj          (tel_inj),
    .tel_irq          (tel_irq),
    .lid_state        (lid_state),
    .lid_rail         (lid_rail[0]),
    .lid_cause        (lid_cause),
    .tel_status       (tel_status),
    .tel_mask         (tel_mask),
    .frame_start      (tel_frame_start),
    .seq_stage        (seq_stage),
    .op_valid_s1      (op_valid_s1),
    .op_kind_s1       (op_kind_s1),
    .op_valid_s2      (op_valid_s2),
    .op_kind_s2       (op_kind_s2),
    .op_valid_s3      (op_valid_s3),
    .op_kind_s3       (op_kind_s3),
    .op_kind_s4       (op_kind_s4),
    .we_valid_s5      (we_valid_s5)
);

bind lvr_tel_rail lvr_tel_rail_chk u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .acc_sel    (acc_sel),
    .tel_energy (tel_energy),
    .tel_pin    (tel_pin),
    .tel_esat   (tel_esat)
);
