`default_nettype none

// Phase manager. It keeps each phase's tracked, active and ramp-in state,
// counts the active phases per rail and spaces the wanted phases evenly over
// the period. Targets change only with the wanted set, the map or a period,
// so one sweep recomputes them then, a phase per cycle, and a phase joins a
// running rail once the targets count it. A single step unit visits the
// phases in turn and moves each active one towards its target once a period,
// and lvr_phm_auto decides the automatic adds, sheds and fast adds.
module lvr_phm #(
    parameter integer NUM_RAILS  = 1,
    parameter integer NUM_PHASES = 6
) (
    clk,
    rst_n,
    reg_phase_map,
    reg_phase_en,
    reg_cfg_phm,
    pwm_period,
    pwm_period_start,
    prot_run,
    prot_state,
    isn_total,
    isn_total_valid,
    nlt_fast_add,
    phm_active,
    phm_count,
    phm_offset,
    phm_ramping,
    phm_ramp_scale,
    phm_respace,
    phm_track,
    phm_fast
);

  // Shared include files define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "lvr_params.vh"
  `include "lvr_cfg.vh"
  `include "lvr_states.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer R = NUM_RAILS;
  localparam integer N = NUM_PHASES;
  localparam integer RECIP_W = 17;
  localparam integer RECIP_LO_W = 9;
  localparam integer RECIP_HI_W = RECIP_W - RECIP_LO_W;
  localparam integer RECIP_SHIFT = 16;
  localparam integer BASE_W = LVR_PER_W + RECIP_W;
  localparam integer RAMP_CNT_W = 4;
  localparam integer SWEEP_W = 5;
  localparam integer SWEEP_END = N + 2;
  localparam integer PTR_W = LVR_PH_CH_W;
  localparam integer VISIT_END = N - 1;
  localparam [PTR_W-1:0] VISIT_LAST = VISIT_END[PTR_W-1:0];
  localparam [SWEEP_W-1:0] SWEEP_RECIP = 0;
  localparam [SWEEP_W-1:0] SWEEP_PART = 1;
  localparam [SWEEP_W-1:0] SWEEP_BASE = 2;
  localparam [SWEEP_W-1:0] SWEEP_FIRST = 3;
  localparam [SWEEP_W-1:0] SWEEP_LAST = SWEEP_END[SWEEP_W-1:0];
  localparam [LVR_RAMP_W-1:0] SCALE_FIRST = 5'd1;
  localparam [LVR_RAMP_W-1:0] SCALE_FULL = 5'd16;

  input wire clk;
  input wire rst_n;
  input wire [N-1:0] reg_phase_map;
  input wire [N-1:0] reg_phase_en;
  input wire [R*LVR_CPHM_W-1:0] reg_cfg_phm;
  input wire [R*LVR_PER_W-1:0] pwm_period;
  input wire [R-1:0] pwm_period_start;
  input wire [R-1:0] prot_run;
  input wire [R*LVR_RAIL_ST_W-1:0] prot_state;
  input wire [R*LVR_ITOT_W-1:0] isn_total;
  input wire [R-1:0] isn_total_valid;
  input wire [R-1:0] nlt_fast_add;
  output reg [N-1:0] phm_active;
  output reg [R*LVR_CNT_W-1:0] phm_count;
  output reg [N*LVR_PER_W-1:0] phm_offset;
  output reg [N-1:0] phm_ramping;
  output reg [N*LVR_RAMP_W-1:0] phm_ramp_scale;
  output reg [R-1:0] phm_respace;
  output reg [N-1:0] phm_track;
  output wire [R-1:0] phm_fast;

  // Rail of each phase
  wire [N-1:0] phm_rail;

  generate
    if (R > 1) begin : g_map
      assign phm_rail = reg_phase_map;
    end else begin : g_one_rail
      assign phm_rail = {N{1'b0}};

      // One rail: PHASE_MAP reads as zero and is not used
      wire unused_map = ^reg_phase_map;
    end
  endgenerate

  // Rail start detect and the enabled set
  reg [R-1:0] phm_run_q;
  reg [N-1:0] phm_enabled_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phm_run_q <= {R{1'b0}};
      phm_enabled_q <= {N{1'b0}};
    end else begin
      phm_run_q <= prot_run;
      phm_enabled_q <= reg_phase_en;
    end
  end

  // Automatic count requests and the phases they pick
  wire [R-1:0] auto_add;
  wire [R-1:0] auto_shed;
  wire [R-1:0] auto_fast;
  reg [N-1:0] phm_add_pick;
  reg [N-1:0] phm_shed_pick;
  reg [R*LVR_CNT_W-1:0] phm_tracked;
  reg [R-1:0] phm_spare;
  reg [R-1:0] phm_pending;
  reg [N-1:0] phm_want;

  // Tracked and active sets and ramp-in. A phase is tracked on a running
  // rail once the targets in use were computed with it enabled, and it joins
  // the active set once they were computed with it wanted.
  reg [N-1:0] phm_counted;
  reg [N-1:0] phm_seen;
  wire [N-1:0] phm_track_next;
  wire [N-1:0] phm_active_next;
  wire [N-1:0] phm_join;
  reg [N*RAMP_CNT_W-1:0] phm_ramp_cnt;

  genvar p;
  generate
    for (p = 0; p < N; p = p + 1) begin : g_state
      wire                  phm_sel = phm_rail[p];
      wire                  phm_run = prot_run[phm_sel];
      wire                  phm_started = phm_run && !phm_run_q[phm_sel];
      wire [RAMP_CNT_W-1:0] phm_rlen_hi;
      wire [RAMP_CNT_W-1:0] phm_interval;
      wire [RAMP_CNT_W-1:0] phm_cnt = phm_ramp_cnt[p*RAMP_CNT_W+:RAMP_CNT_W];
      wire [LVR_RAMP_W-1:0] phm_scale = phm_ramp_scale[p*LVR_RAMP_W+:LVR_RAMP_W];
      wire                  phm_tick;
      wire                  phm_auto = reg_cfg_phm[phm_sel*LVR_CPHM_W+LVR_CPHM_AUTO_EN];
      wire                  phm_fast_now = auto_fast[phm_sel];
      wire                  phm_gate = !phm_auto || phm_want[p];

      // Ramp length in periods over 16 steps, at least one period a step
      assign phm_rlen_hi = reg_cfg_phm[phm_sel*LVR_CPHM_W+LVR_CPHM_RLEN+LVR_RLEN_W-RAMP_CNT_W+:RAMP_CNT_W];
      assign phm_interval = (phm_rlen_hi == {RAMP_CNT_W{1'b0}}) ?
                            {{(RAMP_CNT_W - 1) {1'b0}}, 1'b1} : phm_rlen_hi;
      assign phm_track_next[p] = phm_run && reg_phase_en[p] &&
          (phm_track[p] || phm_started || phm_seen[p]);
      assign phm_active_next[p] = phm_track_next[p] && !phm_shed_pick[p] &&
          (phm_active[p] || phm_started || phm_fast_now || (phm_counted[p] && phm_gate));
      assign phm_join[p] = phm_active_next[p] && !phm_started && !phm_active[p] && !phm_fast_now;
      assign phm_tick = pwm_period_start[phm_sel] && (phm_cnt + 1'b1 >= {1'b0, phm_interval});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          phm_track[p] <= 1'b0;
          phm_want[p] <= 1'b0;
          phm_active[p] <= 1'b0;
          phm_ramping[p] <= 1'b0;
          phm_ramp_scale[p*LVR_RAMP_W+:LVR_RAMP_W] <= SCALE_FULL;
          phm_ramp_cnt[p*RAMP_CNT_W+:RAMP_CNT_W] <= {RAMP_CNT_W{1'b0}};
        end else begin
          phm_track[p]  <= phm_track_next[p];
          phm_active[p] <= phm_active_next[p];
          if (!phm_run || !phm_auto) begin
            phm_want[p] <= reg_phase_en[p];
          end else begin
            phm_want[p] <= reg_phase_en[p] && !phm_shed_pick[p] &&
                (phm_want[p] || phm_fast_now || phm_add_pick[p]);
          end
          if (!phm_active_next[p] || phm_fast_now) begin
            phm_ramping[p] <= 1'b0;
            phm_ramp_scale[p*LVR_RAMP_W+:LVR_RAMP_W] <= SCALE_FULL;
            phm_ramp_cnt[p*RAMP_CNT_W+:RAMP_CNT_W] <= {RAMP_CNT_W{1'b0}};
          end else if (phm_join[p]) begin
            phm_ramping[p] <= 1'b1;
            phm_ramp_scale[p*LVR_RAMP_W+:LVR_RAMP_W] <= SCALE_FIRST;
            phm_ramp_cnt[p*RAMP_CNT_W+:RAMP_CNT_W] <= {RAMP_CNT_W{1'b0}};
          end else if (phm_ramping[p] && pwm_period_start[phm_sel]) begin
            if (phm_tick) begin
              phm_ramp_cnt[p*RAMP_CNT_W+:RAMP_CNT_W] <= {RAMP_CNT_W{1'b0}};
              phm_ramp_scale[p*LVR_RAMP_W+:LVR_RAMP_W] <= phm_scale + 1'b1;
              phm_ramping[p] <= (phm_scale + 1'b1 != SCALE_FULL);
            end else begin
              phm_ramp_cnt[p*RAMP_CNT_W+:RAMP_CNT_W] <= phm_cnt + 1'b1;
            end
          end
        end
      end
    end
  endgenerate

  // Active count per rail
  genvar r;
  generate
    for (r = 0; r < R; r = r + 1) begin : g_count
      reg [LVR_CNT_W-1:0] phm_sum;
      integer q;

      always @(*) begin
        phm_sum = {LVR_CNT_W{1'b0}};
        for (q = 0; q < N; q = q + 1) begin
          phm_sum = phm_sum + {{(LVR_CNT_W - 1) {1'b0}}, phm_active_next[q] && (phm_rail[q] == r)};
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          phm_count[r*LVR_CNT_W+:LVR_CNT_W] <= {LVR_CNT_W{1'b0}};
        end else begin
          phm_count[r*LVR_CNT_W+:LVR_CNT_W] <= phm_sum;
        end
      end
    end
  endgenerate

  // Rail status for the automatic count, and the phase each request picks:
  // the lowest tracked phase that is neither active nor wanted for an add,
  // the highest active phase for a shed
  always @(*) begin : b_pick
    integer k;
    integer q;
    reg found_add;
    reg found_shed;
    phm_tracked = {R * LVR_CNT_W{1'b0}};
    phm_spare = {R{1'b0}};
    phm_pending = {R{1'b0}};
    phm_add_pick = {N{1'b0}};
    phm_shed_pick = {N{1'b0}};
    for (k = 0; k < R; k = k + 1) begin
      found_add  = 1'b0;
      found_shed = 1'b0;
      for (q = 0; q < N; q = q + 1) begin
        if (phm_rail[q] == k[0]) begin
          phm_tracked[k*LVR_CNT_W+:LVR_CNT_W] = phm_tracked[k*LVR_CNT_W+:LVR_CNT_W] +
              {{(LVR_CNT_W - 1) {1'b0}}, phm_track[q]};
          if (phm_track[q] && (!phm_active[q] || phm_ramping[q])) phm_spare[k] = 1'b1;
          if (phm_track[q] && phm_want[q] && !phm_active[q]) phm_pending[k] = 1'b1;
          if (phm_track[q] && !phm_active[q] && !phm_want[q] && !found_add) begin
            phm_add_pick[q] = auto_add[k];
            found_add = 1'b1;
          end
        end
      end
      for (q = N - 1; q >= 0; q = q - 1) begin
        if (phm_rail[q] == k[0] && phm_active[q] && !found_shed) begin
          phm_shed_pick[q] = auto_shed[k];
          found_shed = 1'b1;
        end
      end
    end
  end

  lvr_phm_auto #(
      .NUM_RAILS(NUM_RAILS)
  ) u_auto (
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
      .phm_spare      (phm_spare),
      .phm_pending    (phm_pending),
      .auto_add       (auto_add),
      .auto_shed      (auto_shed),
      .auto_fast      (auto_fast),
      .phm_fast       (phm_fast)
  );

  // Sweep inputs: the enabled and wanted sets, the map and the periods. Any
  // change restarts the sweep from the new values.
  reg [N-1:0] phm_snap_want;
  reg [N-1:0] phm_snap_en;
  reg [N-1:0] phm_snap_rail;
  reg [R*LVR_PER_W-1:0] phm_snap_per;
  reg phm_sweep_busy;
  reg phm_sweep_pend;
  reg [SWEEP_W-1:0] phm_sweep_cnt;

  wire phm_change = phm_sweep_pend || (phm_enabled_q != phm_snap_en) ||
      (phm_want != phm_snap_want) || (phm_rail != phm_snap_rail) || (pwm_period != phm_snap_per);
  wire phm_sweep_done = phm_sweep_busy && (phm_sweep_cnt == SWEEP_LAST) && !phm_change;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phm_snap_want <= {N{1'b0}};
      phm_snap_en <= {N{1'b0}};
      phm_snap_rail <= {N{1'b0}};
      phm_snap_per <= {R * LVR_PER_W{1'b0}};
      phm_sweep_busy <= 1'b0;
      phm_sweep_pend <= 1'b1;
      phm_sweep_cnt <= {SWEEP_W{1'b0}};
    end else begin
      phm_snap_want <= phm_want;
      phm_snap_en <= phm_enabled_q;
      phm_snap_rail <= phm_rail;
      phm_snap_per <= pwm_period;
      phm_sweep_pend <= 1'b0;
      if (phm_change) begin
        phm_sweep_busy <= 1'b1;
        phm_sweep_cnt  <= {SWEEP_W{1'b0}};
      end else if (phm_sweep_busy) begin
        phm_sweep_busy <= (phm_sweep_cnt != SWEEP_LAST);
        phm_sweep_cnt  <= phm_sweep_cnt + 1'b1;
      end
    end
  end

  // Sweep step 0: reciprocal of each rail's wanted count, round(2^16 / n)
  reg [R*RECIP_W-1:0] phm_recip;

  generate
    for (r = 0; r < R; r = r + 1) begin : g_recip
      reg [LVR_CNT_W-1:0] phm_wanted_sum;
      wire [RECIP_W-1:0] phm_rcp_next;
      integer q;

      always @(*) begin
        phm_wanted_sum = {LVR_CNT_W{1'b0}};
        for (q = 0; q < N; q = q + 1) begin
          phm_wanted_sum = phm_wanted_sum +
              {{(LVR_CNT_W - 1) {1'b0}}, phm_snap_want[q] && (phm_snap_rail[q] == r)};
        end
      end

      lvr_recip_tab u_recip (
          .count(phm_wanted_sum),
          .recip(phm_rcp_next)
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          phm_recip[r*RECIP_W+:RECIP_W] <= {RECIP_W{1'b0}};
        end else if (phm_sweep_busy && phm_sweep_cnt == SWEEP_RECIP) begin
          phm_recip[r*RECIP_W+:RECIP_W] <= phm_rcp_next;
        end
      end
    end
  endgenerate

  // Sweep steps 1 and 2: spacing P / n per rail, partial products then sum
  reg [R*(LVR_PER_W+RECIP_LO_W)-1:0] phm_lo_t1;
  reg [R*(LVR_PER_W+RECIP_HI_W)-1:0] phm_hi_t1;
  reg [R*BASE_W-1:0] phm_base;

  generate
    for (r = 0; r < R; r = r + 1) begin : g_base
      wire [LVR_PER_W-1:0] phm_per = phm_snap_per[r*LVR_PER_W+:LVR_PER_W];
      wire [RECIP_W-1:0] phm_rcp = phm_recip[r*RECIP_W+:RECIP_W];
      wire [LVR_PER_W+RECIP_LO_W-1:0] phm_lo = phm_lo_t1[r*(LVR_PER_W+RECIP_LO_W)+:LVR_PER_W+RECIP_LO_W];
      wire [LVR_PER_W+RECIP_HI_W-1:0] phm_hi = phm_hi_t1[r*(LVR_PER_W+RECIP_HI_W)+:LVR_PER_W+RECIP_HI_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          phm_lo_t1[r*(LVR_PER_W+RECIP_LO_W)+:LVR_PER_W+RECIP_LO_W] <= {(LVR_PER_W + RECIP_LO_W) {1'b0}};
          phm_hi_t1[r*(LVR_PER_W+RECIP_HI_W)+:LVR_PER_W+RECIP_HI_W] <= {(LVR_PER_W + RECIP_HI_W) {1'b0}};
          phm_base[r*BASE_W+:BASE_W] <= {BASE_W{1'b0}};
        end else begin
          if (phm_sweep_busy && phm_sweep_cnt == SWEEP_PART) begin
            phm_lo_t1[r*(LVR_PER_W+RECIP_LO_W)+:LVR_PER_W+RECIP_LO_W] <= phm_per * phm_rcp[RECIP_LO_W-1:0];
            phm_hi_t1[r*(LVR_PER_W+RECIP_HI_W)+:LVR_PER_W+RECIP_HI_W] <= phm_per * phm_rcp[RECIP_W-1:RECIP_LO_W];
          end
          if (phm_sweep_busy && phm_sweep_cnt == SWEEP_BASE) begin
            phm_base[r*BASE_W+:BASE_W] <= {phm_hi, {RECIP_LO_W{1'b0}}} + {{RECIP_HI_W{1'b0}}, phm_lo};
          end
        end
      end
    end
  endgenerate

  // Sweep steps 3 to N + 2: phase q = step - 3 takes its rail's running sum
  // of P / n, and the sum grows by P / n if q is wanted
  reg [R*BASE_W-1:0] phm_acc;
  reg [N*LVR_PER_W-1:0] phm_shadow;
  reg [N*LVR_PER_W-1:0] phm_target;
  reg phm_sweep_en;
  reg phm_sweep_rail;
  reg [BASE_W-1:0] phm_acc_sel;
  reg [BASE_W-1:0] phm_base_sel;
  reg [N-1:0] phm_sweep_hit;

  wire phm_sweeping = phm_sweep_busy && (phm_sweep_cnt >= SWEEP_FIRST);
  wire [SWEEP_W-1:0] phm_sweep_phase = phm_sweep_cnt - SWEEP_FIRST;
  wire [BASE_W-1:0] phm_acc_sum = phm_acc_sel + phm_base_sel;
  // The running sum stays below P * 2^16 for every enabled phase
  wire [LVR_PER_W-1:0] phm_slot = phm_sweep_en ? phm_acc_sel[RECIP_SHIFT+:LVR_PER_W] :
      {LVR_PER_W{1'b0}};

  always @(*) begin : b_sweep_pick
    integer q;
    phm_sweep_en   = 1'b0;
    phm_sweep_rail = 1'b0;
    for (q = 0; q < N; q = q + 1) begin
      phm_sweep_hit[q] = phm_sweeping && (phm_sweep_phase == q[SWEEP_W-1:0]);
      if (phm_sweep_hit[q]) begin
        phm_sweep_en   = phm_snap_want[q];
        phm_sweep_rail = phm_snap_rail[q];
      end
    end
    phm_acc_sel  = phm_acc[phm_sweep_rail*BASE_W+:BASE_W];
    phm_base_sel = phm_base[phm_sweep_rail*BASE_W+:BASE_W];
  end

  always @(posedge clk or negedge rst_n) begin : b_sweep
    integer q;
    if (!rst_n) begin
      phm_acc <= {R * BASE_W{1'b0}};
      phm_shadow <= {N * LVR_PER_W{1'b0}};
      phm_target <= {N * LVR_PER_W{1'b0}};
      phm_counted <= {N{1'b0}};
      phm_seen <= {N{1'b0}};
    end else begin
      if (phm_sweep_busy && phm_sweep_cnt == SWEEP_BASE) begin
        phm_acc <= {R * BASE_W{1'b0}};
      end else if (phm_sweeping && phm_sweep_en) begin
        phm_acc[phm_sweep_rail*BASE_W+:BASE_W] <= phm_acc_sum;
      end
      for (q = 0; q < N; q = q + 1) begin
        if (phm_sweep_hit[q]) phm_shadow[q*LVR_PER_W+:LVR_PER_W] <= phm_slot;
        if (phm_sweep_done) begin
          phm_target[q*LVR_PER_W+:LVR_PER_W] <= phm_sweep_hit[q] ?
              phm_slot : phm_shadow[q*LVR_PER_W+:LVR_PER_W];
        end
      end
      if (phm_sweep_done) begin
        phm_counted <= phm_snap_want;
        phm_seen <= phm_snap_en;
      end
    end
  end

  // Offsets: a phase takes its target as it becomes tracked. An active phase
  // that the targets count steps towards its target once per rail period,
  // and one step unit serves every phase in turn, because a step is needed
  // only by the next wrap. A tracked phase that is not active holds its
  // offset, so lvr_pwm can keep its periods running.
  reg [PTR_W-1:0] phm_visit;
  reg [N-1:0] phm_due;
  reg [N-1:0] phm_apart;
  reg [N-1:0] phm_visit_hit;
  reg phm_sel;
  reg [LVR_PER_W-1:0] phm_off;
  reg [LVR_PER_W-1:0] phm_tgt;
  reg [LVR_PER_W-1:0] phm_moved;
  wire [N-1:0] phm_due_now;
  wire [R*LVR_PER_W-1:0] phm_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phm_visit <= {PTR_W{1'b0}};
      phm_due   <= {N{1'b0}};
    end else begin
      phm_visit <= (phm_visit == VISIT_LAST) ? {PTR_W{1'b0}} : phm_visit + 1'b1;
      phm_due   <= phm_due_now & ~phm_visit_hit;
    end
  end

  always @(*) begin : b_visit_pick
    integer q;
    phm_sel = 1'b0;
    phm_off = {LVR_PER_W{1'b0}};
    phm_tgt = {LVR_PER_W{1'b0}};
    for (q = 0; q < N; q = q + 1) begin
      phm_visit_hit[q] = (phm_visit == q[PTR_W-1:0]);
      if (phm_visit_hit[q]) begin
        phm_sel = phm_rail[q];
        phm_off = phm_offset[q*LVR_PER_W+:LVR_PER_W];
        phm_tgt = phm_target[q*LVR_PER_W+:LVR_PER_W];
      end
    end
  end

  wire [LVR_STEP_W-1:0] phm_step = reg_cfg_phm[phm_sel*LVR_CPHM_W+LVR_CPHM_STEP+:LVR_STEP_W];
  wire [ LVR_PER_W-1:0] phm_up = phm_tgt - phm_off;
  wire [ LVR_PER_W-1:0] phm_down = phm_off - phm_tgt;
  wire [ LVR_PER_W-1:0] phm_step_ext = {{(LVR_PER_W - LVR_STEP_W) {1'b0}}, phm_step};

  always @(*) begin
    if (phm_tgt > phm_off) begin
      phm_moved = (phm_up > phm_step_ext) ? phm_off + phm_step_ext : phm_tgt;
    end else begin
      phm_moved = (phm_down > phm_step_ext) ? phm_off - phm_step_ext : phm_tgt;
    end
  end

  generate
    for (r = 0; r < R; r = r + 1) begin : g_last
      assign phm_last[r*LVR_PER_W+:LVR_PER_W] = pwm_period[r*LVR_PER_W+:LVR_PER_W] - 1'b1;
    end

    for (p = 0; p < N; p = p + 1) begin : g_offset
      wire [LVR_PER_W-1:0] phm_last_p = phm_last[phm_rail[p]*LVR_PER_W+:LVR_PER_W];
      wire [LVR_PER_W-1:0] phm_off_p = phm_offset[p*LVR_PER_W+:LVR_PER_W];
      wire [LVR_PER_W-1:0] phm_tgt_p = phm_target[p*LVR_PER_W+:LVR_PER_W];
      reg  [LVR_PER_W-1:0] phm_new;

      assign phm_due_now[p] = phm_due[p] || pwm_period_start[phm_rail[p]];

      always @(*) begin
        if (!phm_track[p]) begin
          phm_new = phm_track_next[p] ? phm_tgt_p : {LVR_PER_W{1'b0}};
        end else if (phm_active[p] && phm_counted[p] && phm_visit_hit[p] && phm_due_now[p]) begin
          phm_new = phm_moved;
        end else begin
          phm_new = phm_off_p;
        end
        phm_apart[p] = phm_active[p] && phm_counted[p] && (phm_off_p != phm_tgt_p);
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          phm_offset[p*LVR_PER_W+:LVR_PER_W] <= {LVR_PER_W{1'b0}};
        end else begin
          phm_offset[p*LVR_PER_W+:LVR_PER_W] <= (phm_new > phm_last_p) ? phm_last_p : phm_new;
        end
      end
    end
  endgenerate

  // Re-spacing in progress on a rail
  always @(posedge clk or negedge rst_n) begin : b_respace
    integer k;
    integer q;
    if (!rst_n) begin
      phm_respace <= {R{1'b0}};
    end else begin
      for (k = 0; k < R; k = k + 1) begin
        phm_respace[k] <= 1'b0;
        for (q = 0; q < N; q = q + 1) begin
          if (phm_apart[q] && (phm_rail[q] == k[0])) phm_respace[k] <= 1'b1;
        end
      end
    end
  end

endmodule

`default_nettype wire
