// PWM pulse guard checks, in 1/32-cycle units at the pins
module lvr_pwm_chk #(
    parameter int NUM_RAILS  = 1,
    parameter int NUM_PHASES = 6
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [   NUM_PHASES-1:0] reg_phase_map,
    input logic [    NUM_RAILS-1:0] prot_shutdown,
    input logic [    NUM_RAILS-1:0] prot_hold_low,
    input logic [    NUM_RAILS-1:0] prot_run,
    input logic [    NUM_RAILS-1:0] nlt_overlap,
    input logic [    NUM_RAILS-1:0] nlt_blank,
    input logic [   NUM_PHASES-1:0] phm_track,
    input logic [   NUM_PHASES-1:0] prot_phase_fault,
    input logic [   NUM_PHASES-1:0] prot_oc_cut,
    input logic [   NUM_PHASES-1:0] permit,
    input logic [   NUM_PHASES-1:0] pwm_level,
    input logic [   NUM_PHASES-1:0] pwm_drive,
    input logic [   NUM_PHASES-1:0] stage_en,
    input logic [ NUM_PHASES*5-1:0] fine_code,
    input logic [   NUM_PHASES-1:0] istrobe,
    input logic [NUM_PHASES*20-1:0] strobe_ton,
    input logic [   NUM_PHASES-1:0] strobe_de,
    input logic [   NUM_PHASES-1:0] start_s5,
    input logic [NUM_PHASES*12-1:0] min_on_s5,
    input logic [NUM_PHASES*12-1:0] min_off_s5,
    input logic [NUM_PHASES*17-1:0] lim_s5,
    input logic [   NUM_PHASES-1:0] phm_active,
    input logic [NUM_PHASES*11-1:0] phm_offset,
    input logic [ NUM_RAILS*11-1:0] rail_count,
    input logic [    NUM_RAILS-1:0] rail_wrap,
    input logic [ NUM_RAILS*11-1:0] pwm_period,
    input logic                     ff_valid,
    input logic [              1:0] ff_rail,
    input logic [             19:0] ff_ton,
    input logic                     ff_commit,
    input logic [ NUM_RAILS*50-1:0] reg_cfg_pwm,
    input logic [ NUM_RAILS*20-1:0] rail_ton,
    input logic [NUM_PHASES*16-1:0] isn_cap,
    input logic [   NUM_PHASES-1:0] ask,
    input logic [NUM_RAILS*NUM_PHASES-1:0] pick,
    input logic [    NUM_RAILS-1:0] rail_permit,
    input logic [   NUM_PHASES-1:0] ph_capped,
    input logic [    NUM_RAILS-1:0] pwm_capped
);

  localparam int FINE_W = 5;
  localparam int TON_W = 20;
  localparam int GUARD_W = 12;
  localparam int REQ_W = 17;
  localparam int PER_W = 11;
  localparam int SETTLE = 6;
  localparam int PIPE = 5;

  longint unsigned now;

  // On-time in 1/512 cycle as the ports show it
  function automatic logic [TON_W-1:0] ton_code(longint on);
    return (on * 16 > longint'({TON_W{1'b1}})) ? {TON_W{1'b1}} : TON_W'(on * 16);
  endfunction

  // Strobe cycle after the rise for an on-time at the rise, before a cut
  function automatic longint strobe_mid(longint on);
    return (on < 64) ? 0 : (on + 32) / 64;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) now <= 0;
    else now <= now + 1;
  end

  // A rail is never in overlap and blanking at once
  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_nlt
    assert property (@(posedge clk) disable iff (!rst_n) !(nlt_overlap[r] && nlt_blank[r]))
    else $error("rail %0d: overlap and blanking together", r);
  end

  // Command generations. A flagged record with a new period opens one, and
  // a period start must see the newest command of the generation of the
  // period in use, or zero if that generation has none.
  localparam int CPWM_W = 50;

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    int gen_latest, gen_next, gen_use;
    logic [PER_W-1:0] taken;
    logic [TON_W-1:0] newest[int];
    wire rec = ff_valid && ff_rail == 2'(r);
    wire [PER_W-1:0] cfg_period = reg_cfg_pwm[r*CPWM_W+:PER_W];
    wire [PER_W-1:0] cfg_lim = (cfg_period < 11'd200) ? 11'd200 :
        (cfg_period > 11'd1333) ? 11'd1333 : cfg_period;

    always @(posedge clk or negedge rst_n) begin
      int gen;
      logic [TON_W-1:0] want;
      if (!rst_n) begin
        gen_latest <= 0;
        gen_next <= 0;
        gen_use <= 0;
        taken <= 11'd400;
        newest.delete();
      end else begin
        want = newest.exists(gen_use) ? newest[gen_use] : '0;
        assert (rail_ton[r*TON_W+:TON_W] == want)
        else $error("rail %0d: command %0d, newest of the generation in use %0d", r,
                    rail_ton[r*TON_W+:TON_W], want);

        gen = gen_latest;
        if (rail_wrap[r]) begin
          gen_use  <= gen_next;
          gen_next <= gen_latest;
          newest.delete(gen_use - 1);
        end
        if (rec && ff_commit && cfg_lim != taken) begin
          gen = gen_latest + 1;
          gen_latest <= gen;
          taken <= cfg_lim;
        end
        if (rec) newest[gen] = ff_ton;
      end
    end
  end

  // Skip decisions: one per rail and cycle, to an asking phase of the rail
  // while the rail may switch. The capped flag holds for 16 cycles.
  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_skip
    wire [NUM_PHASES-1:0] rail_pick = pick[r*NUM_PHASES+:NUM_PHASES];
    wire [NUM_PHASES-1:0] member = (NUM_RAILS > 1) ? ((r == 0) ? ~reg_phase_map : reg_phase_map) :
        {NUM_PHASES{1'b1}};
    logic [4:0] since_cap;

    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rail_pick))
    else $error("rail %0d: two skip decisions in one cycle", r);
    assert property (@(posedge clk) disable iff (!rst_n) (rail_pick & ~(ask & member)) == '0)
    else $error("rail %0d: skip decision for a phase that does not ask", r);
    assert property (@(posedge clk) disable iff (!rst_n)
        rail_permit[r] && (ask & member) != '0 |-> rail_pick != '0)
    else $error("rail %0d: asking phases left without a decision", r);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) since_cap <= 5'd31;
      else if ((ph_capped & member) != '0) since_cap <= 5'd0;
      else if (since_cap != 5'd31) since_cap <= since_cap + 1'b1;
    end

    assert property (@(posedge clk) disable iff (!rst_n) pwm_capped[r] == (since_cap < 5'd16))
    else $error("rail %0d: capped flag %0d, %0d cycles after the last capped phase", r, pwm_capped[r],
                since_cap);
  end

  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_phase
    logic shut, hold, wrap, ovl, blank, run;
    logic [PER_W-1:0] count, period;

    if (NUM_RAILS > 1) begin : g_map
      assign shut   = prot_shutdown[reg_phase_map[p]];
      assign hold   = prot_hold_low[reg_phase_map[p]];
      assign ovl    = nlt_overlap[reg_phase_map[p]];
      assign blank  = nlt_blank[reg_phase_map[p]];
      assign run    = prot_run[reg_phase_map[p]];
      assign wrap   = rail_wrap[reg_phase_map[p]];
      assign count  = rail_count[reg_phase_map[p]*PER_W+:PER_W];
      assign period = pwm_period[reg_phase_map[p]*PER_W+:PER_W];
    end else begin : g_one
      assign shut   = prot_shutdown[0];
      assign hold   = prot_hold_low[0];
      assign ovl    = nlt_overlap[0];
      assign blank  = nlt_blank[0];
      assign run    = prot_run[0];
      assign wrap   = rail_wrap[0];
      assign count  = rail_count[PER_W-1:0];
      assign period = pwm_period[PER_W-1:0];
    end
    wire [FINE_W-1:0] code = fine_code[p*FINE_W+:FINE_W];

    logic level_q;
    logic [FINE_W-1:0] code_q;
    logic start_q;
    longint rise_t, fall_t;
    logic fell_once;
    longint period_on;
    logic [REQ_W-1:0] period_lim, pend_lim;
    logic [GUARD_W-1:0] period_min_on, period_min_off, pend_min_on, pend_min_off;
    logic [GUARD_W-1:0] min_on_now, min_off_now;
    int strobes;
    logic cut_seen;
    logic ovl_seen;
    longint cap_at_rise;
    logic [15:0] cap_q1, cap_q2;
    logic ovl_q;
    logic permit_q;
    logic [TON_W-1:0] ston_q;
    logic sde_q;
    longint cut_by;
    logic skip_window;
    logic [TON_W-1:0] strobe_value;
    longint strobe_cycle;
    longint strobe_want;
    wire [TON_W-1:0] ston = strobe_ton[p*TON_W+:TON_W];

    // Times of the edges in this cycle
    wire rise_now = pwm_level[p] && !level_q;
    wire fall_now = !pwm_level[p] && level_q;
    longint edge_t;
    longint fall_at;

    assign edge_t  = longint'(now) * 32;
    assign fall_at = edge_t + 64'(code_q);

    longint rise_here;

    assign rise_here = rise_now ? edge_t : rise_t;

    // Nearest the middle of the uncut pulse, never after its last high cycle
    longint strobe_mid_want, strobe_last_high;

    assign strobe_mid_want = strobe_mid(longint'(strobe_value) / 16);
    assign strobe_last_high = longint'(now) - 1 - rise_t / 32;
    assign strobe_want = (strobe_mid_want < strobe_last_high) ? strobe_mid_want : strobe_last_high;

    // Limits of the period at the pins in this cycle
    assign min_on_now  = start_q ? pend_min_on : period_min_on;
    assign min_off_now = start_q ? pend_min_off : period_min_off;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        level_q <= 1'b0;
        code_q <= '0;
        start_q <= 1'b0;
        rise_t <= 0;
        fall_t <= 0;
        fell_once <= 1'b0;
        period_on <= 0;
        period_lim <= '0;
        period_min_on <= '0;
        period_min_off <= '0;
        pend_lim <= '0;
        pend_min_on <= '0;
        pend_min_off <= '0;
        strobes <= 0;
        cut_seen <= 1'b0;
        ovl_seen <= 1'b0;
        cap_at_rise <= 0;
        cap_q1 <= '0;
        cap_q2 <= '0;
        ovl_q <= 1'b0;
        permit_q <= 1'b0;
        ston_q <= '0;
        sde_q <= 1'b0;
        cut_by <= 0;
        strobe_value <= '0;
        strobe_cycle <= 0;
      end else begin
        level_q <= pwm_level[p];
        code_q  <= code;
        cap_q1 <= isn_cap[p*16+:16];
        cap_q2 <= cap_q1;
        permit_q <= permit[p];
        ovl_q <= ovl;
        ston_q <= ston;
        sde_q <= strobe_de[p];
        start_q <= start_s5[p];

        // The request's limits are taken at the guard, and its period starts
        // at the pins one cycle later
        if (start_s5[p]) begin
          pend_lim <= lim_s5[p*REQ_W+:REQ_W];
          pend_min_on <= min_on_s5[p*GUARD_W+:GUARD_W];
          pend_min_off <= min_off_s5[p*GUARD_W+:GUARD_W];
        end
        if (start_q) begin
          period_on <= 0;
          period_lim <= pend_lim;
          period_min_on <= pend_min_on;
          period_min_off <= pend_min_off;
        end

        // A cut in flight, by a lost permission or an overcurrent event. The
        // permission of the cycle before the rise counts too.
        if (rise_now) cut_seen <= !permit_q || !permit[p] || prot_oc_cut[p];
        else if (pwm_level[p] && (!permit[p] || prot_oc_cut[p] || (ovl_seen && !ovl))) cut_seen <= 1'b1;

        // An overlap that ends during a pulse may end it at the handback
        if (rise_now) ovl_seen <= ovl_q || ovl;
        else if (pwm_level[p] && ovl) ovl_seen <= 1'b1;

        // The first overcurrent event in flight sets the latest fall
        if (pwm_level[p] && prot_oc_cut[p] && (rise_now || cut_by == 0)) begin
          cut_by <= (edge_t + 64 > rise_here + 64'(min_on_now)) ? edge_t + 64 :
              rise_here + 64'(min_on_now);
        end else if (rise_now) begin
          cut_by <= 0;
        end
        if (istrobe[p]) begin
          strobe_value <= ston;
          strobe_cycle <= longint'(now);
        end


        // The rise was decided in the cycle before, on the cap that the
        // guard registered from the cycle before that
        if (rise_now) begin
          cap_at_rise <= longint'(cap_q2);
          rise_t  <= edge_t;
          strobes <= istrobe[p] ? 1 : 0;
        end else if (pwm_level[p] && istrobe[p]) begin
          strobes <= strobes + 1;
        end

        if (fall_now) begin
          fall_t <= fall_at;
          fell_once <= 1'b1;
          assert (strobes == 1)
          else $error("phase %0d: %0d strobes in the pulse", p, strobes);
          assert (cut_by == 0 || fall_at <= cut_by)
          else $error("phase %0d: overcurrent cut fell at %0d, due by %0d", p, fall_at, cut_by);
          assert (cut_seen || strobe_value == ton_code(fall_at - rise_t))
          else $error("phase %0d: strobe on-time %0d for a pulse of %0d", p, strobe_value, fall_at - rise_t);
          assert (strobes != 1 || strobe_cycle - rise_t / 32 == strobe_want)
          else
            $error(
                "phase %0d: strobe %0d cycles after the rise, expected %0d",
                p,
                strobe_cycle - rise_t / 32,
                strobe_want
            );
          if (!start_q) period_on <= period_on + fall_at - rise_t;
        end
      end
    end

    // The pulse rules on the pin edges, in 1/32 cycle
    a_min_off :
    assert property (@(posedge clk) disable iff (!rst_n)
        rise_now && fell_once |-> edge_t - fall_t >= 64'(min_off_now))
    else $error("phase %0d: off-time %0d below minimum", p, edge_t - fall_t);

    // Every pulse is held to the cycle-by-cycle cap at its rise
    a_cap :
    assert property (@(posedge clk) disable iff (!rst_n) fall_now |-> fall_at - rise_t <= cap_at_rise)
    else $error("phase %0d: on-time %0d above the cap %0d at its rise", p, fall_at - rise_t, cap_at_rise);

    a_min_on :
    assert property (@(posedge clk) disable iff (!rst_n)
        fall_now |-> fall_at - rise_t >= 64'(period_min_on))
    else $error("phase %0d: on-time %0d below minimum", p, fall_at - rise_t);

    a_max_duty :
    assert property (@(posedge clk) disable iff (!rst_n)
        fall_now |-> period_on + fall_at - rise_t <= 64'(period_lim))
    else
      $error(
          "phase %0d: on-time %0d in the period above the limit %0d",
          p,
          period_on + fall_at - rise_t,
          period_lim
      );

    // Offset of the first periods after activation. A phase settles after
    // six active or tracked cycles with the level low. Until its second wrap
    // after that, every period start must sit at the offset shown in its
    // last cycle before it settled, or at the end of the period if that is
    // shorter.
    logic [2:0] settle;
    logic [PER_W-1:0] fresh_offset;
    logic [1:0] wraps;
    logic [PIPE-1:0] ready_hist;
    logic [PIPE-1:0] at_offset_hist;
    logic period_ready, period_at_offset;
    wire kept = phm_active[p] || phm_track[p];
    wire settled = kept && settle == 3'(SETTLE);
    wire [PER_W-1:0] expect_offset = (fresh_offset < period) ? fresh_offset : period - 1'b1;
    wire at_offset = !settled || wraps == 2'd2 || count == expect_offset;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        settle <= '0;
        fresh_offset <= '0;
        wraps <= '0;
        ready_hist <= '0;
        at_offset_hist <= '0;
        period_ready <= 1'b0;
        period_at_offset <= 1'b0;
      end else begin
        if (!kept) settle <= '0;
        else if (settle != 3'(SETTLE) && !pwm_level[p]) settle <= settle + 1'b1;
        if (!settled) begin
          fresh_offset <= phm_offset[p*PER_W+:PER_W];
          wraps <= '0;
        end else if (wrap && wraps != 2'd2) begin
          wraps <= wraps + 1'b1;
        end
        ready_hist <= {ready_hist[PIPE-2:0], settled};
        at_offset_hist <= {at_offset_hist[PIPE-2:0], at_offset};

        // The period seen at the guard started five cycles earlier
        if (start_s5[p]) begin
          period_ready <= &{ready_hist[PIPE-1:0], settled};
          period_at_offset <= at_offset_hist[PIPE-1];
        end else if (!settled) begin
          period_ready <= 1'b0;
        end
      end
    end

    // An overcurrent event with no pulse in flight opens a window without
    // rises that lasts to the next request at the guard, or to a cycle in
    // which the phase is not ready, which clears the skip
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) skip_window <= 1'b0;
      else if (!(settled && phm_active[p])) skip_window <= 1'b0;
      else if (prot_oc_cut[p] && !pwm_level[p]) skip_window <= 1'b1;
      else if (start_s5[p]) skip_window <= 1'b0;
    end

    // Every rise belongs to a period started in the current activation, and
    // early on at the phase manager's offset for that activation
    assert property (@(posedge clk) disable iff (!rst_n) rise_now |-> period_ready && period_at_offset)
    else $error("phase %0d: rise in a period of an earlier activation or at a stale offset", p);

    // A period start waits at most four cycles for its skip decision
    logic [2:0] ask_run;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) ask_run <= '0;
      else ask_run <= ask[p] ? ((ask_run == 3'd7) ? ask_run : ask_run + 1'b1) : '0;
    end

    assert property (@(posedge clk) disable iff (!rst_n) ask[p] |-> ask_run < 3'd4)
    else $error("phase %0d: skip decision pending for %0d cycles", p, ask_run + 1);

    // A period that asked for a skip decision has no pulse or exactly the
    // minimum on-time, unless cut or overlapped
    logic [PIPE-1:0] ask_hist;
    logic skip_pend, skip_period;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ask_hist <= '0;
        skip_pend <= 1'b0;
        skip_period <= 1'b0;
      end else begin
        ask_hist <= {ask_hist[PIPE-2:0], ask[p]};
        if (start_s5[p]) skip_pend <= ask_hist != '0;
        if (start_q) skip_period <= skip_pend;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        fall_now && skip_period && !cut_seen && !ovl_seen |-> fall_at - rise_t == 64'(period_min_on))
    else $error("phase %0d: pulse of %0d below the minimum on-time, not the minimum %0d", p,
                fall_at - rise_t, period_min_on);

    // A period has its normal pulse and at most one overlap pulse
    logic [1:0] rises_in_period;
    wire  [1:0] rises_before = start_q ? 2'd0 : rises_in_period;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) rises_in_period <= '0;
      else rises_in_period <= rises_before + {1'b0, rise_now && rises_before != 2'd3};
    end

    assert property (@(posedge clk) disable iff (!rst_n) rise_now |-> rises_before < 2'd2)
    else $error("phase %0d: third pulse in one period", p);

    // Only an active phase rises
    assert property (@(posedge clk) disable iff (!rst_n) rise_now |-> $past(phm_active[p]))
    else $error("phase %0d: rise while not active", p);

    // No pulse reaches into the next period
    assert property (@(posedge clk) disable iff (!rst_n) start_q && level_q |-> !pwm_level[p] && code_q == '0)
    else $error("phase %0d: pulse crosses a period start", p);

    // Fine code zero before every rise
    assert property (@(posedge clk) disable iff (!rst_n) rise_now |-> code_q == '0)
    else $error("phase %0d: fine code before a rise", p);

    // No rise in the window after an overcurrent skip
    assert property (@(posedge clk) disable iff (!rst_n) skip_window |-> !rise_now)
    else $error("phase %0d: rise after an overcurrent skip", p);

    // Strobe outputs change only with a strobe
    assert property (@(posedge clk) disable iff (!rst_n)
        (ston != ston_q || strobe_de[p] != sde_q) |-> istrobe[p])
    else $error("phase %0d: strobe outputs changed without a strobe", p);

    // Strobe only inside a pulse
    assert property (@(posedge clk) disable iff (!rst_n) istrobe[p] |-> pwm_level[p])
    else $error("phase %0d: strobe outside a pulse", p);

    // A pulse ends with the level, never with the drive
    assert property (@(posedge clk) disable iff (!rst_n) pwm_level[p] |-> pwm_drive[p])
    else $error("phase %0d: level high without drive", p);
    assert property (@(posedge clk) disable iff (!rst_n) $fell(pwm_drive[p]) |-> !level_q)
    else $error("phase %0d: drive released during a pulse", p);

    // The stage stays enabled through every pulse and the cycle of its fall
    assert property (@(posedge clk) disable iff (!rst_n) pwm_level[p] || fall_now |-> stage_en[p])
    else $error("phase %0d: stage disabled during a pulse", p);

    // Rail conditions of the cycle before, flopped here because $past of a
    // term declared in this block is not reliable in Verilator 5.052
    logic allowed_q;
    logic blank_off_q;
    logic blank_run_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        allowed_q <= 1'b0;
        blank_off_q <= 1'b0;
        blank_run_q <= 1'b0;
      end else begin
        allowed_q <= !prot_phase_fault[p] && !shut && !hold && !blank;
        blank_off_q <= blank && !hold && !pwm_level[p];
        blank_run_q <= blank && phm_active[p] && run;
      end
    end

    // No pulse starts on a faulted phase or a shut-down, held or blanked rail
    assert property (@(posedge clk) disable iff (!rst_n) rise_now |-> allowed_q)
    else $error("phase %0d: pulse started while not permitted", p);

    // Blanking turns the phase off once its pulse has ended, unless the hold
    // keeps it low, and leaves the stage enabled on a running rail
    assert property (@(posedge clk) disable iff (!rst_n) blank_off_q && !pwm_level[p] |-> !pwm_drive[p])
    else $error("phase %0d: driven while blanked", p);
    assert property (@(posedge clk) disable iff (!rst_n) blank_run_q |-> stage_en[p])
    else $error("phase %0d: stage disabled while blanked", p);
  end

endmodule

bind lvr_pwm lvr_pwm_chk #(
    .NUM_RAILS (NUM_RAILS),
    .NUM_PHASES(NUM_PHASES)
) u_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .reg_phase_map   (reg_phase_map),
    .prot_shutdown   (prot_shutdown),
    .prot_hold_low   (prot_hold_low),
    .prot_run        (prot_run),
    .nlt_overlap     (nlt_overlap),
    .nlt_blank       (nlt_blank),
    .phm_track       (phm_track),
    .prot_phase_fault(prot_phase_fault),
    .prot_oc_cut     (prot_oc_cut),
    .permit          (pwm_ph_permit),
    .pwm_level       (pwm_level),
    .pwm_drive       (pwm_drive),
    .stage_en        (stage_en),
    .fine_code       (fine_code),
    .istrobe         (istrobe),
    .strobe_ton      (pwm_strobe_ton),
    .strobe_de       (pwm_strobe_de),
    .start_s5        (pwm_ph_start_s5),
    .min_on_s5       (pwm_ph_min_on_s5),
    .min_off_s5      (pwm_ph_min_off_s5),
    .lim_s5          (pwm_ph_lim_s5),
    .phm_active      (phm_active),
    .phm_offset      (phm_offset),
    .rail_count      (pwm_rail_count),
    .rail_wrap       (pwm_rail_wrap),
    .pwm_period      (pwm_period),
    .ff_valid        (ff_valid),
    .ff_rail         (ff_rail),
    .ff_ton          (ff_ton),
    .ff_commit       (ff_commit),
    .reg_cfg_pwm     (reg_cfg_pwm),
    .rail_ton        (pwm_rail_ton),
    .isn_cap         (isn_cap),
    .ask             (pwm_ph_ask),
    .pick            (pwm_rail_pick),
    .rail_permit     (pwm_rail_permit),
    .ph_capped       (pwm_ph_capped),
    .pwm_capped      (pwm_capped)
);
