// Fault record checks: per-class capture, per-bit clear, lost-event count
module lvr_prot_log_chk #(
    parameter int NC     = 7,
    parameter int VAL_W  = 16,
    parameter int PH_W   = 5,
    parameter int LOST_W = 4
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [       NC-1:0] prot_fire,
    input logic [ NC*VAL_W-1:0] prot_fire_value,
    input logic [  NC*PH_W-1:0] prot_fire_phase,
    input logic [       NC-1:0] reg_fault_clr,
    input logic [         31:0] reg_timestamp,
    input logic [       NC-1:0] prot_fault_status,
    input logic [NC*LOST_W-1:0] prot_lost,
    input logic [    NC*32-1:0] prot_cap_value,
    input logic [    NC*32-1:0] prot_cap_time
);

  // Checks start one edge after reset, so no antecedent predates it
  logic armed;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) armed <= 1'b0;
    else armed <= 1'b1;
  end

  for (genvar c = 0; c < NC; c++) begin : g_class
    wire [LOST_W-1:0] lost = prot_lost[c*LOST_W+:LOST_W];
    wire [31:0] cap = prot_cap_value[c*32+:32];
    wire [31:0] cap_time = prot_cap_time[c*32+:32];
    wire [31:0] fire_word = {1'b1, (31 - PH_W - VAL_W)'(0), prot_fire_phase[c*PH_W+:PH_W],
                             prot_fire_value[c*VAL_W+:VAL_W]};

    // Last cycle's event and time, kept here because $past and $stable of a
    // generate-local wire read stale values in Verilator
    logic [31:0] fire_word_q;
    logic [31:0] time_q;
    logic [LOST_W-1:0] lost_q;
    logic [31:0] cap_q;
    logic [31:0] cap_time_q;
    logic status_q;
    always_ff @(posedge clk) begin
      fire_word_q <= fire_word;
      time_q <= reg_timestamp;
      lost_q <= lost;
      cap_q <= cap;
      cap_time_q <= cap_time;
      status_q <= prot_fault_status[c];
    end

    // The first event is captured, and so is one that meets its clear
    a_capture_first :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        prot_fire[c] && (!prot_fault_status[c] || reg_fault_clr[c]) |=>
        prot_fault_status[c] && cap == fire_word_q && cap_time == time_q)
    else $error("class %0d: event not captured", c);

    // A full capture holds until its own clear
    a_capture_held :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        prot_fault_status[c] && !reg_fault_clr[c] |=> prot_fault_status[c] && cap == cap_q &&
        cap_time == cap_time_q)
    else $error("class %0d: capture changed while full", c);

    // A clear without an event empties its own class only
    a_clear_own :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        reg_fault_clr[c] && !prot_fire[c] |=> !prot_fault_status[c] && cap == '0 && lost == '0)
    else $error("class %0d: clear left state behind", c);

    a_status_kept :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        !reg_fault_clr[c] && !prot_fire[c] |=> prot_fault_status[c] == status_q && lost == lost_q)
    else $error("class %0d: status or count moved without an event or a clear", c);

    // Events that find the capture full count and saturate
    a_lost_count :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        prot_fire[c] && prot_fault_status[c] && !reg_fault_clr[c] |=>
        lost == ((lost_q == '1) ? '1 : lost_q + 1'b1))
    else $error("class %0d: lost count %0d after %0d", c, lost, lost_q);
  end

endmodule

bind lvr_prot_log lvr_prot_log_chk u_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .prot_fire        (prot_fire),
    .prot_fire_value  (prot_fire_value),
    .prot_fire_phase  (prot_fire_phase),
    .reg_fault_clr    (reg_fault_clr),
    .reg_timestamp    (reg_timestamp),
    .prot_fault_status(prot_fault_status),
    .prot_lost        (prot_lost),
    .prot_cap_value   (prot_cap_value),
    .prot_cap_time    (prot_cap_time)
);
