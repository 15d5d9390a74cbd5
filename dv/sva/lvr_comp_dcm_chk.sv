// Light-load engine checks: the engine's order, and when its outputs move
module lvr_comp_dcm_chk #(
    parameter int NUM_RAILS = 1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [   NUM_RAILS-1:0] dcm_boundary,
    input logic [   NUM_RAILS-1:0] dcm_ramp_end,
    input logic [   NUM_RAILS-1:0] dcm_light,
    input logic [NUM_RAILS*18-1:0] dcm_u,
    input logic [NUM_RAILS*18-1:0] dcm_load_u,
    input logic [NUM_RAILS*24-1:0] dcm_filt,
    input logic [NUM_RAILS*28-1:0] dcm_load_filt,
    input logic [   NUM_RAILS-1:0] load_valid,
    input logic [             3:0] eng_state,
    input logic [             1:0] eng_rail,
    input logic                    eng_second,
    input logic [            19:0] op_ton,
    input logic [            19:0] sel_min_on,
    input logic                    op_skip,
    input logic                    op_valid,
    input logic [            15:0] op_i
);

  localparam logic [3:0] ST_LOAD = 4'd0;
  localparam logic [3:0] ST_DECIDE = 4'd5;
  localparam logic [3:0] ST_PRODUCTS = 4'd1;
  localparam logic [3:0] ST_COMPARE = 4'd4;
  localparam logic [3:0] ST_STORE = 4'd11;
  localparam logic [3:0] ST_NUM_START = 4'd12;

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) eng_state <= ST_NUM_START)
  else $error("engine state %0d", eng_state);

  a_rail_legal :
  assert property (@(posedge clk) disable iff (!rst_n) int'(eng_rail) < NUM_RAILS)
  else $error("engine rail %0d", eng_rail);

  // Each visit stores dcm_u, then makes the load pass of the same rail
  a_store_then_load :
  assert property (@(posedge clk) disable iff (!rst_n) eng_state == ST_STORE && eng_second |=> eng_state == ST_LOAD)
  else $error("engine did not start a new visit after the load pass");

  a_store_then_load_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
    eng_state == ST_STORE && !eng_second |=> eng_state == ST_PRODUCTS && eng_second && $stable(eng_rail))
  else $error("engine skipped the load pass");

  a_load_pass_no_compare :
  assert property (@(posedge clk) disable iff (!rst_n) eng_second |-> eng_state != ST_COMPARE && eng_state != ST_DECIDE)
  else $error("the load pass reached the mode decision");

  // The compare never takes less than a minimum pulse, and a skipping
  // command takes exactly that
  a_skip_min_on :
  assert property (@(posedge clk) disable iff (!rst_n)
    $past(rst_n && eng_state == ST_LOAD) |-> op_ton >= $past(sel_min_on) && (!op_skip || op_ton == $past(sel_min_on)))
  else $error("compare on-time %0d against the minimum %0d", op_ton, $past(sel_min_on));

  for (genvar rail = 0; rail < NUM_RAILS; rail++) begin : g_rail
    // The light flag moves only in its own visit's decide step, and the
    // command only in the store step
    a_light_at_decide :
    assert property (@(posedge clk) disable iff (!rst_n)
        $changed(dcm_light[rail]) |-> $past(eng_state == ST_DECIDE && int'(eng_rail) == rail))
    else $error("rail %0d: light flag changed outside its visit", rail);

    a_command_at_store :
    assert property (@(posedge clk) disable iff (!rst_n)
        $changed(dcm_u[rail*18+:18]) |-> $past(eng_state == ST_STORE && int'(eng_rail) == rail))
    else $error("rail %0d: command changed outside its visit", rail);

    a_load_command_at_store :
    assert property (@(posedge clk) disable iff (!rst_n)
        $changed(dcm_load_u[rail*18+:18]) |-> $past(eng_state == ST_STORE && eng_second && int'(eng_rail) == rail))
    else $error("rail %0d: load command changed outside its load pass", rail);

    a_command_first_pass :
    assert property (@(posedge clk) disable iff (!rst_n)
        $changed(dcm_u[rail*18+:18]) |-> $past(!eng_second))
    else $error("rail %0d: the load pass wrote dcm_u", rail);

    // A visit with zero current leaves the rail light and asks for nothing
    a_zero_current :
    assert property (@(posedge clk) disable iff (!rst_n)
        (eng_state == ST_DECIDE && int'(eng_rail) == rail && op_valid && op_i == 16'd0) |=> dcm_light[rail])
    else $error("rail %0d: zero current did not set the light flag", rail);

    // The load average moves only with a new load estimate
    a_load_at_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
        $changed(dcm_load_filt[rail*28+:28]) |-> $past(load_valid[rail]))
    else $error("rail %0d: load average moved without a load estimate", rail);

    // The filter moves only in the rail's boundary cycles
    a_filter_at_boundary :
    assert property (@(posedge clk) disable iff (!rst_n)
        $changed(dcm_filt[rail*24+:24]) |-> $past(dcm_boundary[rail] || dcm_ramp_end[rail]))
    else $error("rail %0d: current filter moved outside a boundary", rail);

    c_light :
    cover property (@(posedge clk) disable iff (!rst_n) $rose(dcm_light[rail]));

    c_heavy :
    cover property (@(posedge clk) disable iff (!rst_n) $fell(dcm_light[rail]));
  end

endmodule

bind lvr_comp_dcm lvr_comp_dcm_chk #(
    .NUM_RAILS(NUM_RAILS)
) u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .dcm_boundary(dcm_boundary),
    .dcm_ramp_end(dcm_ramp_end),
    .dcm_light   (dcm_light),
    .dcm_u       (dcm_u),
    .dcm_load_u  (dcm_load_u),
    .dcm_filt    (dcm_filt),
    .dcm_load_filt(dcm_load_filt),
    .load_valid  (load_valid),
    .eng_state   (eng_state),
    .eng_rail    (eng_rail),
    .eng_second  (eng_second),
    .op_ton      (op_ton),
    .sel_min_on  (sel_min_on),
    .op_skip     (op_skip),
    .op_valid    (op_valid),
    .op_i        (op_i)
);
