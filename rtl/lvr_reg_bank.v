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

  reg [LVR_COEF_W-1:0] kp;
  reg [LVR_COEF_W-1:0] ki;
  reg [LVR_COEF_W-1:0] kd;
  reg [LVR_COEF_W-1:0] pole;
  reg [LVR_ILIM_W-1:0] int_max;
  reg [LVR_ILIM_W-1:0] int_min;
  reg [LVR_U_W-1:0] u_max;
  reg [LVR_U_W-1:0] u_min;
  reg [GS_ALL_W-1:0] gain_table;

  wire [GS_INDEX_W-1:0] wr_entry;
  wire [GS_INDEX_W-1:0] rd_entry;
  wire wr_gain;
  wire rd_gain;

  assign wr_entry = wr_word - W_GS_FIRST;
  assign rd_entry = rd_word - W_GS_FIRST;
  assign wr_gain  = (wr_word >= W_GS_FIRST) & (wr_entry < GS_ENTRIES);
  assign rd_gain  = (rd_word >= W_GS_FIRST) & (rd_entry < GS_ENTRIES);

  // Fixed part
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kp <= {LVR_COEF_W{1'b0}};
      ki <= {LVR_COEF_W{1'b0}};
      kd <= {LVR_COEF_W{1'b0}};
      pole <= {LVR_COEF_W{1'b0}};
      int_max <= INT_MAX_INIT;
      int_min <= INT_MIN_INIT;
      u_max <= U_MAX_INIT;
      u_min <= {LVR_U_W{1'b0}};
    end else if (wr_en) begin
      case (wr_word)
        W_KP: kp <= wr_data[LVR_COEF_W-1:0];
        W_KI: ki <= wr_data[LVR_COEF_W-1:0];
        W_KD: kd <= wr_data[LVR_COEF_W-1:0];
        W_POLE: pole <= wr_data[LVR_COEF_W-1:0];
        W_INT_MAX: int_max <= wr_data[LVR_ILIM_W-1:0];
        W_INT_MIN: int_min <= wr_data[LVR_ILIM_W-1:0];
        W_U_MAX: u_max <= wr_data[LVR_U_W-1:0];
        W_U_MIN: u_min <= wr_data[LVR_U_W-1:0];
        default: ;
      endcase
    end
  end

  // Gain schedule
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_table <= {N{GS_UNITY}};
    end else if (wr_en & wr_gain) begin
      gain_table[wr_entry*LVR_GS_W+:LVR_GS_W] <= wr_data[LVR_GS_W-1:0];
    end
  end

  assign bank_fixed[LVR_BANK_KP+:LVR_COEF_W] = kp;
  assign bank_fixed[LVR_BANK_KI+:LVR_COEF_W] = ki;
  assign bank_fixed[LVR_BANK_KD+:LVR_COEF_W] = kd;
  assign bank_fixed[LVR_BANK_POLE+:LVR_COEF_W] = pole;
  assign bank_fixed[LVR_BANK_INT_MAX+:LVR_ILIM_W] = int_max;
  assign bank_fixed[LVR_BANK_INT_MIN+:LVR_ILIM_W] = int_min;
  assign bank_fixed[LVR_BANK_U_MAX+:LVR_U_W] = u_max;
  assign bank_fixed[LVR_BANK_U_MIN+:LVR_U_W] = u_min;
  assign bank_gs = gain_table;

  // Read mux
  always @(*) begin
    rd_data   = {DW{1'b0}};
    rd_mapped = 1'b1;
    if (rd_gain) begin
      rd_data[LVR_GS_W-1:0] = gain_table[rd_entry*LVR_GS_W+:LVR_GS_W];
    end else begin
      case (rd_word)
        W_KP: rd_data[LVR_COEF_W-1:0] = kp;
        W_KI: rd_data[LVR_COEF_W-1:0] = ki;
        W_KD: rd_data[LVR_COEF_W-1:0] = kd;
        W_POLE: rd_data[LVR_COEF_W-1:0] = pole;
        W_INT_MAX: rd_data[LVR_ILIM_W-1:0] = int_max;
        W_INT_MIN: rd_data[LVR_ILIM_W-1:0] = int_min;
        W_U_MAX: rd_data[LVR_U_W-1:0] = u_max;
        W_U_MIN: rd_data[LVR_U_W-1:0] = u_min;
        default: rd_mapped = 1'b0;
      endcase
    end
  end

endmodule

`default_nettype wire
