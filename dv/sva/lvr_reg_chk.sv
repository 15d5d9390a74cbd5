// Register file checks
module lvr_reg_chk #(
    parameter int NUM_RAILS  = 1,
    parameter int NUM_PHASES = 6
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 psel,
    input logic                                 penable,
    input logic                                 pwrite,
    input logic [                         11:0] paddr,
    input logic [                         31:0] pwdata,
    input logic [                          3:0] pstrb,
    input logic [                         31:0] prdata,
    input logic                                 pready,
    input logic                                 pslverr,
    input logic                                 irq,
    input logic [                          3:0] cvt_drop,
    input logic [                NUM_RAILS-1:0] comp_boundary,
    input logic [                NUM_RAILS-1:0] comp_swap_taken,
    input logic [             NUM_RAILS*96-1:0] reg_cfg_ref,
    input logic [             NUM_RAILS*33-1:0] reg_cfg_efe,
    input logic [             NUM_RAILS*68-1:0] reg_cfg_ff,
    input logic [             NUM_RAILS*50-1:0] reg_cfg_pwm,
    input logic [             NUM_RAILS*91-1:0] reg_cfg_phm,
    input logic [            NUM_RAILS*206-1:0] reg_cfg_prot,
    input logic [             NUM_RAILS*38-1:0] reg_cfg_isn,
    input logic [             NUM_RAILS*29-1:0] reg_cfg_bal,
    input logic [             NUM_RAILS*108-1:0] reg_cfg_nlt,
    input logic [                NUM_RAILS-1:0] nlt_event,
    input logic [                NUM_RAILS-1:0] nlt_overlap,
    input logic [                NUM_RAILS-1:0] nlt_blank,
    input logic [            NUM_PHASES*21-1:0] reg_isn_cal,
    input logic [            NUM_PHASES*10-1:0] reg_ph_ind,
    input logic [                         11:0] reg_tel_addr,
    input logic                                 reg_tel_wr,
    input logic [                         31:0] reg_tel_wdata,
    input logic                                 tel_irq,
    input logic [          2*NUM_RAILS*202-1:0] reg_bank,
    input logic [2*NUM_RAILS*NUM_PHASES*12-1:0] reg_bank_gs,
    input logic [                NUM_RAILS-1:0] reg_active_bank,
    input logic [                NUM_RAILS-1:0] reg_swap_pending,
    input logic [                NUM_RAILS-1:0] reg_commit_armed,
    input logic [                NUM_RAILS-1:0] reg_commit_pending,
    input logic [              NUM_RAILS*7-1:0] reg_fault_clr,
    input logic [              NUM_RAILS*9-1:0] reg_events,
    input logic [              NUM_RAILS*9-1:0] reg_event_status,
    input logic [                          3:0] reg_cvt_status,
    input logic [                         31:0] reg_irq_summary,
    input logic                                 reg_wr_s2,
    input logic [                          9:0] reg_waddr_s2,
    input logic [                         31:0] reg_wdata_s2
);

  localparam int R = NUM_RAILS;
  localparam int N = NUM_PHASES;
  localparam int CFG_W = 96 + 33 + 68 + 50 + 91 + 206 + 38 + 29 + 108;
  localparam int BANK_W = 202 + N * 12;

  // One edge of history is needed before the checks below mean anything
  logic started;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) started <= 1'b0;
    else started <= 1'b1;
  end

  // APB
  a_pready_is_reset :
  assert property (@(posedge clk) pready == rst_n);

  a_pslverr_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> (psel && penable));

  a_refused_read_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      (psel && penable && !pwrite && pslverr) |-> (prdata == 32'd0));

  a_write_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      (psel && penable && pwrite) |-> (prdata == 32'd0));

  a_partial_write_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      (psel && penable && pwrite && pstrb != 4'hF) |-> (pslverr && !reg_wr_s2));

  a_write_strobe_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_wr_s2 |-> (psel && penable && pwrite && pstrb == 4'hF && reg_waddr_s2 == paddr[11:2] &&
                     reg_wdata_s2 == pwdata));

  a_fault_clear_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      (reg_fault_clr != '0) |-> (psel && penable && pwrite));

  // Telemetry writes: one strobe in the access phase of a full-width write
  // to a window, carrying its address and data. lvr_tel drops the strobe
  // where its registered flags refuse the write.
  function automatic logic tel_window(input logic [11:0] addr);
    return (addr[11:6] == 6'h01) || (addr[11:8] >= 4'h6 && addr[11:8] < 4'h6 + R) ||
        (addr[11:6] == 6'h28);
  endfunction

  a_tel_addr_is_paddr :
  assert property (@(posedge clk) disable iff (!rst_n) psel |-> (reg_tel_addr == paddr));

  a_tel_wr_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_tel_wr |-> (psel && penable && pwrite && pstrb == 4'hF && tel_window(paddr) &&
                      reg_tel_wdata == pwdata));

  a_tel_write_strobed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (psel && penable && pwrite && !pslverr && tel_window(paddr)) |-> reg_tel_wr);

  a_tel_irq_in_summary :
  assert property (@(posedge clk) disable iff (!rst_n) reg_irq_summary[9] == tel_irq);

  // Live phase settings change only in the access phase of a write
  logic [N*31-1:0] phase_cfg_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) phase_cfg_q <= '0;
    else phase_cfg_q <= {reg_isn_cal, reg_ph_ind};
  end

  a_phase_cfg_by_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      (started && ({reg_isn_cal, reg_ph_ind} != phase_cfg_q)) |->
          $past(psel && penable && pwrite && !pslverr && paddr[11:8] == 4'h9));

  // Events win over a clear in the same cycle
  logic [R*9-1:0] events_q;
  logic [3:0] drop_q;
  logic irq_expect;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_q <= '0;
      drop_q <= '0;
      irq_expect <= 1'b0;
    end else begin
      events_q <= reg_events;
      drop_q <= cvt_drop;
      irq_expect <= |reg_irq_summary;
    end
  end

  a_event_sets_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      started |-> ((events_q & ~reg_event_status) == '0));

  a_drop_sets_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      started |-> ((drop_q & ~reg_cvt_status) == '0));

  // The interrupt is the registered OR of the summary
  a_irq_registered_or :
  assert property (@(posedge clk) disable iff (!rst_n) irq == irq_expect);

  a_irq_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !irq);

  // Transient blocks: 0x300 + 0x40 r, NLT_STATUS read-only at 0x20, and
  // nothing mapped past the last rail or the first ten words
  function automatic logic trans_unmapped(input logic [11:0] addr);
    return (addr[11:8] == 4'h3) && ((addr[7:6] >= R) || (addr[5:2] > 4'h9));
  endfunction

  a_trans_unmapped_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      (psel && penable && trans_unmapped(paddr)) |-> pslverr);

  a_nlt_status_write_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      (psel && penable && pwrite && paddr[11:8] == 4'h3 && paddr[5:0] == 6'h20) |-> pslverr);

  for (genvar r = 0; r < R; r++) begin : g_rail
    wire [CFG_W-1:0] cfg = {
      reg_cfg_ref[r*96+:96],
      reg_cfg_efe[r*33+:33],
      reg_cfg_ff[r*68+:68],
      reg_cfg_pwm[r*50+:50],
      reg_cfg_phm[r*91+:91],
      reg_cfg_prot[r*206+:206],
      reg_cfg_isn[r*38+:38],
      reg_cfg_bal[r*29+:29],
      reg_cfg_nlt[r*108+:108]
    };
    wire [BANK_W-1:0] bank0 = {reg_bank[(2*r)*202+:202], reg_bank_gs[(2*r)*N*12+:N*12]};
    wire [BANK_W-1:0] bank1 = {reg_bank[(2*r+1)*202+:202], reg_bank_gs[(2*r+1)*N*12+:N*12]};

    logic [CFG_W-1:0] cfg_q;
    logic [BANK_W-1:0] bank0_q;
    logic [BANK_W-1:0] bank1_q;
    logic apply_q;
    logic taken_q;
    logic active_q;
    logic lock0_q;
    logic lock1_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cfg_q <= '0;
        bank0_q <= '0;
        bank1_q <= '0;
        apply_q <= 1'b0;
        taken_q <= 1'b0;
        active_q <= 1'b0;
        lock0_q <= 1'b1;
        lock1_q <= 1'b1;
      end else begin
        cfg_q <= cfg;
        bank0_q <= bank0;
        bank1_q <= bank1;
        apply_q <= comp_boundary[r] && reg_commit_armed[r];
        taken_q <= comp_swap_taken[r] && reg_swap_pending[r];
        active_q <= reg_active_bank[r];
        lock0_q <= reg_swap_pending[r] || !reg_active_bank[r];
        lock1_q <= reg_swap_pending[r] || reg_active_bank[r];
      end
    end

    // Committed copies change only at a boundary with a commit armed
    a_commit_at_boundary :
    assert property (@(posedge clk) disable iff (!rst_n) (started && (cfg != cfg_q)) |-> apply_q);

    a_armed_means_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
        reg_commit_armed[r] |-> reg_commit_pending[r]);

    // Transient status and events of the rail
    a_nlt_event_bit :
    assert property (@(posedge clk) disable iff (!rst_n) reg_events[r*9+7] == nlt_event[r]);

    a_nlt_status_state :
    assert property (@(posedge clk) disable iff (!rst_n)
        (started && psel && penable && !pwrite && !pslverr && paddr == 12'h320 + 12'h040 * r) |->
            (prdata[1:0] == $past({nlt_blank[r], nlt_overlap[r] && !nlt_blank[r]})));

    a_no_back_to_back_commit :
    assert property (@(posedge clk) disable iff (!rst_n) apply_q |-> !reg_commit_armed[r]);

    // The active bank, and both banks while a swap is pending, never change
    a_bank0_locked :
    assert property (@(posedge clk) disable iff (!rst_n)
        (started && lock0_q) |-> (bank0 == bank0_q));

    a_bank1_locked :
    assert property (@(posedge clk) disable iff (!rst_n)
        (started && lock1_q) |-> (bank1 == bank1_q));

    a_swap_flips_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        started |-> ((reg_active_bank[r] != active_q) == taken_q));

    a_taken_while_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
        comp_swap_taken[r] |-> reg_swap_pending[r]);
  end

