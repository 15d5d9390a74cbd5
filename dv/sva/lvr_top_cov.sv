// Cover points of the conduction mode and of pulse skipping at the top
module lvr_top_cov #(
    parameter int NUM_RAILS  = 1,
    parameter int NUM_PHASES = 6
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [ NUM_RAILS-1:0] prot_run,
    input logic [ NUM_RAILS-1:0] comp_dcm,
    input logic [ NUM_RAILS-1:0] pwm_skipping,
    input logic [NUM_PHASES-1:0] pwm_ph_skip
);

  // comp_dcm is cleared whenever a rail stops, so only changes while the
  // rail runs on both sides count as mode changes
  logic [NUM_RAILS-1:0] run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) run_q <= '0;
    else run_q <= prot_run;
  end

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    wire running = prot_run[r] && run_q[r];

    cp_mode_ccm_to_dcm: cover property (@(posedge clk) disable iff (!rst_n)
        running && $rose(comp_dcm[r]));
    cp_mode_dcm_to_ccm: cover property (@(posedge clk) disable iff (!rst_n)
        running && $fell(comp_dcm[r]));
    cp_skipping_enter: cover property (@(posedge clk) disable iff (!rst_n)
        running && $rose(pwm_skipping[r]));
    cp_skipping_leave: cover property (@(posedge clk) disable iff (!rst_n)
        running && $fell(pwm_skipping[r]));
  end

  cp_phase_skip: cover property (@(posedge clk) disable iff (!rst_n) |pwm_ph_skip);

endmodule

bind lvr_top lvr_top_cov #(
    .NUM_RAILS (NUM_RAILS),
    .NUM_PHASES(NUM_PHASES)
) u_top_cov (
    .clk         (clk),
    .rst_n       (rst_sync_n),
    .prot_run    (prot_run),
    .comp_dcm    (comp_dcm),
    .pwm_skipping(pwm_skipping),
    .pwm_ph_skip (pwm_ph_skip)
);
