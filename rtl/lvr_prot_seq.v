`default_nettype none

// Sequencer of one rail. It gates the detector candidates by state, turns
// the classes that fire into the rail's response and steps the rail through
// start, shutdown, wait and restart. The responses of all classes that fired
// since the last start are kept as a set, so the result does not depend on
// the order in which the classes arrived.
module lvr_prot_seq (
    clk,
    rst_n,
    prot_cand,
    prot_release,
    reg_rail_en,
    ref_prebias,
    ref_ss_done,
    ref_stop_done,
    ff_vin,
    prot_hot,
    prot_vin_rel,
    prot_cand_rword,
    prot_wait,
    prot_ov_hold,
    prot_fire,
    prot_rail_clear,
    prot_state,
    prot_run,
    prot_uv_en,
    prot_start,
    prot_shutdown,
    prot_hold_low,
    prot_retry_count
);

  // The shared includes carry constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "lvr_params.vh"
  `include "lvr_states.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NC = LVR_NCLASS;
  localparam integer RWORD_W = LVR_RWORD_W;
  localparam integer TIMER_W = LVR_WAIT_W + LVR_WAIT_UNIT_LOG2;
  localparam integer HOLD_T_W = LVR_OV_HOLD_W + LVR_WAIT_UNIT_LOG2;

  input wire clk;
  input wire rst_n;

  input wire [NC-1:0] prot_cand;
  input wire prot_release;
  input wire reg_rail_en;
  input wire ref_prebias;
  input wire ref_ss_done;
  input wire ref_stop_done;
  input wire [LVR_VIN_W-1:0] ff_vin;
  input wire prot_hot;
  input wire [LVR_VIN_W-1:0] prot_vin_rel;
  input wire [NC*RWORD_W-1:0] prot_cand_rword;
  input wire [LVR_WAIT_W-1:0] prot_wait;
  input wire [LVR_OV_HOLD_W-1:0] prot_ov_hold;

  output reg [NC-1:0] prot_fire;
  output reg prot_rail_clear;
  output reg [LVR_RAIL_ST_W-1:0] prot_state;
  output reg prot_run;
  output reg prot_uv_en;
  output reg prot_start;
  output reg prot_shutdown;
  output reg prot_hold_low;
  output reg [LVR_RETRY_W-1:0] prot_retry_count;

  integer c;

  reg prot_hold;
  reg prot_pend_latch;
  reg prot_pend_retry;
  reg prot_pend_spent;
  reg [TIMER_W-1:0] prot_timer;
  reg [HOLD_T_W-1:0] prot_hold_timer;

  // Classes allowed in the present state
  wire prot_st_run = (prot_state == LVR_RAIL_SOFTSTART) || (prot_state == LVR_RAIL_ON) ||
      (prot_state == LVR_RAIL_SOFTSTOP);
  wire prot_st_shutdown = (prot_state == LVR_RAIL_SHUTDOWN);
  wire prot_st_wait = (prot_state == LVR_RAIL_WAIT);

  reg [NC-1:0] prot_allow;
  always @* begin
    prot_allow = {NC{prot_st_run}};
    prot_allow[LVR_FC_OV] = prot_st_run || prot_st_wait || (prot_st_shutdown && !prot_hold);
    prot_allow[LVR_FC_UV] = prot_uv_en && !ref_prebias;
    prot_allow[LVR_FC_OT] = (prot_state != LVR_RAIL_OFF);
    prot_allow[LVR_FC_VIN_UV] = (prot_state != LVR_RAIL_OFF);
    prot_fire = prot_cand & prot_allow;
  end

  // Response set, latch over retry over hiccup; code 3 counts as latch. Each
  // candidate brings the response and the retry count taken with its
  // thresholds. RETRY_COUNT only moves in a cycle that also clears the set,
  // so we judge each retry's budget as it fires and keep one sticky bit. The
  // set's smallest count thus decides, and no minimum sits on the exit path.
  reg prot_set_latch;
  reg prot_set_retry;
  reg prot_set_spent;
  reg [LVR_RESP_W-1:0] prot_resp_c;
  reg [LVR_RETRY_W-1:0] prot_retries_c;
  always @* begin
    prot_set_latch = 1'b0;
    prot_set_retry = 1'b0;
    prot_set_spent = 1'b0;
    for (c = 0; c < NC; c = c + 1) begin
      prot_resp_c = prot_cand_rword[c*RWORD_W+:LVR_RESP_W];
      prot_retries_c = prot_cand_rword[c*RWORD_W+LVR_RESP_W+:LVR_RETRY_W];
      if (prot_fire[c]) begin
        if (prot_resp_c == LVR_RESP_RETRY) begin
          prot_set_retry = 1'b1;
          if (prot_retry_count >= prot_retries_c) prot_set_spent = 1'b1;
        end else if (prot_resp_c != LVR_RESP_HICCUP) begin
          prot_set_latch = 1'b1;
        end
      end
    end
  end

  wire prot_any_fire = |prot_fire;
  wire prot_ov_fire = prot_fire[LVR_FC_OV];
  wire prot_resp_latch = prot_pend_latch || prot_set_latch;
  wire prot_resp_retry = prot_pend_retry || prot_set_retry;
  wire prot_budget_out = prot_pend_spent || prot_set_spent;
  wire prot_start_ok = reg_rail_en && (ff_vin >= prot_vin_rel) && !prot_hot;
  wire prot_wait_done = (prot_timer >= {prot_wait, {LVR_WAIT_UNIT_LOG2{1'b0}}});
  wire prot_holding = prot_ov_fire || (prot_hold && !prot_release);
  // The hold that reaches its limit still ends in SHUTDOWN for one cycle, so
  // the expiry clears the hold but not the holding condition of the state
  wire prot_hold_expired = prot_hold && (prot_ov_hold != {LVR_OV_HOLD_W{1'b0}}) &&
      (prot_hold_timer >= {prot_ov_hold, {LVR_WAIT_UNIT_LOG2{1'b0}}});

  // Next state
  reg [LVR_RAIL_ST_W-1:0] prot_state_next;
  reg prot_start_next;
  always @* begin
    prot_state_next = prot_state;
    prot_start_next = 1'b0;
    case (prot_state)
      LVR_RAIL_OFF: begin
        if (prot_start_ok) begin
          prot_state_next = LVR_RAIL_SOFTSTART;
          prot_start_next = 1'b1;
        end
      end
      LVR_RAIL_SOFTSTART: begin
        if (prot_any_fire) prot_state_next = LVR_RAIL_SHUTDOWN;
        else if (!reg_rail_en) prot_state_next = LVR_RAIL_SOFTSTOP;
        else if (ref_ss_done) prot_state_next = LVR_RAIL_ON;
      end
      LVR_RAIL_ON: begin
        if (prot_any_fire) prot_state_next = LVR_RAIL_SHUTDOWN;
        else if (!reg_rail_en) prot_state_next = LVR_RAIL_SOFTSTOP;
      end
      LVR_RAIL_SOFTSTOP: begin
        if (prot_any_fire) prot_state_next = LVR_RAIL_SHUTDOWN;
        else if (ref_stop_done) prot_state_next = LVR_RAIL_OFF;
      end
      LVR_RAIL_SHUTDOWN: begin
        if (!reg_rail_en) prot_state_next = LVR_RAIL_OFF;
        else if (prot_holding) prot_state_next = LVR_RAIL_SHUTDOWN;
        else if (prot_resp_latch) prot_state_next = LVR_RAIL_LATCHED;
        else if (prot_resp_retry && prot_budget_out) prot_state_next = LVR_RAIL_LATCHED;
        else prot_state_next = LVR_RAIL_WAIT;
      end
      LVR_RAIL_WAIT: begin
        if (prot_any_fire) prot_state_next = LVR_RAIL_SHUTDOWN;
        else if (!reg_rail_en) prot_state_next = LVR_RAIL_OFF;
        else if (prot_wait_done && prot_start_ok) begin
          prot_state_next = LVR_RAIL_SOFTSTART;
          prot_start_next = 1'b1;
        end
      end
      LVR_RAIL_LATCHED: begin
        if (!reg_rail_en) prot_state_next = LVR_RAIL_OFF;
      end
      default: prot_state_next = LVR_RAIL_OFF;
    endcase
  end

  wire prot_to_off = (prot_state_next == LVR_RAIL_OFF) && (prot_state != LVR_RAIL_OFF);
  // A disable ends the hold whatever its timer or the samples say
  wire prot_hold_next = !prot_to_off && (prot_ov_fire ||
      (prot_hold && !(prot_st_shutdown && (prot_release || prot_hold_expired))));
  wire prot_next_run = (prot_state_next == LVR_RAIL_SOFTSTART) ||
      (prot_state_next == LVR_RAIL_ON) || (prot_state_next == LVR_RAIL_SOFTSTOP);
  // Undervoltage is judged only after soft-start. A light-load soft-start in
  // diode emulation lags its ramp by design and would otherwise trip it.
  wire prot_next_uv = (prot_state_next == LVR_RAIL_ON) || (prot_state_next == LVR_RAIL_SOFTSTOP);
  wire prot_next_stopped = (prot_state_next == LVR_RAIL_SHUTDOWN) ||
      (prot_state_next == LVR_RAIL_WAIT) || (prot_state_next == LVR_RAIL_LATCHED);

  always @* begin
    prot_rail_clear = prot_start_next || prot_to_off;
  end

  // State and control outputs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prot_state <= LVR_RAIL_OFF;
      prot_run <= 1'b0;
      prot_uv_en <= 1'b0;
      prot_start <= 1'b0;
      prot_shutdown <= 1'b0;
      prot_hold_low <= 1'b0;
      prot_hold <= 1'b0;
    end else begin
      prot_state <= prot_state_next;
      prot_run <= prot_next_run;
      prot_uv_en <= prot_next_uv;
      prot_start <= prot_start_next;
      prot_shutdown <= prot_next_stopped && !prot_hold_next;
      prot_hold_low <= (prot_state_next == LVR_RAIL_SHUTDOWN) && prot_hold_next;
      prot_hold <= prot_hold_next;
    end
  end

  // Response set since the last start
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prot_pend_latch <= 1'b0;
      prot_pend_retry <= 1'b0;
      prot_pend_spent <= 1'b0;
    end else if (prot_rail_clear) begin
      prot_pend_latch <= 1'b0;
      prot_pend_retry <= 1'b0;
      prot_pend_spent <= 1'b0;
    end else begin
      prot_pend_latch <= prot_resp_latch;
      prot_pend_retry <= prot_resp_retry;
      prot_pend_spent <= prot_budget_out;
    end
  end

  // Wait timer, 1 in the first WAIT cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prot_timer <= {TIMER_W{1'b0}};
    end else if (prot_state_next == LVR_RAIL_WAIT && !prot_st_wait) begin
      prot_timer <= {{(TIMER_W - 1) {1'b0}}, 1'b1};
    end else if (prot_st_wait && (prot_timer != {TIMER_W{1'b1}})) begin
      prot_timer <= prot_timer + 1'b1;
    end
  end

  // Hold timer, 1 in the first cycle of the hold
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prot_hold_timer <= {HOLD_T_W{1'b0}};
    end else if (prot_hold_next && !prot_hold) begin
      prot_hold_timer <= {{(HOLD_T_W - 1) {1'b0}}, 1'b1};
    end else if (prot_hold && (prot_hold_timer != {HOLD_T_W{1'b1}})) begin
      prot_hold_timer <= prot_hold_timer + 1'b1;
    end
  end

  // Restarts since the rail was enabled
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prot_retry_count <= {LVR_RETRY_W{1'b0}};
    end else if (prot_to_off) begin
      prot_retry_count <= {LVR_RETRY_W{1'b0}};
    end else if (prot_start_next && prot_st_wait && (prot_retry_count != {LVR_RETRY_W{1'b1}})) begin
      prot_retry_count <= prot_retry_count + 1'b1;
    end
  end

endmodule

`default_nettype wire
