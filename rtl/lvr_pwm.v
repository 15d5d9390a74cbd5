`default_nettype none

// Interleaved multiphase PWM. Each rail has a period counter and holds its
// latest on-time record and committed limits; each phase is one slice with a
// request pipeline from its own period start and a pulse guard in front of
// the pins. Everything a phase needs from its rail is selected here by
// PHASE_MAP, including the rail's overlap and blanking from lvr_nlt and the
// cycle-by-cycle cap from lvr_isn. Each rail also has the skip decision for
// commands below the minimum on-time, the flag of its capped phases for
// lvr_comp and the arrival of its handback command.
module lvr_pwm #(
    parameter integer NUM_RAILS  = 1,
    parameter integer NUM_PHASES = 6
) (
    clk,
    rst_n,
    ff_valid,
    ff_rail,
    ff_ton,
    ff_commit,
    ff_run,
    reg_cfg_pwm,
    reg_phase_map,
    bal_trim,
    phm_active,
    phm_offset,
    phm_ramping,
    phm_ramp_scale,
    phm_track,
    nlt_overlap,
    nlt_blank,
    nlt_fill,
    isn_cap,
    ref_de,
    ref_down,
    ref_prebias,
    prot_run,
    prot_shutdown,
    prot_hold_low,
    prot_phase_fault,
    prot_oc_cut,
    pwm_period_start,
    pwm_period,
    pwm_ph_ton_valid,
    pwm_ph_ton,
    pwm_strobe_ton,
    pwm_strobe_de,
    pwm_de,
    pwm_stale,
    pwm_ph_skip,
    pwm_skipping,
    pwm_capped,
    pwm_level,
    pwm_drive,
    stage_en,
    fine_code,
    istrobe
);

  // Shared include files define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "lvr_params.vh"
  `include "lvr_cfg.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer R = NUM_RAILS;
  localparam integer N = NUM_PHASES;
  localparam integer REQ_W = LVR_TON_W - LVR_SD_W + 1;

  input wire clk;
  input wire rst_n;

  // On-time records and configuration
  input wire ff_valid;
  input wire [LVR_RAIL_CH_W-1:0] ff_rail;
  input wire [LVR_TON_W-1:0] ff_ton;
  input wire ff_commit;
  input wire ff_run;
  input wire [R*LVR_CPWM_W-1:0] reg_cfg_pwm;
  input wire [N-1:0] reg_phase_map;
  input wire [N*LVR_TRIM_W-1:0] bal_trim;

  // Phase manager
  input wire [N-1:0] phm_active;
  input wire [N*LVR_PER_W-1:0] phm_offset;
  input wire [N-1:0] phm_ramping;
  input wire [N*LVR_RAMP_W-1:0] phm_ramp_scale;
  input wire [N-1:0] phm_track;

  // Transient response
  input wire [R-1:0] nlt_overlap;
  input wire [R-1:0] nlt_blank;
  input wire [R-1:0] nlt_fill;
  input wire [N*LVR_CAP_W-1:0] isn_cap;

  // Reference and protection
  input wire [R-1:0] ref_de;
  input wire [R-1:0] ref_down;
  input wire [R-1:0] ref_prebias;
  input wire [R-1:0] prot_run;
  input wire [R-1:0] prot_shutdown;
  input wire [R-1:0] prot_hold_low;
  input wire [N-1:0] prot_phase_fault;
  input wire [N-1:0] prot_oc_cut;

  // Status
  output wire [R-1:0] pwm_period_start;
  output wire [R*LVR_PER_W-1:0] pwm_period;
  output wire [N-1:0] pwm_ph_ton_valid;
  output wire [N*LVR_TON_W-1:0] pwm_ph_ton;
  output wire [N*LVR_TON_W-1:0] pwm_strobe_ton;
  output wire [N-1:0] pwm_strobe_de;
  output reg [N-1:0] pwm_de;
  output wire [R-1:0] pwm_stale;
  output reg [N-1:0] pwm_ph_skip;
  output wire [R-1:0] pwm_skipping;
  output reg [R-1:0] pwm_capped;

  // Power stage pins
  output wire [N-1:0] pwm_level;
  output wire [N-1:0] pwm_drive;
  output wire [N-1:0] stage_en;
  output wire [N*LVR_FINE_W-1:0] fine_code;
  output wire [N-1:0] istrobe;

  // Rails
  wire [R*LVR_PER_W-1:0] pwm_rail_count;
  wire [R-1:0] pwm_rail_wrap;
  wire [R*LVR_PER_W-1:0] pwm_rail_last;
  wire [R*LVR_PER_W-1:0] pwm_rail_next_last;
  wire [R*LVR_PER_W-1:0] pwm_rail_taken_last;
  wire [R*LVR_TON_W-1:0] pwm_rail_ton;
  wire [R-1:0] pwm_rail_run;
  wire [R*LVR_GUARD_W-1:0] pwm_rail_min_on_s0;
  wire [R*LVR_GUARD_W-1:0] pwm_rail_min_on_s3;
  wire [R*LVR_GUARD_W-1:0] pwm_rail_min_on_s5;
  wire [R*LVR_GUARD_W-1:0] pwm_rail_min_off_s5;
  wire [R*LVR_DUTY_W-1:0] pwm_rail_dmax_digit;
  wire [R-1:0] pwm_rail_de_en;
  wire [R-1:0] pwm_rail_permit;

  genvar r;
  generate
    for (r = 0; r < R; r = r + 1) begin : g_rail
      lvr_pwm_rail u_rail (
          .clk             (clk),
          .rst_n           (rst_n),
          .pwm_rec_valid   (ff_valid && (ff_rail == r)),
          .pwm_rec_ton     (ff_ton),
          .pwm_rec_commit  (ff_commit),
          .pwm_rec_run     (ff_run),
          .pwm_cfg         (reg_cfg_pwm[r*LVR_CPWM_W+:LVR_CPWM_W]),
          .pwm_count       (pwm_rail_count[r*LVR_PER_W+:LVR_PER_W]),
          .pwm_wrap        (pwm_rail_wrap[r]),
          .pwm_period_start(pwm_period_start[r]),
          .pwm_period      (pwm_period[r*LVR_PER_W+:LVR_PER_W]),
          .pwm_last        (pwm_rail_last[r*LVR_PER_W+:LVR_PER_W]),
          .pwm_next_last   (pwm_rail_next_last[r*LVR_PER_W+:LVR_PER_W]),
          .pwm_taken_last  (pwm_rail_taken_last[r*LVR_PER_W+:LVR_PER_W]),
          .pwm_ton         (pwm_rail_ton[r*LVR_TON_W+:LVR_TON_W]),
          .pwm_run         (pwm_rail_run[r]),
          .pwm_min_on_s0   (pwm_rail_min_on_s0[r*LVR_GUARD_W+:LVR_GUARD_W]),
          .pwm_min_on_s4   (pwm_rail_min_on_s3[r*LVR_GUARD_W+:LVR_GUARD_W]),
          .pwm_min_on_s5   (pwm_rail_min_on_s5[r*LVR_GUARD_W+:LVR_GUARD_W]),
          .pwm_min_off_s5  (pwm_rail_min_off_s5[r*LVR_GUARD_W+:LVR_GUARD_W]),
          .pwm_dmax_digit  (pwm_rail_dmax_digit[r*LVR_DUTY_W+:LVR_DUTY_W]),
          .pwm_de_en       (pwm_rail_de_en[r]),
          .pwm_stale       (pwm_stale[r])
      );

      assign pwm_rail_permit[r] = prot_run[r] && !ref_prebias[r] && !prot_shutdown[r] &&
                                  !prot_hold_low[r] && pwm_rail_run[r] && !pwm_stale[r] &&
                                  !nlt_blank[r];
    end
  endgenerate

  // Handback command: the first run record that lvr_ff can have computed
  // from the fill, which is one that arrives four or more cycles after it
  localparam integer HAND_W = 3;
  localparam [HAND_W-1:0] HAND_LAG = 3'd4;

  reg [R*HAND_W-1:0] pwm_hand_age;
  reg [R-1:0] pwm_hand_armed;
  reg [R-1:0] pwm_rail_hand;

  generate
    for (r = 0; r < R; r = r + 1) begin : g_hand
      wire [HAND_W-1:0] pwm_age_now = pwm_hand_age[r*HAND_W+:HAND_W];
      wire pwm_hand_rec = ff_valid && ff_run && (ff_rail == r) && pwm_hand_armed[r] &&
                          (pwm_age_now >= HAND_LAG);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pwm_hand_age[r*HAND_W+:HAND_W] <= {HAND_W{1'b0}};
          pwm_hand_armed[r] <= 1'b0;
          pwm_rail_hand[r] <= 1'b0;
        end else begin
          pwm_rail_hand[r] <= pwm_hand_rec;
          if (nlt_fill[r]) begin
            pwm_hand_age[r*HAND_W+:HAND_W] <= {{(HAND_W - 1) {1'b0}}, 1'b1};
            pwm_hand_armed[r] <= 1'b1;
          end else begin
            if (pwm_age_now != HAND_LAG) pwm_hand_age[r*HAND_W+:HAND_W] <= pwm_age_now + 1'b1;
            if (pwm_hand_rec) pwm_hand_armed[r] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  // Skip decisions
  wire [  N-1:0] pwm_ph_rail;
  wire [  N-1:0] pwm_ph_ask;
  wire [  N-1:0] pwm_ph_skipped;
  wire [  N-1:0] pwm_ph_capped;
  wire [R*N-1:0] pwm_rail_pick;
  wire [  R-1:0] pwm_rail_pulse_ok;
  wire [  R-1:0] pwm_rail_below;

  generate
    for (r = 0; r < R; r = r + 1) begin : g_skip
      wire [N-1:0] pwm_member = (r == 0) ? ~pwm_ph_rail : pwm_ph_rail;

      lvr_pwm_skip #(
          .NUM_PHASES(N)
      ) u_skip (
          .clk         (clk),
          .rst_n       (rst_n),
          .pwm_ton     (pwm_rail_ton[r*LVR_TON_W+:LVR_TON_W]),
          .pwm_min_on  (pwm_rail_min_on_s0[r*LVR_GUARD_W+:LVR_GUARD_W]),
          .pwm_permit  (pwm_rail_permit[r]),
          .pwm_ask     (pwm_ph_ask & pwm_member),
          .pwm_below   (pwm_rail_below[r]),
          .pwm_pick    (pwm_rail_pick[r*N+:N]),
          .pwm_pulse_ok(pwm_rail_pulse_ok[r]),
          .pwm_skipping(pwm_skipping[r])
      );
    end
  endgenerate

  // Phases
  wire [N-1:0] pwm_ph_permit;
  wire [N-1:0] pwm_ph_de;

  // The request at each guard is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [N-1:0] pwm_ph_start_s5;
  wire [N*REQ_W-1:0] pwm_ph_lim_s5;
  wire [N*LVR_GUARD_W-1:0] pwm_ph_min_on_s5;
  wire [N*LVR_GUARD_W-1:0] pwm_ph_min_off_s5;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (R > 1) begin : g_map
      assign pwm_ph_rail = reg_phase_map;
    end else begin : g_one_rail
      assign pwm_ph_rail = {N{1'b0}};

      // One rail: PHASE_MAP reads as zero and is not used
      wire unused_map = ^reg_phase_map;
    end
  endgenerate

  genvar p;
  generate
    for (p = 0; p < N; p = p + 1) begin : g_phase
      wire pwm_sel = pwm_ph_rail[p];

      assign pwm_ph_permit[p] = pwm_rail_permit[pwm_sel] && phm_active[p] && !prot_phase_fault[p];
      // An overlap runs in forced conduction
      assign pwm_ph_de[p] = !nlt_overlap[pwm_sel] && (ref_de[pwm_sel] || phm_ramping[p] ||
                            (pwm_rail_de_en[pwm_sel] && !ref_down[pwm_sel]));
      assign pwm_ph_min_on_s5[p*LVR_GUARD_W+:LVR_GUARD_W] =
          pwm_rail_min_on_s5[pwm_sel*LVR_GUARD_W+:LVR_GUARD_W];
      assign pwm_ph_min_off_s5[p*LVR_GUARD_W+:LVR_GUARD_W] =
          pwm_rail_min_off_s5[pwm_sel*LVR_GUARD_W+:LVR_GUARD_W];

      lvr_pwm_slice u_slice (
          .clk           (clk),
          .rst_n         (rst_n),
          .pwm_count     (pwm_rail_count[pwm_sel*LVR_PER_W+:LVR_PER_W]),
          .pwm_wrap      (pwm_rail_wrap[pwm_sel]),
          .pwm_period    (pwm_period[pwm_sel*LVR_PER_W+:LVR_PER_W]),
          .pwm_last      (pwm_rail_last[pwm_sel*LVR_PER_W+:LVR_PER_W]),
          .pwm_next_last (pwm_rail_next_last[pwm_sel*LVR_PER_W+:LVR_PER_W]),
          .pwm_taken_last(pwm_rail_taken_last[pwm_sel*LVR_PER_W+:LVR_PER_W]),
          .pwm_ton       (pwm_rail_ton[pwm_sel*LVR_TON_W+:LVR_TON_W]),
          .pwm_min_on_s4 (pwm_rail_min_on_s3[pwm_sel*LVR_GUARD_W+:LVR_GUARD_W]),
          .pwm_min_on_s5 (pwm_rail_min_on_s5[pwm_sel*LVR_GUARD_W+:LVR_GUARD_W]),
          .pwm_min_off_s5(pwm_rail_min_off_s5[pwm_sel*LVR_GUARD_W+:LVR_GUARD_W]),
          .pwm_dmax_digit(pwm_rail_dmax_digit[pwm_sel*LVR_DUTY_W+:LVR_DUTY_W]),
          .pwm_below     (pwm_rail_below[pwm_sel]),
          .pwm_pick      (pwm_rail_pick[pwm_sel*N+p]),
          .pwm_pulse_ok  (pwm_rail_pulse_ok[pwm_sel]),
          .pwm_offset_in (phm_offset[p*LVR_PER_W+:LVR_PER_W]),
          .pwm_active    (phm_active[p]),
          .pwm_track     (phm_track[p]),
          .pwm_overlap   (nlt_overlap[pwm_sel]),
          .pwm_blank     (nlt_blank[pwm_sel]),
          .pwm_cap       (isn_cap[p*LVR_CAP_W+:LVR_CAP_W]),
          .pwm_hand      (pwm_rail_hand[pwm_sel]),
          .pwm_trim      (bal_trim[p*LVR_TRIM_W+:LVR_TRIM_W]),
          .pwm_ramping   (phm_ramping[p]),
          .pwm_ramp_scale(phm_ramp_scale[p*LVR_RAMP_W+:LVR_RAMP_W]),
          .pwm_permit    (pwm_ph_permit[p]),
          .pwm_active_run(phm_active[p] && prot_run[pwm_sel]),
          .pwm_hold      (prot_hold_low[pwm_sel]),
          .pwm_fault     (prot_phase_fault[p]),
          .pwm_oc_cut    (prot_oc_cut[p]),
          .pwm_de        (pwm_ph_de[p]),
          .pwm_level     (pwm_level[p]),
          .pwm_drive     (pwm_drive[p]),
          .pwm_stage_en  (stage_en[p]),
          .pwm_fine_code (fine_code[p*LVR_FINE_W+:LVR_FINE_W]),
          .pwm_istrobe   (istrobe[p]),
          .pwm_ton_valid (pwm_ph_ton_valid[p]),
          .pwm_ton_out   (pwm_ph_ton[p*LVR_TON_W+:LVR_TON_W]),
          .pwm_strobe_ton(pwm_strobe_ton[p*LVR_TON_W+:LVR_TON_W]),
          .pwm_strobe_de (pwm_strobe_de[p]),
          .pwm_ask       (pwm_ph_ask[p]),
          .pwm_skipped   (pwm_ph_skipped[p]),
          .pwm_capped    (pwm_ph_capped[p]),
          .pwm_start_s5  (pwm_ph_start_s5[p]),
          .pwm_lim_s5    (pwm_ph_lim_s5[p*REQ_W+:REQ_W])
      );
    end
  endgenerate

  // Diode emulation status and skipped periods
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwm_de <= {N{1'b0}};
      pwm_ph_skip <= {N{1'b0}};
    end else begin
      pwm_de <= pwm_ph_de;
      pwm_ph_skip <= pwm_ph_skipped;
    end
  end

  // Capped phases per rail, held for one sample period of 16 cycles so that
  // every sample boundary of lvr_comp sees a cap of the 16 cycles before it
  localparam integer HOLD_W = 5;
  localparam [HOLD_W-1:0] HOLD_CYCLES = 5'd16;
  localparam [HOLD_W-1:0] HOLD_ONE = 5'd1;

  reg [R*HOLD_W-1:0] pwm_cap_hold;

  generate
    for (r = 0; r < R; r = r + 1) begin : g_capped
      wire [N-1:0] pwm_member = (r == 0) ? ~pwm_ph_rail : pwm_ph_rail;
      wire pwm_any = (pwm_ph_capped & pwm_member) != {N{1'b0}};
      wire [HOLD_W-1:0] pwm_hold_now = pwm_cap_hold[r*HOLD_W+:HOLD_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pwm_cap_hold[r*HOLD_W+:HOLD_W] <= {HOLD_W{1'b0}};
          pwm_capped[r] <= 1'b0;
        end else begin
          pwm_capped[r] <= pwm_any || (pwm_hold_now > HOLD_ONE);
          if (pwm_any) begin
            pwm_cap_hold[r*HOLD_W+:HOLD_W] <= HOLD_CYCLES;
          end else if (pwm_hold_now != {HOLD_W{1'b0}}) begin
            pwm_cap_hold[r*HOLD_W+:HOLD_W] <= pwm_hold_now - 1'b1;
          end
        end
      end
    end
  endgenerate

endmodule

`default_nettype wire
