`default_nettype none

// Read-only phase registers
module lvr_reg_phase #(
    parameter integer NUM_PHASES = 6
) (
    clk,
    rst_n,
    rd_phase,
    rd_reg,
    rd_data,
    rd_mapped,
    iadc_ok,
    iadc_data,
    iadc_chan,
    tadc_ok,
    tadc_data,
    tadc_chan,
    phm_active,
    phm_ramping,
    phm_offset,
    pwm_de,
    pwm_ph_ton_valid,
    pwm_ph_ton,
    prot_phase_fault,
    phase_map
);

  // Shared include files define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "lvr_params.vh"
  `include "lvr_regmap.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer N = NUM_PHASES;
  localparam integer DW = LVR_APB_DW;
  localparam integer REG_W = 2;
  localparam integer REGS = 1 << REG_W;
  localparam integer INDEX_W = 7;
  localparam [INDEX_W-1:0] PHASES = N[INDEX_W-1:0];

  // PH_STATUS and PH_SAMPLE layout
  localparam integer S_ACTIVE = 0;
  localparam integer S_RAMP = 1;
  localparam integer S_DE = 2;
  localparam integer S_FAULT = 3;
  localparam integer S_RAIL = 4;
  localparam integer F_TEMP = 16;

  // Word of each register within a phase block
  localparam integer R_STATUS = {{32 - REG_W{1'b0}}, LVR_P_STATUS[3:2]};
  localparam integer R_TON = {{32 - REG_W{1'b0}}, LVR_P_TON[3:2]};
  localparam integer R_SAMPLE = {{32 - REG_W{1'b0}}, LVR_P_SAMPLE[3:2]};
  localparam integer R_OFFSET = {{32 - REG_W{1'b0}}, LVR_P_OFFSET[3:2]};

  input wire clk;
  input wire rst_n;
  input wire [INDEX_W-1:0] rd_phase;
  input wire [REG_W-1:0] rd_reg;
  output wire [DW-1:0] rd_data;
  output wire rd_mapped;
  input wire iadc_ok;
  input wire [LVR_IADC_W-1:0] iadc_data;
  input wire [LVR_PH_CH_W-1:0] iadc_chan;
  input wire tadc_ok;
  input wire [LVR_TADC_W-1:0] tadc_data;
  input wire [LVR_PH_CH_W-1:0] tadc_chan;
  input wire [N-1:0] phm_active;
  input wire [N-1:0] phm_ramping;
  input wire [N*LVR_PER_W-1:0] phm_offset;
  input wire [N-1:0] pwm_de;
  input wire [N-1:0] pwm_ph_ton_valid;
  input wire [N*LVR_TON_W-1:0] pwm_ph_ton;
  input wire [N-1:0] prot_phase_fault;
  input wire [N-1:0] phase_map;

  wire [N*REGS*DW-1:0] reg_phase_words;
  wire [INDEX_W+REG_W-1:0] reg_rd_index;

  genvar p;
  generate
    for (p = 0; p < N; p = p + 1) begin : g_phase
      localparam [LVR_PH_CH_W-1:0] PHASE_ID = p;

      reg [LVR_TON_W-1:0] reg_ton;
      reg [LVR_IADC_W-1:0] reg_current;
      reg [LVR_TADC_W-1:0] reg_temp;
      wire [DW-1:0] reg_status_word;
      wire [DW-1:0] reg_sample_word;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          reg_ton <= {LVR_TON_W{1'b0}};
        end else if (pwm_ph_ton_valid[p]) begin
          reg_ton <= pwm_ph_ton[p*LVR_TON_W+:LVR_TON_W];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          reg_current <= {LVR_IADC_W{1'b0}};
        end else if (iadc_ok & (iadc_chan == PHASE_ID)) begin
          reg_current <= iadc_data;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          reg_temp <= {LVR_TADC_W{1'b0}};
        end else if (tadc_ok & (tadc_chan == PHASE_ID)) begin
          reg_temp <= tadc_data;
        end
      end

      assign reg_status_word[S_ACTIVE] = phm_active[p];
      assign reg_status_word[S_RAMP] = phm_ramping[p];
      assign reg_status_word[S_DE] = pwm_de[p];
      assign reg_status_word[S_FAULT] = prot_phase_fault[p];
      assign reg_status_word[S_RAIL] = phase_map[p];
      assign reg_status_word[DW-1:S_RAIL+1] = {DW - S_RAIL - 1{1'b0}};

      assign reg_sample_word = {
        {DW - F_TEMP - LVR_TADC_W{1'b0}}, reg_temp, {F_TEMP - LVR_IADC_W{1'b0}}, reg_current
      };

      assign reg_phase_words[(p*REGS+R_STATUS)*DW+:DW] = reg_status_word;
      assign reg_phase_words[(p*REGS+R_TON)*DW+:DW] = {{DW - LVR_TON_W{1'b0}}, reg_ton};
      assign reg_phase_words[(p*REGS+R_SAMPLE)*DW+:DW] = reg_sample_word;
      assign reg_phase_words[(p*REGS+R_OFFSET)*DW+:DW] = {
        {DW - LVR_PER_W{1'b0}}, phm_offset[p*LVR_PER_W+:LVR_PER_W]
      };
    end
  endgenerate

  // Read mux
  assign rd_mapped = rd_phase < PHASES;
  assign reg_rd_index = {rd_phase, rd_reg};
  assign rd_data = rd_mapped ? reg_phase_words[reg_rd_index*DW+:DW] : {DW{1'b0}};

endmodule

`default_nettype wire
