`default_nettype none

// Live per-phase current-sense settings and current readback. Calibration
// and inductance are plain RW words that lvr_isn and lvr_prot take as they
// are, with no commit. The mid-on current is caught from the lvr_isn record
// stream, while the average current and trim are read straight from their
// units.
module lvr_reg_phcfg #(
    parameter integer NUM_PHASES = 6
) (
    clk,
    rst_n,
    rd_phase,
    rd_reg,
    rd_data,
    rd_mapped,
    rd_ro,
    wr_en,
    wr_phase,
    wr_reg,
    wr_data,
    isn_valid,
    isn_phase,
    isn_mid,
    isn_phase_i,
    bal_trim,
    isn_cal,
    ph_ind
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
  localparam integer REG_W = 2;
  localparam integer INDEX_W = 4;
  localparam [INDEX_W:0] PHASES = N[INDEX_W:0];

  // Word layout
  localparam integer F_GAIN = 16;
  localparam [LVR_ISN_OFS_W-1:0] OFS_INIT = 10'd64;
  localparam [LVR_ISN_GAIN_W-1:0] GAIN_INIT = 11'd1024;
  localparam [LVR_IND_W-1:0] IND_INIT = 10'd150;

  localparam [REG_W-1:0] R_ISN_CAL = LVR_Q_ISN_CAL[3:2];
  localparam [REG_W-1:0] R_IND = LVR_Q_IND[3:2];
  localparam [REG_W-1:0] R_CURRENT = LVR_Q_CURRENT[3:2];
  localparam [REG_W-1:0] R_TRIM = LVR_Q_TRIM[3:2];

  input wire clk;
  input wire rst_n;

  // Read port, setup phase
  input wire [INDEX_W-1:0] rd_phase;
  input wire [REG_W-1:0] rd_reg;
  output reg [DW-1:0] rd_data;
  output wire rd_mapped;
  output reg rd_ro;

  // Write port, access phase
  input wire wr_en;
  input wire [INDEX_W-1:0] wr_phase;
  input wire [REG_W-1:0] wr_reg;
  input wire [DW-1:0] wr_data;

  // Current sense and balance
  input wire isn_valid;
  input wire [LVR_PH_CH_W-1:0] isn_phase;
  input wire [LVR_I_W-1:0] isn_mid;
  input wire [N*LVR_I_W-1:0] isn_phase_i;
  input wire [N*LVR_TRIM_W-1:0] bal_trim;

  // Live settings
  output wire [N*LVR_ISN_CAL_W-1:0] isn_cal;
  output wire [N*LVR_IND_W-1:0] ph_ind;

  wire [N*DW-1:0] reg_cal_words;
  wire [N*DW-1:0] reg_ind_words;
  wire [N*DW-1:0] reg_current_words;
  wire [N*DW-1:0] reg_trim_words;
  wire unused_ok;

  genvar p;
  generate
    for (p = 0; p < N; p = p + 1) begin : g_phase
      localparam [INDEX_W-1:0] PHASE_ID = p;
      localparam [LVR_PH_CH_W-1:0] CHANNEL = p;

      reg [LVR_ISN_OFS_W-1:0] offset;
      reg [LVR_ISN_GAIN_W-1:0] gain;
      reg [LVR_IND_W-1:0] inductance;
      reg [LVR_I_W-1:0] mid;
      wire mine;

      assign mine = wr_en & (wr_phase == PHASE_ID);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          offset <= OFS_INIT;
          gain <= GAIN_INIT;
          inductance <= IND_INIT;
        end else begin
          if (mine & (wr_reg == R_ISN_CAL)) begin
            offset <= wr_data[LVR_ISN_OFS_W-1:0];
            gain   <= wr_data[F_GAIN+:LVR_ISN_GAIN_W];
          end
          if (mine & (wr_reg == R_IND)) inductance <= wr_data[LVR_IND_W-1:0];
        end
      end

      // A retirement record carries zero, so no separate clear is needed
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mid <= {LVR_I_W{1'b0}};
        end else if (isn_valid & (isn_phase == CHANNEL)) begin
          mid <= isn_mid;
        end
      end

      assign isn_cal[p*LVR_ISN_CAL_W+LVR_CAL_OFS+:LVR_ISN_OFS_W] = offset;
      assign isn_cal[p*LVR_ISN_CAL_W+LVR_CAL_GAIN+:LVR_ISN_GAIN_W] = gain;
      assign ph_ind[p*LVR_IND_W+:LVR_IND_W] = inductance;

      assign reg_cal_words[p*DW+:DW] = {
        {DW - F_GAIN - LVR_ISN_GAIN_W{1'b0}}, gain, {F_GAIN - LVR_ISN_OFS_W{1'b0}}, offset
      };
      assign reg_ind_words[p*DW+:DW] = {{DW - LVR_IND_W{1'b0}}, inductance};
      assign reg_current_words[p*DW+:DW] = {mid, isn_phase_i[p*LVR_I_W+:LVR_I_W]};
      assign reg_trim_words[p*DW+:DW] = {
        {DW - LVR_TRIM_W{1'b0}}, bal_trim[p*LVR_TRIM_W+:LVR_TRIM_W]
      };
    end
  endgenerate

  // Read mux
  assign rd_mapped = {1'b0, rd_phase} < PHASES;

  always @(*) begin
    rd_data = {DW{1'b0}};
    rd_ro   = 1'b1;
    if (rd_mapped) begin
      case (rd_reg)
        R_ISN_CAL: begin
          rd_data = reg_cal_words[rd_phase*DW+:DW];
          rd_ro   = 1'b0;
        end
        R_IND: begin
          rd_data = reg_ind_words[rd_phase*DW+:DW];
          rd_ro   = 1'b0;
        end
        R_CURRENT: rd_data = reg_current_words[rd_phase*DW+:DW];
        R_TRIM: rd_data = reg_trim_words[rd_phase*DW+:DW];
        default: rd_data = {DW{1'b0}};
      endcase
    end
  end

  // Bits of the write word outside the fields
  assign unused_ok = &{1'b0, wr_data};

endmodule

`default_nettype wire
