// Phase manager checks
module lvr_phm_chk #(
    parameter int NUM_RAILS  = 1,
    parameter int NUM_PHASES = 6
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [   NUM_PHASES-1:0] reg_phase_map,
    input logic [   NUM_PHASES-1:0] reg_phase_en,
    input logic [ NUM_RAILS*16-1:0] reg_cfg_phm,
    input logic [ NUM_RAILS*11-1:0] pwm_period,
    input logic [    NUM_RAILS-1:0] pwm_period_start,
    input logic [    NUM_RAILS-1:0] prot_run,
    input logic [   NUM_PHASES-1:0] phm_active,
    input logic [  NUM_RAILS*5-1:0] phm_count,
    input logic [NUM_PHASES*11-1:0] phm_offset,
    input logic [   NUM_PHASES-1:0] phm_ramping,
    input logic [ NUM_PHASES*5-1:0] phm_ramp_scale,
    input logic [    NUM_RAILS-1:0] phm_respace,
    input logic [NUM_PHASES*11-1:0] phm_target
);

  localparam int PER_W = 11;
  localparam int CFG_W = 16;
  localparam int STEP_W = 8;
  localparam int CNT_W = 5;
  localparam int SCALE_W = 5;
  localparam int SWEEP_LATENCY = NUM_PHASES + 4;

  function automatic int rail_of(input int phase);
    return (NUM_RAILS > 1) ? int'(reg_phase_map[phase]) : 0;
  endfunction

  // Targets from their formula, with RECIP[n] = round(2^16 / n)
  function automatic logic [PER_W-1:0] target_of(input int phase,
                                                 input logic [NUM_PHASES-1:0] enabled,
                                                 input logic [NUM_RAILS*PER_W-1:0] period);
    int rank, total;
    longint recip, base;
    if (!enabled[phase]) return '0;
    rank  = 0;
    total = 0;
    for (int q = 0; q < NUM_PHASES; q++) begin
      if (enabled[q] && rail_of(q) == rail_of(phase)) begin
        total++;
        if (q < phase) rank++;
      end
    end
    recip = (65536 + longint'(total) / 2) / longint'(total);
    base  = longint'(period[rail_of(phase)*PER_W+:PER_W]) * recip;
    return PER_W'((longint'(rank) * base) >> 16);
  endfunction

  // The spacing inputs and how long they have held
  logic [NUM_PHASES-1:0] enabled;
  logic [NUM_PHASES-1:0] map_q, enabled_in_q;
  logic [NUM_RAILS*PER_W-1:0] period_in_q;
  int same_len;
  logic [NUM_PHASES-1:0] counted_q;
  logic [NUM_PHASES*PER_W-1:0] expect_q;
  logic [NUM_RAILS-1:0] run_q;

  wire [NUM_PHASES-1:0] map_now = (NUM_RAILS > 1) ? reg_phase_map : '0;
  wire same_inputs = enabled == enabled_in_q && map_now == map_q && pwm_period == period_in_q;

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
  logic [NUM_PHASES-1:0] counted;
  logic [NUM_PHASES*PER_W-1:0] expect_target;

  always_comb begin
    counted = counted_q;
    expect_target = expect_q;
    if (same_len >= SWEEP_LATENCY) begin
      counted = enabled_in_q;
      for (int p = 0; p < NUM_PHASES; p++)
      expect_target[p*PER_W+:PER_W] = target_of(p, enabled_in_q, period_in_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_q <= '0;
      enabled_in_q <= '0;
      period_in_q <= '0;
      same_len <= 0;
      counted_q <= '0;
      expect_q <= '0;
    end else begin
      map_q <= map_now;
      enabled_in_q <= enabled;
      period_in_q <= pwm_period;
      same_len <= (same_len != 0 && same_inputs) ? ((same_len < SWEEP_LATENCY) ? same_len + 1 : same_len) : 1;
      counted_q <= counted;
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
      apart_q[p] <= phm_active[p] && phm_offset[p*PER_W+:PER_W] != expect_target[p*PER_W+:PER_W];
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
    wire [PER_W-1:0] offset = phm_offset[p*PER_W+:PER_W];
    logic active_q;
    logic active_expect_q;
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
    end else begin : g_one
      assign period = pwm_period[PER_W-1:0];
      assign step   = reg_cfg_phm[STEP_W-1:0];
      assign start  = pwm_period_start[0];
      assign run    = prot_run[0] && !run_q[0];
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
        offset_q <= offset;
        period_q <= period;
        period_qq <= period_q;
        take_q <= (target_now > period - 11'd1) ? period - 11'd1 : target_now;
        step_q <= step;
      end
    end

    // A phase joins a running rail only once the targets count it
    a_active :
    assert property (@(posedge clk) disable iff (!rst_n) phm_active[p] == active_expect_q)
    else $error("phase %0d: active %0b, expected %0b", p, phm_active[p], active_expect_q);

    // A phase starts on its target
    a_take_target :
    assert property (@(posedge clk) disable iff (!rst_n) phm_active[p] && !active_q |-> offset == take_q)
    else $error("phase %0d: became active at offset %0d, target %0d", p, offset, take_q);

    // Offsets stay below the period
    assign moved = (offset > offset_q) ? offset - offset_q : offset_q - offset;

    assert property (@(posedge clk) disable iff (!rst_n) offset < period_q || period_q == '0)
    else $error("phase %0d: offset %0d at or above the period", p, offset);

    // An active phase moves only at its visit after a period start and by at
    // most the step, except when the period changes
    assert property (@(posedge clk) disable iff (!rst_n)
        active_q && phm_active[p] && period_q == period_qq |->
        moved == '0 || (step_due_q && moved <= {3'b000, step_q}))
    else $error("phase %0d: offset moved from %0d to %0d", p, offset_q, offset);

    a_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        active_q && step_due_q && period_q == period_qq |->
        offset == ((stepped_q > period_q - 11'd1) ? period_q - 11'd1 : stepped_q))
    else $error("phase %0d: stepped to %0d, expected %0d", p, offset, stepped_q);

    // An inactive phase shows no offset
    assert property (@(posedge clk) disable iff (!rst_n) !active_q && !phm_active[p] |-> offset == '0)
    else $error("phase %0d: offset %0d while inactive", p, offset);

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
    .phm_target      (phm_target)
);
