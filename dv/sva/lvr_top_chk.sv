// Top-level checks: reset outputs, sample latency, rising-edge fine code and
// the rules between the transient response and its neighbours
module lvr_top_chk #(
    parameter int NUM_RAILS  = 1,
    parameter int NUM_PHASES = 6
) (
    input logic                    clk,
    input logic                    rst_sync_n,
    input logic                    pready,
    input logic                    irq,
    input logic [NUM_PHASES-1:0]   pwm_level,
    input logic [NUM_PHASES-1:0]   pwm_drive,
    input logic [NUM_PHASES-1:0]   stage_en,
    input logic [NUM_PHASES-1:0]   istrobe,
    input logic [NUM_PHASES*5-1:0] fine_code,
    input logic [NUM_RAILS*13-1:0] dac_code,
    input logic                    eadc_ok,
    input logic [             1:0] eadc_chan,
    input logic [   NUM_RAILS-1:0] comp_overrun,
    input logic                    ff_valid,
    input logic [             1:0] ff_rail,
    input logic                    efe_valid,
    input logic [             1:0] efe_rail,
    input logic [NUM_RAILS*18-1:0] tel_inj,
    input logic [ NUM_RAILS*3-1:0] prot_state,
    input logic [   NUM_RAILS-1:0] prot_run,
    input logic [   NUM_RAILS-1:0] prot_shutdown,
    input logic [   NUM_RAILS-1:0] prot_hold_low,
    input logic [ NUM_RAILS*3-1:0] ref_state,
    input logic [   NUM_RAILS-1:0] ref_prebias,
    input logic [   NUM_RAILS-1:0] ref_slew,
    input logic [   NUM_RAILS-1:0] ref_down,
    input logic [   NUM_RAILS-1:0] nlt_overlap,
    input logic [   NUM_RAILS-1:0] nlt_blank,
    input logic [   NUM_RAILS-1:0] nlt_hold,
    input logic [   NUM_RAILS-1:0] nlt_fast_add,
    input logic [   NUM_RAILS-1:0] nlt_event,
    input logic [   NUM_RAILS-1:0] nlt_fill,
    input logic [   NUM_RAILS-1:0] phm_fast
);

  localparam int FINE_W = 5;
  localparam int INJ_W = 18;
  localparam int LATENCY_MAX = 24;
  localparam logic [2:0] RAIL_ON = 3'd2;
  localparam logic [2:0] REF_REG = 3'd3;

  // Room for a burst of samples far denser than the 16-cycle rate
  localparam int DEPTH = 32;

  // The first edge may come before any reset has been seen, so the checks
  // start one edge in. The flag needs its declared value for that.
  /* verilator lint_off PROCASSINIT */
  bit started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) started <= 1'b1;

  // Outputs while the internal reset is asserted
  a_reset_pready :
  assert property (@(posedge clk) disable iff (!started) !rst_sync_n |-> !pready)
  else $error("pready high in reset");

  a_reset_irq :
  assert property (@(posedge clk) disable iff (!started) !rst_sync_n |-> !irq)
  else $error("irq high in reset");

  a_reset_pins :
  assert property (@(posedge clk) disable iff (!started)
      !rst_sync_n |-> pwm_drive == '0 && stage_en == '0 && istrobe == '0)
  else $error("pwm_drive %h stage_en %h istrobe %h in reset", pwm_drive, stage_en, istrobe);

  a_reset_codes :
  assert property (@(posedge clk) disable iff (!started)
      !rst_sync_n |-> fine_code == '0 && dac_code == '0)
  else $error("fine_code %h dac_code %h in reset", fine_code, dac_code);

  // Rising edges sit on the coarse grid
  for (genvar phase = 0; phase < NUM_PHASES; phase++) begin : g_phase
    a_rise_fine_zero :
    assert property (@(posedge clk) disable iff (!rst_sync_n)
        !pwm_level[phase] && fine_code[phase*FINE_W+:FINE_W] != '0 |=> !pwm_level[phase])
    else $error("phase %0d rose with a nonzero fine code", phase);
  end

  // Sample to on-time record. Each in-range error sample is stamped on
  // arrival and retired by the next on-time record of its rail, oldest first.
  // A sample that lvr_comp replaces on overrun never gets a record, so the
  // overrun pulse retires the sample just before the newest one. This holds
  // as long as no third sample of the rail arrives before the pulse.
  int unsigned cycle;
  int unsigned pending_stamp[NUM_RAILS][DEPTH];
  int          pending_count[NUM_RAILS];
  logic [NUM_RAILS-1:0] record_late;
  logic [NUM_RAILS-1:0] record_orphan;
  logic [NUM_RAILS-1:0] pending_full;
  int unsigned latency_worst[NUM_RAILS];

  always @(posedge clk) begin
    if (!rst_sync_n) begin
      cycle <= 0;
      record_late <= '0;
      record_orphan <= '0;
      pending_full <= '0;
      for (int rail = 0; rail < NUM_RAILS; rail++) pending_count[rail] <= 0;
    end else begin
      cycle <= cycle + 1;
      for (int rail = 0; rail < NUM_RAILS; rail++) begin
        int unsigned stamps[DEPTH];
        int count;
        stamps = pending_stamp[rail];
        count = pending_count[rail];
        record_orphan[rail] <= 1'b0;
        record_late[rail] <= 1'b0;
        pending_full[rail] <= 1'b0;

        // Retire on a record
        if (ff_valid && int'(ff_rail) == rail) begin
          if (count == 0) begin
            record_orphan[rail] <= 1'b1;
          end else begin
            if (cycle - stamps[0] > latency_worst[rail]) latency_worst[rail] <= cycle - stamps[0];
            if (cycle - stamps[0] > LATENCY_MAX) record_late[rail] <= 1'b1;
            for (int index = 0; index < DEPTH - 1; index++) stamps[index] = stamps[index+1];
            count--;
          end
        end

        // Retire the replaced sample
        if (comp_overrun[rail] && count >= 2) begin
          stamps[count-2] = stamps[count-1];
          count--;
        end

        // Stamp a new sample
        if (eadc_ok && int'(eadc_chan) == rail) begin
          if (count == DEPTH) begin
            pending_full[rail] <= 1'b1;
          end else begin
            stamps[count] = cycle;
            count++;
          end
        end

        // A sample still waiting at the bound is late
        if (count > 0 && cycle - stamps[0] >= LATENCY_MAX) record_late[rail] <= 1'b1;

        pending_stamp[rail] <= stamps;
        pending_count[rail] <= count;
      end
    end
  end

  initial begin
    for (int rail = 0; rail < NUM_RAILS; rail++) latency_worst[rail] = 0;
  end

  for (genvar rail = 0; rail < NUM_RAILS; rail++) begin : g_rail
    a_record_in_time :
    assert property (@(posedge clk) disable iff (!rst_sync_n) !record_late[rail])
    else $error("rail %0d: no on-time record within %0d cycles of its sample", rail, LATENCY_MAX);

    a_record_has_sample :
    assert property (@(posedge clk) disable iff (!rst_sync_n) !record_orphan[rail])
    else $error("rail %0d: on-time record without a pending sample", rail);

    a_pending_room :
    assert property (@(posedge clk) disable iff (!rst_sync_n) !pending_full[rail])
    else $error("rail %0d: more than %0d samples in flight", rail, DEPTH);

    c_record :
    cover property (@(posedge clk) disable iff (!rst_sync_n) ff_valid && int'(ff_rail) == rail);

    // The injection moves only right after a sample of its rail, so every
    // compensator context sees one value
    a_inj_after_sample :
    assert property (@(posedge clk) disable iff (!rst_sync_n)
        started && $changed(tel_inj[rail*INJ_W+:INJ_W]) |-> $past(efe_valid && int'(efe_rail) == rail))
    else $error("rail %0d: tel_inj changed without a preceding sample", rail);

    // Protection wins: a rail that stops running, shuts down or is held low
    // leaves any transient event in the next cycle, without a hand-back
    a_protection_wins :
    assert property (@(posedge clk) disable iff (!rst_sync_n)
        (!prot_run[rail] || prot_shutdown[rail] || prot_hold_low[rail]) |=>
            !(nlt_overlap[rail] || nlt_blank[rail] || nlt_hold[rail] || nlt_fill[rail]))
    else $error("rail %0d: transient event survives protection", rail);

    // An event starts only on a steady rail, one cycle after its sample
    a_event_on_steady_rail :
    assert property (@(posedge clk) disable iff (!rst_sync_n)
        started && nlt_event[rail] |->
            $past(prot_run[rail] && prot_state[rail*3+:3] == RAIL_ON && !prot_shutdown[rail] &&
                  !prot_hold_low[rail] && ref_state[rail*3+:3] == REF_REG && !ref_prebias[rail] &&
                  efe_valid && int'(efe_rail) == rail))
    else $error("rail %0d: transient event started on a rail that was not steady", rail);

    a_event_kind :
    assert property (@(posedge clk) disable iff (!rst_sync_n)
        nlt_event[rail] |-> (nlt_overlap[rail] != nlt_blank[rail]) && nlt_hold[rail] &&
            (nlt_fast_add[rail] == nlt_overlap[rail]))
    else $error("rail %0d: event pulse without exactly one event kind", rail);

    a_fast_add_with_event :
    assert property (@(posedge clk) disable iff (!rst_sync_n) nlt_fast_add[rail] |-> nlt_event[rail])
    else $error("rail %0d: fast add outside the start of an overlap", rail);

    // Fast adds of the last seven cycles. A reset abandons a fill still
    // due from one, so the history starts empty.
    logic [6:0] fast_hist;

    always_ff @(posedge clk or negedge rst_sync_n) begin
      if (!rst_sync_n) fast_hist <= '0;
      else fast_hist <= {fast_hist[5:0], phm_fast[rail]};
    end

    a_fill_after_hold :
    assert property (@(posedge clk) disable iff (!rst_sync_n)
        started && nlt_fill[rail] |-> !nlt_hold[rail] && ($past(nlt_hold[rail]) || fast_hist[6]))
    else $error("rail %0d: fill without an event ending or a fast add", rail);

    c_overlap :
    cover property (@(posedge clk) disable iff (!rst_sync_n) nlt_event[rail] && nlt_overlap[rail]);

    c_blank :
    cover property (@(posedge clk) disable iff (!rst_sync_n) nlt_event[rail] && nlt_blank[rail]);
  end

  final begin
    for (int rail = 0; rail < NUM_RAILS; rail++)
      $display("lvr_top_chk: rail %0d worst sample-to-record latency %0d cycles", rail,
               latency_worst[rail]);
  end

endmodule

bind lvr_top lvr_top_chk #(
    .NUM_RAILS (NUM_RAILS),
    .NUM_PHASES(NUM_PHASES)
) u_chk (
    .clk         (clk),
    .rst_sync_n  (rst_sync_n),
    .pready      (pready),
    .irq         (irq),
    .pwm_level   (pwm_level),
    .pwm_drive   (pwm_drive),
    .stage_en    (stage_en),
    .istrobe     (istrobe),
    .fine_code   (fine_code),
    .dac_code    (dac_code),
    .eadc_ok     (eadc_ok),
    .eadc_chan   (eadc_chan),
    .comp_overrun(comp_overrun),
    .ff_valid    (ff_valid),
    .ff_rail     (ff_rail),
    .efe_valid   (efe_valid),
    .efe_rail    (efe_rail),
    .tel_inj     (tel_inj),
    .prot_state  (prot_state),
    .prot_run    (prot_run),
    .prot_shutdown(prot_shutdown),
    .prot_hold_low(prot_hold_low),
    .ref_state   (ref_state),
    .ref_prebias (ref_prebias),
    .ref_slew    (ref_slew),
    .ref_down    (ref_down),
    .nlt_overlap (nlt_overlap),
    .nlt_blank   (nlt_blank),
    .nlt_hold    (nlt_hold),
    .nlt_fast_add(nlt_fast_add),
    .nlt_event   (nlt_event),
    .nlt_fill    (nlt_fill),
    .phm_fast    (phm_fast)
);

// ---------------------------------------------------------------------------
// Cover points of the test plan
// ---------------------------------------------------------------------------

module lvr_top_cover #(
    parameter int NUM_RAILS  = 1,
    parameter int NUM_PHASES = 6
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     eadc_ok,
    input logic [              1:0] eadc_chan,
    input logic [   NUM_RAILS-1:0] ref_slew,
    input logic [  NUM_PHASES-1:0] phm_ramping,
    input logic [  NUM_PHASES-1:0] reg_phase_map,
    input logic [   NUM_RAILS-1:0] comp_swap_taken,
    input logic [   NUM_RAILS-1:0] comp_clamp_hi,
    input logic [   NUM_RAILS-1:0] nlt_hold,
    input logic [   NUM_RAILS-1:0] nlt_fast_add,
    input logic [   NUM_RAILS-1:0] prot_run,
    input logic [NUM_RAILS*11-1:0] pwm_period,
    input logic [   NUM_RAILS-1:0] phm_respace
);

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    wire [NUM_PHASES-1:0] on_rail = (r == 0) ? ~reg_phase_map : reg_phase_map;

    cp_ramp_during_phase_add: cover property (@(posedge clk) disable iff (!rst_n)
        ref_slew[r] && |(phm_ramping & on_rail));
    cp_commit_mid_transient: cover property (@(posedge clk) disable iff (!rst_n)
        comp_swap_taken[r] && nlt_hold[r]);
    cp_clamp_max_then_release: cover property (@(posedge clk) disable iff (!rst_n)
        prot_run[r] && $fell(comp_clamp_hi[r]));
    cp_fast_add: cover property (@(posedge clk) disable iff (!rst_n) nlt_fast_add[r]);
    cp_period_change_running: cover property (@(posedge clk) disable iff (!rst_n)
        prot_run[r] && $past(prot_run[r]) && (pwm_period[r*11+:11] != $past(pwm_period[r*11+:11])));
    cp_respace: cover property (@(posedge clk) disable iff (!rst_n) $rose(phm_respace[r]));
  end

  // Arrival of a rail 1 error sample, counted in cycles after the last one
  // of rail 0, modulo the 16-cycle sample period
  if (NUM_RAILS > 1) begin : g_arrival
    logic [3:0] cycle_q;
    logic [3:0] rail0_at;
    wire  [3:0] offset = cycle_q - rail0_at;
    wire        rail1_sample = eadc_ok && (eadc_chan == 2'd1);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cycle_q  <= '0;
        rail0_at <= '0;
      end else begin
        cycle_q <= cycle_q + 1'b1;
        if (eadc_ok && (eadc_chan == 2'd0)) rail0_at <= cycle_q;
      end
    end

    covergroup cp_relative_arrival @(posedge clk iff (rst_n && rail1_sample));
      coverpoint offset {bins cycles[] = {[0:15]};}
    endgroup

    cp_relative_arrival u_relative_arrival = new;
  end

endmodule

bind lvr_top lvr_top_cover #(
    .NUM_RAILS (NUM_RAILS),
    .NUM_PHASES(NUM_PHASES)
) u_cov (
    .clk            (clk),
    .rst_n          (rst_sync_n),
    .eadc_ok        (eadc_ok),
    .eadc_chan      (eadc_chan),
    .ref_slew       (ref_slew),
    .phm_ramping    (phm_ramping),
    .reg_phase_map  (reg_phase_map),
    .comp_swap_taken(comp_swap_taken),
    .comp_clamp_hi  (comp_clamp_hi),
    .nlt_hold       (nlt_hold),
    .nlt_fast_add   (nlt_fast_add),
    .prot_run       (prot_run),
    .pwm_period     (pwm_period),
    .phm_respace    (phm_respace)
);
