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
    input logic [   NUM_PHASES-1:0] prot_phase_fault,
    input logic [   NUM_PHASES-1:0] pwm_level,
    input logic [   NUM_PHASES-1:0] pwm_drive,
    input logic [ NUM_PHASES*5-1:0] fine_code,
    input logic [   NUM_PHASES-1:0] istrobe,
    input logic [   NUM_PHASES-1:0] start_s5,
    input logic [NUM_PHASES*12-1:0] min_on_s5,
    input logic [NUM_PHASES*12-1:0] min_off_s5,
    input logic [NUM_PHASES*17-1:0] lim_s5
);

  localparam int FINE_W = 5;
  localparam int GUARD_W = 12;
  localparam int REQ_W = 17;

  longint unsigned now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) now <= 0;
    else now <= now + 1;
  end

  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_phase
    logic shut, hold;

    if (NUM_RAILS > 1) begin : g_map
      assign shut = prot_shutdown[reg_phase_map[p]];
      assign hold = prot_hold_low[reg_phase_map[p]];
    end else begin : g_one
      assign shut = prot_shutdown[0];
      assign hold = prot_hold_low[0];
    end
    wire [FINE_W-1:0] code = fine_code[p*FINE_W+:FINE_W];

    logic level_q;
    logic [FINE_W-1:0] code_q;
    logic start_q;
    longint rise_t, fall_t;
    logic fell_once;
    longint period_on;
    logic [REQ_W-1:0] period_lim;
    logic [GUARD_W-1:0] period_min_on, period_min_off;
    int strobes;

    // Times of the edges in this cycle
    wire rise_now = pwm_level[p] && !level_q;
    wire fall_now = !pwm_level[p] && level_q;
    longint edge_t;
    longint fall_at;

    assign edge_t  = longint'(now) * 32;
    assign fall_at = edge_t + 64'(code_q);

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
        strobes <= 0;
      end else begin
        level_q <= pwm_level[p];
        code_q  <= code;
        start_q <= start_s5[p];

        // A period starts at the pins in the cycle after start_s5
        if (start_q) begin
          period_on <= 0;
          period_lim <= lim_s5[p*REQ_W+:REQ_W];
          period_min_on <= min_on_s5[p*GUARD_W+:GUARD_W];
          period_min_off <= min_off_s5[p*GUARD_W+:GUARD_W];
        end

        if (rise_now) begin
          rise_t  <= edge_t;
          strobes <= istrobe[p] ? 1 : 0;
          if (fell_once)
            assert (edge_t - fall_t >= 64'(start_q ? min_off_s5[p*GUARD_W+:GUARD_W] : period_min_off))
            else $error("phase %0d: off-time %0d below minimum", p, edge_t - fall_t);
        end else if (pwm_level[p] && istrobe[p]) begin
          strobes <= strobes + 1;
        end

        if (fall_now) begin
          fall_t <= fall_at;
          fell_once <= 1'b1;
          assert (fall_at - rise_t >= 64'(period_min_on))
          else $error("phase %0d: on-time %0d below minimum", p, fall_at - rise_t);
          assert (period_on + fall_at - rise_t <= 64'(period_lim))
          else
            $error(
                "phase %0d: on-time %0d in the period above the limit %0d",
                p,
                period_on + fall_at - rise_t,
                period_lim
            );
          assert (strobes == 1)
          else $error("phase %0d: %0d strobes in the pulse", p, strobes);
          if (!start_q) period_on <= period_on + fall_at - rise_t;
        end
      end
    end

    // No pulse reaches into the next period
    assert property (@(posedge clk) disable iff (!rst_n) start_q && level_q |-> !pwm_level[p] && code_q == '0)
    else $error("phase %0d: pulse crosses a period start", p);

    // Fine code zero before every rise
    assert property (@(posedge clk) disable iff (!rst_n) rise_now |-> code_q == '0)
    else $error("phase %0d: fine code before a rise", p);

    // Strobe only inside a pulse
    assert property (@(posedge clk) disable iff (!rst_n) istrobe[p] |-> pwm_level[p])
    else $error("phase %0d: strobe outside a pulse", p);

    // A pulse ends with the level, never with the drive
    assert property (@(posedge clk) disable iff (!rst_n) pwm_level[p] |-> pwm_drive[p])
    else $error("phase %0d: level high without drive", p);
    assert property (@(posedge clk) disable iff (!rst_n) $fell(pwm_drive[p]) |-> !level_q)
    else $error("phase %0d: drive released during a pulse", p);

    // No pulse starts on a faulted phase or a shut-down or held rail
    assert property (@(posedge clk) disable iff (!rst_n) rise_now |-> $past(
        !prot_phase_fault[p] && !shut && !hold
    ))
    else $error("phase %0d: pulse started while not permitted", p);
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
    .prot_phase_fault(prot_phase_fault),
    .pwm_level       (pwm_level),
    .pwm_drive       (pwm_drive),
    .fine_code       (fine_code),
    .istrobe         (istrobe),
    .start_s5        (pwm_ph_start_s5),
    .min_on_s5       (pwm_ph_min_on_s5),
    .min_off_s5      (pwm_ph_min_off_s5),
    .lim_s5          (pwm_ph_lim_s5)
);
