// lvr_reg unit testbench: rail transient block, its commit, NLT_STATUS and
// the STATUS bits of the transient response and the phase manager
module tb_reg;
  parameter int NUM_RAILS = 1;
  parameter int NUM_PHASES = 6;
  parameter string BUILD = "small";

  localparam int R = NUM_RAILS;
  localparam int N = NUM_PHASES;
  localparam int CNLT_W = 108;
  localparam int CFF_W = 68;
  localparam int CPHM_W = 91;
  localparam int LL_LSB = 48;
  localparam int AUTO_LSB = 16;

  // Register map of the specification
  localparam logic [11:0] TRANS_BASE = 12'h300;
  localparam logic [11:0] TRANS_STRIDE = 12'h040;
  localparam logic [11:0] RAIL_BASE = 12'h100;
  localparam logic [11:0] RAIL_STRIDE = 12'h100;
  localparam logic [11:0] STATUS = 12'h090;
  localparam logic [11:0] IRQ_MASK = 12'h094;
  localparam logic [11:0] COMMIT = 12'h084;
  localparam logic [31:0] NLT_EVENT = 32'h0000_8000;
  localparam logic [31:0] PHM_FAST = 32'h0001_0000;

  localparam int NUM_TRANS = 10;
  localparam logic [31:0] TRANS_RESET[NUM_TRANS] = '{
      32'h00FF_FF04,
      32'h0005_0028,
      32'h0005_0028,
      32'h0000_1893,
      32'h0004_0000,
      32'h0401_0010,
      32'h1400_1E00,
      32'h0006_3000,
      32'h0000_0000,
      32'h0000_0096
  };
  localparam logic [31:0] TRANS_MASK[NUM_TRANS] = '{
      32'h0FFF_FF0F,
      32'h01FF_01FF,
      32'h01FF_01FF,
      32'h0000_FFFF,
      32'h000F_FFFF,
      32'hFFF1_F1F1,
      32'hFFFF_FFFF,
      32'h000F_FFFF,
      32'h0000_0000,
      32'hFFFF_FFFF
  };
  localparam logic [5:0] NLT_STATUS = 6'h20;
  localparam int STATUS_WORD = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic [11:0] paddr = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = 4'hF;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;
  logic [R-1:0] boundary = '0;
  logic [R-1:0] nlt_overlap = '0;
  logic [R-1:0] nlt_blank = '0;
  logic [R-1:0] nlt_event = '0;
  logic [R-1:0] phm_fast = '0;
  logic [R*5-1:0] phm_count = '0;
  wire [R*CNLT_W-1:0] cfg_nlt;
  wire [R*CFF_W-1:0] cfg_ff;
  wire [R*CPHM_W-1:0] cfg_phm;

  lvr_reg #(
      .NUM_RAILS (R),
      .NUM_PHASES(N)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .rst_apb_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(3'b0),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .eadc_ok(1'b0),
      .eadc_chan('0),
      .iadc_ok(1'b0),
      .iadc_data('0),
      .iadc_chan('0),
      .tadc_ok(1'b0),
      .tadc_data('0),
      .tadc_chan('0),
      .cvt_drop('0),
      .efe_valid(1'b0),
      .efe_rail('0),
      .efe_sat(1'b0),
      .efe_outlier(1'b0),
      .ref_dac('0),
      .ref_state('0),
      .ref_prebias('0),
      .ref_de('0),
      .comp_boundary(boundary),
      .comp_swap_ready('0),
      .comp_swap_taken('0),
      .comp_valid(1'b0),
      .comp_rail('0),
      .comp_u('0),
      .comp_run(1'b0),
      .comp_clamp_hi('0),
      .comp_clamp_lo('0),
      .comp_dcm('0),
      .comp_overrun('0),
      .comp_dsat('0),
      .ff_valid(1'b0),
      .ff_rail('0),
      .ff_ton('0),
      .ff_run(1'b0),
      .ff_vin('0),
      .phm_active('0),
      .phm_offset('0),
      .phm_ramping('0),
      .phm_count(phm_count),
      .phm_fast(phm_fast),
      .pwm_ph_ton_valid('0),
      .pwm_ph_ton('0),
      .pwm_de('0),
      .pwm_stale('0),
      .prot_state('0),
      .prot_run('0),
      .prot_phase_fault('0),
      .prot_fault_status('0),
      .prot_first_fault('0),
      .prot_lost('0),
      .prot_cap_value('0),
      .prot_cap_time('0),
      .prot_retry_count('0),
      .isn_valid(1'b0),
      .isn_phase('0),
      .isn_mid('0),
      .isn_phase_i('0),
      .isn_total('0),
      .isn_count('0),
      .isn_unexp('0),
      .isn_overrun('0),
      .isn_temp_err('0),
      .bal_trim('0),
      .nlt_overlap(nlt_overlap),
      .nlt_blank(nlt_blank),
      .nlt_event(nlt_event),
      .tel_rdata('0),
      .tel_map(1'b0),
      .tel_wable(1'b0),
      .tel_irq(1'b0),
      .reg_cfg_ref(),
      .reg_cfg_efe(),
      .reg_cfg_ff(cfg_ff),
      .reg_cfg_pwm(),
      .reg_cfg_phm(cfg_phm),
      .reg_cfg_prot(),
      .reg_cfg_isn(),
      .reg_cfg_bal(),
      .reg_cfg_nlt(cfg_nlt),
      .reg_isn_cal(),
      .reg_ph_ind(),
      .reg_bank(),
      .reg_bank_gs(),
      .reg_active_bank(),
      .reg_swap_pending(),
      .reg_commit_armed(),
      .reg_rail_en(),
      .reg_phase_map(),
      .reg_phase_en(),
      .reg_fault_clr(),
      .reg_timestamp(),
      .reg_tel_addr(),
      .reg_tel_wr(),
      .reg_tel_wdata()
  );

  string first_error;
  int errors;
  logic [31:0] pattern_set[4] = '{32'hFFFF_FFFF, 32'h5A5A_5A5A, 32'hA5A5_A5A5, 32'h0000_0000};

  function automatic void expect_that(bit ok, string what);
    if (!ok) begin
      if (errors == 0) first_error = what;
      errors++;
    end
  endfunction

  function automatic logic [11:0] trans_addr(int rail, logic [5:0] offset);
    return TRANS_BASE + TRANS_STRIDE * 12'(rail) + 12'(offset);
  endfunction

  function automatic logic [11:0] rail_addr(int rail, logic [11:0] offset);
    return RAIL_BASE + RAIL_STRIDE * 12'(rail) + offset;
  endfunction

  // Committed buses as the specification lays them out from the words
  function automatic logic [CNLT_W-1:0] nlt_bus(logic [31:0] ctrl, logic [31:0] under,
                                                logic [31:0] over, logic [31:0] path,
                                                logic [31:0] cout);
    return {cout[31:16], cout[15:0], ctrl[27:24], path[15:0], over[24:16], over[8:0], under[24:16], under[8:0],
            ctrl[23:16], ctrl[15:8], ctrl[3:1], ctrl[0]};
  endfunction

  function automatic logic [CPHM_W-AUTO_LSB-1:0] auto_bus(logic [31:0] auto, logic [31:0] thr,
                                                         logic [31:0] cap);
    return {cap[19:16], cap[15:0], thr[31:16], thr[15:0], auto[31:20], auto[16:12], auto[8:4],
            auto[0]};
  endfunction

  task automatic transfer(input logic [11:0] addr, input bit write, input logic [31:0] data,
                          input logic [3:0] strobe, output logic [31:0] rdata, output bit err);
    @(negedge clk);
    paddr = addr;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    pwdata = data;
    pstrb = strobe;
    @(negedge clk);
    penable = 1'b1;
    rdata = prdata;
    err = pslverr;
    @(posedge clk);
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pstrb = 4'hF;
  endtask

  task automatic write_word(input logic [11:0] addr, input logic [31:0] data, input bit refused = 0,
                            input logic [3:0] strobe = 4'hF);
    logic [31:0] rdata;
    bit err;
    transfer(addr, 1'b1, data, strobe, rdata, err);
    expect_that(err == refused, $sformatf("write of 0x%03h: PSLVERR %0d, expected %0d", addr, err,
                                          refused));
  endtask

  task automatic check_word(input logic [11:0] addr, input logic [31:0] value,
                            input bit refused = 0);
    logic [31:0] rdata;
    bit err;
    transfer(addr, 1'b0, 32'd0, 4'hF, rdata, err);
    expect_that(err == refused && rdata == value,
                $sformatf("read of 0x%03h: 0x%08h PSLVERR %0d, expected 0x%08h PSLVERR %0d", addr,
                          rdata, err, value, refused));
  endtask

  typedef enum {
    LINE_BOUNDARY,
    LINE_EVENT,
    LINE_FAST
  } line_t;

  task automatic pulse(input line_t line, input int rail, input int count = 1);
    repeat (count) begin
      @(negedge clk);
      case (line)
        LINE_BOUNDARY: boundary[rail] = 1'b1;
        LINE_EVENT: nlt_event[rail] = 1'b1;
        default: phm_fast[rail] = 1'b1;
      endcase
      @(negedge clk);
      boundary = '0;
      nlt_event = '0;
      phm_fast = '0;
    end
  endtask

  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    boundary = '0;
    nlt_overlap = '0;
    nlt_blank = '0;
    nlt_event = '0;
    phm_fast = '0;
    phm_count = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
  endtask

  task automatic report(string name);
    if (errors == 0) $display("RESULT reg_%s_%s PASS", BUILD, name);
    else $display("RESULT reg_%s_%s FAIL %s (%0d in all)", BUILD, name, first_error, errors);
    errors = 0;
    first_error = "";
  endtask

  // Reset values of the words and of the committed buses
  task automatic case_reset_values();
    reset_dut();
    for (int r = 0; r < R; r++) begin
      for (int k = 0; k < NUM_TRANS; k++) check_word(trans_addr(r, 6'(4 * k)), TRANS_RESET[k]);
      expect_that(cfg_nlt[r*CNLT_W+:CNLT_W] ==
                      nlt_bus(TRANS_RESET[0], TRANS_RESET[1], TRANS_RESET[2], TRANS_RESET[3], TRANS_RESET[9]),
                  $sformatf("rail %0d: committed NLT fields at reset", r));
      expect_that(cfg_ff[r*CFF_W+LL_LSB+:CFF_W-LL_LSB] == {TRANS_RESET[4][19:16], TRANS_RESET[4][15:0]},
                  $sformatf("rail %0d: committed load-line fields at reset", r));
      expect_that(cfg_phm[r*CPHM_W+AUTO_LSB+:CPHM_W-AUTO_LSB] ==
                      auto_bus(TRANS_RESET[5], TRANS_RESET[6], TRANS_RESET[7]),
                  $sformatf("rail %0d: committed phase-count fields at reset", r));
    end
    report("trans_reset_values");
  endtask

  // Writable bits, refused accesses and the unmapped rest of the window
  task automatic case_access();
    reset_dut();
    for (int r = 0; r < R; r++) begin
      for (int k = 0; k < NUM_TRANS; k++) begin
        logic [11:0] addr = trans_addr(r, 6'(4 * k));
        if (k == STATUS_WORD) continue;
        foreach (pattern_set[p]) begin
          write_word(addr, pattern_set[p]);
          check_word(addr, pattern_set[p] & TRANS_MASK[k]);
        end
        write_word(addr, ~TRANS_RESET[k], 1'b1, 4'h7);
        check_word(addr, 32'd0);
      end
      write_word(trans_addr(r, NLT_STATUS), 32'hFFFF_FFFF, 1'b1);
      for (int offset = 'h28; offset < 'h40; offset += 4) begin
        check_word(trans_addr(r, 6'(offset)), 32'd0, 1'b1);
        write_word(trans_addr(r, 6'(offset)), 32'hFFFF_FFFF, 1'b1);
      end
    end
    for (int addr = int'(trans_addr(R, 6'h00)); addr < 'h400; addr += 4)
      check_word(12'(addr), 32'd0, 1'b1);
    report("trans_access");
  endtask

  // The rail's COMMIT moves the transient shadows at its own boundary only
  task automatic case_commit();
    logic [31:0] words[NUM_TRANS];
    reset_dut();
    for (int r = 0; r < R; r++) begin
      for (int k = 0; k < NUM_TRANS; k++) begin
        if (k == STATUS_WORD) continue;
        words[k] = ($urandom() | 32'h1) & TRANS_MASK[k];
        write_word(trans_addr(r, 6'(4 * k)), words[k]);
      end
      pulse(LINE_BOUNDARY, r);
      expect_that(cfg_nlt[r*CNLT_W+:CNLT_W] ==
                      nlt_bus(TRANS_RESET[0], TRANS_RESET[1], TRANS_RESET[2], TRANS_RESET[3], TRANS_RESET[9]),
                  $sformatf("rail %0d: NLT fields moved without a commit", r));
      write_word(rail_addr(r, COMMIT), 32'd1);
      for (int other = 0; other < R; other++) if (other != r) pulse(LINE_BOUNDARY, other);
      expect_that(cfg_nlt[r*CNLT_W] == TRANS_RESET[0][0],
                  $sformatf("rail %0d: NLT fields moved at another rail's boundary", r));
      pulse(LINE_BOUNDARY, r);
      expect_that(cfg_nlt[r*CNLT_W+:CNLT_W] == nlt_bus(words[0], words[1], words[2], words[3], words[9]),
                  $sformatf("rail %0d: committed NLT fields 0x%018h", r, cfg_nlt[r*CNLT_W+:CNLT_W]));
      expect_that(cfg_ff[r*CFF_W+LL_LSB+:CFF_W-LL_LSB] == {words[4][19:16], words[4][15:0]},
                  $sformatf("rail %0d: committed load-line fields", r));
      expect_that(cfg_phm[r*CPHM_W+AUTO_LSB+:CPHM_W-AUTO_LSB] == auto_bus(words[5], words[6], words[7]),
                  $sformatf("rail %0d: committed phase-count fields", r));
      for (int other = 0; other < R; other++)
        if (other > r)
          expect_that(cfg_nlt[other*CNLT_W+:CNLT_W] ==
                          nlt_bus(TRANS_RESET[0], TRANS_RESET[1], TRANS_RESET[2], TRANS_RESET[3], TRANS_RESET[9]),
                      $sformatf("rail %0d: commit of rail %0d moved its fields", other, r));
    end
    report("trans_commit");
  endtask

  // NLT_STATUS, the NLT_EVENT and PHM_FAST bits, their interrupt and the count
  task automatic case_status();
    reset_dut();
    for (int r = 0; r < R; r++) begin
      phm_count[r*5+:5] = 5'(3 + r);
      nlt_blank[r] = 1'b1;
      check_word(trans_addr(r, NLT_STATUS), {11'd0, 5'(3 + r), 8'd0, 6'd0, 2'd2});
      nlt_blank[r] = 1'b0;
      nlt_overlap[r] = 1'b1;
      pulse(LINE_EVENT, r, 2);
      check_word(trans_addr(r, NLT_STATUS), {11'd0, 5'(3 + r), 8'd2, 6'd0, 2'd1});
      check_word(rail_addr(r, STATUS), NLT_EVENT);
      nlt_overlap[r] = 1'b0;
      pulse(LINE_FAST, r);
      check_word(rail_addr(r, STATUS), NLT_EVENT | PHM_FAST);
      for (int other = 0; other < R; other++)
        if (other != r) check_word(rail_addr(other, STATUS), 32'd0);
      expect_that(!irq, "interrupt without a mask bit");
      write_word(rail_addr(r, IRQ_MASK), PHM_FAST);
      @(negedge clk);
      expect_that(irq, "no interrupt for a masked-in PHM_FAST");
      write_word(rail_addr(r, STATUS), PHM_FAST);
      @(negedge clk);
      expect_that(!irq, "interrupt stays after PHM_FAST was cleared");
      write_word(rail_addr(r, IRQ_MASK), 32'd0);

      // clearing NLT_EVENT clears the count
      write_word(rail_addr(r, STATUS), NLT_EVENT);
      check_word(rail_addr(r, STATUS), 32'd0);
      check_word(trans_addr(r, NLT_STATUS), {11'd0, 5'(3 + r), 8'd0, 6'd0, 2'd0});

      // an event in the cycle of the clear keeps the bit and counts one
      fork
        write_word(rail_addr(r, STATUS), NLT_EVENT);
        begin
          @(negedge clk);
          @(negedge clk);
          nlt_event[r] = 1'b1;
          @(negedge clk);
          nlt_event[r] = 1'b0;
        end
      join
      check_word(rail_addr(r, STATUS), NLT_EVENT);
      check_word(trans_addr(r, NLT_STATUS), {11'd0, 5'(3 + r), 8'd1, 6'd0, 2'd0});

      // the count saturates
      pulse(LINE_EVENT, r, 300);
      check_word(trans_addr(r, NLT_STATUS), {11'd0, 5'(3 + r), 8'd255, 6'd0, 2'd0});
      write_word(rail_addr(r, STATUS), NLT_EVENT);
      phm_count[r*5+:5] = 5'd0;
    end
    report("status_events");
  endtask

  initial begin
    int seed;
    errors = 0;
    first_error = "";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    case_reset_values();
    case_access();
    case_commit();
    case_status();
    $finish;
  end

endmodule
