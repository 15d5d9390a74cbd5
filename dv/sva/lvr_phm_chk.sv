// Phase manager checks
module lvr_phm_chk #(
    parameter int NUM_RAILS  = 1,
    parameter int NUM_PHASES = 6
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [   NUM_PHASES-1:0] reg_phase_map,
    input logic [   NUM_PHASES-1:0] reg_phase_en,
    input logic [ NUM_RAILS*91-1:0] reg_cfg_phm,
    input logic [ NUM_RAILS*11-1:0] pwm_period,
    input logic [    NUM_RAILS-1:0] pwm_period_start,
    input logic [    NUM_RAILS-1:0] prot_run,
    input logic [  NUM_RAILS*3-1:0] prot_state,
    input logic [    NUM_RAILS-1:0] nlt_fast_add,
    input logic [   NUM_PHASES-1:0] phm_active,
    input logic [  NUM_RAILS*5-1:0] phm_count,
    input logic [NUM_PHASES*11-1:0] phm_offset,
    input logic [   NUM_PHASES-1:0] phm_ramping,
    input logic [ NUM_PHASES*5-1:0] phm_ramp_scale,
    input logic [    NUM_RAILS-1:0] phm_respace,
    input logic [NUM_PHASES*11-1:0] phm_target,
    input logic [   NUM_PHASES-1:0] phm_track,
    input logic [    NUM_RAILS-1:0] phm_fast,
    input logic [   NUM_PHASES-1:0] phm_want,
    input logic [   NUM_PHASES-1:0] phm_counted,
    input logic [   NUM_PHASES-1:0] phm_seen,
    input logic [    NUM_RAILS-1:0] auto_add
);

  localparam int PER_W = 11;
  localparam int CFG_W = 91;
  localparam int AUTO_EN = 16;
  localparam int MIN_LSB = 17;
  localparam int MAX_LSB = 22;
  localparam int RAIL_ON = 2;
  localparam int STEP_W = 8;
  localparam int CNT_W = 5;
  localparam int SCALE_W = 5;
  localparam int SWEEP_LATENCY = NUM_PHASES + 4;

  function automatic int rail_of(input int phase);
    return (NUM_RAILS > 1) ? int'(reg_phase_map[phase]) : 0;
  endfunction

  // The map the targets were computed with, not the map of this cycle
  function automatic int rail_in(input int phase, input logic [NUM_PHASES-1:0] map);
    return (NUM_RAILS > 1) ? int'(map[phase]) : 0;
  endfunction

  // Targets from their formula over the wanted set, RECIP[n] = round(2^16 / n)
  function automatic logic [PER_W-1:0] target_of(
      input int phase, input logic [NUM_PHASES-1:0] wanted,
      input logic [NUM_RAILS*PER_W-1:0] period, input logic [NUM_PHASES-1:0] map);
    int rank, total;
    longint recip, base;
    if (!wanted[phase]) return '0;
    rank  = 0;
    total = 0;
    for (int q = 0; q < NUM_PHASES; q++) begin
      if (wanted[q] && rail_in(q, map) == rail_in(phase, map)) begin
        total++;
        if (q < phase) rank++;
      end
    end
    recip = (65536 + longint'(total) / 2) / longint'(total);
    base  = longint'(period[rail_in(phase, map)*PER_W+:PER_W]) * recip;
    return PER_W'((longint'(rank) * base) >> 16);
  endfunction

  // The spacing inputs and how long they have held
  logic [NUM_PHASES-1:0] enabled;
  logic [NUM_PHASES-1:0] map_q, enabled_in_q, want_in_q;
  logic [NUM_RAILS*PER_W-1:0] period_in_q;
  int same_len;
  logic [NUM_PHASES-1:0] counted_q;
  logic [NUM_PHASES*PER_W-1:0] expect_q;
  logic [NUM_RAILS-1:0] run_q;

  wire [NUM_PHASES-1:0] map_now = (NUM_RAILS > 1) ? reg_phase_map : '0;
  wire same_inputs = enabled == enabled_in_q && phm_want == want_in_q && map_now == map_q &&
      pwm_period == period_in_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enabled <= '0;
      run_q   <= '0;
    end else begin
      enabled <= reg_phase_en;
      run_q   <= prot_run;
    end
  end

  // The targets of cycle m follow the inputs of m - L once those held from
  // m - L to m - 1
  logic [NUM_PHASES-1:0] counted, seen, seen_q;
  logic [NUM_PHASES*PER_W-1:0] expect_target;

  always_comb begin
    counted = counted_q;
    seen = seen_q;
    expect_target = expect_q;
    if (same_len >= SWEEP_LATENCY) begin
      counted = want_in_q;
      seen = enabled_in_q;
      for (int p = 0; p < NUM_PHASES; p++)
      expect_target[p*PER_W+:PER_W] = target_of(p, want_in_q, period_in_q, map_q);
    end
  end

  a_counted :
  assert property (@(posedge clk) disable iff (!rst_n) phm_counted == counted && phm_seen == seen)
  else $error("counted %0h seen %0h, expected %0h %0h", phm_counted, phm_seen, counted, seen);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_q <= '0;
      enabled_in_q <= '0;
      want_in_q <= '0;
      period_in_q <= '0;
      same_len <= 0;
      counted_q <= '0;
      seen_q <= '0;
      expect_q <= '0;
    end else begin
      map_q <= map_now;
      enabled_in_q <= enabled;
      want_in_q <= phm_want;
      period_in_q <= pwm_period;
      same_len <= (same_len != 0 && same_inputs) ? ((same_len < SWEEP_LATENCY) ? same_len + 1 : same_len) : 1;
      counted_q <= counted;
      seen_q <= seen;
      expect_q <= expect_target;
    end
  end

  a_targets :
  assert property (@(posedge clk) disable iff (!rst_n) phm_target == expect_target)
  else $error("targets %0h, expected %0h", phm_target, expect_target);

  // One step unit visits phase (cycle mod N), counting from reset
  int visit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) visit <= 0;
    else visit <= (visit == NUM_PHASES - 1) ? 0 : visit + 1;
  end

  // Active count and re-spacing per rail
  logic [NUM_PHASES-1:0] apart_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) apart_q <= '0;
    else
      for (int p = 0; p < NUM_PHASES; p++)
      apart_q[p] <= phm_active[p] && counted[p] &&
          phm_offset[p*PER_W+:PER_W] != expect_target[p*PER_W+:PER_W];
  end

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    logic [CNT_W-1:0] active_sum;
    logic apart_any;

    always_comb begin
      active_sum = '0;
      apart_any  = 1'b0;
      for (int q = 0; q < NUM_PHASES; q++) begin
        if (phm_active[q] && rail_of(q) == r) active_sum++;
        if (apart_q[q] && rail_of(q) == r) apart_any = 1'b1;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) phm_count[r*CNT_W+:CNT_W] == active_sum)
    else $error("rail %0d: count %0d, %0d phases active", r, phm_count[r*CNT_W+:CNT_W], active_sum);

    // Automatic count: one phase at a time between MIN and MAX, except a
    // fast add, which activates every tracked phase without ramp-in
    logic [4:0] min_raw, max_raw, min_eff, max_eff;
    wire auto_r = reg_cfg_phm[r*CFG_W+AUTO_EN];
    wire [CNT_W-1:0] count_now = phm_count[r*CNT_W+:CNT_W];

    assign min_raw = reg_cfg_phm[r*CFG_W+MIN_LSB+:5];
    assign max_raw = reg_cfg_phm[r*CFG_W+MAX_LSB+:5];
    assign min_eff = (min_raw == 0) ? 5'd1 : min_raw;
    assign max_eff = (max_raw == 0) ? 5'd1 : max_raw;

    // Quiet: the automatic count ran and PHASE_EN held in the cycle before
    logic auto_q, run_q1, run_q2, en_same_q;
    logic [NUM_PHASES-1:0] en_q1;
    logic [CNT_W-1:0] count_q, min_q;

    // MAX of the latest add decision. The phase joins at least L + 2 cycles
    // later, so the join is judged against the MAX that its decision used.
    logic [CNT_W-1:0] add_max_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        auto_q <= 1'b0;
        run_q1 <= 1'b0;
        run_q2 <= 1'b0;
        en_same_q <= 1'b0;
        en_q1 <= '0;
        count_q <= '0;
        min_q <= '0;
        add_max_q <= '0;
      end else begin
        if (auto_add[r]) add_max_q <= max_eff;
        auto_q <= auto_r;
        run_q1 <= prot_run[r];
        run_q2 <= run_q1;
        en_q1 <= reg_phase_en;
        en_same_q <= reg_phase_en == en_q1;
        count_q <= count_now;
        min_q <= min_eff;
      end
    end

    wire quiet = auto_q && run_q1 && run_q2 && en_same_q;

    a_one_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        quiet && !phm_fast[r] |-> count_now <= count_q + 1 && count_now + 1 >= count_q)
    else $error("rail %0d: count went from %0d to %0d", r, count_q, count_now);

    a_count_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        quiet && !phm_fast[r] && count_now != count_q |->
        ((count_now > count_q) ? count_now <= add_max_q : count_now >= min_q))
    else $error("rail %0d: count %0d outside %0d to %0d", r, count_now, min_q, add_max_q);

    logic fast_full;

    always_comb begin
      fast_full = 1'b1;
      for (int q = 0; q < NUM_PHASES; q++)
      if (rail_of(q) == r && phm_track[q] && (!phm_active[q] || phm_ramping[q])) fast_full = 1'b0;
    end

    a_fast_all :
    assert property (@(posedge clk) disable iff (!rst_n) phm_fast[r] |-> fast_full)
    else $error("rail %0d: a tracked phase is inactive or ramping after a fast add", r);

    // The map changes only while the rails are off, when no phase is active
    a_respace :
    assert property (@(posedge clk) disable iff (!rst_n) phm_respace[r] == apart_any)
    else
      $error(
          "rail %0d: phm_respace %0b, an active phase off its target %0b",
          r,
          phm_respace[r],
          apart_any
      );
  end

  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_phase
    logic [PER_W-1:0] period;
    logic [STEP_W-1:0] step;
    logic start;
    logic run;
    logic auto_en;
    wire [PER_W-1:0] offset = phm_offset[p*PER_W+:PER_W];
    logic active_q;
    logic active_expect_q;
    logic track_q;
    logic track_expect_q;
    logic auto_off_q;
    logic counted_at_q;
    logic [PER_W-1:0] offset_q, period_q, period_qq, take_q;
    logic [STEP_W-1:0] step_q;
    logic [ PER_W-1:0] moved;
    logic due, step_due_q;
    logic [PER_W-1:0] stepped, stepped_q;

    if (NUM_RAILS > 1) begin : g_map
      assign period = pwm_period[reg_phase_map[p]*PER_W+:PER_W];
      assign step   = reg_cfg_phm[reg_phase_map[p]*CFG_W+:STEP_W];
      assign start  = pwm_period_start[reg_phase_map[p]];
      assign run    = prot_run[reg_phase_map[p]] && !run_q[reg_phase_map[p]];
      assign auto_en = reg_cfg_phm[reg_phase_map[p]*CFG_W+AUTO_EN];
    end else begin : g_one
      assign period = pwm_period[PER_W-1:0];
      assign step   = reg_cfg_phm[STEP_W-1:0];
      assign start  = pwm_period_start[0];
      assign run    = prot_run[0] && !run_q[0];
      assign auto_en = reg_cfg_phm[AUTO_EN];
    end

    wire rail_run = (NUM_RAILS > 1) ? prot_run[reg_phase_map[p]] : prot_run[0];
    wire due_now = due || start;
    wire [PER_W-1:0] tgt_now = expect_target[p*PER_W+:PER_W];

    // The step of this cycle's visit, from the offset and target of the cycle
    always_comb begin
      if (tgt_now > offset)
        stepped = (tgt_now - offset > PER_W'(step)) ? offset + PER_W'(step) : tgt_now;
      else stepped = (offset - tgt_now > PER_W'(step)) ? offset - PER_W'(step) : tgt_now;
    end
    wire [PER_W-1:0] target_now = expect_target[p*PER_W+:PER_W];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        active_q <= 1'b0;
        active_expect_q <= 1'b0;
        track_q <= 1'b0;
        track_expect_q <= 1'b0;
        auto_off_q <= 1'b0;
        counted_at_q <= 1'b0;
        offset_q <= '0;
        period_q <= '0;
        period_qq <= '0;
        take_q <= '0;
        step_q <= '0;
        due <= 1'b0;
        step_due_q <= 1'b0;
        stepped_q <= '0;
      end else begin
        due <= due_now && visit != p;
        step_due_q <= visit == p && due_now;
        stepped_q <= stepped;
        active_q <= phm_active[p];
        active_expect_q <= rail_run && reg_phase_en[p] && (phm_active[p] || run || counted[p]);
        track_q <= phm_track[p];
        track_expect_q <= rail_run && reg_phase_en[p] && (phm_track[p] || run || seen[p]);
        auto_off_q <= !auto_en;
        counted_at_q <= counted[p];
        offset_q <= offset;
        period_q <= period;
        period_qq <= period_q;
        take_q <= (target_now > period - 11'd1) ? period - 11'd1 : target_now;
        step_q <= step;
      end
    end

    // A phase is tracked on a running rail once the targets were computed
    // with it enabled
    a_track :
    assert property (@(posedge clk) disable iff (!rst_n) phm_track[p] == track_expect_q)
    else $error("phase %0d: tracked %0b, expected %0b", p, phm_track[p], track_expect_q);

    assert property (@(posedge clk) disable iff (!rst_n) phm_active[p] |-> phm_track[p])
    else $error("phase %0d: active but not tracked", p);

    // Without the automatic count a phase joins a running rail once the
    // targets count it, as it always did
    a_active :
    assert property (@(posedge clk) disable iff (!rst_n) auto_off_q |-> phm_active[p] == active_expect_q)
    else $error("phase %0d: active %0b, expected %0b", p, phm_active[p], active_expect_q);

    // A phase starts tracking on its target
    a_take_target :
    assert property (@(posedge clk) disable iff (!rst_n) phm_track[p] && !track_q |-> offset == take_q)
    else $error("phase %0d: tracked from offset %0d, target %0d", p, offset, take_q);

    // Offsets stay below the period
    assign moved = (offset > offset_q) ? offset - offset_q : offset_q - offset;

    assert property (@(posedge clk) disable iff (!rst_n) offset < period_q || period_q == '0)
    else $error("phase %0d: offset %0d at or above the period", p, offset);

    // An active phase moves only at its visit after a period start and by at
    // most the step, except when the period changes
    assert property (@(posedge clk) disable iff (!rst_n)
        active_q && phm_active[p] && period_q == period_qq |->
        moved == '0 || (step_due_q && counted_at_q && moved <= {3'b000, step_q}))
    else $error("phase %0d: offset moved from %0d to %0d", p, offset_q, offset);

    a_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        active_q && step_due_q && counted_at_q && period_q == period_qq |->
        offset == ((stepped_q > period_q - 11'd1) ? period_q - 11'd1 : stepped_q))
    else $error("phase %0d: stepped to %0d, expected %0d", p, offset, stepped_q);

    // A tracked phase that is not active holds its offset
    a_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        track_q && !active_q && phm_track[p] && period_q == period_qq |-> moved == '0)
    else $error("phase %0d: offset moved from %0d to %0d while not active", p, offset_q, offset);

    // An untracked phase shows no offset
    assert property (@(posedge clk) disable iff (!rst_n) !track_q && !phm_track[p] |-> offset == '0)
    else $error("phase %0d: offset %0d while not tracked", p, offset);

    // Ramp-in state belongs to an active phase
    assert property (@(posedge clk) disable iff (!rst_n)
        phm_ramping[p] |-> phm_active[p] && phm_ramp_scale[p*SCALE_W+:SCALE_W] >= 1 &&
        phm_ramp_scale[p*SCALE_W+:SCALE_W] < 16)
    else $error("phase %0d: ramp state", p);
  end

endmodule

bind lvr_phm lvr_phm_chk #(
    .NUM_RAILS (NUM_RAILS),
    .NUM_PHASES(NUM_PHASES)
) u_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .reg_phase_map   (reg_phase_map),
    .reg_phase_en    (reg_phase_en),
    .reg_cfg_phm     (reg_cfg_phm),
    .pwm_period      (pwm_period),
    .pwm_period_start(pwm_period_start),
    .prot_run        (prot_run),
    .phm_active      (phm_active),
    .phm_count       (phm_count),
    .phm_offset      (phm_offset),
    .phm_ramping     (phm_ramping),
    .phm_ramp_scale  (phm_ramp_scale),
    .phm_respace     (phm_respace),
    .phm_target      (phm_target),
    .prot_state      (prot_state),
    .nlt_fast_add    (nlt_fast_add),
    .phm_track       (phm_track),
    .phm_fast        (phm_fast),
    .phm_want        (phm_want),
    .phm_counted     (phm_counted),
    .phm_seen        (phm_seen),
    .auto_add        (auto_add)
);

// Automatic count checks: the filter against its formula, the dwell, and
// each request against the samples of its rail's turn
module lvr_phm_auto_chk #(
    parameter int NUM_RAILS = 1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [NUM_RAILS*91-1:0] reg_cfg_phm,
    input logic [NUM_RAILS*20-1:0] isn_total,
    input logic [   NUM_RAILS-1:0] isn_total_valid,
    input logic [   NUM_RAILS-1:0] nlt_fast_add,
    input logic [ NUM_RAILS*3-1:0] prot_state,
    input logic [   NUM_RAILS-1:0] prot_run,
    input logic [ NUM_RAILS*5-1:0] phm_count,
    input logic [ NUM_RAILS*5-1:0] phm_tracked,
    input logic [NUM_RAILS*36-1:0] phm_filt,
    input logic [   NUM_RAILS-1:0] auto_add,
    input logic [   NUM_RAILS-1:0] auto_shed,
    input logic [   NUM_RAILS-1:0] auto_fast,
    input logic [   NUM_RAILS-1:0] phm_fast
);

  localparam int CFG_W = 91;
  localparam int AUTO_EN = 16;
  localparam int MIN_LSB = 17;
  localparam int MAX_LSB = 22;
  localparam int DWELL_LSB = 27;
  localparam int ADD_LSB = 39;
  localparam int SHED_LSB = 55;
  localparam int CAP_LSB = 71;
  localparam int FILT_LSB = 87;
  localparam int RAIL_ON = 2;
  localparam int DECIDE = 3;
  // PHM_AUTO, PHM_THR and PHM_CAP, every field
  localparam int SET_LSB = AUTO_EN;
  localparam int SET_W = CFG_W - AUTO_EN;

  // isn_total_valid is the rail of one record per cycle
  a_one_valid :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(isn_total_valid))
  else $error("isn_total_valid %b", isn_total_valid);

  logic [NUM_RAILS-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= isn_total_valid;
  end

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    wire [CFG_W-1:0] cfg = reg_cfg_phm[r*CFG_W+:CFG_W];
    wire signed [19:0] total = isn_total[r*20+:20];
    wire [4:0] count = phm_count[r*5+:5];
    wire [4:0] tracked = phm_tracked[r*5+:5];
    wire [4:0] min_eff = (cfg[MIN_LSB+:5] == 0) ? 5'd1 : cfg[MIN_LSB+:5];
    wire [4:0] max_eff = (cfg[MAX_LSB+:5] == 0) ? 5'd1 : cfg[MAX_LSB+:5];
    wire rail_on = prot_state[r*3+:3] == RAIL_ON;
    longint f_model;
    longint dwell_left;

    // f += (I - f) >>> FILT at 15 fraction bits, in the cycle after the valid
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) f_model <= 0;
      else if (!prot_run[r]) f_model <= 0;
      else if (valid_q[r])
        f_model <= f_model + (((longint'(total) <<< 15) - f_model) >>> cfg[FILT_LSB+:4]);
    end

    a_filter :
    assert property (@(posedge clk) disable iff (!rst_n) longint'($signed(
        phm_filt[r*36+:36]
    )) == f_model)
    else $error("rail %0d: filter %0d, expected %0d", r, $signed(phm_filt[r*36+:36]), f_model);

    // Every change restarts the dwell of DWELL x 256 cycles
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) dwell_left <= 0;
      else if (!prot_run[r]) dwell_left <= 0;
      else if (auto_add[r] || auto_shed[r] || auto_fast[r])
        dwell_left <= longint'(cfg[DWELL_LSB+:12]) * 256;
      else if (dwell_left > 0) dwell_left <= dwell_left - 1;
    end

    a_dwell :
    assert property (@(posedge clk) disable iff (!rst_n)
        auto_add[r] || auto_shed[r] |-> dwell_left == 0 && rail_on && cfg[AUTO_EN] && !auto_fast[r])
    else $error("rail %0d: add or shed inside the dwell or off the ON state", r);

    assert property (@(posedge clk) disable iff (!rst_n) !(auto_add[r] && auto_shed[r]))
    else $error("rail %0d: add and shed together", r);

    a_fast_gate :
    assert property (@(posedge clk) disable iff (!rst_n) auto_fast[r] |-> cfg[AUTO_EN] && prot_run[r])
    else $error("rail %0d: fast add without the automatic count or a running rail", r);

    // Each request against the count, filter and total of its sample. The
    // samples are delayed here by hand: $past of a generate-local net reads
    // the first rail's copy in this simulator.
    logic [DECIDE-1:0][4:0] count_h, min_h, max_h, tracked_h;
    logic [DECIDE-1:0][15:0] add_h, shed_h, cap_h;
    logic [DECIDE-1:0][SET_W-1:0] set_h;
    longint f_h[DECIDE];
    longint total_h[DECIDE];
    logic fast_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_h <= '0;
        min_h <= '0;
        max_h <= '0;
        tracked_h <= '0;
        add_h <= '0;
        shed_h <= '0;
        cap_h <= '0;
        set_h <= '0;
        for (int k = 0; k < DECIDE; k++) begin
          f_h[k] <= 0;
          total_h[k] <= 0;
        end
        fast_q <= 1'b0;
      end else begin
        count_h[0] <= count;
        min_h[0] <= min_eff;
        max_h[0] <= max_eff;
        tracked_h[0] <= tracked;
        add_h[0] <= cfg[ADD_LSB+:16];
        shed_h[0] <= cfg[SHED_LSB+:16];
        cap_h[0] <= cfg[CAP_LSB+:16];
        set_h[0] <= cfg[SET_LSB+:SET_W];
        f_h[0] <= f_model;
        total_h[0] <= longint'(total);
        for (int k = 1; k < DECIDE; k++) begin
          count_h[k] <= count_h[k-1];
          min_h[k] <= min_h[k-1];
          max_h[k] <= max_h[k-1];
          tracked_h[k] <= tracked_h[k-1];
          add_h[k] <= add_h[k-1];
          shed_h[k] <= shed_h[k-1];
          cap_h[k] <= cap_h[k-1];
          set_h[k] <= set_h[k-1];
          f_h[k] <= f_h[k-1];
          total_h[k] <= total_h[k-1];
        end
        fast_q <= auto_fast[r];
      end
    end

    wire [4:0] n_s = count_h[DECIDE-1];

    assert property (@(posedge clk) disable iff (!rst_n) phm_fast[r] == fast_q)
    else $error("rail %0d: phm_fast does not follow the fast add", r);

    a_add_rule :
    assert property (@(posedge clk) disable iff (!rst_n)
        auto_add[r] |-> n_s == count && count < max_h[DECIDE-1] && count < tracked_h[DECIDE-1] &&
        f_h[DECIDE-1] > (longint'(count) * longint'(add_h[DECIDE-1])) <<< 15)
    else $error("rail %0d: add against its rule", r);

    a_shed_rule :
    assert property (@(posedge clk) disable iff (!rst_n)
        auto_shed[r] |-> n_s == count && count > min_h[DECIDE-1] &&
        f_h[DECIDE-1] < (longint'(count) - 1) * longint'(shed_h[DECIDE-1]) * 32768)
    else $error("rail %0d: shed against its rule", r);

    // A decision stands only on the settings of its turn, so a commit between
    // the two never mixes into it. The fast add from lvr_nlt needs no turn.
    a_turn_settings :
    assert property (@(posedge clk) disable iff (!rst_n)
        auto_add[r] || auto_shed[r] || (auto_fast[r] && !nlt_fast_add[r]) |->
        cfg[SET_LSB+:SET_W] == set_h[DECIDE-1])
    else $error("rail %0d: decision on settings other than those of its turn", r);

    a_fast_rule :
    assert property (@(posedge clk) disable iff (!rst_n)
        auto_fast[r] |-> nlt_fast_add[r] ||
        (n_s == count && total_h[DECIDE-1] > longint'(count) * longint'(cap_h[DECIDE-1])))
    else $error("rail %0d: fast add without a trigger", r);
  end

endmodule

bind lvr_phm_auto lvr_phm_auto_chk #(
    .NUM_RAILS(NUM_RAILS)
) u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .reg_cfg_phm    (reg_cfg_phm),
    .isn_total      (isn_total),
    .isn_total_valid(isn_total_valid),
    .nlt_fast_add   (nlt_fast_add),
    .prot_state     (prot_state),
    .prot_run       (prot_run),
    .phm_count      (phm_count),
    .phm_tracked    (phm_tracked),
    .phm_filt       (phm_filt),
    .auto_add       (auto_add),
    .auto_shed      (auto_shed),
    .auto_fast      (auto_fast),
    .phm_fast       (phm_fast)
);
