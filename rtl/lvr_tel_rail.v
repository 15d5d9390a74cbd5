`default_nettype none

// Telemetry storage of one rail. It holds the window sums, averages, min and
// max of the five quantities, the input-power sum S of the frame and the
// energy, and serves the rail's register block. The arithmetic happens in
// lvr_tel's shared adder, which reads a base value from here and writes the
// result back; window ends, clears and the snapshot act at frame starts.
module lvr_tel_rail #(
    parameter integer RAIL = 0
) (
    clk,
    rst_n,
    efe_valid,
    efe_rail,
    efe_err,
    ref_dac,
    frame_start,
    snap_take,
    wr_en,
    wr_word,
    wr_data,
    rd_word,
    rd_data,
    rd_map,
    rd_wable,
    acc_sel,
    acc_last,
    acc_sum,
    acc_addend,
    acc_base,
    acc_alt,
    acc_alt_en,
    acc_cin,
    win_sel,
    win_value,
    tel_vout,
    tel_sq,
    tel_win,
    tel_last,
    tel_restart,
    tel_restart_round,
    tel_round,
    tel_clear_pending,
    tel_esat
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lvr_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DW = LVR_APB_DW;
  localparam integer ACC_W = LVR_ACC_W;
  localparam integer OP_W = 18;
  localparam integer VRAW_W = 20;
  localparam integer WORD_W = 6;
  localparam integer NQ = 5;
  localparam integer WIN_W = 4;
  localparam integer WIN_MAX = 12;
  localparam integer CNT_W = WIN_MAX;
  localparam integer VAL_W = 26;
  localparam integer S_W = 26;
  localparam integer E_W = 64;
  localparam integer WINS_W = 16;
  localparam [WIN_W-1:0] WIN_RESET = 4'd8;
  localparam [WIN_W-1:0] WIN_TOP = WIN_MAX[WIN_W-1:0];
  localparam [LVR_RAIL_CH_W-1:0] RAIL_ID = RAIL[LVR_RAIL_CH_W-1:0];
  localparam [S_W-1:0] S_START = 26'd32;

  // Adder targets, one-hot in acc_sel
  localparam integer A_S = 0;
  localparam integer A_ELO = 6;
  localparam integer A_EHI = 7;
  localparam integer NSEL = 8;

  // Register words of the block
  localparam [WORD_W-1:0] W_CTRL = 6'd0;
  localparam [WORD_W-1:0] W_CLEAR = 6'd1;
  localparam [WORD_W-1:0] W_WINDOWS = 6'd2;
  localparam [WORD_W-1:0] W_E_LO = 6'd24;
  localparam [WORD_W-1:0] W_E_HI = 6'd25;

  input wire clk;
  input wire rst_n;
  input wire efe_valid;
  input wire [LVR_RAIL_CH_W-1:0] efe_rail;
  input wire [LVR_ERR_W-1:0] efe_err;
  input wire [LVR_DAC_W-1:0] ref_dac;
  input wire frame_start;
  input wire snap_take;
  input wire wr_en;
  input wire [WORD_W-1:0] wr_word;
  input wire [DW-1:0] wr_data;
  input wire [WORD_W-1:0] rd_word;
  output reg [DW-1:0] rd_data;
  output reg rd_map;
  output reg rd_wable;
  input wire [NSEL-1:0] acc_sel;
  input wire acc_last;
  input wire [ACC_W-1:0] acc_sum;
  input wire [ACC_W-1:0] acc_addend;
  output reg [ACC_W-1:0] acc_base;
  output wire [ACC_W-1:0] acc_alt;
  output wire acc_alt_en;
  output wire acc_cin;
  input wire [NQ-1:0] win_sel;
  input wire [VAL_W-1:0] win_value;
  output reg [OP_W-1:0] tel_vout;
  output wire [OP_W-1:0] tel_sq;
  output reg [WIN_W-1:0] tel_win;
  output wire tel_last;
  output wire tel_restart;
  output wire [ACC_W-1:0] tel_restart_round;
  output wire [ACC_W-1:0] tel_round;
  output wire tel_clear_pending;
  output reg tel_esat;

  // Width of each quantity's average: Vout, Iout, Vin, Pout, Pin
  function integer qwidth;
    input integer q;
    begin
      case (q)
        0: qwidth = 18;
        1: qwidth = 20;
        2: qwidth = 17;
        3: qwidth = 25;
        default: qwidth = 26;
      endcase
    end
  endfunction

  function [ACC_W-1:0] round_of;
    input [WIN_W-1:0] win;
    begin
      round_of = (win == {WIN_W{1'b0}}) ? {ACC_W{1'b0}} : ({{(ACC_W - 1) {1'b0}}, 1'b1} << (win - 1'b1));
    end
  endfunction

  // Latest Vout sample, 8 d - e saturated to 18 bits
  wire signed [VRAW_W-1:0] tel_vout_raw = $signed(
      {4'b0000, ref_dac, 3'b000}
  ) - $signed(
      {{(VRAW_W - LVR_ERR_W) {efe_err[LVR_ERR_W-1]}}, efe_err}
  );
  wire tel_vout_hi = !tel_vout_raw[VRAW_W-1] && (tel_vout_raw[VRAW_W-2:OP_W-1] != 2'b00);
  wire tel_vout_lo = tel_vout_raw[VRAW_W-1] && (tel_vout_raw[VRAW_W-2:OP_W-1] != 2'b11);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tel_vout <= {OP_W{1'b0}};
    end else if (efe_valid && (efe_rail == RAIL_ID)) begin
      if (tel_vout_hi) tel_vout <= {1'b0, {(OP_W - 1) {1'b1}}};
      else if (tel_vout_lo) tel_vout <= {1'b1, {(OP_W - 1) {1'b0}}};
      else tel_vout <= tel_vout_raw[OP_W-1:0];
    end
  end

  // Window control
  reg [WIN_W-1:0] tel_win_reg;
  reg [CNT_W-1:0] tel_frame;
  reg tel_restart_pending;
  reg tel_clear_mm_pending;
  reg tel_clear_e_pending;
  wire [WIN_W-1:0] tel_win_next = (tel_win_reg > WIN_TOP) ? WIN_TOP : tel_win_reg;
  wire [CNT_W-1:0] tel_frame_mask = ~({CNT_W{1'b1}} << tel_win);
  wire tel_wr_ctrl = wr_en && (wr_word == W_CTRL);
  wire tel_wr_clear = wr_en && (wr_word == W_CLEAR);

  assign tel_last = (tel_frame == tel_frame_mask);
  assign tel_restart = frame_start && tel_restart_pending;
  assign tel_restart_round = round_of(tel_win_next);
  assign tel_clear_pending = tel_clear_mm_pending || tel_clear_e_pending;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tel_win_reg <= WIN_RESET;
      tel_win <= WIN_RESET;
      tel_frame <= {CNT_W{1'b0}};
      tel_restart_pending <= 1'b1;
      tel_clear_mm_pending <= 1'b0;
      tel_clear_e_pending <= 1'b0;
    end else begin
      if (tel_wr_ctrl) tel_win_reg <= wr_data[WIN_W-1:0];

      if (frame_start) begin
        if (tel_restart_pending) begin
          tel_win   <= tel_win_next;
          tel_frame <= {CNT_W{1'b0}};
        end else if (tel_last) begin
          tel_frame <= {CNT_W{1'b0}};
        end else begin
          tel_frame <= tel_frame + 1'b1;
        end
      end

      if (tel_wr_ctrl) tel_restart_pending <= 1'b1;
      else if (frame_start) tel_restart_pending <= 1'b0;

      if (tel_wr_clear && wr_data[0]) tel_clear_mm_pending <= 1'b1;
      else if (frame_start) tel_clear_mm_pending <= 1'b0;

      if (tel_wr_clear && wr_data[1]) tel_clear_e_pending <= 1'b1;
      else if (frame_start) tel_clear_e_pending <= 1'b0;
    end
  end

  // Input-power sum of the frame
  reg [S_W-1:0] tel_s;
  wire [OP_W-1:0] tel_s_hi = tel_s[OP_W+5:6];
  wire tel_s_pos = !tel_s[S_W-1] && (tel_s[S_W-2:OP_W+5] != 0);
  wire tel_s_neg = tel_s[S_W-1] && (tel_s[S_W-2:OP_W+5] != {(S_W - OP_W - 6) {1'b1}});

  assign tel_sq = tel_s_pos ? {1'b0, {(OP_W - 1) {1'b1}}} :
      tel_s_neg ? {1'b1, {(OP_W - 1) {1'b0}}} : tel_s_hi;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tel_s <= S_START;
    end else if (frame_start) begin
      tel_s <= S_START;
    end else if (acc_sel[A_S]) begin
      tel_s <= acc_sum[S_W-1:0];
    end
  end

  // Window sums of the five quantities
  wire [NQ*ACC_W-1:0] tel_sum_flat;
  wire [NQ*VAL_W-1:0] tel_snap_avg;
  wire [NQ*VAL_W-1:0] tel_snap_min;
  wire [NQ*VAL_W-1:0] tel_snap_max;
  wire [ACC_W-1:0] tel_window_round = round_of(tel_win);

  assign tel_round = tel_window_round;

  genvar q;
  generate
    for (q = 0; q < NQ; q = q + 1) begin : g_quantity
      localparam integer QW = qwidth(q);
      localparam integer SW = QW + WIN_MAX;

      reg [SW-1:0] sum;
      reg [QW-1:0] avg;
      reg [QW-1:0] min;
      reg [QW-1:0] max;
      reg valid;
      reg [QW-1:0] snap_avg;
      reg [QW-1:0] snap_min;
      reg [QW-1:0] snap_max;
      wire [QW-1:0] value = win_value[QW-1:0];
      wire below;
      wire above;

      // Vin is the one unsigned quantity
      if (q == 2) begin : g_unsigned
        assign below = value < min;
        assign above = value > max;
      end else begin : g_signed
        assign below = $signed(value) < $signed(min);
        assign above = $signed(value) > $signed(max);
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sum <= {SW{1'b0}};
        end else if (tel_restart) begin
          sum <= tel_restart_round[SW-1:0];
        end else if (acc_sel[q+1]) begin
          sum <= acc_last ? tel_window_round[SW-1:0] : acc_sum[SW-1:0];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          avg   <= {QW{1'b0}};
          min   <= {QW{1'b0}};
          max   <= {QW{1'b0}};
          valid <= 1'b0;
        end else if (frame_start && tel_clear_mm_pending) begin
          min   <= {QW{1'b0}};
          max   <= {QW{1'b0}};
          valid <= 1'b0;
        end else if (win_sel[q]) begin
          avg   <= value;
          valid <= 1'b1;
          if (!valid || below) min <= value;
          if (!valid || above) max <= value;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          snap_avg <= {QW{1'b0}};
          snap_min <= {QW{1'b0}};
          snap_max <= {QW{1'b0}};
        end else if (snap_take) begin
          snap_avg <= avg;
          snap_min <= min;
          snap_max <= max;
        end
      end

      // Sign-extended views, Vin zero-extended
      if (q == 2) begin : g_zext
        assign tel_snap_avg[q*VAL_W+:VAL_W] = {{(VAL_W - QW) {1'b0}}, snap_avg};
        assign tel_snap_min[q*VAL_W+:VAL_W] = {{(VAL_W - QW) {1'b0}}, snap_min};
        assign tel_snap_max[q*VAL_W+:VAL_W] = {{(VAL_W - QW) {1'b0}}, snap_max};
        assign tel_sum_flat[q*ACC_W+:ACC_W] = {{(ACC_W - SW) {1'b0}}, sum};
      end else begin : g_sext
        assign tel_snap_avg[q*VAL_W+:VAL_W] = {
          {(VAL_W - QW + 1) {snap_avg[QW-1]}}, snap_avg[QW-2:0]
        };
        assign tel_snap_min[q*VAL_W+:VAL_W] = {
          {(VAL_W - QW + 1) {snap_min[QW-1]}}, snap_min[QW-2:0]
        };
        assign tel_snap_max[q*VAL_W+:VAL_W] = {
          {(VAL_W - QW + 1) {snap_max[QW-1]}}, snap_max[QW-2:0]
        };
        assign tel_sum_flat[q*ACC_W+:ACC_W] = {{(ACC_W - SW) {sum[SW-1]}}, sum};
      end
    end
  endgenerate

  // Windows since the min/max clear, counted with the last quantity
  reg [WINS_W-1:0] tel_windows;
  reg [WINS_W-1:0] tel_snap_windows;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tel_windows <= {WINS_W{1'b0}};
    end else if (frame_start && tel_clear_mm_pending) begin
      tel_windows <= {WINS_W{1'b0}};
    end else if (win_sel[NQ-1] && !(&tel_windows)) begin
      tel_windows <= tel_windows + 1'b1;
    end
  end

  // Energy: the low word adds the frame's Pin, the high word its sign and
  // the carry. Overflow out of the high word saturates both words.
  reg [E_W-1:0] tel_energy;
  reg [E_W-1:0] tel_snap_energy;
  reg [VAL_W-1:0] tel_pin;
  reg tel_carry;
  wire [E_W/2-1:0] tel_pin_lo = {{(E_W / 2 - VAL_W) {tel_pin[VAL_W-1]}}, tel_pin};
  wire tel_e_ovf = acc_sum[E_W/2] != acc_sum[E_W/2-1];

  assign acc_alt = acc_sel[A_ELO] ? {{(ACC_W - E_W / 2) {1'b0}}, tel_pin_lo} :
      {ACC_W{tel_pin[VAL_W-1]}};
  assign acc_alt_en = acc_sel[A_ELO] || acc_sel[A_EHI];
  assign acc_cin = acc_sel[A_EHI] && tel_carry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tel_pin <= {VAL_W{1'b0}};
    end else if (acc_sel[NQ]) begin
      tel_pin <= acc_addend[VAL_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tel_energy <= {E_W{1'b0}};
      tel_carry  <= 1'b0;
      tel_esat   <= 1'b0;
    end else begin
      tel_esat <= 1'b0;
      if (frame_start && tel_clear_e_pending) begin
        tel_energy <= {E_W{1'b0}};
      end else if (acc_sel[A_ELO]) begin
        tel_energy[E_W/2-1:0] <= acc_sum[E_W/2-1:0];
        tel_carry <= acc_sum[E_W/2];
      end else if (acc_sel[A_EHI]) begin
        if (tel_e_ovf) begin
          tel_energy <= {acc_sum[E_W/2], {(E_W - 1) {~acc_sum[E_W/2]}}};
          tel_esat   <= 1'b1;
        end else begin
          tel_energy[E_W-1:E_W/2] <= acc_sum[E_W/2-1:0];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tel_snap_energy  <= {E_W{1'b0}};
      tel_snap_windows <= {WINS_W{1'b0}};
    end else if (snap_take) begin
      tel_snap_energy  <= tel_energy;
      tel_snap_windows <= tel_windows;
    end
  end

  // Base value for the shared adder
  integer i;
  always @(*) begin
    acc_base = {ACC_W{1'b0}};
    if (acc_sel[A_S]) acc_base = {{(ACC_W - S_W) {tel_s[S_W-1]}}, tel_s};
    for (i = 0; i < NQ; i = i + 1) begin
      if (acc_sel[i+1]) acc_base = acc_base | tel_sum_flat[i*ACC_W+:ACC_W];
    end
    if (acc_sel[A_ELO]) acc_base = {{(ACC_W - E_W / 2) {1'b0}}, tel_energy[E_W/2-1:0]};
    if (acc_sel[A_EHI]) begin
      acc_base = {{(ACC_W - E_W / 2) {tel_energy[E_W-1]}}, tel_energy[E_W-1:E_W/2]};
    end
  end

  // Only the low bits of the control word and of the Pin addend are kept
  wire unused_ok = &{1'b0, wr_data[DW-1:WIN_W], acc_addend[ACC_W-1:VAL_W]};

  // Register block: row q+1 holds average, min and max of quantity q
  wire [3:0] rd_row = rd_word[WORD_W-1:2];
  wire [1:0] rd_kind = rd_word[1:0];
  wire rd_value = (rd_row >= 4'd1) && (rd_row <= 4'd5) && (rd_kind != 2'd3);
  reg [3*VAL_W-1:0] rd_triple;
  wire [VAL_W-1:0] rd_snap = (rd_kind == 2'd0) ? rd_triple[0+:VAL_W] :
      (rd_kind == 2'd1) ? rd_triple[VAL_W+:VAL_W] : rd_triple[2*VAL_W+:VAL_W];

  always @(*) begin
    rd_triple = {3 * VAL_W{1'b0}};
    for (i = 0; i < NQ; i = i + 1) begin
      if (rd_row == i[3:0] + 4'd1) begin
        rd_triple = {
          tel_snap_max[i*VAL_W+:VAL_W], tel_snap_min[i*VAL_W+:VAL_W], tel_snap_avg[i*VAL_W+:VAL_W]
        };
      end
    end
  end

  always @(*) begin
    rd_data  = {DW{1'b0}};
    rd_map   = 1'b1;
    rd_wable = 1'b0;
    if (rd_value) begin
      rd_data = {{(DW - VAL_W) {rd_snap[VAL_W-1]}}, rd_snap};
    end else begin
      case (rd_word)
        W_CTRL: begin
          rd_data  = {{(DW - WIN_W) {1'b0}}, tel_win_reg};
          rd_wable = 1'b1;
        end
        W_CLEAR: rd_wable = 1'b1;
        W_WINDOWS: rd_data = {{(DW - WINS_W) {1'b0}}, tel_snap_windows};
        W_E_LO: rd_data = tel_snap_energy[E_W/2-1:0];
        W_E_HI: rd_data = tel_snap_energy[E_W-1:E_W/2];
        default: rd_map = 1'b0;
      endcase
    end
  end

endmodule

`default_nettype wire
