`default_nettype none

// Request pipeline of one phase. The phase's period starts when its rail's
// counter meets the phase offset. There we latch the on-time, and one work
// register then takes it through the ramp scale, the dither and the minimum
// on-time while a shift-add forms the period's duty limit, so that the guard
// gets the request five cycles later. A period shorter than that latches no
// request, which keeps one request in flight at a time.
// A phase that has just become active or tracked first settles: for a few
// cycles its offsets follow the phase manager directly and it has no period
// start, so that its first pulse sits at the offset of its own active set.
// A tracked phase that is not active keeps its period starts and runs the
// pipeline without a request, so the guard always knows the period's length
// and duty limit.
// While the rail's command is below the minimum on-time the request asks the
// rail's skip decision instead, and becomes exactly the minimum or nothing.
module lvr_pwm_channel (
    clk,
    rst_n,
    pwm_count,
    pwm_wrap,
    pwm_period,
    pwm_last,
    pwm_next_last,
    pwm_taken_last,
    pwm_offset_in,
    pwm_active,
    pwm_track,
    pwm_level,
    pwm_permit,
    pwm_ton,
    pwm_trim,
    pwm_ramping,
    pwm_ramp_scale,
    pwm_min_on_s4,
    pwm_dmax_digit,
    pwm_below,
    pwm_pick,
    pwm_pulse_ok,
    pwm_ask,
    pwm_skipped,
    pwm_ready,
    pwm_settled,
    pwm_start_s5,
    pwm_req_s5,
    pwm_lim_s5,
    pwm_left
);

  // Shared include files define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "lvr_params.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LEN_W = LVR_PER_W + 1;
  localparam integer SUM_W = LVR_TON_W + 2;
  localparam integer POS_W = LVR_TON_W + 1;
  localparam integer SCALED_W = POS_W + LVR_RAMP_W;
  localparam integer REQ_W = LVR_TON_W - LVR_SD_W + 1;
  localparam integer PROD_W = LVR_DUTY_W + LEN_W;
  localparam integer MULT_W = LEN_W + 2;
  localparam integer LIM_SHIFT = LVR_DUTY_W - LVR_FINE_W;
  localparam [LVR_RAMP_W-1:0] SCALE_FULL = 5'd16;
  localparam [LVR_TON_W-1:0] TON_MAX = {LVR_TON_W{1'b1}};

  // Steps of the request after its period start
  localparam integer STEP_W = 3;
  localparam [STEP_W-1:0] STEP_IDLE = 3'd0;
  localparam [STEP_W-1:0] STEP_SCALE_HI = 3'd1;
  localparam [STEP_W-1:0] STEP_SCALE_LO = 3'd2;
  localparam [STEP_W-1:0] STEP_DITHER = 3'd3;
  localparam [STEP_W-1:0] STEP_RAISE = 3'd4;
  localparam [STEP_W-1:0] STEP_ISSUE = 3'd5;
  localparam [LEN_W-1:0] LEN_MIN = 12'd5;

  // The phase manager shows a joining phase's target five cycles after the
  // phase becomes active, so we follow its offset for six active cycles.
  localparam integer SETTLE_W = 3;
  localparam [SETTLE_W-1:0] SETTLE_CYCLES = 3'd6;

  input wire clk;
  input wire rst_n;
  input wire [LVR_PER_W-1:0] pwm_count;
  input wire pwm_wrap;
  input wire [LVR_PER_W-1:0] pwm_period;
  input wire [LVR_PER_W-1:0] pwm_last;
  input wire [LVR_PER_W-1:0] pwm_next_last;
  input wire [LVR_PER_W-1:0] pwm_taken_last;
  input wire [LVR_PER_W-1:0] pwm_offset_in;
  input wire pwm_active;
  input wire pwm_track;
  input wire pwm_level;
  input wire pwm_permit;
  input wire [LVR_TON_W-1:0] pwm_ton;
  input wire [LVR_TRIM_W-1:0] pwm_trim;
  input wire pwm_ramping;
  input wire [LVR_RAMP_W-1:0] pwm_ramp_scale;
  input wire [LVR_GUARD_W-1:0] pwm_min_on_s4;
  input wire [LVR_DUTY_W-1:0] pwm_dmax_digit;
  input wire pwm_below;
  input wire pwm_pick;
  input wire pwm_pulse_ok;
  output wire pwm_ask;
  output reg pwm_skipped;
  output wire pwm_ready;
  output wire pwm_settled;
  output wire pwm_start_s5;
  output wire [REQ_W-1:0] pwm_req_s5;
  output wire [REQ_W-1:0] pwm_lim_s5;
  output wire [LEN_W-1:0] pwm_left;

  // Settling after activation. The count only advances while the level is
  // low, so that a pulse cut at deactivation has ended before the phase
  // starts a period at its new offset.
  reg [SETTLE_W-1:0] pwm_settle;
  wire pwm_kept;

  assign pwm_kept = pwm_active || pwm_track;
  assign pwm_settled = pwm_kept && (pwm_settle == SETTLE_CYCLES);
  assign pwm_ready = pwm_active && pwm_settled;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwm_settle <= {SETTLE_W{1'b0}};
    end else if (!pwm_kept) begin
      pwm_settle <= {SETTLE_W{1'b0}};
    end else if ((pwm_settle != SETTLE_CYCLES) && !pwm_level) begin
      pwm_settle <= pwm_settle + 1'b1;
    end
  end

  // Offsets of this period and the next. They follow the phase manager while
  // the phase settles and move along at each wrap once it has settled. In a
  // wrap the next bound is the taken period, so one limit serves both cases.
  reg  [LVR_PER_W-1:0] pwm_offset_cur;
  reg  [LVR_PER_W-1:0] pwm_offset_next;
  wire [LVR_PER_W-1:0] pwm_cur_bound;
  wire [LVR_PER_W-1:0] pwm_next_bound;
  wire [LVR_PER_W-1:0] pwm_cur_track;
  wire [LVR_PER_W-1:0] pwm_next_track;

  assign pwm_cur_bound  = pwm_wrap ? pwm_next_last : pwm_last;
  assign pwm_next_bound = pwm_wrap ? pwm_taken_last : pwm_next_last;
  assign pwm_cur_track  = (pwm_offset_in > pwm_cur_bound) ? pwm_cur_bound : pwm_offset_in;
  assign pwm_next_track = (pwm_offset_in > pwm_next_bound) ? pwm_next_bound : pwm_offset_in;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwm_offset_cur  <= {LVR_PER_W{1'b0}};
      pwm_offset_next <= {LVR_PER_W{1'b0}};
    end else if (!pwm_settled) begin
      pwm_offset_cur  <= pwm_cur_track;
      pwm_offset_next <= pwm_next_track;
    end else if (pwm_wrap) begin
      pwm_offset_cur  <= pwm_offset_next;
      pwm_offset_next <= pwm_next_track;
    end
  end

  // Period start and its length
  reg pwm_short;
  wire pwm_match;
  wire pwm_latch;
  wire [LEN_W-1:0] pwm_len;

  assign pwm_match = pwm_settled && (pwm_count == pwm_offset_cur);
  assign pwm_len   = {1'b0, pwm_period} - {1'b0, pwm_offset_cur} + {1'b0, pwm_offset_next};
  assign pwm_latch = pwm_match && !(pwm_short && (pwm_count != {LVR_PER_W{1'b0}}));

  // A short period is flagged a cycle ahead from the same registers. They
  // only change in a wrap, and then the period start one cycle later has
  // offset 0 and a full length, or while the phase settles, when both
  // offsets come from one input and the length is at least one period.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwm_short <= 1'b0;
    end else begin
      pwm_short <= (pwm_len < LEN_MIN);
    end
  end

  // Step counter
  reg [STEP_W-1:0] pwm_step;
  wire pwm_busy;

  assign pwm_busy = (pwm_step != STEP_IDLE) && (pwm_step != STEP_ISSUE);
  assign pwm_start_s5 = (pwm_step == STEP_ISSUE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwm_step <= STEP_IDLE;
    end else if (pwm_latch) begin
      pwm_step <= STEP_SCALE_HI;
    end else if (pwm_busy) begin
      pwm_step <= pwm_step + 1'b1;
    end else begin
      pwm_step <= STEP_IDLE;
    end
  end

  // Length of the request's period, and the cycles left in the period at
  // the guard. The count runs on for the request before while this one is
  // in flight.
  reg [LEN_W-1:0] pwm_len_held;
  reg [LEN_W-1:0] pwm_left_count;

  assign pwm_left = pwm_start_s5 ? pwm_len_held : pwm_left_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwm_len_held <= {LEN_W{1'b0}};
    end else if (pwm_latch) begin
      pwm_len_held <= pwm_len;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwm_left_count <= {LEN_W{1'b0}};
    end else if (pwm_left != {LEN_W{1'b0}}) begin
      pwm_left_count <= pwm_left - 1'b1;
    end
  end

  // Latched permission and ramp scale
  reg pwm_req;
  reg [LVR_RAMP_W-1:0] pwm_scale;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwm_req   <= 1'b0;
      pwm_scale <= {LVR_RAMP_W{1'b0}};
    end else if (pwm_latch) begin
      pwm_req   <= pwm_permit;
      pwm_scale <= pwm_ramping ? pwm_ramp_scale : SCALE_FULL;
    end
  end

  // Skip decision. The rail answers one phase per cycle, and an answer in
  // the dither step is the last one the raise can use.
  reg  pwm_skip_req;
  reg  pwm_waiting;
  reg  pwm_granted;
  wire pwm_ask_new;

  assign pwm_ask_new = pwm_latch && pwm_permit && pwm_below;
  assign pwm_ask = pwm_ask_new || pwm_waiting;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwm_skip_req <= 1'b0;
      pwm_waiting  <= 1'b0;
      pwm_granted  <= 1'b0;
      pwm_skipped  <= 1'b0;
    end else begin
      if (pwm_latch) begin
        pwm_skip_req <= pwm_ask_new;
        pwm_waiting  <= pwm_ask_new && !pwm_pick;
        pwm_granted  <= pwm_pick && pwm_pulse_ok;
      end else begin
        if (pwm_pick || (pwm_step == STEP_DITHER)) pwm_waiting <= 1'b0;
        if (pwm_pick) pwm_granted <= pwm_pulse_ok;
      end
      pwm_skipped <= (pwm_pick && !pwm_pulse_ok) ||
                     (pwm_waiting && !pwm_pick && (pwm_step == STEP_DITHER));
    end
  end

  // Sum with the trim, floored at zero
  reg  [POS_W-1:0] pwm_pos;
  wire [SUM_W-1:0] pwm_sum;

  assign pwm_sum = {2'b00, pwm_ton} + {{(SUM_W - LVR_TRIM_W) {pwm_trim[LVR_TRIM_W-1]}}, pwm_trim};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwm_pos <= {POS_W{1'b0}};
    end else if (pwm_latch) begin
      pwm_pos <= pwm_sum[SUM_W-1] ? {POS_W{1'b0}} : pwm_sum[POS_W-1:0];
    end
  end

  // Ramp scale in two adds, with the scale in base-4 digits d2 (0 to 2),
  // d1 (-2 to 2) and d0 (-2 to 1): first 16 d2 T + 4 d1 T, then d0 T
  wire [1:0] pwm_d2 = {1'b0, pwm_scale[4]} + {1'b0, pwm_scale[3]};
  wire [SCALED_W-1:0] pwm_pos_one = {{(SCALED_W - POS_W) {1'b0}}, pwm_pos};
  wire [SCALED_W-1:0] pwm_pos_two = {pwm_pos_one[SCALED_W-2:0], 1'b0};
  reg [SCALED_W-1:0] pwm_add_a;
  reg [SCALED_W-1:0] pwm_add_mag;
  reg pwm_add_neg;
  reg [SCALED_W-1:0] pwm_work;
  wire [SCALED_W-1:0] pwm_add_sum;

  // The extra low bit only carries
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SCALED_W:0] pwm_add_wide;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    pwm_add_a   = pwm_work;
    pwm_add_mag = {SCALED_W{1'b0}};
    pwm_add_neg = 1'b0;
    if (pwm_step == STEP_SCALE_HI) begin
      case (pwm_d2)
        2'd1: pwm_add_a = {pwm_pos_one[SCALED_W-5:0], 4'b0000};
        2'd2: pwm_add_a = {pwm_pos_two[SCALED_W-5:0], 4'b0000};
        default: pwm_add_a = {SCALED_W{1'b0}};
      endcase
      case (pwm_scale[3:1])
        3'b001, 3'b010: pwm_add_mag = {pwm_pos_one[SCALED_W-3:0], 2'b00};
        3'b011: pwm_add_mag = {pwm_pos_two[SCALED_W-3:0], 2'b00};
        3'b100: begin
          pwm_add_mag = {pwm_pos_two[SCALED_W-3:0], 2'b00};
          pwm_add_neg = 1'b1;
        end
        3'b101, 3'b110: begin
          pwm_add_mag = {pwm_pos_one[SCALED_W-3:0], 2'b00};
          pwm_add_neg = 1'b1;
        end
        default: pwm_add_mag = {SCALED_W{1'b0}};
      endcase
    end else begin
      case (pwm_scale[1:0])
        2'b01:   pwm_add_mag = pwm_pos_one;
        2'b10: begin
          pwm_add_mag = pwm_pos_two;
          pwm_add_neg = 1'b1;
        end
        2'b11: begin
          pwm_add_mag = pwm_pos_one;
          pwm_add_neg = 1'b1;
        end
        default: pwm_add_mag = {SCALED_W{1'b0}};
      endcase
    end
  end

  // One adder, with the carry of a negative operand on an extra low bit
  assign pwm_add_wide = {pwm_add_a, 1'b1} + {pwm_add_mag ^ {SCALED_W{pwm_add_neg}}, pwm_add_neg};
  assign pwm_add_sum  = pwm_add_wide[SCALED_W:1];

  // Limit, then first-order sigma-delta on the four sub-LSB bits. It
  // advances with every latched request, also one that the guard later
  // drops.
  reg  [ LVR_SD_W-1:0] pwm_sd_acc;
  wire [LVR_TON_W-1:0] pwm_clamped;
  wire [   LVR_SD_W:0] pwm_sd_sum;
  wire [    REQ_W-1:0] pwm_dithered;
  wire [    REQ_W-1:0] pwm_q;
  wire [    REQ_W-1:0] pwm_min_on_ext;
  wire [    REQ_W-1:0] pwm_raised;

  assign pwm_clamped = (pwm_work[SCALED_W-1:LVR_TON_W+LVR_SD_W] != 2'b00) ? TON_MAX :
                       pwm_work[LVR_TON_W+LVR_SD_W-1:LVR_SD_W];
  assign pwm_sd_sum = {1'b0, pwm_clamped[LVR_SD_W-1:0]} + {1'b0, pwm_sd_acc};
  assign pwm_dithered = {1'b0, pwm_clamped[LVR_TON_W-1:LVR_SD_W]} + pwm_sd_sum[LVR_SD_W];

  assign pwm_q = pwm_work[REQ_W-1:0];
  assign pwm_min_on_ext = {{(REQ_W - LVR_GUARD_W) {1'b0}}, pwm_min_on_s4};
  assign pwm_raised = pwm_skip_req ? (pwm_granted ? pwm_min_on_ext : {REQ_W{1'b0}}) :
                      (!pwm_req || (pwm_q == {REQ_W{1'b0}})) ? {REQ_W{1'b0}} :
                      (pwm_q < pwm_min_on_ext) ? pwm_min_on_ext : pwm_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwm_work <= {SCALED_W{1'b0}};
    end else begin
      case (pwm_step)
        STEP_SCALE_HI, STEP_SCALE_LO: pwm_work <= pwm_add_sum;
        STEP_DITHER: pwm_work <= {{(SCALED_W - REQ_W) {1'b0}}, pwm_dithered};
        STEP_RAISE: pwm_work <= {{(SCALED_W - REQ_W) {1'b0}}, pwm_raised};
        default: pwm_work <= pwm_work;
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwm_sd_acc <= {LVR_SD_W{1'b0}};
    end else if ((pwm_step == STEP_DITHER) && pwm_req) begin
      pwm_sd_acc <= pwm_sd_sum[LVR_SD_W-1:0];
    end
  end

  assign pwm_req_s5 = pwm_work[REQ_W-1:0];

  // Duty limit floor(PWM_MAX_DUTY x L / 32) by shift-add with the base-4
  // digits of the maximum duty, most significant first, the top two in the
  // first cycle after the period start
  reg  [PROD_W-1:0] pwm_prod;
  wire [MULT_W-1:0] pwm_len_one;
  wire [MULT_W-1:0] pwm_len_three;
  // The top bits leave with each shift
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PROD_W-1:0] pwm_prod_a;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [MULT_W-1:0] pwm_mult_hi;
  reg  [MULT_W-1:0] pwm_mult;
  reg  [       1:0] pwm_digit;

  assign pwm_len_one   = {2'b00, pwm_len_held};
  assign pwm_len_three = {1'b0, pwm_len_held, 1'b0} + {2'b00, pwm_len_held};

  always @(*) begin
    case (pwm_dmax_digit[9:8])
      2'd0: pwm_mult_hi = {MULT_W{1'b0}};
      2'd1: pwm_mult_hi = pwm_len_one;
      2'd2: pwm_mult_hi = {pwm_len_one[MULT_W-2:0], 1'b0};
      default: pwm_mult_hi = pwm_len_three;
    endcase
    case (pwm_step)
      STEP_SCALE_HI: pwm_digit = pwm_dmax_digit[7:6];
      STEP_SCALE_LO: pwm_digit = pwm_dmax_digit[5:4];
      STEP_DITHER:   pwm_digit = pwm_dmax_digit[3:2];
      default:       pwm_digit = pwm_dmax_digit[1:0];
    endcase
    case (pwm_digit)
      2'd0: pwm_mult = {MULT_W{1'b0}};
      2'd1: pwm_mult = pwm_len_one;
      2'd2: pwm_mult = {pwm_len_one[MULT_W-2:0], 1'b0};
      default: pwm_mult = pwm_len_three;
    endcase
  end

  assign pwm_prod_a = (pwm_step == STEP_SCALE_HI) ?
                      {{(PROD_W - MULT_W) {1'b0}}, pwm_mult_hi} : pwm_prod;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwm_prod <= {PROD_W{1'b0}};
    end else if (pwm_busy) begin
      pwm_prod <= {pwm_prod_a[PROD_W-3:0], 2'b00} + {{(PROD_W - MULT_W) {1'b0}}, pwm_mult};
    end
  end

  assign pwm_lim_s5 = pwm_prod[PROD_W-1:LIM_SHIFT];

endmodule

`default_nettype wire
