`default_nettype none

// Synthesized netlist of one build beside its RTL, driven by the same inputs.
// The netlist drives the harness, while the RTL copy carries the stream
// monitor that the scoreboard needs. Every output of the two is compared on
// each clock after reset, and the first difference stops the simulation.
module lvr_gate_top #(
    parameter integer NUM_RAILS  = 1,
    parameter integer NUM_PHASES = 6
) (
    clk,
    rst_n,
    irq,
    paddr,
    psel,
    penable,
    pwrite,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    eadc_valid,
    eadc_data,
    eadc_chan,
    dac_code,
    iadc_valid,
    iadc_data,
    iadc_chan,
    istrobe,
    vadc_valid,
    vadc_data,
    vadc_chan,
    tadc_valid,
    tadc_data,
    tadc_chan,
    pwm_level,
    pwm_drive,
    stage_en,
    fine_code
);

  `include "lvr_params.vh"

  localparam integer APB_STRB_W = LVR_APB_DW / 8;
  localparam integer APB_PROT_W = 3;
  localparam integer DAC_ALL_W = NUM_RAILS * LVR_DAC_W;
  localparam integer FINE_ALL_W = NUM_PHASES * LVR_FINE_W;
  localparam integer OUT_W = 1 + LVR_APB_DW + 2 + DAC_ALL_W + 4 * NUM_PHASES + FINE_ALL_W;

  input wire clk;
  input wire rst_n;
  output wire irq;

  input wire [LVR_APB_AW-1:0] paddr;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [LVR_APB_DW-1:0] pwdata;
  input wire [APB_STRB_W-1:0] pstrb;
  input wire [APB_PROT_W-1:0] pprot;
  output wire [LVR_APB_DW-1:0] prdata;
  output wire pready;
  output wire pslverr;

  input wire eadc_valid;
  input wire [LVR_EADC_W-1:0] eadc_data;
  input wire [LVR_RAIL_CH_W-1:0] eadc_chan;
  output wire [DAC_ALL_W-1:0] dac_code;

  input wire iadc_valid;
  input wire [LVR_IADC_W-1:0] iadc_data;
  input wire [LVR_PH_CH_W-1:0] iadc_chan;
  output wire [NUM_PHASES-1:0] istrobe;
  input wire vadc_valid;
  input wire [LVR_VIN_W-1:0] vadc_data;
  input wire [LVR_RAIL_CH_W-1:0] vadc_chan;
  input wire tadc_valid;
  input wire [LVR_TADC_W-1:0] tadc_data;
  input wire [LVR_PH_CH_W-1:0] tadc_chan;

  output wire [NUM_PHASES-1:0] pwm_level;
  output wire [NUM_PHASES-1:0] pwm_drive;
  output wire [NUM_PHASES-1:0] stage_en;
  output wire [FINE_ALL_W-1:0] fine_code;

  wire rtl_irq;
  wire [LVR_APB_DW-1:0] rtl_prdata;
  wire rtl_pready;
  wire rtl_pslverr;
  wire [DAC_ALL_W-1:0] rtl_dac_code;
  wire [NUM_PHASES-1:0] rtl_istrobe;
  wire [NUM_PHASES-1:0] rtl_pwm_level;
  wire [NUM_PHASES-1:0] rtl_pwm_drive;
  wire [NUM_PHASES-1:0] rtl_stage_en;
  wire [FINE_ALL_W-1:0] rtl_fine_code;

  // Netlist
  `LVR_GATE u_gate (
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

  // RTL with the monitor bound inside
  `LVR_RTL u_rtl (
      .clk(clk),
      .rst_n(rst_n),
      .irq(rtl_irq),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(rtl_prdata),
      .pready(rtl_pready),
      .pslverr(rtl_pslverr),
      .eadc_valid(eadc_valid),
      .eadc_data(eadc_data),
      .eadc_chan(eadc_chan),
      .dac_code(rtl_dac_code),
      .iadc_valid(iadc_valid),
      .iadc_data(iadc_data),
      .iadc_chan(iadc_chan),
      .istrobe(rtl_istrobe),
      .vadc_valid(vadc_valid),
      .vadc_data(vadc_data),
      .vadc_chan(vadc_chan),
      .tadc_valid(tadc_valid),
      .tadc_data(tadc_data),
      .tadc_chan(tadc_chan),
      .pwm_level(rtl_pwm_level),
      .pwm_drive(rtl_pwm_drive),
      .stage_en(rtl_stage_en),
      .fine_code(rtl_fine_code)
  );

  // Output comparison
  wire [OUT_W-1:0] gate_outputs;
  wire [OUT_W-1:0] rtl_outputs;

  assign gate_outputs = {
    irq, prdata, pready, pslverr, dac_code, istrobe, pwm_level, pwm_drive, stage_en, fine_code
  };
  assign rtl_outputs = {
    rtl_irq,
    rtl_prdata,
    rtl_pready,
    rtl_pslverr,
    rtl_dac_code,
    rtl_istrobe,
    rtl_pwm_level,
    rtl_pwm_drive,
    rtl_stage_en,
    rtl_fine_code
  };

  always @(posedge clk) begin
    if (rst_n && gate_outputs != rtl_outputs) begin
      $display("gate netlist outputs differ from RTL: netlist %h, RTL %h", gate_outputs,
               rtl_outputs);
      $fatal(1, "gate netlist and RTL disagree");
    end
  end

endmodule

`default_nettype wire
