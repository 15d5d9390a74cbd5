`default_nettype none

// Storage of one coefficient bank
module lvr_reg_bank #(
    parameter integer NUM_PHASES = 6
) (
    clk,
    rst_n,
    rd_word,
    rd_data,
    rd_mapped,
    wr_en,
    wr_word,
    wr_data,
    bank_fixed,
    bank_gs
);

  // Shared include files define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "lvr_params.vh"
  `include "lvr_cfg.vh"
  `include "lvr_regmap.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer N = NUM_PHASES;
  localparam integer DW = LVR_APB_DW;
  localparam integer WORD_W = 5;
  localparam integer GS_ALL_W = N * LVR_GS_W;

  localparam [WORD_W-1:0] W_KP = LVR_B_KP[6:2];
  localparam [WORD_W-1:0] W_KI = LVR_B_KI[6:2];
  localparam [WORD_W-1:0] W_KD = LVR_B_KD[6:2];
  localparam [WORD_W-1:0] W_POLE = LVR_B_POLE[6:2];
  localparam [WORD_W-1:0] W_INT_MAX = LVR_B_INT_MAX[6:2];
  localparam [WORD_W-1:0] W_INT_MIN = LVR_B_INT_MIN[6:2];
  localparam [WORD_W-1:0] W_U_MAX = LVR_B_U_MAX[6:2];
  localparam [WORD_W-1:0] W_U_MIN = LVR_B_U_MIN[6:2];
  localparam [WORD_W-1:0] W_GS_FIRST = LVR_B_GS_BASE[6:2];
  localparam [WORD_W-1:0] W_KP_DCM = LVR_B_KP_DCM[6:2];
  localparam [WORD_W-1:0] W_KI_DCM = LVR_B_KI_DCM[6:2];
  localparam [WORD_W-1:0] W_KD_DCM = LVR_B_KD_DCM[6:2];
  localparam integer GS_INDEX_W = WORD_W;
  localparam [GS_INDEX_W-1:0] GS_ENTRIES = N[GS_INDEX_W-1:0];

  // The widest bank field
  localparam integer WR_W = LVR_ILIM_W;

  // Reset values: clamps wide open, unity gain schedule
  localparam [LVR_ILIM_W-1:0] INT_MAX_INIT = {1'b0, {LVR_ILIM_W - 1{1'b1}}};
  localparam [LVR_ILIM_W-1:0] INT_MIN_INIT = {1'b1, {LVR_ILIM_W - 1{1'b0}}};
  localparam [LVR_U_W-1:0] U_MAX_INIT = {LVR_U_W{1'b1}};
  localparam [LVR_GS_W-1:0] GS_UNITY = 1 << LVR_GS_FRAC;

  input wire clk;
  input wire rst_n;
  input wire [WORD_W-1:0] rd_word;
  output reg [DW-1:0] rd_data;
  output reg rd_mapped;
  input wire wr_en;
  input wire [WORD_W-1:0] wr_word;
  input wire [WR_W-1:0] wr_data;
  output wire [LVR_BANK_W-1:0] bank_fixed;
  output wire [GS_ALL_W-1:0] bank_gs;

  reg [LVR_COEF_W-1:0] reg_kp;
  reg [LVR_COEF_W-1:0] reg_ki;
  reg [LVR_COEF_W-1:0] reg_kd;
  reg [LVR_COEF_W-1:0] reg_pole;
  reg [LVR_ILIM_W-1:0] reg_int_max;
  reg [LVR_ILIM_W-1:0] reg_int_min;
  reg [LVR_U_W-1:0] reg_u_max;
  reg [LVR_U_W-1:0] reg_u_min;
  reg [LVR_COEF_W-1:0] reg_kp_dcm;
  reg [LVR_COEF_W-1:0] reg_ki_dcm;
  reg [LVR_COEF_W-1:0] reg_kd_dcm;
  reg [GS_ALL_W-1:0] reg_gain_table;

  wire [GS_INDEX_W-1:0] reg_wr_entry;
  wire [GS_INDEX_W-1:0] reg_rd_entry;
  wire reg_wr_gain;
  wire reg_rd_gain;

  assign reg_wr_entry = wr_word - W_GS_FIRST;
  assign reg_rd_entry = rd_word - W_GS_FIRST;
  assign reg_wr_gain  = (wr_word >= W_GS_FIRST) & (reg_wr_entry < GS_ENTRIES);
  assign reg_rd_gain  = (rd_word >= W_GS_FIRST) & (reg_rd_entry < GS_ENTRIES);

  // Fixed part
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_kp <= {LVR_COEF_W{1'b0}};
      reg_ki <= {LVR_COEF_W{1'b0}};
      reg_kd <= {LVR_COEF_W{1'b0}};
      reg_pole <= {LVR_COEF_W{1'b0}};
      reg_int_max <= INT_MAX_INIT;
      reg_int_min <= INT_MIN_INIT;
      reg_u_max <= U_MAX_INIT;
      reg_u_min <= {LVR_U_W{1'b0}};
      reg_kp_dcm <= {LVR_COEF_W{1'b0}};
      reg_ki_dcm <= {LVR_COEF_W{1'b0}};
      reg_kd_dcm <= {LVR_COEF_W{1'b0}};
    end else if (wr_en) begin
      case (wr_word)
        W_KP: reg_kp <= wr_data[LVR_COEF_W-1:0];
        W_KI: reg_ki <= wr_data[LVR_COEF_W-1:0];
        W_KD: reg_kd <= wr_data[LVR_COEF_W-1:0];
        W_POLE: reg_pole <= wr_data[LVR_COEF_W-1:0];
        W_INT_MAX: reg_int_max <= wr_data[LVR_ILIM_W-1:0];
        W_INT_MIN: reg_int_min <= wr_data[LVR_ILIM_W-1:0];
        W_U_MAX: reg_u_max <= wr_data[LVR_U_W-1:0];
        W_U_MIN: reg_u_min <= wr_data[LVR_U_W-1:0];
        W_KP_DCM: reg_kp_dcm <= wr_data[LVR_COEF_W-1:0];
        W_KI_DCM: reg_ki_dcm <= wr_data[LVR_COEF_W-1:0];
        W_KD_DCM: reg_kd_dcm <= wr_data[LVR_COEF_W-1:0];
        default: ;
      endcase
    end
  end

  // Gain schedule
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_gain_table <= {N{GS_UNITY}};
    end else if (wr_en & reg_wr_gain) begin
      reg_gain_table[reg_wr_entry*LVR_GS_W+:LVR_GS_W] <= wr_data[LVR_GS_W-1:0];
    end
  end

  assign bank_fixed[LVR_BANK_KP+:LVR_COEF_W] = reg_kp;
  assign bank_fixed[LVR_BANK_KI+:LVR_COEF_W] = reg_ki;
  assign bank_fixed[LVR_BANK_KD+:LVR_COEF_W] = reg_kd;
  assign bank_fixed[LVR_BANK_POLE+:LVR_COEF_W] = reg_pole;
  assign bank_fixed[LVR_BANK_INT_MAX+:LVR_ILIM_W] = reg_int_max;
  assign bank_fixed[LVR_BANK_INT_MIN+:LVR_ILIM_W] = reg_int_min;
  assign bank_fixed[LVR_BANK_U_MAX+:LVR_U_W] = reg_u_max;
  assign bank_fixed[LVR_BANK_U_MIN+:LVR_U_W] = reg_u_min;
  assign bank_fixed[LVR_BANK_KP_DCM+:LVR_COEF_W] = reg_kp_dcm;
  assign bank_fixed[LVR_BANK_KI_DCM+:LVR_COEF_W] = reg_ki_dcm;
  assign bank_fixed[LVR_BANK_KD_DCM+:LVR_COEF_W] = reg_kd_dcm;
  assign bank_gs = reg_gain_table;

  // Read mux
  always @(*) begin
    rd_data   = {DW{1'b0}};
    rd_mapped = 1'b1;
    if (reg_rd_gain) begin
      rd_data[LVR_GS_W-1:0] = reg_gain_table[reg_rd_entry*LVR_GS_W+:LVR_GS_W];
    end else begin
      case (rd_word)
        W_KP: rd_data[LVR_COEF_W-1:0] = reg_kp;
        W_KI: rd_data[LVR_COEF_W-1:0] = reg_ki;
        W_KD: rd_data[LVR_COEF_W-1:0] = reg_kd;
        W_POLE: rd_data[LVR_COEF_W-1:0] = reg_pole;
        W_INT_MAX: rd_data[LVR_ILIM_W-1:0] = reg_int_max;
        W_INT_MIN: rd_data[LVR_ILIM_W-1:0] = reg_int_min;
        W_U_MAX: rd_data[LVR_U_W-1:0] = reg_u_max;
        W_U_MIN: rd_data[LVR_U_W-1:0] = reg_u_min;
        W_KP_DCM: rd_data[LVR_COEF_W-1:0] = reg_kp_dcm;
        W_KI_DCM: rd_data[LVR_COEF_W-1:0] = reg_ki_dcm;
        W_KD_DCM: rd_data[LVR_COEF_W-1:0] = reg_kd_dcm;
        default: rd_mapped = 1'b0;
      endcase
    end
  end

endmodule

`default_nettype wire
