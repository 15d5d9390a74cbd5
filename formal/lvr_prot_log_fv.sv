// Proof harness of lvr_prot_log: capture, clear and lost-event count
module lvr_prot_log_fv (
    input wire        clk,
    input wire        rst_n,
    input wire [ 6:0] prot_fire,
    input wire [111:0] prot_fire_value,
    input wire [34:0] prot_fire_phase,
    input wire [ 6:0] reg_fault_clr,
    input wire [31:0] reg_timestamp
);

  wire [  6:0] prot_fault_status;
  wire [  6:0] prot_first_fault;
  wire [ 27:0] prot_lost;
  wire [223:0] prot_cap_value;
  wire [223:0] prot_cap_time;

  lvr_prot_log u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .prot_fire        (prot_fire),
      .prot_fire_value  (prot_fire_value),
      .prot_fire_phase  (prot_fire_phase),
      .reg_fault_clr    (reg_fault_clr),
      .reg_timestamp    (reg_timestamp),
      .prot_fault_status(prot_fault_status),
      .prot_first_fault (prot_first_fault),
      .prot_lost        (prot_lost),
      .prot_cap_value   (prot_cap_value),
      .prot_cap_time    (prot_cap_time)
  );

  // Reset in the first cycle
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @* if (!started) assume (!rst_n);

  // Inputs and outputs of the previous cycle
  reg        past_valid = 1'b0;
  reg        past_rst_n;
  reg [6:0]  past_fire;
  reg [111:0] past_value;
  reg [34:0] past_phase;
  reg [6:0]  past_clr;
  reg [31:0] past_time;
  reg [6:0]  past_status;
  reg [27:0] past_lost;
  reg [223:0] past_cap_value;
  reg [223:0] past_cap_time;
  always @(posedge clk) begin
    past_valid     <= 1'b1;
    past_rst_n     <= rst_n;
    past_fire      <= prot_fire;
    past_value     <= prot_fire_value;
    past_phase     <= prot_fire_phase;
    past_clr       <= reg_fault_clr;
    past_time      <= reg_timestamp;
    past_status    <= prot_fault_status;
    past_lost      <= prot_lost;
    past_cap_value <= prot_cap_value;
    past_cap_time  <= prot_cap_time;
  end

  wire checking = past_valid && past_rst_n && rst_n;

  genvar c;
  generate
    for (c = 0; c < 7; c = c + 1) begin : g_class
      wire was_set = past_status[c];
      wire fired = past_fire[c];
      wire cleared = past_clr[c];
      wire [3:0] lost_now = prot_lost[c*4+:4];
      wire [3:0] lost_before = past_lost[c*4+:4];
      wire [31:0] cap_now = prot_cap_value[c*32+:32];
      wire [31:0] cap_before = past_cap_value[c*32+:32];
      wire [31:0] expect_cap = {1'b1, 10'd0, past_phase[c*5+:5], past_value[c*16+:16]};

      always @(posedge clk) begin
        if (checking) begin
          // The first event of a class is captured, and so is an event that
          // meets the clear of its bit: the set wins
          if (fired && (!was_set || cleared)) begin
            assert (prot_fault_status[c]);
            assert (cap_now == expect_cap);
            assert (prot_cap_time[c*32+:32] == past_time);
          end

          // A full capture holds
          if (was_set && !cleared) begin
            assert (prot_fault_status[c]);
            assert (cap_now == cap_before);
            assert (prot_cap_time[c*32+:32] == past_cap_time[c*32+:32]);
          end

          // A clear without an event empties only its own class
          if (cleared && !fired) begin
            assert (!prot_fault_status[c]);
            assert (cap_now == 32'd0);
            assert (lost_now == 4'd0);
          end
          if (!cleared && !fired) assert (prot_fault_status[c] == was_set);

          // Lost events count while the capture is full and saturate at 15
          if (fired && was_set && !cleared)
            assert (lost_now == ((lost_before == 4'hF) ? 4'hF : lost_before + 4'd1));
          if (!fired && !cleared) assert (lost_now == lost_before);
          if (fired && cleared) assert (lost_now == 4'd0);
        end
      end
    end
  endgenerate

endmodule
