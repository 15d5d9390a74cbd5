`timescale 1ns / 10ps
`default_nettype none

// Reset from unknown state on a synthesized netlist of either build
module lvr_gate_reset_tb;

  `include "lvr_params.vh"

  parameter integer NUM_RAILS = 1;
  parameter integer NUM_PHASES = 6;

  localparam integer APB_STRB_W = LVR_APB_DW / 8;
  localparam integer APB_PROT_W = 3;
  localparam real HALF_PERIOD_NS = 1.25;
  localparam integer RESET_CYCLES = 8;
  localparam integer CHECK_CYCLES = 2000;

  reg clk;
  reg rst_n;
  wire irq;

  reg [LVR_APB_AW-1:0] paddr;
  reg psel;
  reg penable;
  reg pwrite;
  reg [LVR_APB_DW-1:0] pwdata;
  reg [APB_STRB_W-1:0] pstrb;
  reg [APB_PROT_W-1:0] pprot;
  wire [LVR_APB_DW-1:0] prdata;
  wire pready;
  wire pslverr;

  reg eadc_valid;
  reg [LVR_EADC_W-1:0] eadc_data;
  reg [LVR_RAIL_CH_W-1:0] eadc_chan;
  wire [NUM_RAILS*LVR_DAC_W-1:0] dac_code;

  reg iadc_valid;
  reg [LVR_IADC_W-1:0] iadc_data;
  reg [LVR_PH_CH_W-1:0] iadc_chan;
  wire [NUM_PHASES-1:0] istrobe;
  reg vadc_valid;
  reg [LVR_VIN_W-1:0] vadc_data;
  reg [LVR_RAIL_CH_W-1:0] vadc_chan;
  reg tadc_valid;
  reg [LVR_TADC_W-1:0] tadc_data;
  reg [LVR_PH_CH_W-1:0] tadc_chan;

  wire [NUM_PHASES-1:0] pwm_level;
  wire [NUM_PHASES-1:0] pwm_drive;
  wire [NUM_PHASES-1:0] stage_en;
  wire [NUM_PHASES*LVR_FINE_W-1:0] fine_code;

  `LVR_DUT u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .irq(irq),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .eadc_valid(eadc_valid),
      .eadc_data(eadc_data),
      .eadc_chan(eadc_chan),
      .dac_code(dac_code),
      .iadc_valid(iadc_valid),
      .iadc_data(iadc_data),
      .iadc_chan(iadc_chan),
      .istrobe(istrobe),
      .vadc_valid(vadc_valid),
      .vadc_data(vadc_data),
      .vadc_chan(vadc_chan),
      .tadc_valid(tadc_valid),
      .tadc_data(tadc_data),
      .tadc_chan(tadc_chan),
      .pwm_level(pwm_level),
      .pwm_drive(pwm_drive),
      .stage_en(stage_en),
      .fine_code(fine_code)
  );

  // Clock
  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD_NS) clk = ~clk;
  end

  // Control outputs, each checked for unknown bits
  function integer unknown_outputs;
    input dummy;
    begin
      unknown_outputs = 0;
      if (^pwm_level === 1'bx) begin
        $display("unknown pwm_level %b", pwm_level);
        unknown_outputs = unknown_outputs + 1;
      end
      if (^pwm_drive === 1'bx) begin
        $display("unknown pwm_drive %b", pwm_drive);
        unknown_outputs = unknown_outputs + 1;
      end
      if (^stage_en === 1'bx) begin
        $display("unknown stage_en %b", stage_en);
        unknown_outputs = unknown_outputs + 1;
      end
      if (^fine_code === 1'bx) begin
        $display("unknown fine_code %b", fine_code);
        unknown_outputs = unknown_outputs + 1;
      end
      if (^istrobe === 1'bx) begin
        $display("unknown istrobe %b", istrobe);
        unknown_outputs = unknown_outputs + 1;
      end
      if (^dac_code === 1'bx) begin
        $display("unknown dac_code %b", dac_code);
        unknown_outputs = unknown_outputs + 1;
      end
      if (^{pready, pslverr, irq} === 1'bx) begin
        $display("unknown pready %b pslverr %b irq %b", pready, pslverr, irq);
        unknown_outputs = unknown_outputs + 1;
      end
    end
  endfunction

  integer cycle;
  integer failures;

  // Every flop starts unknown; inputs idle and known
  initial begin
    rst_n = 1'b0;
    paddr = {LVR_APB_AW{1'b0}};
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = {LVR_APB_DW{1'b0}};
    pstrb = {APB_STRB_W{1'b0}};
    pprot = {APB_PROT_W{1'b0}};
    eadc_valid = 1'b0;
    eadc_data = {LVR_EADC_W{1'b0}};
    eadc_chan = {LVR_RAIL_CH_W{1'b0}};
    iadc_valid = 1'b0;
    iadc_data = {LVR_IADC_W{1'b0}};
    iadc_chan = {LVR_PH_CH_W{1'b0}};
    vadc_valid = 1'b0;
    vadc_data = {LVR_VIN_W{1'b0}};
    vadc_chan = {LVR_RAIL_CH_W{1'b0}};
    tadc_valid = 1'b0;
    tadc_data = {LVR_TADC_W{1'b0}};
    tadc_chan = {LVR_PH_CH_W{1'b0}};
    failures = 0;

    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // From the release on, every control output must be known
    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (unknown_outputs(1'b0) != 0) begin
        failures = failures + 1;
        if (failures == 1) $display("first unknown output %0d cycles after reset", cycle);
      end
    end

    if (failures == 0) $display("RESULT gate_reset_x_%0dr%0dp PASS", NUM_RAILS, NUM_PHASES);
    else
      $display("RESULT gate_reset_x_%0dr%0dp FAIL unknown outputs in %0d of %0d cycles", NUM_RAILS,
               NUM_PHASES, failures, CHECK_CYCLES);
    $finish;
  end

endmodule

`default_nettype wire
