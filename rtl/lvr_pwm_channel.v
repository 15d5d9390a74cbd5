`default_nettype none

// Request pipeline of one phase. The phase's period starts when its rail's
// counter meets the phase offset. There we latch the on-time, scale it for
// ramp-in, dither the fraction and limit it, so that the guard gets one
// request per period five cycles later together with the period's length.
// A phase that has just become active first settles: for a few cycles its
// offsets follow the phase manager directly and it has no period start, so
// that its first pulse sits at the offset of its own active set.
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
    pwm_level,
    pwm_permit,
    pwm_ton,
    pwm_trim,
    pwm_ramping,
    pwm_ramp_scale,
    pwm_min_on,
    pwm_min_off,
    pwm_max_duty,
    pwm_ready,
    pwm_start_s5,
    pwm_req_s5,
    pwm_len_s5,
    pwm_min_on_s5,
    pwm_min_off_s5,
    pwm_lim_s5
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
  localparam integer LIM_PROD_W = LVR_DUTY_W + LEN_W;
  localparam integer LIM_SHIFT = LVR_DUTY_W - LVR_FINE_W;
  localparam [LVR_RAMP_W-1:0] SCALE_FULL = 5'd16;
  localparam [LVR_TON_W-1:0] TON_MAX = {LVR_TON_W{1'b1}};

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
  input wire pwm_level;
  input wire pwm_permit;
  input wire [LVR_TON_W-1:0] pwm_ton;
  input wire [LVR_TRIM_W-1:0] pwm_trim;
  input wire pwm_ramping;
  input wire [LVR_RAMP_W-1:0] pwm_ramp_scale;
  input wire [LVR_GUARD_W-1:0] pwm_min_on;
  input wire [LVR_GUARD_W-1:0] pwm_min_off;
  input wire [LVR_DUTY_W-1:0] pwm_max_duty;
  output wire pwm_ready;
  output reg pwm_start_s5;
  output reg [REQ_W-1:0] pwm_req_s5;
  output reg [LEN_W-1:0] pwm_len_s5;
  output reg [LVR_GUARD_W-1:0] pwm_min_on_s5;
  output reg [LVR_GUARD_W-1:0] pwm_min_off_s5;
  output reg [REQ_W-1:0] pwm_lim_s5;

  // Settling after activation. The count only advances while the level is
  // low, so that a pulse cut at deactivation has ended before the phase
  // starts a period at its new offset.
  reg [SETTLE_W-1:0] pwm_settle;

  assign pwm_ready = pwm_active && (pwm_settle == SETTLE_CYCLES);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwm_settle <= {SETTLE_W{1'b0}};
    end else if (!pwm_active) begin
      pwm_settle <= {SETTLE_W{1'b0}};
    end else if ((pwm_settle != SETTLE_CYCLES) && !pwm_level) begin
      pwm_settle <= pwm_settle + 1'b1;
    end
  end

  // Offsets of this period and the next. They follow the phase manager while
  // the phase settles and move along at each wrap once it is ready.
  reg  [LVR_PER_W-1:0] pwm_offset_cur;
  reg  [LVR_PER_W-1:0] pwm_offset_next;
  wire [LVR_PER_W-1:0] pwm_offset_lim;
  wire [LVR_PER_W-1:0] pwm_cur_bound;
  wire [LVR_PER_W-1:0] pwm_next_bound;
  wire [LVR_PER_W-1:0] pwm_cur_track;
  wire [LVR_PER_W-1:0] pwm_next_track;

  assign pwm_offset_lim = (pwm_offset_in > pwm_taken_last) ? pwm_taken_last : pwm_offset_in;
  assign pwm_cur_bound  = pwm_wrap ? pwm_next_last : pwm_last;
  assign pwm_next_bound = pwm_wrap ? pwm_taken_last : pwm_next_last;
  assign pwm_cur_track  = (pwm_offset_in > pwm_cur_bound) ? pwm_cur_bound : pwm_offset_in;
  assign pwm_next_track = (pwm_offset_in > pwm_next_bound) ? pwm_next_bound : pwm_offset_in;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwm_offset_cur  <= {LVR_PER_W{1'b0}};
      pwm_offset_next <= {LVR_PER_W{1'b0}};
    end else if (!pwm_ready) begin
      pwm_offset_cur  <= pwm_cur_track;
      pwm_offset_next <= pwm_next_track;
    end else if (pwm_wrap) begin
      pwm_offset_cur  <= pwm_offset_next;
      pwm_offset_next <= pwm_offset_lim;
    end
  end

  // Period start and latch
  wire pwm_match;
  wire signed [SUM_W-1:0] pwm_sum;

  assign pwm_match = pwm_ready && (pwm_count == pwm_offset_cur);
  assign pwm_sum = $signed(
      {2'b00, pwm_ton}
  ) + {{(SUM_W - LVR_TRIM_W) {pwm_trim[LVR_TRIM_W-1]}}, pwm_trim};

  reg pwm_start_s1;
  reg pwm_req_s1;
  reg signed [SUM_W-1:0] pwm_sum_s1;
  reg [LVR_RAMP_W-1:0] pwm_scale_s1;
  reg [LEN_W-1:0] pwm_len_s1;
  reg [LVR_GUARD_W-1:0] pwm_min_on_s1;
  reg [LVR_GUARD_W-1:0] pwm_min_off_s1;
  reg [LVR_DUTY_W-1:0] pwm_max_duty_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwm_start_s1 <= 1'b0;
      pwm_req_s1 <= 1'b0;
      pwm_sum_s1 <= {SUM_W{1'b0}};
      pwm_scale_s1 <= {LVR_RAMP_W{1'b0}};
      pwm_len_s1 <= {LEN_W{1'b0}};
      pwm_min_on_s1 <= {LVR_GUARD_W{1'b0}};
      pwm_min_off_s1 <= {LVR_GUARD_W{1'b0}};
      pwm_max_duty_s1 <= {LVR_DUTY_W{1'b0}};
    end else begin
      pwm_start_s1 <= pwm_match;
      pwm_req_s1   <= pwm_match & pwm_permit;
      if (pwm_match) begin
        pwm_sum_s1 <= pwm_sum;
        pwm_scale_s1 <= pwm_ramping ? pwm_ramp_scale : SCALE_FULL;
        pwm_len_s1 <= {1'b0, pwm_period} - {1'b0, pwm_offset_cur} + {1'b0, pwm_offset_next};
        pwm_min_on_s1 <= pwm_min_on;
        pwm_min_off_s1 <= pwm_min_off;
        pwm_max_duty_s1 <= pwm_max_duty;
      end
    end
  end

  // Ramp scale and duty limit products
  wire [POS_W-1:0] pwm_pos_s1;

  assign pwm_pos_s1 = pwm_sum_s1[SUM_W-1] ? {POS_W{1'b0}} : pwm_sum_s1[POS_W-1:0];

  reg pwm_start_s2;
  reg pwm_req_s2;
  // The low product bits are floored away
  /* verilator lint_off UNUSEDSIGNAL */
  reg [SCALED_W-1:0] pwm_scaled_s2;
  reg [LIM_PROD_W-1:0] pwm_lim_prod_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [LEN_W-1:0] pwm_len_s2;
  reg [LVR_GUARD_W-1:0] pwm_min_on_s2;
  reg [LVR_GUARD_W-1:0] pwm_min_off_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwm_start_s2 <= 1'b0;
      pwm_req_s2 <= 1'b0;
      pwm_scaled_s2 <= {SCALED_W{1'b0}};
      pwm_lim_prod_s2 <= {LIM_PROD_W{1'b0}};
      pwm_len_s2 <= {LEN_W{1'b0}};
      pwm_min_on_s2 <= {LVR_GUARD_W{1'b0}};
      pwm_min_off_s2 <= {LVR_GUARD_W{1'b0}};
    end else begin
      pwm_start_s2 <= pwm_start_s1;
      pwm_req_s2   <= pwm_req_s1;
      if (pwm_start_s1) begin
        pwm_scaled_s2 <= pwm_pos_s1 * pwm_scale_s1;
        pwm_lim_prod_s2 <= pwm_max_duty_s1 * pwm_len_s1;
        pwm_len_s2 <= pwm_len_s1;
        pwm_min_on_s2 <= pwm_min_on_s1;
        pwm_min_off_s2 <= pwm_min_off_s1;
      end
    end
  end

  // Shift and clamp
  wire [SCALED_W-LVR_SD_W-1:0] pwm_shifted_s2;

  assign pwm_shifted_s2 = pwm_scaled_s2[SCALED_W-1:LVR_SD_W];

  reg pwm_start_s3;
  reg pwm_req_s3;
  reg [LVR_TON_W-1:0] pwm_ton_s3;
  reg [REQ_W-1:0] pwm_lim_s3;
  reg [LEN_W-1:0] pwm_len_s3;
  reg [LVR_GUARD_W-1:0] pwm_min_on_s3;
  reg [LVR_GUARD_W-1:0] pwm_min_off_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwm_start_s3 <= 1'b0;
      pwm_req_s3 <= 1'b0;
      pwm_ton_s3 <= {LVR_TON_W{1'b0}};
      pwm_lim_s3 <= {REQ_W{1'b0}};
      pwm_len_s3 <= {LEN_W{1'b0}};
      pwm_min_on_s3 <= {LVR_GUARD_W{1'b0}};
      pwm_min_off_s3 <= {LVR_GUARD_W{1'b0}};
    end else begin
      pwm_start_s3 <= pwm_start_s2;
      pwm_req_s3   <= pwm_req_s2;
      if (pwm_start_s2) begin
        pwm_ton_s3 <= (pwm_shifted_s2 > {2'b00, TON_MAX}) ? TON_MAX : pwm_shifted_s2[LVR_TON_W-1:0];
        pwm_lim_s3 <= pwm_lim_prod_s2[LIM_PROD_W-1:LIM_SHIFT];
        pwm_len_s3 <= pwm_len_s2;
        pwm_min_on_s3 <= pwm_min_on_s2;
        pwm_min_off_s3 <= pwm_min_off_s2;
      end
    end
  end

  // First-order sigma-delta on the four sub-LSB bits. It advances with
  // every latched request, also one that the guard later drops.
  reg  [LVR_SD_W-1:0] pwm_sd_acc;
  wire [  LVR_SD_W:0] pwm_sd_sum;

  assign pwm_sd_sum = {1'b0, pwm_ton_s3[LVR_SD_W-1:0]} + {1'b0, pwm_sd_acc};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwm_sd_acc <= {LVR_SD_W{1'b0}};
    end else if (pwm_req_s3) begin
      pwm_sd_acc <= pwm_sd_sum[LVR_SD_W-1:0];
    end
  end

  reg pwm_start_s4;
  reg pwm_req_s4;
  reg [REQ_W-1:0] pwm_on_s4;
  reg [REQ_W-1:0] pwm_lim_s4;
  reg [LEN_W-1:0] pwm_len_s4;
  reg [LVR_GUARD_W-1:0] pwm_min_on_s4;
  reg [LVR_GUARD_W-1:0] pwm_min_off_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwm_start_s4 <= 1'b0;
      pwm_req_s4 <= 1'b0;
      pwm_on_s4 <= {REQ_W{1'b0}};
      pwm_lim_s4 <= {REQ_W{1'b0}};
      pwm_len_s4 <= {LEN_W{1'b0}};
      pwm_min_on_s4 <= {LVR_GUARD_W{1'b0}};
      pwm_min_off_s4 <= {LVR_GUARD_W{1'b0}};
    end else begin
      pwm_start_s4 <= pwm_start_s3;
      pwm_req_s4   <= pwm_req_s3;
      if (pwm_start_s3) begin
        pwm_on_s4 <= {1'b0, pwm_ton_s3[LVR_TON_W-1:LVR_SD_W]} + pwm_sd_sum[LVR_SD_W];
        pwm_lim_s4 <= pwm_lim_s3;
        pwm_len_s4 <= pwm_len_s3;
        pwm_min_on_s4 <= pwm_min_on_s3;
        pwm_min_off_s4 <= pwm_min_off_s3;
      end
    end
  end

  // Raise to the minimum on-time, cut at the period's duty limit
  wire [REQ_W-1:0] pwm_min_on_ext;
  wire [REQ_W-1:0] pwm_raised_s4;
  wire [REQ_W-1:0] pwm_planned_s4;

  assign pwm_min_on_ext = {{(REQ_W - LVR_GUARD_W) {1'b0}}, pwm_min_on_s4};
  assign pwm_raised_s4  = (pwm_on_s4 < pwm_min_on_ext) ? pwm_min_on_ext : pwm_on_s4;
  assign pwm_planned_s4 = (pwm_raised_s4 > pwm_lim_s4) ? pwm_lim_s4 : pwm_raised_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwm_start_s5 <= 1'b0;
      pwm_req_s5 <= {REQ_W{1'b0}};
      pwm_len_s5 <= {LEN_W{1'b0}};
      pwm_min_on_s5 <= {LVR_GUARD_W{1'b0}};
      pwm_min_off_s5 <= {LVR_GUARD_W{1'b0}};
      pwm_lim_s5 <= {REQ_W{1'b0}};
    end else begin
      pwm_start_s5 <= pwm_start_s4;
      if (pwm_start_s4) begin
        pwm_req_s5 <= (pwm_req_s4 && (pwm_on_s4 != {REQ_W{1'b0}})) ? pwm_planned_s4 : {REQ_W{1'b0}};
        pwm_len_s5 <= pwm_len_s4;
        pwm_min_on_s5 <= pwm_min_on_s4;
        pwm_min_off_s5 <= pwm_min_off_s4;
        pwm_lim_s5 <= pwm_lim_s4;
      end
    end
  end

endmodule

`default_nettype wire
