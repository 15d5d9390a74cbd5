// Proof harness of the pulse guard: a period source and free controls around
// one lvr_pwm_guard, with the invariants measured on the pins in 1/32 cycle.
// It reads the widths from the include, so it runs at any size. DUTY selects
// the duty-limit check alone, which is proved to a bounded depth.
module lvr_pwm_guard_fv #(
    parameter integer DUTY = 0
) (
    clk,
    rst_n,
    env_len,
    pwm_req_s5,
    pwm_lim_s5,
    pwm_min_on_s5,
    pwm_min_off_s5,
    pwm_overlap,
    pwm_blank,
    pwm_cap,
    pwm_hand,
    pwm_hand_on,
    pwm_permit,
    pwm_active_run,
    pwm_hold,
    pwm_fault,
    pwm_oc_cut,
    pwm_de
);

  `include "lvr_params.vh"

  localparam integer LEN_W = LVR_PER_W + 1;
  localparam integer REQ_W = LVR_TON_W - LVR_SD_W + 1;
  localparam integer G_W = LVR_GUARD_W;
  localparam integer CNT_W = 7;
  localparam integer CMP_W = LVR_CAP_W;

  input wire             clk;
  input wire             rst_n;
  input wire [      4:0] env_len;
  input wire [REQ_W-1:0] pwm_req_s5;
  input wire [REQ_W-1:0] pwm_lim_s5;
  input wire [  G_W-1:0] pwm_min_on_s5;
  input wire [  G_W-1:0] pwm_min_off_s5;
  input wire             pwm_overlap;
  input wire             pwm_blank;
  input wire [LVR_CAP_W-1:0] pwm_cap;
  input wire             pwm_hand;
  input wire [REQ_W-1:0] pwm_hand_on;
  input wire             pwm_permit;
  input wire             pwm_active_run;
  input wire             pwm_hold;
  input wire             pwm_fault;
  input wire             pwm_oc_cut;
  input wire             pwm_de;

  // Reset in the first cycle
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @* if (!started) assume (!rst_n);

  // Periods of 6 to 16 cycles, each started when the last one runs out
  reg  [LEN_W-1:0] left_count;
  wire             pwm_start_s5 = rst_n && (left_count <= 1);
  wire [LEN_W-1:0] pwm_left = pwm_start_s5 ? {{(LEN_W - 5) {1'b0}}, env_len} : left_count - 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) left_count <= {LEN_W{1'b0}};
    else left_count <= pwm_left;
  end

  // Limits held from reset, duty limit at most the period, a latched fault
  // removes the permission as lvr_pwm does
  reg [G_W-1:0] min_on_q;
  reg [G_W-1:0] min_off_q;
  always @(posedge clk) begin
    min_on_q  <= pwm_min_on_s5;
    min_off_q <= pwm_min_off_s5;
  end
  // Requests and limits change only where the channel changes them, at a
  // period start
  reg [REQ_W-1:0] req_q;
  reg [REQ_W-1:0] lim_q;
  always @(posedge clk) begin
    req_q <= pwm_req_s5;
    lim_q <= pwm_lim_s5;
  end
  always @* begin
    assume (env_len >= 5'd6 && env_len <= 5'd12);
    assume (pwm_min_on_s5 >= 64 && pwm_min_on_s5 <= 128);
    assume (pwm_min_off_s5 <= 96);
    if (started && !pwm_start_s5) assume (pwm_req_s5 == req_q && pwm_lim_s5 == lim_q);
    if (started) assume (pwm_min_on_s5 == min_on_q && pwm_min_off_s5 == min_off_q);
    if (pwm_start_s5) assume (pwm_lim_s5 <= {env_len, 5'd0});
    assume (!(pwm_overlap && pwm_blank));
    if (pwm_fault) assume (!pwm_permit);
  end

  wire       pwm_level;
  wire       pwm_drive;
  wire       pwm_stage_en;
  wire [4:0] pwm_fine_code;
  wire       pwm_istrobe;
  wire       pwm_ton_valid;
  wire [LVR_TON_W-1:0] pwm_ton;
  wire [LVR_TON_W-1:0] pwm_strobe_ton;
  wire       pwm_strobe_de;

  lvr_pwm_guard u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .pwm_start_s5  (pwm_start_s5),
      .pwm_req_s5    (pwm_req_s5),
      .pwm_lim_s5    (pwm_lim_s5),
      .pwm_left      (pwm_left),
      .pwm_min_on_s5 (pwm_min_on_s5),
      .pwm_min_off_s5(pwm_min_off_s5),
      .pwm_ready     (rst_n),
      .pwm_settled   (rst_n),
      .pwm_overlap   (pwm_overlap),
      .pwm_blank     (pwm_blank),
      .pwm_cap       (pwm_cap),
      .pwm_hand      (pwm_hand),
      .pwm_hand_on   (pwm_hand_on),
      .pwm_permit    (pwm_permit),
      .pwm_active_run(pwm_active_run),
      .pwm_hold      (pwm_hold),
      .pwm_fault     (pwm_fault),
      .pwm_oc_cut    (pwm_oc_cut),
      .pwm_de        (pwm_de),
      .pwm_level     (pwm_level),
      .pwm_drive     (pwm_drive),
      .pwm_stage_en  (pwm_stage_en),
      .pwm_fine_code (pwm_fine_code),
      .pwm_istrobe   (pwm_istrobe),
      .pwm_ton_valid (pwm_ton_valid),
      .pwm_ton       (pwm_ton),
      .pwm_strobe_ton(pwm_strobe_ton),
      .pwm_strobe_de (pwm_strobe_de)
  );

  // Pin timing. A rise is at a clock edge, a fall at its edge plus the fine
  // code shown in the cycle before it.
  reg        level_q;
  reg [ 4:0] code_q;
  reg        permit_q;
  reg        fault_q;
  reg        start_q;
  reg [CNT_W-1:0] high_cycles;
  reg [CNT_W-1:0] low_cycles;
  reg [ 4:0] fall_code;
  reg        fell_once;
  reg [LVR_CAP_W-1:0] cap_q1;
  reg [LVR_CAP_W-1:0] cap_q2;
  reg [LVR_CAP_W-1:0] cap_at_rise;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q     <= 1'b0;
      code_q      <= 5'd0;
      permit_q    <= 1'b0;
      fault_q     <= 1'b0;
      start_q     <= 1'b0;
      high_cycles <= {CNT_W{1'b0}};
      low_cycles  <= {CNT_W{1'b0}};
      fall_code   <= 5'd0;
      fell_once   <= 1'b0;
      cap_q1      <= {LVR_CAP_W{1'b0}};
      cap_q2      <= {LVR_CAP_W{1'b0}};
      cap_at_rise <= {LVR_CAP_W{1'b0}};
    end else begin
      // The rise decided in the cycle before used the cap of the cycle
      // before that
      cap_q1 <= pwm_cap;
      cap_q2 <= cap_q1;
      if (pwm_level && !level_q) cap_at_rise <= cap_q2;
      level_q  <= pwm_level;
      code_q   <= pwm_fine_code;
      permit_q <= pwm_permit;
      fault_q  <= pwm_fault;
      start_q  <= pwm_start_s5;
      // Both counts saturate, far above any period of the harness
      if (pwm_level) begin
        high_cycles <= !level_q ? {{(CNT_W - 1) {1'b0}}, 1'b1} :
                       (&high_cycles) ? high_cycles : high_cycles + 1'b1;
      end else begin
        low_cycles <= level_q ? {{(CNT_W - 1) {1'b0}}, 1'b1} :
                      (&low_cycles) ? low_cycles : low_cycles + 1'b1;
      end
      if (level_q && !pwm_level) begin
        fall_code <= code_q;
        fell_once <= 1'b1;
      end
    end
  end

  wire        rise_now = pwm_level && !level_q;
  wire        fall_now = level_q && !pwm_level;
  wire [CNT_W+4:0] on_time = {high_cycles, 5'd0} + {{CNT_W{1'b0}}, code_q};
  wire [CNT_W+4:0] off_time = {low_cycles, 5'd0} - {{CNT_W{1'b0}}, fall_code};

  // On-time used in each period at the guard. A pulse counts in the period
  // of its rise decision, so one still high in a period's first cycle (its
  // last) belongs to the period before.
  reg  [CNT_W+4:0] period_lim;
  reg  [CNT_W+4:0] period_used;
  reg  [CNT_W+4:0] prior_lim;
  reg  [CNT_W+4:0] prior_used;
  reg              pulse_prior;
  wire [CNT_W+4:0] used_with = (pulse_prior ? prior_used : period_used) + on_time;
  wire [CNT_W+4:0] lim_of = pulse_prior ? prior_lim : period_lim;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_lim  <= {(CNT_W + 5) {1'b0}};
      period_used <= {(CNT_W + 5) {1'b0}};
      prior_lim   <= {(CNT_W + 5) {1'b0}};
      prior_used  <= {(CNT_W + 5) {1'b0}};
      pulse_prior <= 1'b0;
    end else if (pwm_start_s5) begin
      prior_lim   <= period_lim;
      prior_used  <= (fall_now && !pulse_prior) ? used_with : period_used;
      period_lim  <= {{(CNT_W + 5 - REQ_W) {1'b0}}, pwm_lim_s5};
      period_used <= {(CNT_W + 5) {1'b0}};
      pulse_prior <= pwm_level;
    end else if (fall_now) begin
      if (pulse_prior) prior_used <= used_with;
      else period_used <= used_with;
      pulse_prior <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && started) begin
      if (DUTY != 0) begin
        // On-time within a period never above its duty limit
        if (fall_now) assert (used_with <= lim_of);
      end else begin
        // Minimum on-time and minimum off-time at the pins
        if (fall_now) assert (on_time >= {{(CNT_W + 5 - G_W) {1'b0}}, min_on_q});
        if (rise_now && fell_once) assert (off_time >= {{(CNT_W + 5 - G_W) {1'b0}}, min_off_q});

        // No pulse is longer than the cap at its rise
        if (fall_now) assert ({{CMP_W{1'b0}}, on_time} <= {{(CNT_W + 5) {1'b0}}, cap_at_rise});

        // A pulse high in a period's first cycle falls at the next edge
        if (start_q && level_q) assert (fall_now && code_q == 5'd0);

        // A pulse starts only with the permission, never on a faulted phase
        if (rise_now) assert (permit_q && !fault_q);
      end
    end
  end

endmodule
