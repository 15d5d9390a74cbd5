// Protection unit checks
module lvr_prot_chk #(
    parameter int NUM_RAILS  = 1,
    parameter int NUM_PHASES = 6,
    parameter int CFG_W      = 206
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       efe_valid,
    input logic [                1:0] efe_rail,
    input logic [               17:0] efe_err,
    input logic                       efe_sat,
    input logic [      NUM_RAILS-1:0] ref_prebias,
    input logic [      NUM_RAILS-1:0] ref_abs_check,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [NUM_RAILS*CFG_W-1:0] reg_cfg_prot,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [      NUM_RAILS-1:0] reg_rail_en,
    input logic [    NUM_RAILS*7-1:0] reg_fault_clr,
    input logic [               31:0] reg_timestamp,
    input logic [    NUM_RAILS*3-1:0] prot_state,
    input logic [      NUM_RAILS-1:0] prot_start,
    input logic [      NUM_RAILS-1:0] prot_run,
    input logic [      NUM_RAILS-1:0] prot_shutdown,
    input logic [      NUM_RAILS-1:0] prot_hold_low,
    input logic [    NUM_RAILS*7-1:0] prot_fire,
    input logic [    NUM_RAILS*7-1:0] prot_fault_status,
    input logic [    NUM_RAILS*7-1:0] prot_first_fault,
    input logic [   NUM_RAILS*28-1:0] prot_lost,
    input logic [  NUM_RAILS*224-1:0] prot_cap_value,
    input logic [  NUM_RAILS*224-1:0] prot_cap_time,
    input logic [    NUM_RAILS*8-1:0] prot_retry_count,
    input logic                       isn_valid,
    input logic [                1:0] isn_rail,
    input logic [                4:0] isn_phase,
    input logic                       isn_retire,
    input logic [               15:0] isn_mid,
    input logic [               19:0] isn_ton,
    input logic [   NUM_RAILS*20-1:0] isn_total,
    input logic [      NUM_RAILS-1:0] isn_total_valid,
    input logic [  NUM_PHASES*10-1:0] reg_ph_ind,
    input logic [     NUM_PHASES-1:0] reg_phase_map,
    input logic [   NUM_RAILS*12-1:0] ff_vin,
    input logic [   NUM_RAILS*13-1:0] ref_dac,
    input logic [     NUM_PHASES-1:0] prot_oc_cut,
    input logic [     NUM_PHASES-1:0] prot_phase_fault,
    input logic [      NUM_RAILS-1:0] prot_rail_clear,
    input logic [      NUM_RAILS-1:0] prot_release
);

  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "lvr_params.vh"
  `include "lvr_cfg.vh"
  `include "lvr_states.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam int NC = LVR_NCLASS;

  // $past reaches back three edges, so the checks start three edges after reset
  logic [1:0] settle;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settle <= '0;
    else if (settle != 2'd3) settle <= settle + 2'd1;
  end
  wire ready = (settle == 2'd3);

  // Phase overcurrent from its formula, in 64-bit arithmetic
  localparam int OC_DELAY = 4;

  function automatic logic oc_event(input logic [9:0] ind, input logic [11:0] vin,
                                    input logic [12:0] dac, input logic [14:0] lim,
                                    input logic [15:0] mid, input logic [19:0] ton);
    longint v, i, left, right;
    v = 20 * longint'(vin) - longint'(dac);
    if (v < 0) v = 0;
    i = longint'($signed(mid));
    if (ind == '0) return i > longint'(lim);
    left  = 6400 * longint'(ind) * (longint'(lim) - i);
    right = v * longint'(ton);
    return left < right;
  endfunction

  function automatic int rail_of(input int phase);
    return (NUM_RAILS > 1) ? int'(reg_phase_map[phase]) : 0;
  endfunction

  int rec_rail;
  logic [14:0] rec_lim;
  logic [3:0] rec_cnt;
  logic rec_event;

  always_comb begin
    rec_rail  = (NUM_RAILS > 1) ? int'(isn_rail) : 0;
    rec_lim   = '0;
    rec_cnt   = '0;
    rec_event = 1'b0;
    if (isn_valid && rec_rail < NUM_RAILS && int'(isn_phase) < NUM_PHASES) begin
      rec_lim = reg_cfg_prot[rec_rail*CFG_W+LVR_CPROT_OC_LIM+:15];
      rec_cnt = reg_cfg_prot[rec_rail*CFG_W+LVR_CPROT_OC_CNT+:4];
      rec_event = !isn_retire && oc_event(
        reg_ph_ind[int'(isn_phase)*10+:10],
        ff_vin[rec_rail*12+:12],
        ref_dac[rec_rail*13+:13],
        rec_lim,
        isn_mid,
        isn_ton
      );
    end
  end

  // Records in flight: valid, retirement, event, rail, phase, count setting
  logic [OC_DELAY-1:0] rec_valid_pipe, rec_retire_pipe, rec_event_pipe;
  int rec_rail_pipe[OC_DELAY];
  int rec_phase_pipe[OC_DELAY];
  logic [3:0] rec_cnt_pipe[OC_DELAY];
  logic [3:0] run_count[NUM_PHASES];
  logic [NUM_PHASES-1:0] cut_expect;
  logic [NUM_PHASES-1:0] retire_seen;
  logic [NUM_RAILS-1:0] oc_cand_expect;
  int oc_phase_expect;
  logic [NUM_RAILS-1:0] toc_pend, toc_cand_expect;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid_pipe  <= '0;
      rec_retire_pipe <= '0;
      rec_event_pipe  <= '0;
      for (int k = 0; k < OC_DELAY; k++) begin
        rec_rail_pipe[k]  <= 0;
        rec_phase_pipe[k] <= 0;
        rec_cnt_pipe[k]   <= '0;
      end
      for (int p = 0; p < NUM_PHASES; p++) run_count[p] <= '0;
      cut_expect <= '0;
      retire_seen <= '0;
      oc_cand_expect <= '0;
      oc_phase_expect <= 0;
      toc_pend <= '0;
      toc_cand_expect <= '0;
    end else begin
      rec_valid_pipe <= {rec_valid_pipe[OC_DELAY-2:0], isn_valid && int'(isn_phase) < NUM_PHASES};
      rec_retire_pipe <= {rec_retire_pipe[OC_DELAY-2:0], isn_retire};
      rec_event_pipe <= {rec_event_pipe[OC_DELAY-2:0], rec_event};
      rec_rail_pipe[0] <= rec_rail;
      rec_phase_pipe[0] <= int'(isn_phase);
      rec_cnt_pipe[0] <= rec_cnt;
      for (int k = 1; k < OC_DELAY; k++) begin
        rec_rail_pipe[k]  <= rec_rail_pipe[k-1];
        rec_phase_pipe[k] <= rec_phase_pipe[k-1];
        rec_cnt_pipe[k]   <= rec_cnt_pipe[k-1];
      end

      // The record leaves the model in the cycle before its cut
      cut_expect <= '0;
      retire_seen <= '0;
      oc_cand_expect <= '0;
      if (rec_valid_pipe[OC_DELAY-2]) begin
        automatic int p = rec_phase_pipe[OC_DELAY-2];
        automatic logic ev = rec_event_pipe[OC_DELAY-2];
        automatic
        logic [3:0]
        next = !ev ? 4'd0 : (run_count[p] == 4'hF) ? 4'hF : run_count[p] + 4'd1;
        run_count[p]   <= next;
        cut_expect[p]  <= ev;
        retire_seen[p] <= rec_retire_pipe[OC_DELAY-2];
        if (ev && next >= rec_cnt_pipe[OC_DELAY-2] && rec_rail_pipe[OC_DELAY-2] < NUM_RAILS)
          oc_cand_expect[rec_rail_pipe[OC_DELAY-2]] <= 1'b1;
        oc_phase_expect <= p;
      end
      for (int p = 0; p < NUM_PHASES; p++) if (prot_rail_clear[rail_of(p)]) run_count[p] <= '0;

      toc_pend <= isn_total_valid;
      for (int r = 0; r < NUM_RAILS; r++)
      toc_cand_expect[r] <= toc_pend[r] && ($signed(
          isn_total[r*20+:20]
      ) > $signed(
          {1'b0, reg_cfg_prot[r*CFG_W+LVR_CPROT_TOC_LIM+:20]}
      ));
    end
  end

  // Every event cuts its phase four cycles after the record, and nothing else does
  a_oc_cut :
  assert property (@(posedge clk) disable iff (!ready) prot_oc_cut == cut_expect)
  else $error("prot_oc_cut %0h, expected %0h from the records", prot_oc_cut, cut_expect);

  a_oc_no_cut_on_retire :
  assert property (@(posedge clk) disable iff (!ready) (prot_oc_cut & retire_seen) == '0)
  else $error("prot_oc_cut from a retirement record");

  // Each check reads its history from flops of its own iteration, because
  // $past and |=> inside generate loops are unreliable in our simulator.
  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    wire [2:0] state = prot_state[r*3+:3];
    wire run_state = (state == LVR_RAIL_SOFTSTART) || (state == LVR_RAIL_ON) ||
        (state == LVR_RAIL_SOFTSTOP);
    wire live_state = run_state || (state == LVR_RAIL_WAIT);
    wire [7:0] uv_th = reg_cfg_prot[r*CFG_W+LVR_CPROT_UV_TH+:LVR_VTH_W];
    wire my_sample = efe_valid && (efe_rail == r);

    // Lowest undervoltage reference that the held-threshold rule allows. It
    // leaves out the slew allowance, which can only raise the reference, so
    // a sample beyond this bound is beyond the unit's own.
    wire [12:0] dac = ref_dac[r*13+:13];
    wire uv_free = !((state == LVR_RAIL_ON) || (state == LVR_RAIL_SOFTSTOP)) || ref_prebias[r];
    wire uv_good = my_sample && !efe_sat && ($signed(efe_err) <= $signed({6'd0, uv_th, 4'd0}));
    logic [12:0] low_ref;
    logic [1:0] good_pipe;
    logic [12:0] good_dac0;
    logic [12:0] good_dac1;
    wire [12:0] low_base = good_pipe[1] ? good_dac1 : low_ref;
    wire [12:0] low_gap = (dac > low_ref) ? dac - low_ref : 13'd0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        low_ref <= '0;
        good_pipe <= '0;
        good_dac0 <= '0;
        good_dac1 <= '0;
      end else begin
        low_ref <= uv_free ? dac : ((dac < low_base) ? dac : low_base);
        good_pipe <= {good_pipe[0], uv_good};
        good_dac0 <= dac;
        good_dac1 <= good_dac0;
      end
    end

    wire uv_sample = my_sample && ($signed({efe_err[17], efe_err}) - $signed({7'd0, uv_th, 4'd0}) >
        $signed({3'd0, low_gap, 3'd0}));
    wire abs_sample = my_sample && ref_abs_check[r] && ($signed(efe_err) <= 0);
    wire sat_pos_sample = my_sample && efe_sat && ($signed(efe_err) > 0);
    wire switching = prot_run[r] && !ref_prebias[r];
    wire uv_judged = switching && (state == LVR_RAIL_ON || state == LVR_RAIL_SOFTSTOP);
    wire stopped = prot_shutdown[r] || prot_hold_low[r];
    wire [NC-1:0] fire = prot_fire[r*NC+:NC];
    wire [NC-1:0] first = prot_first_fault[r*NC+:NC];
    wire [7:0] retry = prot_retry_count[r*8+:8];

    // History
    logic [2:0] state_q;
    logic en_q;
    logic [NC-1:0] fire_q;
    logic [NC-1:0] first_q;
    logic [7:0] retry_q;
    logic live_fire_q;
    logic [2:0] uv_pipe;
    logic [1:0] judged_pipe;
    logic [2:0] abs_pipe;
    logic [1:0] sample_pipe;
    logic [1:0] start_pipe;
    logic [2:0] sat_pos_pipe;
    logic live_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q <= '0;
        en_q <= 1'b0;
        fire_q <= '0;
        first_q <= '0;
        retry_q <= '0;
        live_fire_q <= 1'b0;
        uv_pipe <= '0;
        judged_pipe <= '0;
        abs_pipe <= '0;
        sample_pipe <= '0;
        start_pipe <= '0;
        sat_pos_pipe <= '0;
        live_q <= 1'b0;
      end else begin
        state_q <= state;
        en_q <= reg_rail_en[r];
        fire_q <= fire;
        first_q <= first;
        retry_q <= retry;
        live_fire_q <= (|fire) && live_state;
        uv_pipe <= {uv_pipe[1:0], uv_sample && uv_judged};
        judged_pipe <= {judged_pipe[0], uv_judged};
        abs_pipe <= {abs_pipe[1:0], abs_sample};
        sample_pipe <= {sample_pipe[0], my_sample};
        start_pipe <= {start_pipe[0], prot_start[r]};
        sat_pos_pipe <= {sat_pos_pipe[1:0], sat_pos_sample};
        live_q <= live_state;
      end
    end

    // Overcurrent classes: the phase class needs the configured run of events
    wire [15:0] hold_limit = reg_cfg_prot[r*CFG_W+LVR_CPROT_OV_HOLD+:16];
    logic [25:0] hold_len;
    logic [25:0] hold_cap_q;
    logic hold_q;
    logic release_q;
    logic clear_q;
    logic oc_fire_q;
    int oc_phase_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_len <= '0;
        hold_cap_q <= '0;
        hold_q <= 1'b0;
        release_q <= 1'b0;
        clear_q <= 1'b0;
        oc_fire_q <= 1'b0;
        oc_phase_q <= 0;
      end else begin
        hold_len <= prot_hold_low[r] ? hold_len + 26'd1 : '0;
        hold_cap_q <= {hold_limit, 10'd0};
        hold_q <= prot_hold_low[r];
        release_q <= prot_release[r];
        clear_q <= prot_rail_clear[r];
        oc_fire_q <= fire[LVR_FC_PHASE_OC];
        oc_phase_q <= oc_phase_expect;
      end
    end

    a_oc_fire :
    assert property (@(posedge clk) disable iff (!ready)
        fire[LVR_FC_PHASE_OC] == (oc_cand_expect[r] && run_state))
    else
      $error(
          "rail %0d phase overcurrent fire %0b, expected %0b",
          r,
          fire[LVR_FC_PHASE_OC],
          oc_cand_expect[r] && run_state
      );

    a_oc_phase_fault :
    assert property (@(posedge clk) disable iff (!ready)
        oc_fire_q |-> prot_phase_fault[oc_phase_q] && stopped)
    else $error("rail %0d phase %0d overcurrent without its phase fault", r, oc_phase_q);

    a_toc_fire :
    assert property (@(posedge clk) disable iff (!ready)
        fire[LVR_FC_TOTAL_OC] == (toc_cand_expect[r] && run_state))
    else
      $error(
          "rail %0d total overcurrent fire %0b, expected %0b",
          r,
          fire[LVR_FC_TOTAL_OC],
          toc_cand_expect[r] && run_state
      );

    // The clear of counts and phase faults goes with a start or the way to OFF
    a_rail_clear :
    assert property (@(posedge clk) disable iff (!ready)
        clear_q == (prot_start[r] || (state == LVR_RAIL_OFF && state_q != LVR_RAIL_OFF)))
    else $error("rail %0d clear %0b out of step with the state", r, clear_q);

    // The overvoltage hold ends by its limit, then one SHUTDOWN cycle unless
    // the rail was disabled
    a_hold_limit :
    assert property (@(posedge clk) disable iff (!ready)
        prot_hold_low[r] && hold_len != '0 |-> hold_cap_q == '0 || hold_len < hold_cap_q)
    else $error("rail %0d hold of %0d cycles past its limit", r, hold_len);

    a_hold_expiry :
    assert property (@(posedge clk) disable iff (!ready)
        hold_q && !prot_hold_low[r] && !release_q && en_q && hold_cap_q != '0 &&
        hold_len >= hold_cap_q |-> state == LVR_RAIL_SHUTDOWN && prot_shutdown[r])
    else $error("rail %0d hold expired without a shutdown cycle", r);

    // Sequencer outputs
    a_run_states :
    assert property (@(posedge clk) disable iff (!ready) prot_run[r] == run_state)
    else $error("rail %0d prot_run %0b in state %0d", r, prot_run[r], state);

    a_stop_exclusive :
    assert property (@(posedge clk) disable iff (!ready) !(prot_shutdown[r] && prot_hold_low[r]))
    else $error("rail %0d shutdown and hold together", r);

    // A saturated positive sample is a release sample, and one decided
    // during the hold ends it and takes the rail out of SHUTDOWN
    a_release_sat_pos :
    assert property (@(posedge clk) disable iff (!ready) sat_pos_pipe[1] |-> prot_release[r])
    else $error("rail %0d saturated positive sample is not a release sample", r);

    a_hold_ends_sat_pos :
    assert property (@(posedge clk) disable iff (!ready)
        sat_pos_pipe[2] && hold_q |-> !prot_hold_low[r] && state != LVR_RAIL_SHUTDOWN)
    else $error("rail %0d hold kept past a saturated positive sample", r);

    // A disable leaves SHUTDOWN for OFF whatever the hold
    a_shutdown_disable :
    assert property (@(posedge clk) disable iff (!ready)
        state_q == LVR_RAIL_SHUTDOWN && !en_q |->
        state == LVR_RAIL_OFF && !prot_hold_low[r] && !prot_shutdown[r])
    else $error("rail %0d disabled in SHUTDOWN but state %0d", r, state);

    // Only the absolute check fires for a sample that straddles a start
    a_ov_start_blank :
    assert property (@(posedge clk) disable iff (!ready)
        fire[LVR_FC_OV] && sample_pipe[1] && ((|start_pipe) || prot_start[r]) |-> abs_pipe[1])
    else $error("rail %0d tracking overvoltage on a sample straddling a start", r);

    a_hold_in_shutdown :
    assert property (@(posedge clk) disable iff (!ready)
        prot_hold_low[r] |-> state == LVR_RAIL_SHUTDOWN)
    else $error("rail %0d hold outside SHUTDOWN", r);

    a_start_pulse :
    assert property (@(posedge clk) disable iff (!ready)
        prot_start[r] |-> state == LVR_RAIL_SOFTSTART &&
        (state_q == LVR_RAIL_OFF || state_q == LVR_RAIL_WAIT) && en_q)
    else $error("rail %0d start pulse out of place", r);

    // RETRY_COUNT moves up with a restart and to zero at OFF
    a_retry_count :
    assert property (@(posedge clk) disable iff (!ready)
        retry != retry_q |->
        (prot_start[r] && state_q == LVR_RAIL_WAIT && retry == retry_q + 8'd1) ||
        (state == LVR_RAIL_OFF && retry == '0))
    else $error("rail %0d RETRY_COUNT moved without a restart", r);

    // Shutdown or hold three cycles after an offending sample
    a_uv_response :
    assert property (@(posedge clk) disable iff (!ready) uv_pipe[2] && (&judged_pipe) |-> stopped)
    else $error("rail %0d undervoltage sample not answered in 3 cycles", r);

    a_abs_response :
    assert property (@(posedge clk) disable iff (!ready) abs_pipe[2] && live_q |-> prot_hold_low[r])
    else $error("rail %0d absolute overvoltage not held low in 3 cycles", r);

    a_fire_response :
    assert property (@(posedge clk) disable iff (!ready) live_fire_q |-> stopped)
    else $error("rail %0d fault without shutdown or hold", r);

    // Undervoltage only in ON or SOFTSTOP while switching without pre-bias
    a_uv_gated :
    assert property (@(posedge clk) disable iff (!ready) fire[LVR_FC_UV] |-> uv_judged)
    else $error("rail %0d undervoltage in state %0d or while not switching", r, state);

    // First fault loads only from zero, with the classes that fired
    a_first_from_zero :
    assert property (@(posedge clk) disable iff (!ready)
        first != first_q && first != '0 |-> first_q == '0 && first == fire_q)
    else $error("rail %0d first fault reloaded while nonzero", r);

    a_first_clears :
    assert property (@(posedge clk) disable iff (!ready)
        prot_fault_status[r*NC+:NC] == '0 |-> first == '0)
    else $error("rail %0d first fault held with status clear", r);

    for (genvar c = 0; c < NC; c++) begin : g_class
      localparam int I = r * NC + c;
      wire clr = reg_fault_clr[I];
      wire status = prot_fault_status[I];
      wire [31:0] cap_value = prot_cap_value[I*32+:32];
      wire [31:0] cap_time = prot_cap_time[I*32+:32];
      wire [3:0] lost = prot_lost[I*4+:4];

      logic fire_c_q;
      logic clr_q;
      logic status_q;
      logic take_q;
      logic [31:0] cap_value_q;
      logic [31:0] cap_time_q;
      logic [31:0] stamp_q;
      logic [3:0] lost_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fire_c_q <= 1'b0;
          clr_q <= 1'b0;
          status_q <= 1'b0;
          take_q <= 1'b0;
          cap_value_q <= '0;
          cap_time_q <= '0;
          stamp_q <= '0;
          lost_q <= '0;
        end else begin
          fire_c_q <= fire[c];
          clr_q <= clr;
          status_q <= status;
          take_q <= fire[c] && (!status || clr);
          cap_value_q <= cap_value;
          cap_time_q <= cap_time;
          stamp_q <= reg_timestamp;
          lost_q <= lost;
        end
      end

      // Set wins over clear
      a_set_wins :
      assert property (@(posedge clk) disable iff (!ready) fire_c_q |-> status)
      else $error("rail %0d class %0d fired but status clear", r, c);

      a_clear :
      assert property (@(posedge clk) disable iff (!ready)
          clr_q && !fire_c_q |-> !status && cap_value == '0 && cap_time == '0 && lost == '0)
      else $error("rail %0d class %0d clear left state behind", r, c);

      a_valid_is_status :
      assert property (@(posedge clk) disable iff (!ready) cap_value[31] == status)
      else $error("rail %0d class %0d capture valid differs from status", r, c);

      // A capture is written only when empty or cleared in that cycle
      a_capture_gate :
      assert property (@(posedge clk) disable iff (!ready)
          status && (cap_value != cap_value_q || cap_time != cap_time_q) |-> take_q)
      else $error("rail %0d class %0d capture overwritten while full", r, c);

      a_capture_taken :
      assert property (@(posedge clk) disable iff (!ready)
          take_q |-> cap_time == stamp_q && lost == '0)
      else $error("rail %0d class %0d event not captured", r, c);

      // LOST counts events that found the capture full, and saturates
      a_lost_count :
      assert property (@(posedge clk) disable iff (!ready)
          fire_c_q && status_q && !clr_q && lost_q != 4'hF |-> lost == lost_q + 4'd1)
      else $error("rail %0d class %0d lost event not counted", r, c);

      a_lost_saturates :
      assert property (@(posedge clk) disable iff (!ready)
          lost_q == 4'hF && !clr_q |-> lost == 4'hF)
      else $error("rail %0d class %0d LOST wrapped", r, c);

      a_lost_only_up :
      assert property (@(posedge clk) disable iff (!ready)
          lost != lost_q |-> clr_q || (fire_c_q && status_q))
      else $error("rail %0d class %0d LOST changed without cause", r, c);
    end
  end

endmodule

bind lvr_prot lvr_prot_chk #(
    .NUM_RAILS (NUM_RAILS),
    .NUM_PHASES(NUM_PHASES),
    .CFG_W     (LVR_CPROT_W)
) u_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .efe_valid        (efe_valid),
    .efe_rail         (efe_rail),
    .efe_err          (efe_err),
    .efe_sat          (efe_sat),
    .ref_prebias      (ref_prebias),
    .ref_abs_check    (ref_abs_check),
    .reg_cfg_prot     (reg_cfg_prot),
    .reg_rail_en      (reg_rail_en),
    .reg_fault_clr    (reg_fault_clr),
    .reg_timestamp    (reg_timestamp),
    .prot_state       (prot_state),
    .prot_start       (prot_start),
    .prot_run         (prot_run),
    .prot_shutdown    (prot_shutdown),
    .prot_hold_low    (prot_hold_low),
    .prot_fire        (prot_fire),
    .prot_fault_status(prot_fault_status),
    .prot_first_fault (prot_first_fault),
    .prot_lost        (prot_lost),
    .prot_cap_value   (prot_cap_value),
    .prot_cap_time    (prot_cap_time),
    .prot_retry_count (prot_retry_count),
    .isn_valid        (isn_valid),
    .isn_rail         (isn_rail),
    .isn_phase        (isn_phase),
    .isn_retire       (isn_retire),
    .isn_mid          (isn_mid),
    .isn_ton          (isn_ton),
    .isn_total        (isn_total),
    .isn_total_valid  (isn_total_valid),
    .reg_ph_ind       (reg_ph_ind),
    .reg_phase_map    (reg_phase_map),
    .ff_vin           (ff_vin),
    .ref_dac          (ref_dac),
    .prot_oc_cut      (prot_oc_cut),
    .prot_phase_fault (prot_phase_fault),
    .prot_rail_clear  (prot_rail_clear),
    .prot_release     (prot_release)
);

// ---------------------------------------------------------------------------
// Cover points of the test plan
// ---------------------------------------------------------------------------

// Fault responses of one rail's sequencer, input undervoltage during a
// soft-start, and two classes detected in one cycle. The orders of two and
// three classes are counted by the lvr_prot unit testbench.
module lvr_prot_seq_cover #(
    parameter int NC = 7
) (
    input logic          clk,
    input logic          rst_n,
    input logic [   2:0] prot_state,
    input logic [   2:0] prot_state_next,
    input logic [NC-1:0] prot_cand,
    input logic [NC-1:0] prot_fire,
    input logic          prot_resp_latch,
    input logic          prot_resp_retry
);

  localparam logic [2:0] SOFTSTART = 3'd1;
  localparam logic [2:0] SHUTDOWN = 3'd4;
  localparam logic [2:0] WAIT = 3'd5;
  localparam logic [2:0] LATCHED = 3'd6;
  localparam int VIN_UV = 5;

  wire leave_shutdown = (prot_state == SHUTDOWN) && (prot_state_next != SHUTDOWN);

  cp_response_latch: cover property (@(posedge clk) disable iff (!rst_n)
      leave_shutdown && (prot_state_next == LATCHED) && prot_resp_latch);
  cp_response_hiccup: cover property (@(posedge clk) disable iff (!rst_n)
      leave_shutdown && (prot_state_next == WAIT) && !prot_resp_retry);
  cp_response_retry: cover property (@(posedge clk) disable iff (!rst_n)
      leave_shutdown && (prot_state_next == WAIT) && prot_resp_retry);
  cp_response_retry_to_latch: cover property (@(posedge clk) disable iff (!rst_n)
      leave_shutdown && (prot_state_next == LATCHED) && !prot_resp_latch && prot_resp_retry);
  cp_vin_uv_in_softstart: cover property (@(posedge clk) disable iff (!rst_n)
      (prot_state == SOFTSTART) && prot_fire[VIN_UV]);
  cp_vin_uv_in_wait: cover property (@(posedge clk) disable iff (!rst_n)
      (prot_state == WAIT) && prot_fire[VIN_UV]);
  cp_vin_uv_latched: cover property (@(posedge clk) disable iff (!rst_n)
      (prot_state == LATCHED) && prot_fire[VIN_UV]);

  // Detections that rise together
  logic [NC-1:0] cand_q;
  wire  [NC-1:0] rise = prot_cand & ~cand_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cand_q <= '0;
    else cand_q <= prot_cand;
  end

  cp_two_in_one_cycle: cover property (@(posedge clk) disable iff (!rst_n) $countones(rise) >= 2);

endmodule

bind lvr_prot_seq lvr_prot_seq_cover #(
    .NC(NC)
) u_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .prot_state     (prot_state),
    .prot_state_next(prot_state_next),
    .prot_cand      (prot_cand),
    .prot_fire      (prot_fire),
    .prot_resp_latch(prot_resp_latch),
    .prot_resp_retry(prot_resp_retry)
);