endmodule

bind lvr_reg lvr_reg_chk #(
    .NUM_RAILS (NUM_RAILS),
    .NUM_PHASES(NUM_PHASES)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pstrb(pstrb),
    .pwdata(pwdata),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .irq(irq),
    .cvt_drop(cvt_drop),
    .comp_boundary(comp_boundary),
    .comp_swap_taken(comp_swap_taken),
    .reg_cfg_ref(reg_cfg_ref),
    .reg_cfg_efe(reg_cfg_efe),
    .reg_cfg_ff(reg_cfg_ff),
    .reg_cfg_pwm(reg_cfg_pwm),
    .reg_cfg_phm(reg_cfg_phm),
    .reg_cfg_prot(reg_cfg_prot),
    .reg_cfg_isn(reg_cfg_isn),
    .reg_cfg_bal(reg_cfg_bal),
    .reg_cfg_nlt(reg_cfg_nlt),
    .nlt_event(nlt_event),
    .nlt_overlap(nlt_overlap),
    .nlt_blank(nlt_blank),
    .reg_isn_cal(reg_isn_cal),
    .reg_ph_ind(reg_ph_ind),
    .reg_tel_addr(reg_tel_addr),
    .reg_tel_wr(reg_tel_wr),
    .reg_tel_wdata(reg_tel_wdata),
    .tel_irq(tel_irq),
    .reg_bank(reg_bank),
    .reg_bank_gs(reg_bank_gs),
    .reg_active_bank(reg_active_bank),
    .reg_swap_pending(reg_swap_pending),
    .reg_commit_armed(reg_commit_armed),
    .reg_commit_pending(reg_commit_pending),
    .reg_fault_clr(reg_fault_clr),
    .reg_events(reg_events),
    .reg_event_status(reg_event_status),
    .reg_cvt_status(reg_cvt_status),
    .reg_irq_summary(reg_irq_summary),
    .reg_wr_s2(reg_wr_s2),
    .reg_waddr_s2(reg_waddr_s2),
    .reg_wdata_s2(reg_wdata_s2)
);
