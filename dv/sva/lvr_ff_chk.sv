// Feed-forward checks
module lvr_ff_chk #(
    parameter int NUM_RAILS  = 1,
    parameter int NUM_PHASES = 6
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    vadc_ok,
    input logic [            11:0] vadc_data,
    input logic [             1:0] vadc_chan,
    input logic                    comp_valid,
    input logic [             1:0] comp_rail,
    input logic [            17:0] comp_u,
    input logic                    comp_commit,
    input logic                    comp_swap,
    input logic                    comp_run,
    input logic [NUM_RAILS*68-1:0] reg_cfg_ff,
    input logic                    ff_valid,
    input logic [             1:0] ff_rail,
    input logic [            19:0] ff_ton,
    input logic                    ff_commit,
    input logic                    ff_swap,
    input logic                    ff_run,
    input logic [NUM_RAILS*18-1:0] ff_ceiling,
    input logic [NUM_RAILS*12-1:0] ff_vin,
    input logic [   NUM_RAILS-1:0] ff_vin_valid,
    input logic [            17:0] ff_filt_u,
    input logic [NUM_RAILS*18-1:0] ff_droop
);

  localparam int LATENCY = 3;

  // Records as they should come out
  logic [LATENCY-1:0] pend_valid;
  logic [5:0] pend_flags[LATENCY];
  logic [17:0] pend_u[LATENCY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid <= '0;
      for (int i = 0; i < LATENCY; i++) begin
        pend_flags[i] <= '0;
        pend_u[i] <= '0;
      end
    end else begin
      pend_valid <= {pend_valid[LATENCY-2:0], comp_valid};
      pend_flags[0] <= {1'b0, comp_rail, comp_commit, comp_swap, comp_run};
      pend_u[0] <= ff_filt_u;
      for (int i = 1; i < LATENCY; i++) begin
        pend_flags[i] <= pend_flags[i-1];
        pend_u[i] <= pend_u[i-1];
      end
    end
  end

  // Rails that have had a Vin sample
  logic [NUM_RAILS-1:0] vin_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) vin_seen <= '0;
    else if (vadc_ok && int'(vadc_chan) < NUM_RAILS) vin_seen[int'(vadc_chan)] <= 1'b1;
  end

  a_one_record_per_record :
  assert property (@(posedge clk) disable iff (!rst_n) ff_valid == pend_valid[LATENCY-1])
  else $error("ff_valid %0b, comp record three cycles ago %0b", ff_valid, pend_valid[LATENCY-1]);

  a_flags_passed :
  assert property (@(posedge clk) disable iff (!rst_n)
    ff_valid |-> {1'b0, ff_rail, ff_commit, ff_swap, ff_run} == pend_flags[LATENCY-1])
  else $error("record rail or flags changed on the way through");

  a_zero_u_zero_ton :
  assert property (@(posedge clk) disable iff (!rst_n)
    ff_valid && pend_u[LATENCY-1] == '0 |-> ff_ton == '0);

  a_vin_follows_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
    vadc_ok && int'(vadc_chan) < NUM_RAILS |=>
      ff_vin_valid[$past(
      int'(vadc_chan)
  )] && ff_vin[$past(
      int'(vadc_chan)
  )*12+:12] == $past(
      vadc_data
  ));

  a_vin_valid_only_on_sample :
  assert property (@(posedge clk) disable iff (!rst_n) ff_vin_valid != '0 |-> $past(
      vadc_ok
  ) && $onehot(
      ff_vin_valid
  ));

  generate
    for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
      a_ceiling_zero_before_vin :
      assert property (@(posedge clk) disable iff (!rst_n)
        !vin_seen[r] |-> ff_ceiling[r*18+:18] == '0);

      // The load line only ever lowers the reference
      a_droop_not_negative :
      assert property (@(posedge clk) disable iff (!rst_n) !ff_droop[r*18+17]);

      c_droop :
      cover property (@(posedge clk) disable iff (!rst_n) ff_droop[r*18+:18] != '0);
    end
  endgenerate

  c_commit_record :
  cover property (@(posedge clk) disable iff (!rst_n) ff_valid && ff_commit);
  c_ton_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) ff_valid && &ff_ton);

endmodule

bind lvr_ff lvr_ff_chk #(
    .NUM_RAILS (NUM_RAILS),
    .NUM_PHASES(NUM_PHASES)
) u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .vadc_ok     (vadc_ok),
    .vadc_data   (vadc_data),
    .vadc_chan   (vadc_chan),
    .comp_valid  (comp_valid),
    .comp_rail   (comp_rail),
    .comp_u      (comp_u),
    .comp_commit (comp_commit),
    .comp_swap   (comp_swap),
    .comp_run    (comp_run),
    .reg_cfg_ff  (reg_cfg_ff),
    .ff_valid    (ff_valid),
    .ff_rail     (ff_rail),
    .ff_ton      (ff_ton),
    .ff_commit   (ff_commit),
    .ff_swap     (ff_swap),
    .ff_run      (ff_run),
    .ff_ceiling  (ff_ceiling),
    .ff_vin      (ff_vin),
    .ff_vin_valid(ff_vin_valid),
    .ff_filt_u   (ff_filt_u),
    .ff_droop    (ff_droop)
);
