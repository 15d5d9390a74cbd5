`default_nettype none

// Telemetry and loop identification. Every 128-cycle frame a fixed list of
// operations samples each phase's current and each rail's Vout, Iout, Vin,
// Pout and Pin into window sums and integrates Pin into the energy. All of
// it, and the loop identification's correlator terms and injection, run
// through one pipeline: operand select, sine table, an 18x18 multiplier in
// two stages, then one 40-bit adder; loop identification issues first.
module lvr_tel #(
    parameter integer NUM_RAILS  = 1,
    parameter integer NUM_PHASES = 6
) (
    clk,
    rst_n,
    rst_apb_n,
    efe_valid,
    efe_rail,
    efe_err,
    ref_dac,
    ff_vin,
    ff_vin_valid,
    isn_valid,
    isn_rail,
    isn_phase,
    isn_retire,
    isn_mid,
    isn_avg,
    isn_duty,
    isn_total,
    isn_total_valid,
    isn_phase_i,
    pwm_period,
    prot_run,
    prot_fault_status,
    comp_swap_taken,
    nlt_hold,
    reg_timestamp,
    reg_tel_addr,
    reg_tel_wr,
    reg_tel_wdata,
    tel_inj,
    tel_rdata,
    tel_map,
    tel_wable,
    tel_irq
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lvr_params.vh"
  `include "lvr_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer R = NUM_RAILS;
  localparam integer N = NUM_PHASES;
  localparam integer RAIL_W = (R > 1) ? $clog2(R) : 1;
  localparam integer AW = LVR_APB_AW;
  localparam integer DW = LVR_APB_DW;
  localparam integer ACC_W = LVR_ACC_W;
  localparam integer ERR_W = LVR_ERR_W;
  localparam integer OP_W = 18;
  localparam integer PROD_W = 2 * OP_W;
  localparam integer VAL_W = 20;
  localparam integer AVG_W = 26;
  localparam integer FRAME_W = 7;
  localparam integer IDX_W = LVR_PH_CH_W;
  localparam integer KIND_W = 4;
  localparam integer ROP_W = 3;
  localparam integer K_W = 10;
  localparam integer SINE_W = 15;
  localparam integer WIN_W = 4;
  localparam integer NQ = 5;
  localparam integer NSEL = 8;
  localparam integer NLID = 5;
  localparam integer STAT_W = 4;
  localparam integer RMAX = 2;
  localparam integer CAUSE_W = 3;
  localparam integer RUN_W = 22;

  // Operation kinds
  localparam [KIND_W-1:0] K_PROD = 4'd0;
  localparam [KIND_W-1:0] K_IPH = 4'd1;
  localparam [KIND_W-1:0] K_VOUT = 4'd2;
  localparam [KIND_W-1:0] K_IOUT = 4'd3;
  localparam [KIND_W-1:0] K_VIN = 4'd4;
  localparam [KIND_W-1:0] K_POUT = 4'd5;
  localparam [KIND_W-1:0] K_PIN = 4'd6;
  localparam [KIND_W-1:0] K_ELO = 4'd7;
  localparam [KIND_W-1:0] K_EHI = 4'd8;
  localparam [KIND_W-1:0] K_INJ = 4'd9;
  localparam [KIND_W-1:0] K_CS = 4'd10;
  localparam [KIND_W-1:0] K_CC = 4'd11;
  localparam [KIND_W-1:0] K_ES = 4'd12;
  localparam [KIND_W-1:0] K_EC = 4'd13;
  localparam [KIND_W-1:0] K_NONE = 4'd15;
  localparam [ROP_W-1:0] ROP_LAST = 3'd6;
  localparam integer PH_TOP = N - 1;
  localparam integer RAIL_TOP = R - 1;
  localparam [IDX_W-1:0] PH_LAST = PH_TOP[IDX_W-1:0];
  localparam [RAIL_W-1:0] RAIL_LAST = RAIL_TOP[RAIL_W-1:0];

  // Frame list stages
  localparam [1:0] L_PROD = 2'd0;
  localparam [1:0] L_IPH = 2'd1;
  localparam [1:0] L_RAIL = 2'd2;
  localparam [1:0] L_DONE = 2'd3;

  // Global words at 0x040
  localparam [3:0] G_CMD = 4'd0;
  localparam [3:0] G_CFG = 4'd1;
  localparam [3:0] G_FREQ = 4'd2;
  localparam [3:0] G_AMP = 4'd3;
  localparam [3:0] G_STATUS = 4'd4;
  localparam [3:0] G_MASK = 4'd5;
  localparam [3:0] G_STATE = 4'd6;
  localparam [3:0] G_COUNT = 4'd7;

  input wire clk;
  input wire rst_n;
  input wire rst_apb_n;
  input wire efe_valid;
  input wire [LVR_RAIL_CH_W-1:0] efe_rail;
  input wire [ERR_W-1:0] efe_err;
  input wire [R*LVR_DAC_W-1:0] ref_dac;
  input wire [R*LVR_VIN_W-1:0] ff_vin;
  input wire [R-1:0] ff_vin_valid;
  input wire isn_valid;
  input wire [LVR_RAIL_CH_W-1:0] isn_rail;
  input wire [LVR_PH_CH_W-1:0] isn_phase;
  input wire isn_retire;
  input wire [LVR_I_W-1:0] isn_mid;
  input wire [LVR_I_W-1:0] isn_avg;
  input wire [LVR_DUTYQ_W-1:0] isn_duty;
  input wire [R*LVR_ITOT_W-1:0] isn_total;
  input wire [R-1:0] isn_total_valid;
  input wire [N*LVR_I_W-1:0] isn_phase_i;
  input wire [R*LVR_PER_W-1:0] pwm_period;
  input wire [R-1:0] prot_run;
  input wire [R*LVR_NCLASS-1:0] prot_fault_status;
  input wire [R-1:0] comp_swap_taken;
  input wire [R-1:0] nlt_hold;
  input wire [LVR_TS_W-1:0] reg_timestamp;
  input wire [AW-1:0] reg_tel_addr;
  input wire reg_tel_wr;
  input wire [DW-1:0] reg_tel_wdata;
  output wire [R*LVR_INJ_W-1:0] tel_inj;
  output reg [DW-1:0] tel_rdata;
  output reg tel_map;
  output reg tel_wable;
  output reg tel_irq;

  // Frames
  reg [FRAME_W-1:0] tel_frame_cnt;
  wire tel_frame_start = (tel_frame_cnt == {FRAME_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tel_frame_cnt <= {FRAME_W{1'b0}};
    end else begin
      tel_frame_cnt <= tel_frame_cnt + 1'b1;
    end
  end

  // Register decode
  wire [5:0] tel_word = reg_tel_addr[7:2];
  wire tel_lid_hit = reg_tel_addr[AW-1:6] == LVR_A_TEL_LID_BASE[AW-1:6];
  wire tel_ph_hit = reg_tel_addr[AW-1:6] == LVR_A_TEL_PH_BASE[AW-1:6];
  wire [R-1:0] tel_rail_hit;
  wire tel_wr = reg_tel_wr && tel_map && tel_wable;
  wire tel_glb_wr = tel_wr && tel_lid_hit;
  wire tel_wr_cmd = tel_glb_wr && (tel_word[3:0] == G_CMD);
  wire tel_wr_status = tel_glb_wr && (tel_word[3:0] == G_STATUS);
  wire tel_wr_mask = tel_glb_wr && (tel_word[3:0] == G_MASK);
  wire tel_cmd_snap = tel_wr_cmd && reg_tel_wdata[0];

  // The start and abort commands act one cycle after their write, which keeps
  // the APB address off the loop identification's state paths.
  reg tel_cmd_start;
  reg tel_cmd_abort;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tel_cmd_start <= 1'b0;
      tel_cmd_abort <= 1'b0;
    end else begin
      tel_cmd_start <= tel_wr_cmd && reg_tel_wdata[1];
      tel_cmd_abort <= tel_wr_cmd && reg_tel_wdata[2];
    end
  end

  // Snapshot request, taken at the next frame start
  reg  tel_snap_pending;
  wire tel_snap_take = tel_frame_start && tel_snap_pending;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tel_snap_pending <= 1'b0;
    end else if (tel_cmd_snap) begin
      tel_snap_pending <= 1'b1;
    end else if (tel_frame_start) begin
      tel_snap_pending <= 1'b0;
    end
  end

  // Loop identification
  wire lid_job;
  wire lid_job_inj;
  wire lid_job_corr;
  wire [ERR_W-1:0] lid_c;
  wire [ERR_W-1:0] lid_e;
  wire [K_W-1:0] lid_k;
  wire [K_W-1:0] lid_k_next;
  wire [15:0] lid_amp;
  wire [16:0] lid_cfg;
  wire [23:0] lid_freq;
  wire [1:0] lid_state;
  wire [RAIL_W-1:0] lid_rail;
  wire lid_corr;
  wire [CAUSE_W-1:0] lid_cause;
  wire [RUN_W-1:0] lid_count;
  wire [4*ACC_W-1:0] lid_sums;
  wire lid_done;
  wire lid_abort;
  wire [NLID-1:0] lid_acc_sel;
  wire [ACC_W-1:0] lid_acc_base;
  wire [ACC_W-1:0] acc_sum_s4;

  lvr_tel_lid #(
      .NUM_RAILS(R)
  ) u_lid (
      .clk(clk),
      .rst_n(rst_n),
      .efe_valid(efe_valid),
      .efe_rail(efe_rail),
      .efe_err(efe_err),
      .prot_run(prot_run),
      .prot_fault_status(prot_fault_status),
      .comp_swap_taken(comp_swap_taken),
      .nlt_hold(nlt_hold),
      .wr_cfg(tel_glb_wr && (tel_word[3:0] == G_CFG)),
      .wr_freq(tel_glb_wr && (tel_word[3:0] == G_FREQ)),
      .wr_amp(tel_glb_wr && (tel_word[3:0] == G_AMP)),
      .wr_data(reg_tel_wdata),
      .cmd_start(tel_cmd_start),
      .cmd_abort(tel_cmd_abort),
      .acc_sel(lid_acc_sel),
      .acc_sum(acc_sum_s4),
      .acc_base(lid_acc_base),
      .lid_job(lid_job),
      .lid_job_inj(lid_job_inj),
      .lid_job_corr(lid_job_corr),
      .lid_c(lid_c),
      .lid_e(lid_e),
      .lid_k(lid_k),
      .lid_k_next(lid_k_next),
      .lid_amp(lid_amp),
      .lid_cfg(lid_cfg),
      .lid_freq(lid_freq),
      .lid_state(lid_state),
      .lid_rail(lid_rail),
      .lid_corr(lid_corr),
      .lid_cause(lid_cause),
      .lid_count(lid_count),
      .lid_sums(lid_sums),
      .lid_done(lid_done),
      .lid_abort(lid_abort),
      .tel_inj(tel_inj)
  );

  // Per-rail and per-phase storage
  wire [R*OP_W-1:0] rail_vout;
  wire [R*OP_W-1:0] rail_sq;
  wire [R*WIN_W-1:0] rail_win;
  wire [R-1:0] rail_last;
  wire [R-1:0] rail_restart;
  wire [R*ACC_W-1:0] rail_restart_round;
  wire [R*ACC_W-1:0] rail_round;
  wire [R-1:0] rail_clear_pending;
  wire [R-1:0] rail_esat;
  wire [R*DW-1:0] rail_rd_data;
  wire [R-1:0] rail_rd_map;
  wire [R-1:0] rail_rd_wable;
  wire [R*ACC_W-1:0] rail_acc_base;
  wire [R*ACC_W-1:0] rail_acc_alt;
  wire [R-1:0] rail_acc_alt_en;
  wire [R-1:0] rail_acc_cin;
  wire [N*LVR_I_W-1:0] ph_mid;
  wire [N*LVR_DUTYQ_W-1:0] ph_duty;
  wire [N*RAIL_W-1:0] ph_rail;
  wire [N*LVR_I_W-1:0] ph_snap;
  wire [N*ACC_W-1:0] ph_acc_base;

  // Pipeline tags, one set per stage
  reg [KIND_W-1:0] op_kind_s4;
  reg [IDX_W-1:0] op_idx_s4;
  reg [RAIL_W-1:0] op_rail_s4;
  reg op_last_s4;
  reg [ACC_W-1:0] op_addend_s4;
  reg we_valid_s5;
  reg [KIND_W-1:0] we_kind_s5;
  reg [IDX_W-1:0] we_idx_s5;
  reg [RAIL_W-1:0] we_rail_s5;
  reg [ACC_W-1:0] we_sum_s5;
  wire [AVG_W-1:0] we_value_s5;

  genvar r;
  genvar p;
  genvar q;
  generate
    for (r = 0; r < R; r = r + 1) begin : g_rail
      wire [NSEL-1:0] acc_sel;
      wire [NQ-1:0] win_sel;
      wire rail_op = (op_rail_s4 == r);
      wire rail_we = we_valid_s5 && (we_rail_s5 == r);

      assign tel_rail_hit[r] = reg_tel_addr[AW-1:8] == (LVR_A_TEL_RAIL_BASE[AW-1:8] + r);
      assign acc_sel[0] = rail_op && (op_kind_s4 == K_PROD);
      assign acc_sel[6] = rail_op && (op_kind_s4 == K_ELO);
      assign acc_sel[7] = rail_op && (op_kind_s4 == K_EHI);

      for (q = 0; q < NQ; q = q + 1) begin : g_q
        assign acc_sel[q+1] = rail_op && (op_kind_s4 == K_VOUT + q);
        assign win_sel[q]   = rail_we && (we_kind_s5 == K_VOUT + q);
      end

      lvr_tel_rail #(
          .RAIL(r)
      ) u_rail (
          .clk(clk),
          .rst_n(rst_n),
          .efe_valid(efe_valid),
          .efe_rail(efe_rail),
          .efe_err(efe_err),
          .ref_dac(ref_dac[r*LVR_DAC_W+:LVR_DAC_W]),
          .frame_start(tel_frame_start),
          .snap_take(tel_snap_take),
          .wr_en(tel_wr && tel_rail_hit[r]),
          .wr_word(tel_word),
          .wr_data(reg_tel_wdata),
          .rd_word(tel_word),
          .rd_data(rail_rd_data[r*DW+:DW]),
          .rd_map(rail_rd_map[r]),
          .rd_wable(rail_rd_wable[r]),
          .acc_sel(acc_sel),
          .acc_last(op_last_s4),
          .acc_sum(acc_sum_s4),
          .acc_addend(op_addend_s4),
          .acc_base(rail_acc_base[r*ACC_W+:ACC_W]),
          .acc_alt(rail_acc_alt[r*ACC_W+:ACC_W]),
          .acc_alt_en(rail_acc_alt_en[r]),
          .acc_cin(rail_acc_cin[r]),
          .win_sel(win_sel),
          .win_value(we_value_s5),
          .tel_vout(rail_vout[r*OP_W+:OP_W]),
          .tel_sq(rail_sq[r*OP_W+:OP_W]),
          .tel_win(rail_win[r*WIN_W+:WIN_W]),
          .tel_last(rail_last[r]),
          .tel_restart(rail_restart[r]),
          .tel_restart_round(rail_restart_round[r*ACC_W+:ACC_W]),
          .tel_round(rail_round[r*ACC_W+:ACC_W]),
          .tel_clear_pending(rail_clear_pending[r]),
          .tel_esat(rail_esat[r])
      );
    end

    for (p = 0; p < N; p = p + 1) begin : g_phase
      lvr_tel_phase #(
          .NUM_RAILS(R)
      ) u_phase (
          .clk(clk),
          .rst_n(rst_n),
          .rec_en(isn_valid && (isn_phase == p)),
          .rec_rail(isn_rail),
          .rec_retire(isn_retire),
          .rec_mid(isn_mid),
          .rec_duty(isn_duty),
          .rail_restart(rail_restart),
          .rail_restart_round(rail_restart_round),
          .rail_round(rail_round),
          .snap_take(tel_snap_take),
          .acc_sel((op_kind_s4 == K_IPH) && (op_idx_s4 == p)),
          .acc_last(op_last_s4),
          .acc_sum(acc_sum_s4),
          .acc_base(ph_acc_base[p*ACC_W+:ACC_W]),
          .win_sel(we_valid_s5 && (we_kind_s5 == K_IPH) && (we_idx_s5 == p)),
          .win_value(we_value_s5[LVR_I_W-1:0]),
          .ph_mid(ph_mid[p*LVR_I_W+:LVR_I_W]),
          .ph_duty(ph_duty[p*LVR_DUTYQ_W+:LVR_DUTYQ_W]),
          .ph_rail(ph_rail[p*RAIL_W+:RAIL_W]),
          .ph_snap(ph_snap[p*LVR_I_W+:LVR_I_W])
      );
    end
  endgenerate

  // Sequencer: loop identification first, then the frame list
  reg [NLID-1:0] seq_lid_q;
  reg [1:0] seq_stage;
  reg [IDX_W-1:0] seq_ph;
  reg [RAIL_W-1:0] seq_rail;
  reg [ROP_W-1:0] seq_rop;
  wire [NLID-1:0] seq_lid = lid_job ? {{4{lid_job_corr}}, lid_job_inj} : seq_lid_q;
  wire [NLID-1:0] seq_lid_pick = seq_lid & (~seq_lid + 1'b1);
  wire seq_lid_go = |seq_lid;
  wire seq_list_go = !seq_lid_go && (seq_stage != L_DONE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_lid_q <= {NLID{1'b0}};
    end else begin
      seq_lid_q <= seq_lid & ~seq_lid_pick;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_stage <= L_DONE;
      seq_ph <= {IDX_W{1'b0}};
      seq_rail <= {RAIL_W{1'b0}};
      seq_rop <= {ROP_W{1'b0}};
    end else if (tel_frame_start) begin
      seq_stage <= L_PROD;
      seq_ph <= {IDX_W{1'b0}};
      seq_rail <= {RAIL_W{1'b0}};
      seq_rop <= {ROP_W{1'b0}};
    end else if (seq_list_go) begin
      case (seq_stage)
        L_PROD, L_IPH: begin
          if (seq_ph == PH_LAST) begin
            seq_stage <= seq_stage + 1'b1;
            seq_ph <= {IDX_W{1'b0}};
          end else begin
            seq_ph <= seq_ph + 1'b1;
          end
        end
        default: begin
          if (seq_rop != ROP_LAST) begin
            seq_rop <= seq_rop + 1'b1;
          end else if (seq_rail == RAIL_LAST) begin
            seq_stage <= L_DONE;
          end else begin
            seq_rail <= seq_rail + 1'b1;
            seq_rop  <= {ROP_W{1'b0}};
          end
        end
      endcase
    end
  end

  // Issue: operands of the picked operation
  reg op_valid_s1;
  reg [KIND_W-1:0] op_kind_s1;
  reg [IDX_W-1:0] op_idx_s1;
  reg [RAIL_W-1:0] op_rail_s1;
  reg op_last_s1;
  reg [OP_W-1:0] op_a_s1;
  reg [OP_W-1:0] op_b_s1;
  reg [VAL_W-1:0] op_value_s1;
  reg [K_W-1:0] op_angle_s1;
  reg [KIND_W-1:0] iss_kind;
  reg [RAIL_W-1:0] iss_rail;
  reg iss_last;
  reg [OP_W-1:0] iss_a;
  reg [OP_W-1:0] iss_b;
  reg [VAL_W-1:0] iss_value;
  reg [K_W-1:0] iss_angle;
  wire [IDX_W-1:0] iss_idx = (seq_stage == L_RAIL) ? {{(IDX_W - RAIL_W) {1'b0}}, seq_rail} : seq_ph;
  wire [RAIL_W-1:0] iss_ph_rail = ph_rail[seq_ph*RAIL_W+:RAIL_W];
  wire [LVR_I_W-1:0] iss_mid = ph_mid[seq_ph*LVR_I_W+:LVR_I_W];
  wire [LVR_DUTYQ_W-1:0] iss_duty = ph_duty[seq_ph*LVR_DUTYQ_W+:LVR_DUTYQ_W];
  wire [LVR_I_W-1:0] iss_iph = isn_phase_i[seq_ph*LVR_I_W+:LVR_I_W];
  wire [OP_W-1:0] iss_vout = rail_vout[seq_rail*OP_W+:OP_W];
  wire [LVR_ITOT_W-1:0] iss_total = isn_total[seq_rail*LVR_ITOT_W+:LVR_ITOT_W];
  wire [LVR_VIN_W-1:0] iss_vin_code = ff_vin[seq_rail*LVR_VIN_W+:LVR_VIN_W];
  wire [OP_W-1:0] iss_vin = {2'b00, iss_vin_code, 4'b0000} + {4'b0000, iss_vin_code, 2'b00};

  always @(*) begin
    iss_kind = K_PROD;
    iss_rail = iss_ph_rail;
    iss_last = 1'b0;
    iss_a = {OP_W{1'b0}};
    iss_b = {OP_W{1'b0}};
    iss_value = {VAL_W{1'b0}};
    iss_angle = lid_k;
    if (seq_lid_go) begin
      iss_rail = {RAIL_W{1'b0}};
      iss_a = lid_c;
      case (seq_lid_pick)
        5'b00001: begin
          iss_kind = K_INJ;
          iss_a = {2'b00, lid_amp};
          iss_angle = lid_k_next;
        end
        5'b00010: iss_kind = K_CS;
        5'b00100: begin
          iss_kind  = K_CC;
          iss_angle = lid_k + 10'd256;
        end
        5'b01000: begin
          iss_kind = K_ES;
          iss_a = lid_e;
        end
        default: begin
          iss_kind = K_EC;
          iss_a = lid_e;
          iss_angle = lid_k + 10'd256;
        end
      endcase
    end else begin
      case (seq_stage)
        L_PROD: begin
          iss_kind = K_PROD;
          iss_a = {{(OP_W - LVR_I_W) {iss_mid[LVR_I_W-1]}}, iss_mid};
          iss_b = {{(OP_W - LVR_DUTYQ_W) {1'b0}}, iss_duty};
        end
        L_IPH: begin
          iss_kind  = K_IPH;
          iss_last  = rail_last[iss_ph_rail];
          iss_value = {{(VAL_W - LVR_I_W) {iss_iph[LVR_I_W-1]}}, iss_iph};
        end
        default: begin
          iss_kind = K_VOUT + seq_rop;
          iss_rail = seq_rail;
          iss_last = rail_last[seq_rail] && (seq_rop <= 3'd4);
          case (seq_rop)
            3'd0: iss_value = {{(VAL_W - OP_W) {iss_vout[OP_W-1]}}, iss_vout};
            3'd1: iss_value = iss_total;
            3'd2: iss_value = {{(VAL_W - OP_W) {1'b0}}, iss_vin};
            3'd3: begin
              iss_a = iss_vout;
              iss_b = iss_total[LVR_ITOT_W-1:2];
            end
            3'd4: begin
              iss_a = iss_vin;
              iss_b = rail_sq[seq_rail*OP_W+:OP_W];
            end
            default: ;
          endcase
        end
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_s1 <= 1'b0;
      op_kind_s1 <= K_PROD;
      op_idx_s1 <= {IDX_W{1'b0}};
      op_rail_s1 <= {RAIL_W{1'b0}};
      op_last_s1 <= 1'b0;
      op_a_s1 <= {OP_W{1'b0}};
      op_b_s1 <= {OP_W{1'b0}};
      op_value_s1 <= {VAL_W{1'b0}};
      op_angle_s1 <= {K_W{1'b0}};
    end else begin
      op_valid_s1 <= seq_lid_go || seq_list_go;
      op_kind_s1 <= iss_kind;
      op_idx_s1 <= iss_idx;
      op_rail_s1 <= iss_rail;
      op_last_s1 <= iss_last;
      op_a_s1 <= iss_a;
      op_b_s1 <= iss_b;
      op_value_s1 <= iss_value;
      op_angle_s1 <= iss_angle;
    end
  end

  // Stage 1: sine table
  wire [SINE_W-1:0] sine_entry;
  wire [7:0] sine_index = op_angle_s1[8] ? ~op_angle_s1[7:0] : op_angle_s1[7:0];
  wire [OP_W-1:0] sine_pos = {{(OP_W - SINE_W) {1'b0}}, sine_entry};
  wire [OP_W-1:0] sine_value = op_angle_s1[9] ? (~sine_pos + 1'b1) : sine_pos;
  wire op_lid_s1 = (op_kind_s1 >= K_INJ);

  lvr_tel_sine u_sine (
      .index(sine_index),
      .value(sine_entry)
  );

  reg op_valid_s2;
  reg [KIND_W-1:0] op_kind_s2;
  reg [IDX_W-1:0] op_idx_s2;
  reg [RAIL_W-1:0] op_rail_s2;
  reg op_last_s2;
  reg [OP_W-1:0] op_a_s2;
  reg [OP_W-1:0] op_b_s2;
  reg [VAL_W-1:0] op_value_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_s2 <= 1'b0;
      op_kind_s2 <= K_PROD;
      op_idx_s2 <= {IDX_W{1'b0}};
      op_rail_s2 <= {RAIL_W{1'b0}};
      op_last_s2 <= 1'b0;
      op_a_s2 <= {OP_W{1'b0}};
      op_b_s2 <= {OP_W{1'b0}};
      op_value_s2 <= {VAL_W{1'b0}};
    end else begin
      op_valid_s2 <= op_valid_s1;
      op_kind_s2 <= op_kind_s1;
      op_idx_s2 <= op_idx_s1;
      op_rail_s2 <= op_rail_s1;
      op_last_s2 <= op_last_s1;
      op_a_s2 <= op_a_s1;
      op_b_s2 <= op_lid_s1 ? sine_value : op_b_s1;
      op_value_s2 <= op_value_s1;
    end
  end

  // Stages 2 and 3: product plus half an LSB of the shift that follows
  reg [PROD_W-1:0] mac_round;
  wire signed [PROD_W-1:0] mac_prod;

  always @(*) begin
    case (op_kind_s2)
      K_PROD, K_POUT: mac_round = 36'd512;
      K_PIN: mac_round = 36'd256;
      K_INJ, K_CS, K_CC, K_ES, K_EC: mac_round = 36'd16384;
      default: mac_round = {PROD_W{1'b0}};
    endcase
  end

  lvr_tel_mac u_mac (
      .clk(clk),
      .rst_n(rst_n),
      .mac_a(op_a_s2),
      .mac_b(op_b_s2),
      .mac_round(mac_round),
      .mac_prod(mac_prod)
  );

  reg op_valid_s3;
  reg [KIND_W-1:0] op_kind_s3;
  reg [IDX_W-1:0] op_idx_s3;
  reg [RAIL_W-1:0] op_rail_s3;
  reg op_last_s3;
  reg [VAL_W-1:0] op_value_s3;
  reg [VAL_W-1:0] op_value_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_s3 <= 1'b0;
      op_kind_s3  <= K_PROD;
      op_idx_s3   <= {IDX_W{1'b0}};
      op_rail_s3  <= {RAIL_W{1'b0}};
      op_last_s3  <= 1'b0;
      op_value_s3 <= {VAL_W{1'b0}};
      op_kind_s4  <= K_NONE;
      op_idx_s4   <= {IDX_W{1'b0}};
      op_rail_s4  <= {RAIL_W{1'b0}};
      op_last_s4  <= 1'b0;
      op_value_s4 <= {VAL_W{1'b0}};
    end else begin
      op_valid_s3 <= op_valid_s2;
      op_kind_s3  <= op_kind_s2;
      op_idx_s3   <= op_idx_s2;
      op_rail_s3  <= op_rail_s2;
      op_last_s3  <= op_last_s2;
      op_value_s3 <= op_value_s2;
      op_kind_s4  <= op_valid_s3 ? op_kind_s3 : K_NONE;
      op_idx_s4   <= op_idx_s3;
      op_rail_s4  <= op_rail_s3;
      op_last_s4  <= op_valid_s3 && op_last_s3;
      op_value_s4 <= op_value_s3;
    end
  end

  // Stage 4: shift, base of the target, one add, write-back
  wire op_bypass_s4 = (op_kind_s4 >= K_IPH) && (op_kind_s4 <= K_IOUT);
  wire op_lid_s4 = (op_kind_s4 >= K_INJ) && (op_kind_s4 <= K_EC);
  wire signed [ACC_W-1:0] mac_prod_x = {{(ACC_W - PROD_W) {mac_prod[PROD_W-1]}}, mac_prod};
  wire [ACC_W-1:0] rail_alt = rail_acc_alt[op_rail_s4*ACC_W+:ACC_W];
  wire rail_alt_en = rail_acc_alt_en[op_rail_s4];
  wire acc_cin = rail_acc_cin[op_rail_s4];
  reg [ACC_W-1:0] acc_base_s4;
  integer i;

  always @(*) begin
    // Vin is the one unsigned value
    if (op_bypass_s4) op_addend_s4 = {{(ACC_W - VAL_W) {op_value_s4[VAL_W-1]}}, op_value_s4};
    else if (op_kind_s4 == K_VIN) op_addend_s4 = {{(ACC_W - VAL_W) {1'b0}}, op_value_s4};
    else if (rail_alt_en) op_addend_s4 = rail_alt;
    else if (op_kind_s4 == K_PIN) op_addend_s4 = mac_prod_x >>> 9;
    else if (op_lid_s4) op_addend_s4 = mac_prod_x >>> 15;
    else op_addend_s4 = mac_prod_x >>> 10;

    acc_base_s4 = lid_acc_base;
    for (i = 0; i < R; i = i + 1) acc_base_s4 = acc_base_s4 | rail_acc_base[i*ACC_W+:ACC_W];
    for (i = 0; i < N; i = i + 1) acc_base_s4 = acc_base_s4 | ph_acc_base[i*ACC_W+:ACC_W];
  end

  assign acc_sum_s4 = acc_base_s4 + op_addend_s4 + {{(ACC_W - 1) {1'b0}}, acc_cin};
  assign lid_acc_sel = {
    op_kind_s4 == K_EC,
    op_kind_s4 == K_ES,
    op_kind_s4 == K_CC,
    op_kind_s4 == K_CS,
    op_kind_s4 == K_INJ
  };

  // Stage 5: window end, the sum shifted by the rail's window
  wire [WIN_W-1:0] we_win = rail_win[we_rail_s5*WIN_W+:WIN_W];
  wire signed [ACC_W-1:0] we_shifted = $signed(we_sum_s5) >>> we_win;

  assign we_value_s5 = we_shifted[AVG_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      we_valid_s5 <= 1'b0;
      we_kind_s5  <= K_PROD;
      we_idx_s5   <= {IDX_W{1'b0}};
      we_rail_s5  <= {RAIL_W{1'b0}};
      we_sum_s5   <= {ACC_W{1'b0}};
    end else begin
      we_valid_s5 <= op_last_s4;
      we_kind_s5  <= op_kind_s4;
      we_idx_s5   <= op_idx_s4;
      we_rail_s5  <= op_rail_s4;
      we_sum_s5   <= acc_sum_s4;
    end
  end

  // Status and interrupt
  reg  [STAT_W-1:0] tel_status;
  reg  [STAT_W-1:0] tel_mask;
  wire [  RMAX-1:0] tel_esat_all;
  wire [STAT_W-1:0] tel_status_set = {tel_esat_all, lid_abort, lid_done};

  // E_SAT of a rail that the build does not have stays clear
  generate
    if (R < RMAX) begin : g_esat_pad
      assign tel_esat_all = {{(RMAX - R) {1'b0}}, rail_esat};
    end else begin : g_esat
      assign tel_esat_all = rail_esat;
    end
  endgenerate
  wire [STAT_W-1:0] tel_status_clr = tel_wr_status ? reg_tel_wdata[STAT_W-1:0] : {STAT_W{1'b0}};
  wire [STAT_W-1:0] tel_status_next = (tel_status & ~tel_status_clr) | tel_status_set;
  wire [STAT_W-1:0] tel_mask_next = tel_wr_mask ? reg_tel_wdata[STAT_W-1:0] : tel_mask;

  // The interrupt flop loads from the next status and mask, so it rises and
  // falls with the status bits and reaches lvr_reg without logic
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tel_status <= {STAT_W{1'b0}};
      tel_mask <= {STAT_W{1'b0}};
      tel_irq <= 1'b0;
    end else begin
      tel_status <= tel_status_next;
      tel_mask <= tel_mask_next;
      tel_irq <= |(tel_status_next & tel_mask_next);
    end
  end

  // Read data, decoded in the setup phase
  reg [DW-1:0] tel_rdata_s1;
  reg tel_map_s1;
  reg tel_wable_s1;
  wire [DW-1:0] tel_state_word = {
    22'd0, |rail_clear_pending, tel_snap_pending, 1'b0, lid_cause, lid_corr, lid_rail[0], lid_state
  };
  reg [DW-1:0] tel_glb_word;
  wire [3:0] tel_ph_sel = reg_tel_addr[5:2];
  reg [LVR_I_W-1:0] tel_ph_value;
  reg tel_ph_map;

  always @(*) begin
    tel_ph_value = {LVR_I_W{1'b0}};
    tel_ph_map   = 1'b0;
    for (i = 0; i < N; i = i + 1) begin
      if (tel_ph_sel == i[3:0]) begin
        tel_ph_value = ph_snap[i*LVR_I_W+:LVR_I_W];
        tel_ph_map   = 1'b1;
      end
    end
  end

  always @(*) begin
    case (tel_word[3:0])
      G_CFG: tel_glb_word = {15'd0, lid_cfg};
      G_FREQ: tel_glb_word = {8'd0, lid_freq};
      G_AMP: tel_glb_word = {16'd0, lid_amp};
      G_STATUS: tel_glb_word = {{(DW - STAT_W) {1'b0}}, tel_status};
      G_MASK: tel_glb_word = {{(DW - STAT_W) {1'b0}}, tel_mask};
      G_STATE: tel_glb_word = tel_state_word;
      G_COUNT: tel_glb_word = {{(DW - RUN_W) {1'b0}}, lid_count};
      4'd8: tel_glb_word = lid_sums[0*ACC_W+:DW];
      4'd9:
      tel_glb_word = {{(2 * DW - ACC_W) {lid_sums[1*ACC_W-1]}}, lid_sums[0*ACC_W+DW+:ACC_W-DW]};
      4'd10: tel_glb_word = lid_sums[1*ACC_W+:DW];
      4'd11:
      tel_glb_word = {{(2 * DW - ACC_W) {lid_sums[2*ACC_W-1]}}, lid_sums[1*ACC_W+DW+:ACC_W-DW]};
      4'd12: tel_glb_word = lid_sums[2*ACC_W+:DW];
      4'd13:
      tel_glb_word = {{(2 * DW - ACC_W) {lid_sums[3*ACC_W-1]}}, lid_sums[2*ACC_W+DW+:ACC_W-DW]};
      4'd14: tel_glb_word = lid_sums[3*ACC_W+:DW];
      4'd15:
      tel_glb_word = {{(2 * DW - ACC_W) {lid_sums[4*ACC_W-1]}}, lid_sums[3*ACC_W+DW+:ACC_W-DW]};
      default: tel_glb_word = {DW{1'b0}};
    endcase
  end

  always @(*) begin
    tel_rdata_s1 = {DW{1'b0}};
    tel_map_s1   = 1'b0;
    tel_wable_s1 = 1'b0;
    if (tel_lid_hit) begin
      tel_rdata_s1 = tel_glb_word;
      tel_map_s1   = 1'b1;
      tel_wable_s1 = (tel_word[3:0] <= G_MASK);
    end
    if (tel_ph_hit) begin
      tel_rdata_s1 = {{(DW - LVR_I_W) {tel_ph_value[LVR_I_W-1]}}, tel_ph_value};
      tel_map_s1   = tel_ph_map;
    end
    for (i = 0; i < R; i = i + 1) begin
      if (tel_rail_hit[i]) begin
        tel_rdata_s1 = rail_rd_data[i*DW+:DW];
        tel_map_s1   = rail_rd_map[i];
        tel_wable_s1 = rail_rd_wable[i];
      end
    end
  end

  // The answer is registered at the end of the setup phase. Its flops take
  // the APB reset that lvr_reg's transfer flops take, so that an access in
  // the first cycle after reset gets the flags of its address.
  always @(posedge clk or negedge rst_apb_n) begin
    if (!rst_apb_n) begin
      tel_rdata <= {DW{1'b0}};
      tel_map   <= 1'b0;
      tel_wable <= 1'b0;
    end else begin
      tel_rdata <= tel_rdata_s1;
      tel_map   <= tel_map_s1;
      tel_wable <= tel_wable_s1;
    end
  end

  // Inputs lvr_tel does not need: the totals are sampled, not followed
  wire unused_ok = &{
    1'b0,
    ff_vin_valid,
    isn_avg,
    isn_total_valid,
    pwm_period,
    reg_timestamp,
    reg_tel_addr[1:0],
    we_shifted[ACC_W-1:AVG_W]
  };

endmodule

`default_nettype wire
