// APB slave rules of lvr_reg, bound into the unit for the proof
module lvr_reg_apb_fv (
    input wire        clk,
    input wire        rst_n,
    input wire        rst_apb_n,
    input wire [11:0] paddr,
    input wire        psel,
    input wire        penable,
    input wire        pwrite,
    input wire [31:0] pwdata,
    input wire [ 3:0] pstrb,
    input wire [31:0] prdata,
    input wire        pready,
    input wire        pslverr,
    input wire        reg_wr_s2,
    input wire [ 9:0] reg_waddr_s2,
    input wire [31:0] reg_wdata_s2
);

  // Reset in the first cycle. The transfer flops take the block's reset
  // input, and the synchronizer releases the internal reset two edges after
  // that input rises.
  reg started = 1'b0;
  reg [1:0] apb_high = 2'b00;
  always @(posedge clk) begin
    started  <= 1'b1;
    apb_high <= {apb_high[0], rst_apb_n};
  end
  always @* begin
    if (!started) assume (!rst_apb_n);
    if (rst_n) assume (rst_apb_n && (&apb_high));
  end

  // Previous cycle
  reg        past_valid = 1'b0;
  reg        past_psel;
  reg        past_penable;
  reg        past_pready;
  reg        past_pwrite;
  reg [11:0] past_paddr;
  reg [31:0] past_pwdata;
  reg [ 3:0] past_pstrb;
  always @(posedge clk) begin
    past_valid   <= 1'b1;
    past_psel    <= psel;
    past_penable <= penable;
    past_pready  <= pready;
    past_pwrite  <= pwrite;
    past_paddr   <= paddr;
    past_pwdata  <= pwdata;
    past_pstrb   <= pstrb;
  end

  // An APB4 requester: an access phase follows its setup phase with the
  // transfer held, and waits while PREADY is low
  wire in_access = psel & penable;
  wire was_setup = past_psel & ~past_penable;
  wire was_waiting = past_psel & past_penable & ~past_pready;
  always @* begin
    if (past_valid && in_access) assume (was_setup || was_waiting);
    if (past_valid && (was_setup || was_waiting)) begin
      assume (psel && penable);
      assume (paddr == past_paddr && pwrite == past_pwrite);
      assume (pwdata == past_pwdata && pstrb == past_pstrb);
    end
  end

  always @(posedge clk) begin
    // PREADY is low exactly while in reset
    assert (pready == rst_n);

    if (past_valid && rst_n) begin
      // PSLVERR and the write strobe only in an access phase
      if (pslverr) assert (in_access);
      if (reg_wr_s2) begin
        assert (in_access && pwrite);
        assert (reg_waddr_s2 == paddr[11:2]);
        assert (reg_wdata_s2 == pwdata);
        assert (&pstrb);
      end

      // A write or a refused transfer reads zero
      if (in_access && (pwrite || pslverr)) assert (prdata == 32'd0);

      // A partial write is refused
      if (in_access && pwrite && !(&pstrb)) assert (pslverr && !reg_wr_s2);
    end
  end

endmodule

bind lvr_reg lvr_reg_apb_fv u_apb_fv (.*);
