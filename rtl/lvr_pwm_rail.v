`default_nettype none

// Per-rail PWM timing: the latest on-time record, the committed limits taken
// with a flagged record, the period counter and the stale-command timer.
// A new period passes through a two-deep queue (taken, next, in use) so that
// every phase knows the length of its own period when that period begins.
// The commands go through the same queue by generation, because lvr_ff
// scales them for the new period from the flagged record on.
// The limits are also kept as they were one to five cycles ago, so that each
// phase's request pipeline can use the values of its own period start
// without carrying them.
module lvr_pwm_rail (
    clk,
    rst_n,
    pwm_rec_valid,
    pwm_rec_ton,
    pwm_rec_commit,
    pwm_rec_run,
    pwm_cfg,
    pwm_count,
    pwm_wrap,
    pwm_period_start,
    pwm_period,
    pwm_last,
    pwm_next_last,
    pwm_taken_last,
    pwm_ton,
    pwm_run,
    pwm_min_on_s0,
    pwm_min_on_s4,
    pwm_min_on_s5,
    pwm_min_off_s5,
    pwm_dmax_digit,
    pwm_de_en,
    pwm_stale
);

  // Shared include files define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "lvr_params.vh"
  `include "lvr_cfg.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire pwm_rec_valid;
  input wire [LVR_TON_W-1:0] pwm_rec_ton;
  input wire pwm_rec_commit;
  input wire pwm_rec_run;
  input wire [LVR_CPWM_W-1:0] pwm_cfg;
  output reg [LVR_PER_W-1:0] pwm_count;
  output reg pwm_wrap;
  output reg pwm_period_start;
  output reg [LVR_PER_W-1:0] pwm_period;
  output reg [LVR_PER_W-1:0] pwm_last;
  output reg [LVR_PER_W-1:0] pwm_next_last;
  output reg [LVR_PER_W-1:0] pwm_taken_last;
  output reg [LVR_TON_W-1:0] pwm_ton;
  output reg pwm_run;
  output wire [LVR_GUARD_W-1:0] pwm_min_on_s0;
  output wire [LVR_GUARD_W-1:0] pwm_min_on_s4;
  output wire [LVR_GUARD_W-1:0] pwm_min_on_s5;
  output wire [LVR_GUARD_W-1:0] pwm_min_off_s5;
  output wire [LVR_DUTY_W-1:0] pwm_dmax_digit;
  output reg pwm_de_en;
  output reg pwm_stale;

  // Register reset values, used until the first flagged record
  localparam [LVR_PER_W-1:0] PERIOD_RESET = 11'd400;
  localparam [LVR_GUARD_W-1:0] MIN_OFF_RESET = 12'd128;
  localparam [LVR_DUTY_W-1:0] MAX_DUTY_RESET = 10'd922;
  localparam [LVR_STALE_W-1:0] STALE_RESET = 4'd4;
  localparam integer STALE_CNT_W = LVR_PER_W + 4;
  localparam [STALE_CNT_W-1:0] STALE_CNT_MAX = {STALE_CNT_W{1'b1}};

  // Committed fields
  wire [  LVR_PER_W-1:0] pwm_cfg_period = pwm_cfg[LVR_CPWM_PERIOD+:LVR_PER_W];
  wire [LVR_GUARD_W-1:0] pwm_cfg_min_on = pwm_cfg[LVR_CPWM_MIN_ON+:LVR_GUARD_W];
  wire [LVR_GUARD_W-1:0] pwm_cfg_min_off = pwm_cfg[LVR_CPWM_MIN_OFF+:LVR_GUARD_W];
  wire [ LVR_DUTY_W-1:0] pwm_cfg_max_duty = pwm_cfg[LVR_CPWM_DMAX+:LVR_DUTY_W];
  wire [LVR_STALE_W-1:0] pwm_cfg_stale = pwm_cfg[LVR_CPWM_STALE+:LVR_STALE_W];
  wire                   pwm_cfg_de_en = pwm_cfg[LVR_CPWM_DE_EN];

  wire [  LVR_PER_W-1:0] pwm_cfg_period_lim;
  wire [LVR_GUARD_W-1:0] pwm_cfg_min_on_lim;
  wire                   pwm_take;

  assign pwm_cfg_period_lim = (pwm_cfg_period < LVR_PER_MIN) ? LVR_PER_MIN :
                          (pwm_cfg_period > LVR_PER_MAX) ? LVR_PER_MAX : pwm_cfg_period;
  assign pwm_cfg_min_on_lim = (pwm_cfg_min_on < LVR_MIN_ON_FLOOR) ? LVR_MIN_ON_FLOOR : pwm_cfg_min_on;
  assign pwm_take = pwm_rec_valid & pwm_rec_commit;

  // Latest record and limits taken with it
  reg [  LVR_PER_W-1:0] pwm_period_taken;
  reg [LVR_STALE_W-1:0] pwm_stale_limit;
  reg [LVR_GUARD_W-1:0] pwm_min_on;
  reg [LVR_GUARD_W-1:0] pwm_min_off;
  reg [ LVR_DUTY_W-1:0] pwm_max_duty;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwm_run <= 1'b0;
    end else if (pwm_rec_valid) begin
      pwm_run <= pwm_rec_run;
    end
  end

  // Command generations. A flagged record with a different period opens a
  // generation. A period start latches the newest command of the generation
  // of the period in use, so until the new period is in use it keeps the
  // newest command scaled for the old one. A wrap moves the queue first and
  // a record in the same cycle then joins the moved queue. The two flags mark
  // a next or taken period whose generation differs from the one ahead of it.
  reg  [LVR_TON_W-1:0] pwm_ton_next;
  reg  [LVR_TON_W-1:0] pwm_ton_taken;
  reg                  pwm_gen_next;
  reg                  pwm_gen_taken;

  wire                 pwm_gen_open;
  wire [LVR_TON_W-1:0] pwm_ton_moved;
  wire [LVR_TON_W-1:0] pwm_ton_next_moved;
  wire                 pwm_gen_next_moved;
  wire                 pwm_gen_taken_moved;

  assign pwm_gen_open = pwm_take && (pwm_cfg_period_lim != pwm_period_taken);
  assign pwm_ton_moved = pwm_wrap ? pwm_ton_next : pwm_ton;
  assign pwm_ton_next_moved = pwm_wrap ? pwm_ton_taken : pwm_ton_next;
  assign pwm_gen_next_moved = pwm_wrap ? pwm_gen_taken : pwm_gen_next;
  assign pwm_gen_taken_moved = pwm_wrap ? 1'b0 : pwm_gen_taken;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwm_ton <= {LVR_TON_W{1'b0}};
      pwm_ton_next <= {LVR_TON_W{1'b0}};
      pwm_ton_taken <= {LVR_TON_W{1'b0}};
      pwm_gen_next <= 1'b0;
      pwm_gen_taken <= 1'b0;
    end else begin
      pwm_ton <= pwm_ton_moved;
      pwm_ton_next <= pwm_ton_next_moved;
      pwm_ton_taken <= pwm_rec_valid ? pwm_rec_ton : pwm_ton_taken;
      pwm_gen_next <= pwm_gen_next_moved;
      pwm_gen_taken <= pwm_gen_taken_moved || pwm_gen_open;
      if (pwm_rec_valid && !pwm_gen_open) begin
        if (!pwm_gen_taken_moved) pwm_ton_next <= pwm_rec_ton;
        if (!pwm_gen_taken_moved && !pwm_gen_next_moved) pwm_ton <= pwm_rec_ton;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwm_period_taken <= PERIOD_RESET;
      pwm_taken_last <= PERIOD_RESET - 1'b1;
      pwm_min_on <= LVR_MIN_ON_RESET;
      pwm_min_off <= MIN_OFF_RESET;
      pwm_max_duty <= MAX_DUTY_RESET;
      pwm_stale_limit <= STALE_RESET;
      pwm_de_en <= 1'b0;
    end else if (pwm_take) begin
      pwm_period_taken <= pwm_cfg_period_lim;
      pwm_taken_last <= pwm_cfg_period_lim - 1'b1;
      pwm_min_on <= pwm_cfg_min_on_lim;
      pwm_min_off <= pwm_cfg_min_off;
      pwm_max_duty <= pwm_cfg_max_duty;
      pwm_stale_limit <= pwm_cfg_stale;
      pwm_de_en <= pwm_cfg_de_en;
    end
  end

  // Limits of one to five cycles ago, newest in the low slice
  localparam integer HIST = 5;

  reg [HIST*LVR_GUARD_W-1:0] pwm_min_on_hist;
  reg [HIST*LVR_GUARD_W-1:0] pwm_min_off_hist;
  reg [9:0] pwm_max_duty_d1;
  reg [5:0] pwm_max_duty_d2;
  reg [3:0] pwm_max_duty_d3;
  reg [1:0] pwm_max_duty_d4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwm_min_on_hist  <= {HIST{LVR_MIN_ON_RESET}};
      pwm_min_off_hist <= {HIST{MIN_OFF_RESET}};
      pwm_max_duty_d1  <= MAX_DUTY_RESET;
      pwm_max_duty_d2  <= MAX_DUTY_RESET[5:0];
      pwm_max_duty_d3  <= MAX_DUTY_RESET[3:0];
      pwm_max_duty_d4  <= MAX_DUTY_RESET[1:0];
    end else begin
      pwm_min_on_hist  <= {pwm_min_on_hist[(HIST-1)*LVR_GUARD_W-1:0], pwm_min_on};
      pwm_min_off_hist <= {pwm_min_off_hist[(HIST-1)*LVR_GUARD_W-1:0], pwm_min_off};
      pwm_max_duty_d1  <= pwm_max_duty;
      pwm_max_duty_d2  <= pwm_max_duty_d1[5:0];
      pwm_max_duty_d3  <= pwm_max_duty_d2[3:0];
      pwm_max_duty_d4  <= pwm_max_duty_d3[1:0];
    end
  end

  assign pwm_min_on_s0 = pwm_min_on;
  assign pwm_min_on_s4 = pwm_min_on_hist[3*LVR_GUARD_W+:LVR_GUARD_W];
  assign pwm_min_on_s5 = pwm_min_on_hist[4*LVR_GUARD_W+:LVR_GUARD_W];
  assign pwm_min_off_s5 = pwm_min_off_hist[4*LVR_GUARD_W+:LVR_GUARD_W];

  // Maximum duty in base-4 digits, most significant first, the top two in
  // the first cycle after a period start and one per cycle after that, each
  // from the value of that start. Each older copy keeps only the bits still
  // to be read.
  assign pwm_dmax_digit = {
    pwm_max_duty_d1[9:6], pwm_max_duty_d2[5:4], pwm_max_duty_d3[3:2], pwm_max_duty_d4
  };

  // Period counter
  reg  [LVR_PER_W-1:0] pwm_period_next;
  wire [LVR_PER_W-1:0] pwm_count_next;

  assign pwm_count_next = pwm_wrap ? {LVR_PER_W{1'b0}} : pwm_count + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwm_count <= {LVR_PER_W{1'b0}};
      pwm_wrap <= 1'b0;
      pwm_period_start <= 1'b1;
      pwm_period <= PERIOD_RESET;
      pwm_period_next <= PERIOD_RESET;
      pwm_last <= PERIOD_RESET - 1'b1;
      pwm_next_last <= PERIOD_RESET - 1'b1;
    end else begin
      pwm_count <= pwm_count_next;
      pwm_period_start <= pwm_wrap;
      if (pwm_wrap) begin
        pwm_period <= pwm_period_next;
        pwm_last <= pwm_next_last;
        pwm_period_next <= pwm_period_taken;
        pwm_next_last <= pwm_taken_last;
        pwm_wrap <= 1'b0;
      end else begin
        pwm_wrap <= (pwm_count_next == pwm_last);
      end
    end
  end

  // Stale command timer, saturated from reset so that nothing switches
  // before the first record
  reg  [STALE_CNT_W-1:0] pwm_stale_count;
  wire [STALE_CNT_W-1:0] pwm_stale_bound;
  wire [STALE_CNT_W-1:0] pwm_stale_count_next;

  assign pwm_stale_bound = (pwm_stale_limit == {LVR_STALE_W{1'b0}}) ?
                            {pwm_period, 4'b0000} :
                            {{(STALE_CNT_W - LVR_STALE_W - 4) {1'b0}}, pwm_stale_limit, 4'b0000};
  assign pwm_stale_count_next = pwm_rec_valid ? {STALE_CNT_W{1'b0}} :
                                 (pwm_stale_count == STALE_CNT_MAX) ? STALE_CNT_MAX :
                                 pwm_stale_count + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwm_stale_count <= STALE_CNT_MAX;
      pwm_stale <= 1'b1;
    end else begin
      pwm_stale_count <= pwm_stale_count_next;
      pwm_stale <= (pwm_stale_count_next >= pwm_stale_bound);
    end
  end

endmodule

`default_nettype wire
