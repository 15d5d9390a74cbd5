`default_nettype none

// Small build: one rail and six phases
module lvr_small (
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

  // The wrapper needs only the port widths of the include file
  /* verilator lint_off UNUSEDPARAM */
  `include "lvr_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NUM_RAILS = 1;
  localparam integer NUM_PHASES = 6;
  localparam integer APB_STRB_W = LVR_APB_DW / 8;
  localparam integer APB_PROT_W = 3;

  // Clock, reset and interrupt
  input wire clk;
  input wire rst_n;
  output wire irq;

  // APB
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

  // Error ADC and reference DAC
  input wire eadc_valid;
  input wire [LVR_EADC_W-1:0] eadc_data;
  input wire [LVR_RAIL_CH_W-1:0] eadc_chan;
  output wire [NUM_RAILS*LVR_DAC_W-1:0] dac_code;

  // Current, Vin and temperature ADCs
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

  // Power stages
  output wire [NUM_PHASES-1:0] pwm_level;
  output wire [NUM_PHASES-1:0] pwm_drive;
  output wire [NUM_PHASES-1:0] stage_en;
  output wire [NUM_PHASES*LVR_FINE_W-1:0] fine_code;

  lvr_top #(
      .NUM_RAILS (NUM_RAILS),
      .NUM_PHASES(NUM_PHASES)
  ) u_top (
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

endmodule

`default_nettype wire
