// One bank and one gain set per sample: every pass of a window reads the
// context loaded at its boundary, and that context is the set of the bank in
// use there, the discontinuous set while the rail asks for it and the
// phase-count set otherwise. Bound into lvr_comp for the proof.
module lvr_comp_bank_fv #(
    parameter integer NUM_RAILS = 2,
    parameter integer BANK_W = 202,
    parameter integer KP_DCM = 148
) (
    input wire                        clk,
    input wire                        rst_n,
    input wire [2*NUM_RAILS*BANK_W-1:0] reg_bank,
    input wire [       NUM_RAILS-1:0] rail_dcm_req,
    input wire [       NUM_RAILS-1:0] reg_active_bank,
    input wire [       NUM_RAILS-1:0] comp_boundary,
    input wire [       NUM_RAILS-1:0] comp_swap_taken,
    input wire [                 9:0] win_pipe,
    input wire [                 1:0] ctx_rail,
    input wire [                17:0] ctx_kp,
    input wire [                17:0] ctx_ki,
    input wire [                17:0] ctx_kd,
    input wire [                17:0] ctx_pole,
    input wire [                17:0] mac_coef,
    input wire                        ctx_dcm,
    input wire [NUM_RAILS*2*3*18-1:0] scl_gain
);

  localparam integer SET_W = 54;

  // Reset in the first cycle
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @* if (!started) assume (!rst_n);

  // Set of the bank in use at a boundary: the other bank when a swap is
  // taken, and its discontinuous words when the rail asks for that set
  reg [SET_W-1:0] expect_gain;
  reg             expect_dcm;
  integer rail;
  integer bank;
  always @* begin
    expect_gain = {SET_W{1'b0}};
    expect_dcm  = 1'b0;
    for (rail = 0; rail < NUM_RAILS; rail = rail + 1) begin
      if (comp_boundary[rail]) begin
        bank = (reg_active_bank[rail] ^ comp_swap_taken[rail]) ? 1 : 0;
        expect_dcm = rail_dcm_req[rail];
        expect_gain = rail_dcm_req[rail] ? reg_bank[(2*rail+bank)*BANK_W+KP_DCM+:SET_W] :
            scl_gain[(2*rail+bank)*SET_W+:SET_W];
      end
    end
  end

  reg             past_valid = 1'b0;
  reg [SET_W-1:0] past_expect;
  reg             past_expect_dcm;
  reg [     71:0] past_ctx;
  reg [      1:0] past_rail;
  always @(posedge clk) begin
    past_valid  <= 1'b1;
    past_expect <= expect_gain;
    past_expect_dcm <= expect_dcm;
    past_ctx    <= {ctx_pole, ctx_kd, ctx_ki, ctx_kp};
    past_rail   <= ctx_rail;
  end

  always @(posedge clk) begin
    if (past_valid && rst_n) begin
      // The first pass takes the set of the boundary's bank
      if (win_pipe[0]) begin
        assert ({ctx_kd, ctx_ki, ctx_kp} == past_expect);
        assert (ctx_dcm == past_expect_dcm);
      end

      // The context holds through the window
      if (|win_pipe[4:1]) begin
        assert ({ctx_pole, ctx_kd, ctx_ki, ctx_kp} == past_ctx);
        assert (ctx_rail == past_rail);
      end

      // Every pass reads the context and nothing else
      if (win_pipe[0] || win_pipe[1]) assert (mac_coef == ctx_pole);
      if (win_pipe[2]) assert (mac_coef == ctx_kd);
      if (win_pipe[3]) assert (mac_coef == ctx_ki);
      if (win_pipe[4]) assert (mac_coef == ctx_kp);

      // One boundary at a time, never inside a window
      assert ((comp_boundary & (comp_boundary - 1'b1)) == {NUM_RAILS{1'b0}});
      if (|comp_boundary) assert (win_pipe[3:0] == 4'd0);
    end
  end

endmodule

bind lvr_comp lvr_comp_bank_fv #(
    .NUM_RAILS(NUM_RAILS)
) u_bank_fv (
    .clk            (clk),
    .rst_n          (rst_n),
    .reg_bank       (reg_bank),
    .rail_dcm_req   (rail_dcm_req),
    .ctx_dcm        (ctx_dcm),
    .reg_active_bank(reg_active_bank),
    .comp_boundary  (comp_boundary),
    .comp_swap_taken(comp_swap_taken),
    .win_pipe       (win_pipe),
    .ctx_rail       (ctx_rail),
    .ctx_kp         (ctx_kp),
    .ctx_ki         (ctx_ki),
    .ctx_kd         (ctx_kd),
    .ctx_pole       (ctx_pole),
    .mac_coef       (mac_coef),
    .scl_gain       (scl_gain)
);
