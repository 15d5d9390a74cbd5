// Error front end checks
module lvr_efe_chk #(
    parameter int NUM_RAILS  = 1,
    parameter int NUM_PHASES = 6
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    eadc_ok,
    input logic [             8:0] eadc_data,
    input logic [             1:0] eadc_chan,
    input logic [NUM_RAILS*33-1:0] reg_cfg_efe,
    input logic                    efe_valid,
    input logic [             1:0] efe_rail,
    input logic [            17:0] efe_err,
    input logic                    efe_sat,
    input logic                    efe_outlier
);

  localparam int LATENCY = 3;
  localparam int CFG_W = 33;
  localparam int OFFSET_W = 9;

  // Inputs as they should come out
  logic [LATENCY-1:0] pend_valid;
  logic [1:0] pend_rail[LATENCY];
  logic [8:0] pend_code[LATENCY];
  logic [8:0] offset_q1, offset_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid <= '0;
      offset_q1  <= '0;
      offset_q2  <= '0;
      for (int i = 0; i < LATENCY; i++) begin
        pend_rail[i] <= '0;
        pend_code[i] <= '0;
      end
    end else begin
      pend_valid   <= {pend_valid[LATENCY-2:0], eadc_ok};
      pend_rail[0] <= eadc_chan;
      pend_code[0] <= eadc_data;
      for (int i = 1; i < LATENCY; i++) begin
        pend_rail[i] <= pend_rail[i-1];
        pend_code[i] <= pend_code[i-1];
      end
      // The offset is taken one cycle after the sample
      offset_q1 <= reg_cfg_efe[int'(pend_rail[0])*CFG_W+:OFFSET_W];
      offset_q2 <= offset_q1;
    end
  end

  // Last output per rail
  logic [17:0] last_err[NUM_RAILS];
  logic [NUM_RAILS-1:0] last_sat;
  logic [NUM_RAILS-1:0] seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen     <= '0;
      last_sat <= '0;
      for (int r = 0; r < NUM_RAILS; r++) last_err[r] <= '0;
    end else if (efe_valid && int'(efe_rail) < NUM_RAILS) begin
      seen[int'(efe_rail)]     <= 1'b1;
      last_err[int'(efe_rail)] <= efe_err;
      last_sat[int'(efe_rail)] <= efe_sat;
    end
  end

  a_one_output_per_sample :
  assert property (@(posedge clk) disable iff (!rst_n) efe_valid == pend_valid[LATENCY-1])
  else $error("efe_valid %0b, sample three cycles ago %0b", efe_valid, pend_valid[LATENCY-1]);

  a_rail_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    efe_valid |-> efe_rail == pend_rail[LATENCY-1])
  else $error("efe_rail %0d for a sample of rail %0d", efe_rail, pend_rail[LATENCY-1]);

  a_rail_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) efe_valid |-> int'(efe_rail) < NUM_RAILS);

  a_outlier_repeats :
  assert property (@(posedge clk) disable iff (!rst_n)
    efe_valid && efe_outlier |->
      seen[int'(efe_rail)] && efe_err == last_err[int'(efe_rail)] && efe_sat == last_sat[int'(efe_rail)])
  else $error("replaced sample of rail %0d does not repeat the last output", efe_rail);

  a_zero_code_is_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    efe_valid && !efe_outlier && pend_code[LATENCY-1] == offset_q2 |->
      efe_err == '0)
  else $error("calibrated zero code gave %0d", $signed(efe_err));

  a_sat_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
    efe_valid && !efe_outlier |->
      efe_sat == (pend_code[LATENCY-1] == 9'h100 || pend_code[LATENCY-1] == 9'h0FF));

  c_outlier :
  cover property (@(posedge clk) disable iff (!rst_n) efe_valid && efe_outlier);
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) efe_valid && $past(
      efe_valid
  ) && efe_rail == $past(
      efe_rail
  ));

endmodule

bind lvr_efe lvr_efe_chk #(
    .NUM_RAILS (NUM_RAILS),
    .NUM_PHASES(NUM_PHASES)
) u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .eadc_ok    (eadc_ok),
    .eadc_data  (eadc_data),
    .eadc_chan  (eadc_chan),
    .reg_cfg_efe(reg_cfg_efe),
    .efe_valid  (efe_valid),
    .efe_rail   (efe_rail),
    .efe_err    (efe_err),
    .efe_sat    (efe_sat),
    .efe_outlier(efe_outlier)
);
