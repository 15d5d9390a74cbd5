`default_nettype none

// Fault record of one rail: per class a sticky status bit, a capture of the
// first event and a saturating count of the events that found the capture
// full, plus the rail's first-fault register. Each class keeps its own
// capture and per-bit clear, so an earlier class never blocks a later one.
module lvr_prot_log (
    clk,
    rst_n,
    prot_fire,
    prot_fire_value,
    prot_fire_phase,
    reg_fault_clr,
    reg_timestamp,
    prot_fault_status,
    prot_first_fault,
    prot_lost,
    prot_cap_value,
    prot_cap_time
);

  // The shared includes carry constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "lvr_params.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NC = LVR_NCLASS;
  localparam integer VAL_W = LVR_CAPV_W;
  localparam integer PH_W = LVR_PH_CH_W;
  localparam integer WORD_W = LVR_APB_DW;
  localparam integer PAD_W = WORD_W - 1 - PH_W - VAL_W;

  input wire clk;
  input wire rst_n;

  input wire [NC-1:0] prot_fire;
  input wire [NC*VAL_W-1:0] prot_fire_value;
  input wire [NC*PH_W-1:0] prot_fire_phase;
  input wire [NC-1:0] reg_fault_clr;
  input wire [LVR_TS_W-1:0] reg_timestamp;

  output reg [NC-1:0] prot_fault_status;
  output reg [NC-1:0] prot_first_fault;
  output reg [NC*LVR_LOST_W-1:0] prot_lost;
  output reg [NC*WORD_W-1:0] prot_cap_value;
  output reg [NC*LVR_TS_W-1:0] prot_cap_time;

  reg [NC*VAL_W-1:0] prot_cap_val;
  reg [NC*PH_W-1:0] prot_cap_phase;

  // A set wins over a clear in the same cycle
  wire [NC-1:0] prot_status_next = prot_fire | (prot_fault_status & ~reg_fault_clr);
  wire [NC-1:0] prot_take = prot_fire & (~prot_fault_status | reg_fault_clr);
  wire [NC-1:0] prot_drop = prot_fire & prot_fault_status & ~reg_fault_clr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prot_fault_status <= {NC{1'b0}};
    end else begin
      prot_fault_status <= prot_status_next;
    end
  end

  // Captures
  always @(posedge clk or negedge rst_n) begin : b_capture
    integer c;
    if (!rst_n) begin
      prot_cap_val   <= {NC * VAL_W{1'b0}};
      prot_cap_phase <= {NC * PH_W{1'b0}};
      prot_cap_time  <= {NC * LVR_TS_W{1'b0}};
    end else begin
      for (c = 0; c < NC; c = c + 1) begin
        if (prot_take[c]) begin
          prot_cap_val[c*VAL_W+:VAL_W] <= prot_fire_value[c*VAL_W+:VAL_W];
          prot_cap_phase[c*PH_W+:PH_W] <= prot_fire_phase[c*PH_W+:PH_W];
          prot_cap_time[c*LVR_TS_W+:LVR_TS_W] <= reg_timestamp;
        end else if (reg_fault_clr[c]) begin
          prot_cap_val[c*VAL_W+:VAL_W] <= {VAL_W{1'b0}};
          prot_cap_phase[c*PH_W+:PH_W] <= {PH_W{1'b0}};
          prot_cap_time[c*LVR_TS_W+:LVR_TS_W] <= {LVR_TS_W{1'b0}};
        end
      end
    end
  end

  // The valid bit of a capture is the status bit
  always @* begin : b_cap_word
    integer c;
    for (c = 0; c < NC; c = c + 1) begin
      prot_cap_value[c*WORD_W+:WORD_W] = {
        prot_fault_status[c],
        {PAD_W{1'b0}},
        prot_cap_phase[c*PH_W+:PH_W],
        prot_cap_val[c*VAL_W+:VAL_W]
      };
    end
  end

  // Events that found the capture full
  always @(posedge clk or negedge rst_n) begin : b_lost
    integer c;
    if (!rst_n) begin
      prot_lost <= {NC * LVR_LOST_W{1'b0}};
    end else begin
      for (c = 0; c < NC; c = c + 1) begin
        if (reg_fault_clr[c]) begin
          prot_lost[c*LVR_LOST_W+:LVR_LOST_W] <= {LVR_LOST_W{1'b0}};
        end else if (prot_drop[c] && (prot_lost[c*LVR_LOST_W+:LVR_LOST_W] != {LVR_LOST_W{1'b1}})) begin
          prot_lost[c*LVR_LOST_W+:LVR_LOST_W] <= prot_lost[c*LVR_LOST_W+:LVR_LOST_W] + 1'b1;
        end
      end
    end
  end

  // First faulting cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prot_first_fault <= {NC{1'b0}};
    end else if (prot_first_fault == {NC{1'b0}}) begin
      prot_first_fault <= prot_fire;
    end else if (prot_status_next == {NC{1'b0}}) begin
      prot_first_fault <= {NC{1'b0}};
    end
  end

endmodule

`default_nettype wire
