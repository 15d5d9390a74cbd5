// Nonlinear transient response checks
module lvr_nlt_chk #(
    parameter int NUM_RAILS = 1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    efe_valid,
    input logic [             1:0] efe_rail,
    input logic [            17:0] efe_err,
    input logic                    efe_sat,
    input logic [NUM_RAILS*13-1:0] ref_dac,
    input logic [ NUM_RAILS*3-1:0] ref_state,
    input logic [   NUM_RAILS-1:0] ref_slew,
    input logic [   NUM_RAILS-1:0] ref_down,
    input logic [   NUM_RAILS-1:0] ref_prebias,
    input logic [ NUM_RAILS*3-1:0] prot_state,
    input logic [   NUM_RAILS-1:0] prot_run,
    input logic [   NUM_RAILS-1:0] prot_shutdown,
    input logic [   NUM_RAILS-1:0] prot_hold_low,
    input logic [NUM_RAILS*108-1:0] reg_cfg_nlt,
    input logic [NUM_RAILS*20-1:0] isn_est_total,
    input logic [   NUM_RAILS-1:0] phm_fast,
    input logic [ NUM_RAILS*5-1:0] phm_count,
    input logic [   NUM_RAILS-1:0] nlt_overlap,
    input logic [   NUM_RAILS-1:0] nlt_blank,
    input logic [   NUM_RAILS-1:0] nlt_hold,
    input logic [   NUM_RAILS-1:0] nlt_fast_add,
    input logic [   NUM_RAILS-1:0] nlt_event,
    input logic [   NUM_RAILS-1:0] nlt_fill,
    input logic [NUM_RAILS*18-1:0] nlt_fill_u,
    input logic [NUM_RAILS*20-1:0] nlt_load_est,
    input logic [   NUM_RAILS-1:0] nlt_load_valid
);

  localparam int CFG_W = 108;
  localparam int K_LSB = 1;
  localparam int DUR_LSB = 4;
  localparam int EXIT_LSB = 12;
  localparam int UMAG_LSB = 20;
  localparam int USLOPE_LSB = 29;
  localparam int OMAG_LSB = 38;
  localparam int OSLOPE_LSB = 47;
  localparam int LATE_LSB = 72;
  localparam int COUT_LSB = 76;
  localparam int TAU_LSB = 92;
  localparam int HIST = 8;
  localparam int EST_DELAY = 6;
  localparam longint EST_TOP = 524287;
  localparam int RAIL_ON = 2;
  localparam int REF_REG = 3;
  localparam int RPATH_LSB = 56;
  localparam int FILL_DELAY = 7;
  localparam longint U_TOP = 262143;

  // Start conditions, rebuilt from the ports
  logic [NUM_RAILS-1:0] steady;
  logic [NUM_RAILS-1:0] abort;
  logic [NUM_RAILS-1:0] sample;

  // Sample value with saturation counted as full scale
  longint e_now;

  always_comb begin
    e_now = longint'($signed(efe_err));
    if (efe_sat && !efe_err[17] && e_now < 4096) e_now = 4096;
    if (efe_sat && efe_err[17] && e_now > -4096) e_now = -4096;
  end

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    wire [CFG_W-1:0] cfg = reg_cfg_nlt[r*CFG_W+:CFG_W];
    wire en = cfg[0];
    wire [2:0] k_field = cfg[K_LSB+:3];
    wire [7:0] dur_field = cfg[DUR_LSB+:8];
    int k;
    longint dur, late, umag, uslope, omag, oslope, band, cout, tau;

    assign sample[r] = efe_valid && efe_rail == r;
    assign abort[r] = !en || !prot_run[r] || prot_state[r*3+:3] != RAIL_ON ||
        prot_shutdown[r] || prot_hold_low[r];
    assign steady[r] = !abort[r] && ref_state[r*3+:3] == REF_REG && !ref_prebias[r];

    always_comb begin
      k = (k_field == 3'd0) ? 1 : int'(k_field);
      dur = (dur_field == 8'd0) ? 1 : longint'(dur_field);
      late = longint'(cfg[LATE_LSB+:4]);
      umag = 16 * longint'(cfg[UMAG_LSB+:9]);
      uslope = 16 * longint'(cfg[USLOPE_LSB+:9]);
      omag = 16 * longint'(cfg[OMAG_LSB+:9]);
      oslope = 16 * longint'(cfg[OSLOPE_LSB+:9]);
      band = 16 * longint'(cfg[EXIT_LSB+:8]);
      cout = longint'(cfg[COUT_LSB+:16]);
      tau = longint'(cfg[TAU_LSB+:16]);
    end

    // The rule needs the settings of the two cycles before a sample; a
    // commit never lands there, and a sample where one did is not judged
    logic [CFG_W-1:0] cfg_q1;
    logic [CFG_W-1:0] cfg_q2;
    logic [12:0] dac_q1;
    logic [12:0] dac_q2;
    wire cfg_still = (cfg == cfg_q1) && (cfg == cfg_q2);

    // Output history, w = e - 8 d with d two cycles old, and the totals
    longint w_hist[HIST];
    longint t_hist[HIST];
    longint w_now, slope, total_now;

    always_comb begin
      w_now = e_now - 8 * longint'(dac_q2);
      slope = w_now - w_hist[k-1];
      total_now = longint'($signed(isn_est_total[r*20+:20]));
    end

    wire under = e_now >= umag && slope >= uslope;
    wire over = e_now <= -omag && slope <= -oslope;
    wire turn_hi = e_now <= band && slope <= 0;
    wire turn_lo = e_now >= -band && slope >= 0;

    // Event bookkeeping: samples since the start and since the turn
    logic turned;
    longint count;
    longint since;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cfg_q1 <= '0;
        cfg_q2 <= '0;
        dac_q1 <= '0;
        dac_q2 <= '0;
        for (int i = 0; i < HIST; i++) begin
          w_hist[i] <= 0;
          t_hist[i] <= 0;
        end
        turned <= 1'b0;
        count  <= 0;
        since  <= 0;
      end else begin
        cfg_q1 <= cfg;
        cfg_q2 <= cfg_q1;
        dac_q1 <= ref_dac[r*13+:13];
        dac_q2 <= dac_q1;
        if (sample[r]) begin
          w_hist[0] <= w_now;
          t_hist[0] <= total_now;
          for (int i = 1; i < HIST; i++) begin
            w_hist[i] <= w_hist[i-1];
            t_hist[i] <= t_hist[i-1];
          end
        end
        if (nlt_event[r]) begin
          turned <= 1'b0;
          count  <= 0;
          since  <= 0;
        end
        if (sample[r] && nlt_hold[r]) begin
          count <= count + 1;
          if (turned) since <= since + 1;
          else if (nlt_overlap[r] ? turn_hi : turn_lo) turned <= 1'b1;
        end
      end
    end

    // The sample in an event that must hand back, when nothing aborts
    wire turn_here = !turned && (nlt_overlap[r] ? turn_hi : turn_lo);
    wire late_due = (turn_here && late == 0) || (turned && since + 1 >= late);
    wire end_due = sample[r] && nlt_hold[r] && (count + 1 >= dur || late_due);

    // The start and handback rules of each sample, judged one cycle later.
    // They are flopped here because $past of a term declared in this block
    // reads rail 0's copy in Verilator 5.052.
    logic start_judged_q, under_q, over_q;
    logic end_judged_q, end_due_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        start_judged_q <= 1'b0;
        under_q <= 1'b0;
        over_q <= 1'b0;
        end_judged_q <= 1'b0;
        end_due_q <= 1'b0;
      end else begin
        start_judged_q <= sample[r] && cfg_still && !nlt_hold[r] && steady[r];
        under_q <= under;
        over_q <= over;
        end_judged_q <= sample[r] && cfg_still && nlt_hold[r] && !abort[r];
        end_due_q <= end_due;
      end
    end

    // Overlap and blank exclude each other, and the hold is exactly an event
    assert property (@(posedge clk) disable iff (!rst_n) !(nlt_overlap[r] && nlt_blank[r]))
    else $error("rail %0d: overlap and blank together", r);

    assert property (@(posedge clk) disable iff (!rst_n)
        nlt_hold[r] == (nlt_overlap[r] || nlt_blank[r]))
    else $error("rail %0d: hold %0b differs from the event state", r, nlt_hold[r]);

    // An event starts on a sample of a steady, idle rail, an overlap only
    // on an undershoot and a blank only on an overshoot
    assert property (@(posedge clk) disable iff (!rst_n) nlt_event[r] |-> $past(
        sample[r]
    ) && $past(
        steady[r]
    ) && $past(
        !nlt_hold[r]
    ) && nlt_hold[r])
    else $error("rail %0d: event started against the start conditions", r);

    assert property (@(posedge clk) disable iff (!rst_n)
        start_judged_q |->
        nlt_event[r] == (under_q || over_q) && (!nlt_event[r] || nlt_overlap[r] == under_q))
    else $error("rail %0d: event start %0b against the tests on the output's slope", r, nlt_event[r]);

    assert property (@(posedge clk) disable iff (!rst_n) $rose(nlt_hold[r]) |-> nlt_event[r])
    else $error("rail %0d: hold rose without an event pulse", r);

    assert property (@(posedge clk) disable iff (!rst_n)
        nlt_fast_add[r] |-> nlt_event[r] && nlt_overlap[r])
    else $error("rail %0d: fast add outside the start of an overlap", r);

    assert property (@(posedge clk) disable iff (!rst_n)
        nlt_event[r] && nlt_overlap[r] |-> nlt_fast_add[r])
    else $error("rail %0d: overlap started without a fast add", r);

    // Handback exactly LATE samples after the turn or at MAX_DUR, and at
    // no other sample
    assert property (@(posedge clk) disable iff (!rst_n)
        end_judged_q |-> (!nlt_hold[r] && nlt_fill[r]) == end_due_q)
    else $error("rail %0d: handback %0b against the turn and LATE", r, nlt_fill[r]);

    // Load estimate of each sample, six cycles later
    longint est_want;
    longint est_pipe[EST_DELAY];
    logic [EST_DELAY-1:0] est_due;
    logic [EST_DELAY-1:0] sample_due;

    always_comb begin
      longint mean, recip, fall, est, rate, gain, esr;
      case (k)
        2: recip = 32768;
        3: recip = 21845;
        4: recip = 16384;
        5: recip = 13107;
        6: recip = 10923;
        7: recip = 9362;
        default: recip = 65536;
      endcase
      case (k)
        2: rate = 52429;
        3: rate = 34953;
        4: rate = 26214;
        5: rate = 20972;
        6: rate = 17476;
        7: rate = 14980;
        default: rate = 104858;
      endcase
      mean = (total_now + t_hist[k-1]) >>> 1;
      fall = (slope * recip + 32768) >>> 16;
      gain = (tau * rate + 16384) >>> 15;
      esr = ((total_now - t_hist[k-1]) * gain + 64) >>> 7;
      est = mean + 2 * cout * fall + esr;
      est_want = (est > EST_TOP) ? EST_TOP : ((est < -EST_TOP - 1) ? -EST_TOP - 1 : est);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        est_due <= '0;
        sample_due <= '0;
        for (int i = 0; i < EST_DELAY; i++) est_pipe[i] <= 0;
      end else begin
        est_due  <= {est_due[EST_DELAY-2:0], sample[r] && cfg_still};
        sample_due <= {sample_due[EST_DELAY-2:0], sample[r]};
        est_pipe[0] <= est_want;
        for (int i = 1; i < EST_DELAY; i++) est_pipe[i] <= est_pipe[i-1];
      end
    end

    // A reset abandons the samples in flight, so the history starts empty
    assert property (@(posedge clk) disable iff (!rst_n) nlt_load_valid[r] == sample_due[EST_DELAY-1])
    else $error("rail %0d: load estimate valid %0b off its sample", r, nlt_load_valid[r]);

    assert property (@(posedge clk) disable iff (!rst_n)
        est_due[EST_DELAY-1] |-> longint'($signed(nlt_load_est[r*20+:20])) == est_pipe[EST_DELAY-1])
    else
      $error(
          "rail %0d: load estimate %0d, expected %0d",
          r,
          $signed(nlt_load_est[r*20+:20]),
          est_pipe[EST_DELAY-1]
      );

    // Fill after a fast add: phm_fast in cycle F with no event, no event
    // start seen in F + 1 to F + 7, and the rail running in F + 6
    logic [FILL_DELAY:1] fast_pend;
    wire run_ok = prot_run[r] && !prot_shutdown[r] && !prot_hold_low[r];
    logic run_ok_q;
    wire fast_due = fast_pend[FILL_DELAY] && !nlt_event[r] && run_ok_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fast_pend <= '0;
        run_ok_q  <= 1'b0;
      end else begin
        run_ok_q <= run_ok;
        fast_pend[1] <= phm_fast[r] && !nlt_hold[r];
        for (int i = 2; i <= FILL_DELAY; i++) fast_pend[i] <= fast_pend[i-1] && !nlt_event[r];
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) fast_due |-> nlt_fill[r] && !nlt_hold[r])
    else $error("rail %0d: no fill after a fast add", r);

    // Handback command from the inputs of the cycle seven cycles before
    // the pulse, with the path resistance of one phase shared by the count
    longint fill_want;
    longint fill_pipe[FILL_DELAY];
    logic [FILL_DELAY-1:0] fill_live;

    always_comb begin
      longint dac, total, rpath, count, recip, drop, u;
      dac = longint'(ref_dac[r*13+:13]);
      total = longint'($signed(nlt_load_est[r*20+:20]));
      rpath = longint'(reg_cfg_nlt[r*CFG_W+RPATH_LSB+:16]);
      count = longint'(phm_count[r*5+:5]);
      if (count == 0) count = 1;
      recip = (count > 16) ? 0 : (131072 / count + 1) / 2;
      drop = (total * rpath * recip + (longint'(1) << 31)) >>> 32;
      u = ((dac * 16777 + 2048) >> 12) + drop;
      fill_want = (u < 0) ? 0 : ((u > U_TOP) ? U_TOP : u);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fill_live <= '0;
        for (int i = 0; i < FILL_DELAY; i++) fill_pipe[i] <= 0;
      end else begin
        fill_live <= {fill_live[FILL_DELAY-2:0], 1'b1};
        fill_pipe[0] <= fill_want;
        for (int i = 1; i < FILL_DELAY; i++) fill_pipe[i] <= fill_pipe[i-1];
      end
    end

    // Judged once seven cycles have passed since a reset
    assert property (@(posedge clk) disable iff (!rst_n)
        nlt_fill[r] && fill_live[FILL_DELAY-1] |->
        longint'(nlt_fill_u[r*18+:18]) == fill_pipe[FILL_DELAY-1])
    else
      $error(
          "rail %0d: fill command %0d, expected %0d",
          r,
          nlt_fill_u[r*18+:18],
          fill_pipe[FILL_DELAY-1]
      );

    // Otherwise a fill only ends an event, on a sample, and never after an abort
    assert property (@(posedge clk) disable iff (!rst_n) nlt_fill[r] && !fast_due |-> $past(
        nlt_hold[r]
    ) && !nlt_hold[r] && $past(
        sample[r]
    ) && !$past(
        abort[r]
    ))
    else $error("rail %0d: fill outside an event end", r);

    assert property (@(posedge clk) disable iff (!rst_n) $fell(
        nlt_hold[r]
    ) && !$past(
        abort[r]
    ) |-> nlt_fill[r])
    else $error("rail %0d: event ended without a fill or an abort", r);

    // Protection wins at once
    assert property (@(posedge clk) disable iff (!rst_n) $past(abort[r]) |-> !nlt_hold[r])
    else $error("rail %0d: event runs through an abort", r);

    // The state moves only on a sample of the rail, or at an abort
    assert property (@(posedge clk) disable iff (!rst_n) $changed(
        nlt_hold[r]
    ) || $changed(
        nlt_overlap[r]
    ) |-> $past(
        sample[r]
    ) || $past(
        abort[r]
    ))
    else $error("rail %0d: event state changed between samples", r);
  end

endmodule

bind lvr_nlt lvr_nlt_chk #(
    .NUM_RAILS(NUM_RAILS)
) u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .efe_valid    (efe_valid),
    .efe_rail     (efe_rail),
    .efe_err      (efe_err),
    .efe_sat      (efe_sat),
    .ref_dac      (ref_dac),
    .ref_state    (ref_state),
    .ref_slew     (ref_slew),
    .ref_down     (ref_down),
    .ref_prebias  (ref_prebias),
    .prot_state   (prot_state),
    .prot_run     (prot_run),
    .prot_shutdown(prot_shutdown),
    .prot_hold_low(prot_hold_low),
    .reg_cfg_nlt  (reg_cfg_nlt),
    .isn_est_total(isn_est_total),
    .phm_fast     (phm_fast),
    .phm_count    (phm_count),
    .nlt_overlap  (nlt_overlap),
    .nlt_blank    (nlt_blank),
    .nlt_hold     (nlt_hold),
    .nlt_fast_add (nlt_fast_add),
    .nlt_event    (nlt_event),
    .nlt_fill     (nlt_fill),
    .nlt_fill_u   (nlt_fill_u),
    .nlt_load_est (nlt_load_est),
    .nlt_load_valid(nlt_load_valid)
);

// ---------------------------------------------------------------------------
// Cover points of the test plan
// ---------------------------------------------------------------------------

// Event kinds of rail 0 and how each ends: the error turned back, the
// longest duration ran out, or protection or a disable aborted it. Rail 0 is
// bound by name because the exit terms are local to its generate block.
module lvr_nlt_cover (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] state,
    input logic       start_under,
    input logic       start_over,
    input logic       finish,
    input logic       timeout,
    input logic       abort
);

  localparam logic [1:0] NONE = 2'd0;
  localparam logic [1:0] OVERLAP = 2'd1;
  localparam logic [1:0] BLANK = 2'd2;

  cp_event_overlap: cover property (@(posedge clk) disable iff (!rst_n) start_under);
  cp_event_blank: cover property (@(posedge clk) disable iff (!rst_n) start_over);
  cp_overlap_exit_turn: cover property (@(posedge clk) disable iff (!rst_n)
      (state == OVERLAP) && finish && !timeout);
  cp_overlap_exit_timeout: cover property (@(posedge clk) disable iff (!rst_n)
      (state == OVERLAP) && finish && timeout);
  cp_overlap_exit_abort: cover property (@(posedge clk) disable iff (!rst_n)
      (state == OVERLAP) && abort);
  cp_blank_exit_turn: cover property (@(posedge clk) disable iff (!rst_n)
      (state == BLANK) && finish && !timeout);
  cp_blank_exit_timeout: cover property (@(posedge clk) disable iff (!rst_n)
      (state == BLANK) && finish && timeout);
  cp_blank_exit_abort: cover property (@(posedge clk) disable iff (!rst_n)
      (state == BLANK) && abort);

endmodule

bind lvr_nlt lvr_nlt_cover u_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .state      (g_rail[0].nlt_state_q),
    .start_under(g_rail[0].nlt_start_under),
    .start_over (g_rail[0].nlt_start_over),
    .finish     (g_rail[0].nlt_end),
    .timeout    (g_rail[0].nlt_timeout),
    .abort      (g_rail[0].nlt_abort)
);
