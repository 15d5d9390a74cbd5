// Current balance checks
module lvr_bal_chk #(
    parameter int NUM_RAILS  = 1,
    parameter int NUM_PHASES = 6
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     isn_valid,
    input logic [              1:0] isn_rail,
    input logic [              4:0] isn_phase,
    input logic                     isn_retire,
    input logic [   NUM_PHASES-1:0] phm_active,
    input logic [   NUM_PHASES-1:0] phm_ramping,
    input logic [    NUM_RAILS-1:0] phm_respace,
    input logic [    NUM_RAILS-1:0] pwm_skipping,
    input logic [    NUM_RAILS-1:0] nlt_hold,
    input logic [    NUM_RAILS-1:0] prot_run,
    input logic [   NUM_PHASES-1:0] reg_phase_map,
    input logic [ NUM_RAILS*29-1:0] reg_cfg_bal,
    input logic [NUM_PHASES*12-1:0] bal_trim,
    input logic [NUM_PHASES*23-1:0] bal_int
);

  localparam int TRIM_W = 12;
  localparam int INT_W = 23;
  localparam int CFG_W = 29;
  localparam int LIMIT_LSB = 17;
  localparam int SETTLE = 4096;
  localparam int DECISION_TO_TRIM = 4;
  localparam int CONFIG_TO_TRIM = 10;
  localparam int RECORD_TO_TRIM = 12;
  localparam int RECORD_TO_INT = 9;
  localparam int RECORD_TO_SETTINGS = 2;
  localparam int RECORD_TO_DECISION = 8;

  // Freeze of each rail, rebuilt from the ports
  logic [NUM_PHASES-1:0] active_q;
  logic [NUM_PHASES-1:0] map_q;
  logic [NUM_RAILS-1:0] frozen;
  logic [NUM_RAILS-1:0][12:0] settle;

  function automatic int rail_of(int p);
    return NUM_RAILS > 1 ? int'(reg_phase_map[p]) : 0;
  endfunction

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    logic changed;
    logic ramp;

    always_comb begin
      changed = NUM_RAILS > 1 && reg_phase_map != map_q;
      ramp = 1'b0;
      for (int q = 0; q < NUM_PHASES; q++) begin
        if (rail_of(q) == r) begin
          changed = changed || phm_active[q] != active_q[q];
          ramp = ramp || phm_ramping[q];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) settle[r] <= '0;
      else if (changed) settle[r] <= SETTLE - 1;
      else if (settle[r] != '0) settle[r] <= settle[r] - 1'b1;
    end

    assign frozen[r] = nlt_hold[r] || phm_respace[r] || pwm_skipping[r] || ramp || changed ||
        settle[r] != '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= '0;
      map_q <= '0;
    end else begin
      active_q <= phm_active;
      map_q <= reg_phase_map;
    end
  end

  // Rails of recent records and the settings around them, entry k being
  // k + 1 cycles old
  logic [RECORD_TO_TRIM-1:0][1:0] rail_hist;
  logic [RECORD_TO_TRIM-1:0][NUM_RAILS*CFG_W-1:0] cfg_hist;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rail_hist <= '0;
      cfg_hist  <= '0;
    end else begin
      rail_hist <= {rail_hist[RECORD_TO_TRIM-2:0], isn_rail};
      cfg_hist  <= {cfg_hist[RECORD_TO_TRIM-2:0], reg_cfg_bal};
    end
  end

  // BAL_CTRL and BAL_LIMIT of the rail of the record that is age cycles old,
  // unchanged from its settings cycle to its decision cycle
  function automatic logic settings_kept(int age);
    int r;
    r = NUM_RAILS > 1 ? int'(rail_hist[age-1]) : 0;
    return cfg_hist[age-1-RECORD_TO_SETTINGS][r*CFG_W+:CFG_W] ==
        cfg_hist[age-1-RECORD_TO_DECISION][r*CFG_W+:CFG_W];
  endfunction

  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_phase
    wire signed [TRIM_W-1:0] trim = bal_trim[p*TRIM_W+:TRIM_W];
    wire [INT_W-1:0] integ = bal_int[p*INT_W+:INT_W];
    logic [1:0] rail;
    logic stopped;
    logic frozen_here;
    logic [11:0] limit;
    logic signed [TRIM_W-1:0] trim_q;
    logic stopped_q;
    logic [RECORD_TO_TRIM-1:0] sample_hist;
    logic [DECISION_TO_TRIM-1:0] frozen_hist;
    logic [CONFIG_TO_TRIM-1:0][11:0] limit_hist;
    logic changed;
    logic int_changed;
    logic int_kept;
    logic trim_kept;
    logic [INT_W-1:0] integ_q;
    int magnitude;
    int bound;

    always_comb begin
      rail = 2'(rail_of(p));
      stopped = !prot_run[rail] || !reg_cfg_bal[rail*CFG_W];
      frozen_here = frozen[rail];
      limit = reg_cfg_bal[rail*CFG_W+LIMIT_LSB+:12];
      changed = trim != trim_q;
      int_changed = integ != integ_q;
      int_kept = settings_kept(RECORD_TO_INT);
      trim_kept = settings_kept(RECORD_TO_TRIM);
      magnitude = trim >= 0 ? int'(trim) : -int'(trim);
      bound = limit_hist[CONFIG_TO_TRIM-1] > 2047 ? 2047 : int'(limit_hist[CONFIG_TO_TRIM-1]);
    end

    // Histories of the cycles that decide a trim
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        trim_q <= '0;
        integ_q <= '0;
        stopped_q <= 1'b0;
        sample_hist <= '0;
        frozen_hist <= '0;
        limit_hist <= '0;
      end else begin
        trim_q <= trim;
        integ_q <= integ;
        stopped_q <= stopped;
        sample_hist <= {
          sample_hist[RECORD_TO_TRIM-2:0], isn_valid && !isn_retire && isn_phase == p
        };
        frozen_hist <= {frozen_hist[DECISION_TO_TRIM-2:0], frozen_here};
        limit_hist <= {limit_hist[CONFIG_TO_TRIM-2:0], limit};
      end
    end

    // Stopped or disabled rails keep no trim
    assert property (@(posedge clk) disable iff (!rst_n) stopped_q |-> trim == '0)
    else $error("phase %0d: trim %0d on a stopped or disabled rail", p, trim);

    // A trim changes only by a sample record of an unfrozen rail, or to zero
    assert property (@(posedge clk) disable iff (!rst_n)
        changed && trim != '0 |-> !frozen_hist[DECISION_TO_TRIM-1])
    else $error("phase %0d: trim changed to %0d while frozen", p, trim);

    assert property (@(posedge clk) disable iff (!rst_n)
        changed && trim != '0 |-> sample_hist[RECORD_TO_TRIM-1])
    else $error("phase %0d: trim changed to %0d without a sample record", p, trim);

    // No update from a record whose rail committed new settings between
    // their read and the decision
    assert property (@(posedge clk) disable iff (!rst_n)
        int_changed && integ != '0 |-> sample_hist[RECORD_TO_INT-1] && int_kept)
    else $error("phase %0d: integrator written across a commit of BAL_CTRL or BAL_LIMIT", p);

    assert property (@(posedge clk) disable iff (!rst_n) changed && trim != '0 |-> trim_kept)
    else $error("phase %0d: trim %0d written across a commit of BAL_CTRL or BAL_LIMIT", p, trim);

    // Trims stay within the clamp that their update used
    assert property (@(posedge clk) disable iff (!rst_n) changed |-> magnitude <= bound)
    else $error("phase %0d: trim %0d beyond the limit %0d", p, trim, bound);
  end

endmodule

bind lvr_bal lvr_bal_chk #(
    .NUM_RAILS (NUM_RAILS),
    .NUM_PHASES(NUM_PHASES)
) u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .isn_valid    (isn_valid),
    .isn_rail     (isn_rail),
    .isn_phase    (isn_phase),
    .isn_retire   (isn_retire),
    .phm_active   (phm_active),
    .phm_ramping  (phm_ramping),
    .phm_respace  (phm_respace),
    .pwm_skipping (pwm_skipping),
    .nlt_hold     (nlt_hold),
    .prot_run     (prot_run),
    .reg_phase_map(reg_phase_map),
    .reg_cfg_bal  (reg_cfg_bal),
    .bal_trim     (bal_trim),
    .bal_int      (bal_int)
);
