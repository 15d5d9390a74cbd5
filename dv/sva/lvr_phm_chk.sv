// Phase manager checks
module lvr_phm_chk #(
    parameter int NUM_RAILS  = 1,
    parameter int NUM_PHASES = 6
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [   NUM_PHASES-1:0] reg_phase_map,
    input logic [ NUM_RAILS*16-1:0] reg_cfg_phm,
    input logic [ NUM_RAILS*11-1:0] pwm_period,
    input logic [    NUM_RAILS-1:0] pwm_period_start,
    input logic [   NUM_PHASES-1:0] phm_active,
    input logic [  NUM_RAILS*5-1:0] phm_count,
    input logic [NUM_PHASES*11-1:0] phm_offset,
    input logic [   NUM_PHASES-1:0] phm_ramping,
    input logic [ NUM_PHASES*5-1:0] phm_ramp_scale
);

  localparam int PER_W = 11;
  localparam int CFG_W = 16;
  localparam int STEP_W = 8;
  localparam int CNT_W = 5;
  localparam int SCALE_W = 5;
  localparam int JUMP_DELAY = 5;

  // Active count per rail
  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    logic [CNT_W-1:0] active_sum;

    always_comb begin
      active_sum = '0;
      for (int q = 0; q < NUM_PHASES; q++)
      if (phm_active[q] && ((NUM_RAILS > 1 ? int'(reg_phase_map[q]) : 0) == r)) active_sum++;
    end

    assert property (@(posedge clk) disable iff (!rst_n) phm_count[r*CNT_W+:CNT_W] == active_sum)
    else $error("rail %0d: count %0d, %0d phases active", r, phm_count[r*CNT_W+:CNT_W], active_sum);
  end

  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_phase
    logic [PER_W-1:0] period;
    logic [STEP_W-1:0] step;
    logic start;
    wire [PER_W-1:0] offset = phm_offset[p*PER_W+:PER_W];
    logic [JUMP_DELAY:0] joined;
    logic active_q;
    logic start_q;
    logic [PER_W-1:0] offset_q, period_q, period_qq;
    logic [STEP_W-1:0] step_q;
    logic [ PER_W-1:0] moved;

    if (NUM_RAILS > 1) begin : g_map
      assign period = pwm_period[reg_phase_map[p]*PER_W+:PER_W];
      assign step   = reg_cfg_phm[reg_phase_map[p]*CFG_W+:STEP_W];
      assign start  = pwm_period_start[reg_phase_map[p]];
    end else begin : g_one
      assign period = pwm_period[PER_W-1:0];
      assign step   = reg_cfg_phm[STEP_W-1:0];
      assign start  = pwm_period_start[0];
    end

    // History of the cycles in which the phase became active
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        joined <= '0;
        active_q <= 1'b0;
        start_q <= 1'b0;
        offset_q <= '0;
        period_q <= '0;
        period_qq <= '0;
        step_q <= '0;
      end else begin
        joined <= {joined[JUMP_DELAY-1:0], phm_active[p] && !active_q};
        active_q <= phm_active[p];
        start_q <= start;
        offset_q <= offset;
        period_q <= period;
        period_qq <= period_q;
        step_q <= step;
      end
    end

    // Offsets stay below the period
    assign moved = (offset > offset_q) ? offset - offset_q : offset_q - offset;

    assert property (@(posedge clk) disable iff (!rst_n) offset < period_q || period_q == '0)
    else $error("phase %0d: offset %0d at or above the period", p, offset);

    // An active phase moves only at a period start and by at most the step,
    // except for the jump of a phase that just joined and a period change
    assert property (@(posedge clk) disable iff (!rst_n)
        active_q && phm_active[p] && !joined[JUMP_DELAY-1] && period_q == period_qq |->
        moved == '0 || (start_q && moved <= {3'b000, step_q}))
    else $error("phase %0d: offset moved from %0d to %0d", p, offset_q, offset);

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
    .reg_cfg_phm     (reg_cfg_phm),
    .pwm_period      (pwm_period),
    .pwm_period_start(pwm_period_start),
    .phm_active      (phm_active),
    .phm_count       (phm_count),
    .phm_offset      (phm_offset),
    .phm_ramping     (phm_ramping),
    .phm_ramp_scale  (phm_ramp_scale)
);
