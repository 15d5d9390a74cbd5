`default_nettype none

// Phase manager. It keeps each phase's active and ramp-in state from
// PHASE_EN and the rail's run state, counts the active phases per rail and
// spaces the enabled phases evenly over the period. Targets come out of a
// four-stage pipeline (P times a reciprocal of the count, then times the
// phase's rank). The targets follow PHASE_EN also while the rail is off, so
// the phases start at their spacing, and an active phase steps towards its
// target once per rail period.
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
    phm_active,
    phm_count,
    phm_offset,
    phm_ramping,
    phm_ramp_scale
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
  localparam integer RECIP_W = 17;
  localparam integer RECIP_LO_W = 9;
  localparam integer RECIP_HI_W = RECIP_W - RECIP_LO_W;
  localparam integer RECIP_SHIFT = 16;
  localparam integer BASE_W = LVR_PER_W + RECIP_W;
  localparam integer RANK_W = 4;
  localparam integer PART_W = BASE_W + 2;
  localparam integer SPAN_W = BASE_W + RANK_W;
  localparam integer RAMP_CNT_W = 4;
  localparam integer FRESH_W = 5;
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
  output reg [N-1:0] phm_active;
  output reg [R*LVR_CNT_W-1:0] phm_count;
  output reg [N*LVR_PER_W-1:0] phm_offset;
  output reg [N-1:0] phm_ramping;
  output reg [N*LVR_RAMP_W-1:0] phm_ramp_scale;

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

  // Rail start detect and the enabled set. While a rail runs, its enabled
  // phases are exactly its active ones.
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

  // Active set and ramp-in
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

      // Ramp length in periods over 16 steps, at least one period a step
      assign phm_rlen_hi = reg_cfg_phm[phm_sel*LVR_CPHM_W+LVR_CPHM_RLEN+LVR_RLEN_W-RAMP_CNT_W+:RAMP_CNT_W];
      assign phm_interval = (phm_rlen_hi == {RAMP_CNT_W{1'b0}}) ?
                            {{(RAMP_CNT_W - 1) {1'b0}}, 1'b1} : phm_rlen_hi;
      assign phm_active_next[p] = phm_run && reg_phase_en[p];
      assign phm_join[p] = phm_active_next[p] && !phm_started && !phm_active[p];
      assign phm_tick = pwm_period_start[phm_sel] && (phm_cnt + 1'b1 >= {1'b0, phm_interval});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          phm_active[p] <= 1'b0;
          phm_ramping[p] <= 1'b0;
          phm_ramp_scale[p*LVR_RAMP_W+:LVR_RAMP_W] <= SCALE_FULL;
          phm_ramp_cnt[p*RAMP_CNT_W+:RAMP_CNT_W] <= {RAMP_CNT_W{1'b0}};
        end else begin
          phm_active[p] <= phm_active_next[p];
          if (!phm_active_next[p]) begin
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

  // Active count per rail and its reciprocal
  reg [R*RECIP_W-1:0] phm_recip;

  genvar r;
  generate
    for (r = 0; r < R; r = r + 1) begin : g_count
      reg [LVR_CNT_W-1:0] phm_sum;
      reg [LVR_CNT_W-1:0] phm_enabled_sum;
      reg [RECIP_W-1:0] phm_rcp_next;
      integer q;

      always @(*) begin
        phm_sum = {LVR_CNT_W{1'b0}};
        phm_enabled_sum = {LVR_CNT_W{1'b0}};
        for (q = 0; q < N; q = q + 1) begin
          phm_sum = phm_sum + {{(LVR_CNT_W - 1) {1'b0}}, phm_active_next[q] && (phm_rail[q] == r)};
          phm_enabled_sum = phm_enabled_sum + {{(LVR_CNT_W - 1) {1'b0}}, reg_phase_en[q] && (phm_rail[q] == r)};
        end
      end

      // Reciprocal of the enabled count, round(2^16 / n)
      always @(*) begin
        case (phm_enabled_sum)
          5'd1: phm_rcp_next = 17'd65536;
          5'd2: phm_rcp_next = 17'd32768;
          5'd3: phm_rcp_next = 17'd21845;
          5'd4: phm_rcp_next = 17'd16384;
          5'd5: phm_rcp_next = 17'd13107;
          5'd6: phm_rcp_next = 17'd10923;
          5'd7: phm_rcp_next = 17'd9362;
          5'd8: phm_rcp_next = 17'd8192;
          5'd9: phm_rcp_next = 17'd7282;
          5'd10: phm_rcp_next = 17'd6554;
          5'd11: phm_rcp_next = 17'd5958;
          5'd12: phm_rcp_next = 17'd5461;
          5'd13: phm_rcp_next = 17'd5041;
          5'd14: phm_rcp_next = 17'd4681;
          5'd15: phm_rcp_next = 17'd4369;
          5'd16: phm_rcp_next = 17'd4096;
          default: phm_rcp_next = {RECIP_W{1'b0}};
        endcase
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          phm_count[r*LVR_CNT_W+:LVR_CNT_W] <= {LVR_CNT_W{1'b0}};
          phm_recip[r*RECIP_W+:RECIP_W] <= {RECIP_W{1'b0}};
        end else begin
          phm_count[r*LVR_CNT_W+:LVR_CNT_W] <= phm_sum;
          phm_recip[r*RECIP_W+:RECIP_W] <= phm_rcp_next;
        end
      end
    end
  endgenerate

  // Spacing P / n per rail: partial products, then their sum
  reg [R*(LVR_PER_W+RECIP_LO_W)-1:0] phm_lo_t1;
  reg [R*(LVR_PER_W+RECIP_HI_W)-1:0] phm_hi_t1;
  reg [R*BASE_W-1:0] phm_base_t2;

  generate
    for (r = 0; r < R; r = r + 1) begin : g_base
      wire [LVR_PER_W-1:0] phm_per = pwm_period[r*LVR_PER_W+:LVR_PER_W];
      wire [RECIP_W-1:0] phm_rcp = phm_recip[r*RECIP_W+:RECIP_W];
      wire [LVR_PER_W+RECIP_LO_W-1:0] phm_lo = phm_lo_t1[r*(LVR_PER_W+RECIP_LO_W)+:LVR_PER_W+RECIP_LO_W];
      wire [LVR_PER_W+RECIP_HI_W-1:0] phm_hi = phm_hi_t1[r*(LVR_PER_W+RECIP_HI_W)+:LVR_PER_W+RECIP_HI_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          phm_lo_t1[r*(LVR_PER_W+RECIP_LO_W)+:LVR_PER_W+RECIP_LO_W] <= {(LVR_PER_W + RECIP_LO_W) {1'b0}};
          phm_hi_t1[r*(LVR_PER_W+RECIP_HI_W)+:LVR_PER_W+RECIP_HI_W] <= {(LVR_PER_W + RECIP_HI_W) {1'b0}};
          phm_base_t2[r*BASE_W+:BASE_W] <= {BASE_W{1'b0}};
        end else begin
          phm_lo_t1[r*(LVR_PER_W+RECIP_LO_W)+:LVR_PER_W+RECIP_LO_W] <= phm_per * phm_rcp[RECIP_LO_W-1:0];
          phm_hi_t1[r*(LVR_PER_W+RECIP_HI_W)+:LVR_PER_W+RECIP_HI_W] <= phm_per * phm_rcp[RECIP_W-1:RECIP_LO_W];
          phm_base_t2[r*BASE_W+:BASE_W] <= {phm_hi, {RECIP_LO_W{1'b0}}} + {{RECIP_HI_W{1'b0}}, phm_lo};
        end
      end
    end
  endgenerate

  // Rank of each phase among its rail's enabled phases, then its target
  reg [N*RANK_W-1:0] phm_rank_t1;
  reg [N*RANK_W-1:0] phm_rank_t2;
  reg [N*PART_W-1:0] phm_part_lo_t3;
  reg [N*PART_W-1:0] phm_part_hi_t3;
  reg [N*LVR_PER_W-1:0] phm_target_t4;

  generate
    for (p = 0; p < N; p = p + 1) begin : g_target
      wire [BASE_W-1:0] phm_base = phm_base_t2[phm_rail[p]*BASE_W+:BASE_W];
      wire [RANK_W-1:0] phm_rank = phm_rank_t2[p*RANK_W+:RANK_W];
      wire [PART_W-1:0] phm_lo = phm_part_lo_t3[p*PART_W+:PART_W];
      wire [PART_W-1:0] phm_hi = phm_part_hi_t3[p*PART_W+:PART_W];
      // Only bits 16 and up form the offset, and they stay below P
      /* verilator lint_off UNUSEDSIGNAL */
      wire [SPAN_W-1:0] phm_span;
      /* verilator lint_on UNUSEDSIGNAL */
      reg [RANK_W-1:0] phm_below;
      integer q;

      always @(*) begin
        phm_below = {RANK_W{1'b0}};
        for (q = 0; q < p; q = q + 1) begin
          phm_below = phm_below + {{(RANK_W - 1) {1'b0}}, phm_enabled_q[q] && (phm_rail[q] == phm_rail[p])};
        end
      end

      assign phm_span = {{(SPAN_W - PART_W) {1'b0}}, phm_lo} + {phm_hi, 2'b00};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          phm_rank_t1[p*RANK_W+:RANK_W] <= {RANK_W{1'b0}};
          phm_rank_t2[p*RANK_W+:RANK_W] <= {RANK_W{1'b0}};
          phm_part_lo_t3[p*PART_W+:PART_W] <= {PART_W{1'b0}};
          phm_part_hi_t3[p*PART_W+:PART_W] <= {PART_W{1'b0}};
          phm_target_t4[p*LVR_PER_W+:LVR_PER_W] <= {LVR_PER_W{1'b0}};
        end else begin
          phm_rank_t1[p*RANK_W+:RANK_W] <= phm_below;
          phm_rank_t2[p*RANK_W+:RANK_W] <= phm_rank_t1[p*RANK_W+:RANK_W];
          phm_part_lo_t3[p*PART_W+:PART_W] <= phm_base * phm_rank[1:0];
          phm_part_hi_t3[p*PART_W+:PART_W] <= phm_base * phm_rank[3:2];
          phm_target_t4[p*LVR_PER_W+:LVR_PER_W] <= phm_span[RECIP_SHIFT+:LVR_PER_W];
        end
      end
    end
  endgenerate

  // Offsets: a phase takes its target as its rail starts, a joining phase
  // once the target has seen it, and every other active phase steps at its
  // rail's period start
  reg [N*FRESH_W-1:0] phm_fresh;

  generate
    for (p = 0; p < N; p = p + 1) begin : g_offset
      wire                  phm_sel = phm_rail[p];
      wire [ LVR_PER_W-1:0] phm_per = pwm_period[phm_sel*LVR_PER_W+:LVR_PER_W];
      wire [ LVR_PER_W-1:0] phm_last = phm_per - 1'b1;
      wire [LVR_STEP_W-1:0] phm_step = reg_cfg_phm[phm_sel*LVR_CPHM_W+LVR_CPHM_STEP+:LVR_STEP_W];
      wire [ LVR_PER_W-1:0] phm_off = phm_offset[p*LVR_PER_W+:LVR_PER_W];
      wire [ LVR_PER_W-1:0] phm_tgt = phm_target_t4[p*LVR_PER_W+:LVR_PER_W];
      wire [   FRESH_W-1:0] phm_fr = phm_fresh[p*FRESH_W+:FRESH_W];
      wire [ LVR_PER_W-1:0] phm_up = phm_tgt - phm_off;
      wire [ LVR_PER_W-1:0] phm_down = phm_off - phm_tgt;
      wire [ LVR_PER_W-1:0] phm_step_ext = {{(LVR_PER_W - LVR_STEP_W) {1'b0}}, phm_step};
      reg  [ LVR_PER_W-1:0] phm_moved;
      reg  [ LVR_PER_W-1:0] phm_new;

      always @(*) begin
        if (phm_tgt > phm_off) begin
          phm_moved = (phm_up > phm_step_ext) ? phm_off + phm_step_ext : phm_tgt;
        end else begin
          phm_moved = (phm_down > phm_step_ext) ? phm_off - phm_step_ext : phm_tgt;
        end
        if (!phm_active[p]) begin
          phm_new = (phm_active_next[p] && !phm_join[p]) ? phm_tgt : {LVR_PER_W{1'b0}};
        end else if (phm_fr[FRESH_W-1]) begin
          phm_new = phm_tgt;
        end else if (pwm_period_start[phm_sel]) begin
          phm_new = phm_moved;
        end else begin
          phm_new = phm_off;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          phm_fresh[p*FRESH_W+:FRESH_W] <= {FRESH_W{1'b0}};
          phm_offset[p*LVR_PER_W+:LVR_PER_W] <= {LVR_PER_W{1'b0}};
        end else begin
          phm_fresh[p*FRESH_W+:FRESH_W] <= {
            phm_fr[FRESH_W-2:0], phm_active_next[p] && !phm_active[p]
          };
          phm_offset[p*LVR_PER_W+:LVR_PER_W] <= (phm_new > phm_last) ? phm_last : phm_new;
        end
      end
    end
  endgenerate

endmodule

`default_nettype wire
