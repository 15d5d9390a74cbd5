// Current sense checks
module lvr_isn_chk #(
    parameter int NUM_RAILS  = 1,
    parameter int NUM_PHASES = 6
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     iadc_ok,
    input logic [   NUM_PHASES-1:0] istrobe,
    input logic                     isn_valid,
    input logic [              1:0] isn_rail,
    input logic [              4:0] isn_phase,
    input logic                     isn_retire,
    input logic [             15:0] isn_mid,
    input logic [             15:0] isn_avg,
    input logic [             19:0] isn_ton,
    input logic [             15:0] isn_duty,
    input logic                     isn_de,
    input logic [NUM_PHASES*16-1:0] isn_phase_i,
    input logic [ NUM_RAILS*20-1:0] isn_total,
    input logic [  NUM_RAILS*5-1:0] isn_count,
    input logic [    NUM_RAILS-1:0] isn_total_valid,
    input logic [    NUM_RAILS-1:0] isn_unexp,
    input logic [    NUM_RAILS-1:0] isn_overrun,
    input logic [    NUM_RAILS-1:0] isn_temp_err,
    input logic [   NUM_PHASES-1:0] isn_in,
    input logic                     isn_upd_valid,
    input logic [              1:0] isn_upd_rail,
    input logic [             16:0] isn_upd_delta,
    input logic                     isn_upd_join,
    input logic                     isn_upd_leave,
    input logic [   NUM_PHASES-1:0] pwm_ph_skip,
    input logic [   NUM_PHASES-1:0] phm_active,
    input logic [   NUM_PHASES-1:0] prot_phase_fault,
    input logic [    NUM_RAILS-1:0] prot_run,
    input logic [   NUM_PHASES-1:0] reg_phase_map,
    input logic [   NUM_PHASES-1:0] pwm_level,
    input logic [NUM_PHASES*16-1:0] isn_est,
    input logic [ NUM_RAILS*20-1:0] isn_est_total
);

  localparam int I_W = 16;
  localparam int TOT_W = 20;
  localparam int CNT_W = 5;
  localparam int LATENCY = 10;

  // Rail and membership of each phase, kept from the record stream alone
  logic [NUM_PHASES-1:0] seen_in;
  logic [NUM_PHASES-1:0][1:0] seen_rail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_in   <= '0;
      seen_rail <= '0;
    end else if (isn_valid) begin
      seen_in[isn_phase]   <= !isn_retire;
      seen_rail[isn_phase] <= isn_rail;
    end
  end

  // Helpers for the record checks
  wire signed [I_W-1:0] mid = isn_mid;
  wire signed [I_W-1:0] avg = isn_avg;
  wire avg_within_mid = mid >= 0 ? (avg >= 0 && avg <= mid) : (avg <= 0 && avg >= mid);
  logic [LATENCY-1:0] sample_hist;
  logic iadc_ok_q;
  logic istrobe_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_hist <= '0;
      iadc_ok_q   <= 1'b0;
      istrobe_q   <= 1'b0;
    end else begin
      sample_hist <= {sample_hist[LATENCY-2:0], iadc_ok};
      iadc_ok_q   <= iadc_ok;
      istrobe_q   <= |istrobe;
    end
  end

  // Records
  assert property (@(posedge clk) disable iff (!rst_n)
      isn_valid |-> isn_phase < NUM_PHASES && isn_rail < NUM_RAILS)
  else $error("record for phase %0d, rail %0d", isn_phase, isn_rail);

  assert property (@(posedge clk) disable iff (!rst_n)
      isn_valid && isn_retire |-> isn_mid == '0 && isn_avg == '0 && isn_ton == '0 &&
      isn_duty == '0 && !isn_de)
  else $error("retirement of phase %0d carries a value", isn_phase);

  assert property (@(posedge clk) disable iff (!rst_n)
      isn_valid && !isn_retire && !isn_de |-> isn_avg == isn_mid)
  else $error("phase %0d: average %0d differs from mid %0d", isn_phase, avg, mid);

  assert property (@(posedge clk) disable iff (!rst_n)
      isn_valid && !isn_retire && isn_de |-> avg_within_mid)
  else $error("phase %0d: scaled average %0d beyond mid %0d", isn_phase, avg, mid);

  // A sample record leaves a fixed time after its sample
  assert property (@(posedge clk) disable iff (!rst_n)
      isn_valid && !isn_retire |-> sample_hist[LATENCY-1])
  else $error("sample record of phase %0d without a sample %0d cycles before", isn_phase, LATENCY);

  // One update of one rail per cycle
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(isn_total_valid))
  else $error("two totals updated in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) isn_in == seen_in)
  else $error("membership %b differs from the record stream %b", isn_in, seen_in);

  // Events follow their causes
  assert property (@(posedge clk) disable iff (!rst_n) |isn_unexp |-> iadc_ok_q)
  else $error("ISN_UNEXP without a sample");

  assert property (@(posedge clk) disable iff (!rst_n) |isn_temp_err |-> iadc_ok_q)
  else $error("ISN_TEMP without a sample");

  assert property (@(posedge clk) disable iff (!rst_n) |isn_overrun |-> istrobe_q)
  else $error("ISN_OVERRUN without a strobe");

  // A phase out of the totals holds zero
  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_phase
    assert property (@(posedge clk) disable iff (!rst_n)
        !isn_in[p] |-> isn_phase_i[p*I_W+:I_W] == '0)
    else $error("phase %0d out of the total holds %0d", p, isn_phase_i[p*I_W+:I_W]);
  end

  // Totals and counts: one writer, and each equals its phases once the
  // pending update is counted
  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    wire signed [TOT_W-1:0] total = isn_total[r*TOT_W+:TOT_W];
    wire [CNT_W-1:0] count = isn_count[r*CNT_W+:CNT_W];
    wire pending_here = isn_upd_valid && isn_upd_rail == r;
    int sum;
    int members;
    int pending;
    int pending_count;
    logic update_q;
    logic record_q;
    logic signed [TOT_W-1:0] total_q;
    logic [CNT_W-1:0] count_q;

    always_comb begin
      sum = 0;
      members = 0;
      for (int q = 0; q < NUM_PHASES; q++) begin
        if (seen_in[q] && seen_rail[q] == r) begin
          sum = sum + int'($signed(isn_phase_i[q*I_W+:I_W]));
          members = members + 1;
        end
      end
      pending = pending_here ? int'($signed(isn_upd_delta)) : 0;
      pending_count = pending_here ? (isn_upd_join ? 1 : isn_upd_leave ? -1 : 0) : 0;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        update_q <= 1'b0;
        record_q <= 1'b0;
        total_q  <= '0;
        count_q  <= '0;
      end else begin
        update_q <= isn_total_valid[r];
        record_q <= isn_valid && isn_rail == r;
        total_q  <= total;
        count_q  <= count;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) int'(total) + pending == sum)
    else $error("rail %0d: total %0d, pending %0d, phases %0d", r, total, pending, sum);

    assert property (@(posedge clk) disable iff (!rst_n) int'(count) + pending_count == members)
    else $error("rail %0d: count %0d, %0d phases in the total", r, count, members);

    assert property (@(posedge clk) disable iff (!rst_n)
        !update_q |-> total == total_q && count == count_q)
    else $error("rail %0d: total changed without an update", r);

    assert property (@(posedge clk) disable iff (!rst_n) isn_total_valid[r] |-> record_q)
    else $error("rail %0d: update without a record", r);
  end

  // A skipped period restarts the timeout, which needs two period starts of
  // at least 200 cycles after it, so a phase that skips is retired only by
  // its stop condition in the entry cycle
  localparam int MIN_PERIOD = 200;
  localparam int SINCE_MAX = 1023;

  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_skip
    int since_skip, since_stop;
    wire run_p = NUM_RAILS > 1 ? prot_run[reg_phase_map[p]] : prot_run[0];
    wire stop_p = !phm_active[p] || prot_phase_fault[p] || !run_p;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        since_skip <= SINCE_MAX;
        since_stop <= SINCE_MAX;
      end else begin
        since_skip <= pwm_ph_skip[p] ? 0 : (since_skip < SINCE_MAX ? since_skip + 1 : SINCE_MAX);
        since_stop <= stop_p ? 0 : (since_stop < SINCE_MAX ? since_stop + 1 : SINCE_MAX);
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        isn_valid && isn_retire && isn_phase == 5'(p) |->
        since_stop <= LATENCY || since_skip >= MIN_PERIOD + LATENCY)
    else $error("phase %0d retired %0d cycles after a skipped period", p, since_skip);
  end

  // Current estimate: never negative, zero while the phase does not switch,
  // rising only while high and falling only while not, except in the cycle
  // that applies a sample's correction
  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_est
    wire [I_W-1:0] est = isn_est[p*I_W+:I_W];
    wire rail_p = (NUM_RAILS > 1) ? reg_phase_map[p] : 1'b0;
    wire stop = !phm_active[p] || prot_phase_fault[p] || !prot_run[rail_p];
    logic [1:0] corr_due;
    logic [I_W-1:0] est_q;
    logic high_q, stop_q, due_q, seen_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        corr_due <= '0;
        est_q <= '0;
        high_q <= 1'b0;
        stop_q <= 1'b1;
        due_q <= 1'b1;
        seen_q <= 1'b0;
      end else begin
        corr_due <= {corr_due[0], isn_valid && !isn_retire && isn_phase == 5'(p)};
        est_q <= est;
        high_q <= pwm_level[p];
        stop_q <= stop;
        due_q <= corr_due[1];
        seen_q <= 1'b1;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) !est[I_W-1])
    else $error("phase %0d: negative estimate %0d", p, $signed(est));

    assert property (@(posedge clk) disable iff (!rst_n) seen_q && stop_q |-> est == '0)
    else $error("phase %0d: estimate %0d while not switching", p, est);

    assert property (@(posedge clk) disable iff (!rst_n) seen_q && !stop_q && !due_q && high_q |-> est >= est_q)
    else $error("phase %0d: estimate fell from %0d to %0d while high", p, est_q, est);

    assert property (@(posedge clk) disable iff (!rst_n) seen_q && !stop_q && !due_q && !high_q |-> est <= est_q)
    else $error("phase %0d: estimate rose from %0d to %0d while not high", p, est_q, est);
  end

  // Rail totals of the estimates, one adder level per cycle
  localparam int TREE = (NUM_PHASES > 1) ? $clog2(NUM_PHASES) : 1;

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_est_total
    logic [TOT_W-1:0] sum_now;
    logic [TREE-1:0][TOT_W-1:0] sum_q;

    always_comb begin
      sum_now = '0;
      for (int p = 0; p < NUM_PHASES; p++) begin
        if (((NUM_RAILS > 1) ? int'(reg_phase_map[p]) : 0) == r) sum_now += TOT_W'(isn_est[p*I_W+:I_W]);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) sum_q <= '0;
      else begin
        sum_q[0] <= sum_now;
        for (int k = 1; k < TREE; k++) sum_q[k] <= sum_q[k-1];
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        isn_est_total[r*TOT_W+:TOT_W] == sum_q[TREE-1])
    else $error("rail %0d: estimate total %0d, expected %0d", r, isn_est_total[r*TOT_W+:TOT_W],
                sum_q[TREE-1]);
  end

endmodule

bind lvr_isn lvr_isn_chk #(
    .NUM_RAILS (NUM_RAILS),
    .NUM_PHASES(NUM_PHASES)
) u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .iadc_ok        (iadc_ok),
    .istrobe        (istrobe),
    .isn_valid      (isn_valid),
    .isn_rail       (isn_rail),
    .isn_phase      (isn_phase),
    .isn_retire     (isn_retire),
    .isn_mid        (isn_mid),
    .isn_avg        (isn_avg),
    .isn_ton        (isn_ton),
    .isn_duty       (isn_duty),
    .isn_de         (isn_de),
    .isn_phase_i    (isn_phase_i),
    .isn_total      (isn_total),
    .isn_count      (isn_count),
    .isn_total_valid(isn_total_valid),
    .isn_unexp      (isn_unexp),
    .isn_overrun    (isn_overrun),
    .isn_temp_err   (isn_temp_err),
    .isn_in         (isn_in),
    .isn_upd_valid  (isn_upd_valid),
    .isn_upd_rail   (isn_upd_rail),
    .isn_upd_delta  (isn_upd_delta),
    .isn_upd_join   (isn_upd_join),
    .isn_upd_leave  (isn_upd_leave),
    .pwm_ph_skip    (pwm_ph_skip),
    .phm_active     (phm_active),
    .prot_phase_fault(prot_phase_fault),
    .prot_run       (prot_run),
    .reg_phase_map  (reg_phase_map),
    .pwm_level      (pwm_level),
    .isn_est        (isn_est),
    .isn_est_total  (isn_est_total)
);
