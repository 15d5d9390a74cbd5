// Reference generator checks
module lvr_ref_chk #(
    parameter int RAIL = 0
) (
    input logic        clk,
    input logic        rst_n,
    input logic        efe_valid,
    input logic [ 1:0] efe_rail,
    input logic [95:0] reg_cfg_ref,
    input logic [ 2:0] prot_state,
    input logic        prot_start,
    input logic [12:0] ref_dac,
    input logic [ 2:0] ref_state,
    input logic        ref_prebias,
    input logic        ref_de,
    input logic        ref_down,
    input logic        ref_slew,
    input logic        ref_ramp_end,
    input logic        ref_ss_done,
    input logic        ref_stop_done,
    input logic        ref_abs_check,
    input logic [ 1:0] ref_mode_s2,
    input logic [19:0] ref_x_lim_s2
);

  localparam logic [2:0] IDLE = 3'd0;
  localparam logic [2:0] PARK = 3'd1;
  localparam logic [2:0] RAMP = 3'd2;
  localparam logic [2:0] REG = 3'd3;
  localparam logic [2:0] STOP = 3'd4;
  localparam logic [2:0] HOLD = 3'd5;
  localparam int DAC_LATENCY = 3;
  localparam int HYST_LSB = 77;
  localparam int HYST_MAX = 7;
  localparam logic [1:0] MODE_HYST = 2'd3;

  wire sample = efe_valid && int'(efe_rail) == RAIL;

  // Recent samples of the rail
  logic [DAC_LATENCY-1:0] sample_hist;

  logic start_q;
  logic seq_event_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_hist <= '0;
      start_q <= 1'b0;
      seq_event_q <= 1'b0;
    end else begin
      sample_hist <= {sample_hist[DAC_LATENCY-2:0], sample};
      start_q <= prot_start;
      seq_event_q <= prot_state != 3'd1 && prot_state != 3'd2;
    end
  end

  // Hysteresis of the cycle after the sample, which also gave x its TRIM
  logic [3:0] hyst_q;
  logic [12:0] dac_q;
  logic hyst_step_q;
  logic far_q;
  int hyst;
  int gap;
  logic far;

  always_comb begin
    hyst = hyst_q > HYST_MAX ? HYST_MAX : int'(hyst_q);
    gap  = int'(ref_x_lim_s2) - 16 * int'(ref_dac);
    far  = gap > 8 + hyst || -gap > 8 + hyst;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hyst_q <= '0;
      dac_q <= '0;
      hyst_step_q <= 1'b0;
      far_q <= 1'b0;
    end else begin
      hyst_q <= reg_cfg_ref[HYST_LSB+:4];
      dac_q <= ref_dac;
      hyst_step_q <= ref_mode_s2 == MODE_HYST && !prot_start;
      far_q <= far;
    end
  end

  a_hyst_with_trim :
  assert property (@(posedge clk) disable iff (!rst_n)
    hyst_step_q && ref_state != IDLE |-> (ref_dac != dac_q) == far_q)
  else $error("DAC update did not use the hysteresis of the cycle after its sample");

  a_dac_moves_on_sample :
  assert property (@(posedge clk) disable iff (!rst_n) ref_dac != $past(
      ref_dac
  ) |-> sample_hist[DAC_LATENCY-1] || start_q || ref_state == IDLE)
  else $error("DAC code changed from %0d to %0d without a sample", $past(ref_dac), ref_dac);

  a_idle_dac_zero :
  assert property (@(posedge clk) disable iff (!rst_n) ref_state == IDLE |-> ref_dac == '0);

  a_state_known :
  assert property (@(posedge clk) disable iff (!rst_n) ref_state <= HOLD);

  a_idle_no_prebias :
  assert property (@(posedge clk) disable iff (!rst_n)
    ref_state == IDLE |-> !ref_prebias && !ref_de);

  // ref_down trails the state by one cycle
  a_idle_no_down :
  assert property (@(posedge clk) disable iff (!rst_n) ref_state == IDLE && $past(
      ref_state
  ) == IDLE |-> !ref_down);

  a_abs_check_in_park :
  assert property (@(posedge clk) disable iff (!rst_n) ref_abs_check |-> ref_state == PARK);

  a_dac_steady_in_check :
  assert property (@(posedge clk) disable iff (!rst_n) ref_abs_check && $past(
      ref_abs_check
  ) |-> ref_dac == $past(
      ref_dac
  ));

  a_start_parks :
  assert property (@(posedge clk) disable iff (!rst_n)
    prot_start |=> ref_state == PARK && ref_prebias && ref_de && ref_dac == $past(
      reg_cfg_ref[83+:13]
  ));

  a_ss_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    ref_ss_done == (ref_state == REG || ref_state == STOP));

  a_stop_done_in_stop :
  assert property (@(posedge clk) disable iff (!rst_n) ref_stop_done |-> ref_state == STOP);

  a_state_only_on_event :
  assert property (@(posedge clk) disable iff (!rst_n) ref_state != $past(
      ref_state
  ) |-> sample_hist[0] || start_q || seq_event_q)
  else $error("reference state changed with no sample or sequencer event");

  // The slew flag follows the state one cycle late, like ref_down
  a_slew_only_in_reg :
  assert property (@(posedge clk) disable iff (!rst_n) ref_slew |-> $past(ref_state) == REG)
  else $error("ref_slew high outside REG");

  // Ramp end: one cycle, at the hand-over, at the target in REG or with
  // ref_down falling
  a_ramp_end_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) ref_ramp_end |=> !ref_ramp_end)
  else $error("ref_ramp_end high for two cycles");

  a_ramp_end_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    ref_ramp_end |-> ($past(ref_state) == RAMP && ref_state == REG) ||
        ($past(ref_state) == REG && (ref_slew || ($past(ref_down) && !ref_down))))
  else $error("ref_ramp_end without the end of a ramp");

  a_handover_ends_ramp :
  assert property (@(posedge clk) disable iff (!rst_n)
    $past(ref_state) == RAMP && ref_state == REG |-> ref_ramp_end)
  else $error("soft-start ended without ref_ramp_end");

  a_down_end_ends_ramp :
  assert property (@(posedge clk) disable iff (!rst_n)
    $past(ref_down) && !ref_down && $past(ref_state) == REG && ref_state == REG |-> ref_ramp_end)
  else $error("down-slew hold ended without ref_ramp_end");

  c_ramp_end_reg :
  cover property (@(posedge clk) disable iff (!rst_n) ref_ramp_end && $past(ref_state) == REG);

  c_slew :
  cover property (@(posedge clk) disable iff (!rst_n) ref_slew && ref_state == REG);

  c_park :
  cover property (@(posedge clk) disable iff (!rst_n) ref_abs_check);
  c_down :
  cover property (@(posedge clk) disable iff (!rst_n) ref_down && ref_state == REG);
  c_hold :
  cover property (@(posedge clk) disable iff (!rst_n) ref_state == HOLD);

endmodule

bind lvr_ref lvr_ref_chk #(
    .RAIL(RAIL)
) u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .efe_valid    (efe_valid),
    .efe_rail     (efe_rail),
    .reg_cfg_ref  (reg_cfg_ref),
    .prot_state   (prot_state),
    .prot_start   (prot_start),
    .ref_dac      (ref_dac),
    .ref_state    (ref_state),
    .ref_prebias  (ref_prebias),
    .ref_de       (ref_de),
    .ref_down     (ref_down),
    .ref_slew     (ref_slew),
    .ref_ramp_end (ref_ramp_end),
    .ref_ss_done  (ref_ss_done),
    .ref_stop_done(ref_stop_done),
    .ref_abs_check(ref_abs_check),
    .ref_mode_s2  (ref_mode_s2),
    .ref_x_lim_s2 (ref_x_lim_s2)
);
