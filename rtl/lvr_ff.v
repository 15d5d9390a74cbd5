`default_nettype none

// Input-voltage feed-forward. Each compensator record is turned into an
// on-time t_on = u * S / 2^18, where the scale S = 25 P R / 2^14 comes from
// the period and the reciprocal of Vin. A small engine keeps two scales per
// rail up to date in turn: one for the committed values that records use now,
// and one for the values on the configuration bus, which the record carrying
// a commit switches to. The duty ceiling for the compensator is kept the same
// way from the latest Vin and the committed maximum duty.
module lvr_ff #(
    parameter integer NUM_RAILS  = 1,
    /* verilator lint_off UNUSEDPARAM */
    parameter integer NUM_PHASES = 6
    /* verilator lint_on UNUSEDPARAM */
) (
    clk,
    rst_n,
    vadc_ok,
    vadc_data,
    vadc_chan,
    comp_valid,
    comp_rail,
    comp_u,
    comp_commit,
    comp_swap,
    comp_run,
    reg_cfg_ff,
    ff_valid,
    ff_rail,
    ff_ton,
    ff_commit,
    ff_swap,
    ff_run,
    ff_ceiling,
    ff_vin,
    ff_vin_valid
);

  // The shared includes carry constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "lvr_params.vh"
  `include "lvr_cfg.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer P25_W = LVR_PER_W + 5;
  localparam integer RECIP_LO_W = 12;
  localparam integer RECIP_HI_W = LVR_RECIP_W - RECIP_LO_W;
  localparam integer SPP_LO_W = P25_W + RECIP_LO_W;
  localparam integer SPP_HI_W = P25_W + RECIP_HI_W;
  localparam integer SSUM_W = SPP_HI_W + 1;
  localparam integer SCALE_SHIFT = 14;
  localparam integer SSUM_SHIFT = SCALE_SHIFT - RECIP_LO_W;
  localparam integer SVAL_W = SSUM_W - SSUM_SHIFT;
  localparam integer S_LO_W = 12;
  localparam integer S_HI_W = LVR_SCALE_W - S_LO_W;
  localparam integer TPP_LO_W = LVR_U_W + S_LO_W;
  localparam integer TPP_HI_W = LVR_U_W + S_HI_W;
  localparam integer TSUM_W = TPP_HI_W + 1;
  localparam integer TSUM_SHIFT = LVR_SCALE_SHIFT - S_LO_W;
  localparam integer TVAL_W = TSUM_W - TSUM_SHIFT;
  localparam integer VD_W = LVR_VIN_W + LVR_DUTY_W;
  localparam integer CEIL_SHIFT = 16;
  localparam integer CEIL_A_W = VD_W + 13;
  localparam integer CEIL_B_W = VD_W + 5;
  localparam integer CEIL_SUM_W = CEIL_A_W + 1;
  localparam integer CEIL_VAL_W = CEIL_SUM_W - CEIL_SHIFT;
  localparam [CEIL_A_W-1:0] CEIL_MUL_A = 5216;
  localparam [CEIL_B_W-1:0] CEIL_MUL_B = 27;
  localparam integer LAST_RAIL_INT = NUM_RAILS - 1;
  localparam [LVR_RAIL_CH_W-1:0] LAST_RAIL = LAST_RAIL_INT[LVR_RAIL_CH_W-1:0];

  input wire clk;
  input wire rst_n;

  input wire vadc_ok;
  input wire [LVR_VIN_W-1:0] vadc_data;
  input wire [LVR_RAIL_CH_W-1:0] vadc_chan;

  input wire comp_valid;
  input wire [LVR_RAIL_CH_W-1:0] comp_rail;
  input wire [LVR_U_W-1:0] comp_u;
  input wire comp_commit;
  input wire comp_swap;
  input wire comp_run;

  input wire [NUM_RAILS*LVR_CFF_W-1:0] reg_cfg_ff;

  output reg ff_valid;
  output reg [LVR_RAIL_CH_W-1:0] ff_rail;
  output reg [LVR_TON_W-1:0] ff_ton;
  output reg ff_commit;
  output reg ff_swap;
  output reg ff_run;
  output reg [NUM_RAILS*LVR_U_W-1:0] ff_ceiling;
  output reg [NUM_RAILS*LVR_VIN_W-1:0] ff_vin;
  output reg [NUM_RAILS-1:0] ff_vin_valid;

  genvar rail;

  // Vin samples
  reg vin_valid_s1;
  reg [LVR_RAIL_CH_W-1:0] vin_rail_s1;
  reg [LVR_VIN_W-1:0] vin_code_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vin_valid_s1 <= 1'b0;
      vin_rail_s1  <= {LVR_RAIL_CH_W{1'b0}};
      vin_code_s1  <= {LVR_VIN_W{1'b0}};
    end else begin
      vin_valid_s1 <= vadc_ok;
      if (vadc_ok) begin
        vin_rail_s1 <= vadc_chan;
        vin_code_s1 <= vadc_data;
      end
    end
  end

  generate
    for (rail = 0; rail < NUM_RAILS; rail = rail + 1) begin : g_vin
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ff_vin[rail*LVR_VIN_W+:LVR_VIN_W] <= {LVR_VIN_W{1'b0}};
          ff_vin_valid[rail] <= 1'b0;
        end else begin
          ff_vin_valid[rail] <= vadc_ok && (vadc_chan == rail);
          if (vadc_ok && (vadc_chan == rail)) begin
            ff_vin[rail*LVR_VIN_W+:LVR_VIN_W] <= vadc_data;
          end
        end
      end
    end
  endgenerate

  // Reciprocal of each Vin sample
  wire recip_valid;
  wire [LVR_RAIL_CH_W-1:0] recip_rail;
  wire [LVR_RECIP_W-1:0] recip_value;

  lvr_ff_recip u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (vin_valid_s1),
      .in_rail  (vin_rail_s1),
      .in_vin   (vin_code_s1),
      .out_valid(recip_valid),
      .out_rail (recip_rail),
      .out_recip(recip_value)
  );

  // Zero until the rail's first Vin sample has gone through
  reg [NUM_RAILS*LVR_RECIP_W-1:0] meas_recip_q;

  generate
    for (rail = 0; rail < NUM_RAILS; rail = rail + 1) begin : g_meas
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          meas_recip_q[rail*LVR_RECIP_W+:LVR_RECIP_W] <= {LVR_RECIP_W{1'b0}};
        end else if (recip_valid && (recip_rail == rail)) begin
          meas_recip_q[rail*LVR_RECIP_W+:LVR_RECIP_W] <= recip_value;
        end
      end
    end
  endgenerate

  // Committed values in use, taken from the bus with each commit record. The
  // first cycle after reset copies the bus, which holds the reset values.
  wire commit_hit = comp_valid && comp_commit;
  reg act_loaded_q;
  reg [NUM_RAILS-1:0] act_en_q;
  reg [NUM_RAILS*LVR_RECIP_W-1:0] act_recip_q;
  reg [NUM_RAILS*LVR_PER_W-1:0] act_period_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_loaded_q <= 1'b0;
    end else begin
      act_loaded_q <= 1'b1;
    end
  end

  generate
    for (rail = 0; rail < NUM_RAILS; rail = rail + 1) begin : g_act
      wire load = !act_loaded_q || (commit_hit && (comp_rail == rail));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          act_en_q[rail] <= 1'b0;
          act_recip_q[rail*LVR_RECIP_W+:LVR_RECIP_W] <= {LVR_RECIP_W{1'b0}};
          act_period_q[rail*LVR_PER_W+:LVR_PER_W] <= {LVR_PER_W{1'b0}};
        end else if (load) begin
          act_en_q[rail] <= reg_cfg_ff[rail*LVR_CFF_W+LVR_CFF_EN];
          act_recip_q[rail*LVR_RECIP_W+:LVR_RECIP_W] <=
              reg_cfg_ff[rail*LVR_CFF_W+LVR_CFF_RECIP+:LVR_RECIP_W];
          act_period_q[rail*LVR_PER_W+:LVR_PER_W] <=
              reg_cfg_ff[rail*LVR_CFF_W+LVR_CFF_PERIOD+:LVR_PER_W];
        end
      end
    end
  endgenerate

  // Scale engine slot: rail, then committed set (0) or bus set (1)
  reg [LVR_RAIL_CH_W-1:0] slot_rail_q;
  reg slot_bus_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_rail_q <= {LVR_RAIL_CH_W{1'b0}};
      slot_bus_q  <= 1'b0;
    end else begin
      slot_bus_q <= !slot_bus_q;
      if (slot_bus_q) begin
        slot_rail_q <= (slot_rail_q == LAST_RAIL) ? {LVR_RAIL_CH_W{1'b0}} : slot_rail_q + 1'b1;
      end
    end
  end

  reg slot_en_s0;
  reg [LVR_RECIP_W-1:0] slot_cfg_recip_s0;
  reg [LVR_PER_W-1:0] slot_period_s0;
  reg [LVR_RECIP_W-1:0] slot_meas_recip_s0;

  always @(*) begin : read_slot_s0
    integer r;
    slot_en_s0 = 1'b0;
    slot_cfg_recip_s0 = {LVR_RECIP_W{1'b0}};
    slot_period_s0 = {LVR_PER_W{1'b0}};
    slot_meas_recip_s0 = {LVR_RECIP_W{1'b0}};
    for (r = 0; r < NUM_RAILS; r = r + 1) begin
      if (slot_rail_q == r[LVR_RAIL_CH_W-1:0]) begin
        slot_meas_recip_s0 = meas_recip_q[r*LVR_RECIP_W+:LVR_RECIP_W];
        if (slot_bus_q) begin
          slot_en_s0 = reg_cfg_ff[r*LVR_CFF_W+LVR_CFF_EN];
          slot_cfg_recip_s0 = reg_cfg_ff[r*LVR_CFF_W+LVR_CFF_RECIP+:LVR_RECIP_W];
          slot_period_s0 = reg_cfg_ff[r*LVR_CFF_W+LVR_CFF_PERIOD+:LVR_PER_W];
        end else begin
          slot_en_s0 = act_en_q[r];
          slot_cfg_recip_s0 = act_recip_q[r*LVR_RECIP_W+:LVR_RECIP_W];
          slot_period_s0 = act_period_q[r*LVR_PER_W+:LVR_PER_W];
        end
      end
    end
  end

  // Period times 25 and the reciprocal in use
  wire [P25_W-1:0] slot_period_wide_s0 = {{(P25_W - LVR_PER_W) {1'b0}}, slot_period_s0};
  wire [P25_W-1:0] p25_s0 = (slot_period_wide_s0 << 4) + (slot_period_wide_s0 << 3) +
      slot_period_wide_s0;
  wire [LVR_RECIP_W-1:0] recip_s0 = slot_en_s0 ? slot_meas_recip_s0 : slot_cfg_recip_s0;

  // A commit record makes the rail's committed-set scales in flight stale. We
  // drop them in the first two stages, and the copy of the bus scale wins
  // over the last one.
  wire kill_s0 = commit_hit && (comp_rail == slot_rail_q) && !slot_bus_q;

  reg scale_valid_s1;
  reg [LVR_RAIL_CH_W-1:0] scale_rail_s1;
  reg scale_bus_s1;
  reg [P25_W-1:0] p25_s1;
  reg [LVR_RECIP_W-1:0] recip_s1;
  wire kill_s1 = commit_hit && (comp_rail == scale_rail_s1) && !scale_bus_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_valid_s1 <= 1'b0;
      scale_rail_s1  <= {LVR_RAIL_CH_W{1'b0}};
      scale_bus_s1   <= 1'b0;
      p25_s1         <= {P25_W{1'b0}};
      recip_s1       <= {LVR_RECIP_W{1'b0}};
    end else begin
      scale_valid_s1 <= !kill_s0;
      scale_rail_s1  <= slot_rail_q;
      scale_bus_s1   <= slot_bus_q;
      p25_s1         <= p25_s0;
      recip_s1       <= recip_s0;
    end
  end

  // P * 25 * R, partial products
  reg scale_valid_s2;
  reg [LVR_RAIL_CH_W-1:0] scale_rail_s2;
  reg scale_bus_s2;
  reg [SPP_LO_W-1:0] spp_lo_s2;
  reg [SPP_HI_W-1:0] spp_hi_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_valid_s2 <= 1'b0;
      scale_rail_s2  <= {LVR_RAIL_CH_W{1'b0}};
      scale_bus_s2   <= 1'b0;
      spp_lo_s2      <= {SPP_LO_W{1'b0}};
      spp_hi_s2      <= {SPP_HI_W{1'b0}};
    end else begin
      scale_valid_s2 <= scale_valid_s1 && !kill_s1;
      scale_rail_s2  <= scale_rail_s1;
      scale_bus_s2   <= scale_bus_s1;
      spp_lo_s2      <= p25_s1 * recip_s1[RECIP_LO_W-1:0];
      spp_hi_s2      <= p25_s1 * recip_s1[LVR_RECIP_W-1:RECIP_LO_W];
    end
  end

  // Sum, shift by 14 and saturate to 24 bits
  wire [SSUM_W-1:0] ssum_s2 = {1'b0, spp_hi_s2} +
      {{(SSUM_W - SPP_LO_W + RECIP_LO_W) {1'b0}}, spp_lo_s2[SPP_LO_W-1:RECIP_LO_W]};
  wire [SVAL_W-1:0] sval_s2 = ssum_s2[SSUM_W-1:SSUM_SHIFT];
  wire [LVR_SCALE_W-1:0] scale_s2 = (|sval_s2[SVAL_W-1:LVR_SCALE_W]) ?
      {LVR_SCALE_W{1'b1}} : sval_s2[LVR_SCALE_W-1:0];
  wire scale_write_s2 = scale_valid_s2;
  wire [RECIP_LO_W-1:0] unused_spp_lo_s2 = spp_lo_s2[RECIP_LO_W-1:0];
  wire [SSUM_SHIFT-1:0] unused_ssum_s2 = ssum_s2[SSUM_SHIFT-1:0];

  reg [NUM_RAILS*LVR_SCALE_W-1:0] scale_act_q;
  reg [NUM_RAILS*LVR_SCALE_W-1:0] scale_bus_q;

  generate
    for (rail = 0; rail < NUM_RAILS; rail = rail + 1) begin : g_scale
      wire commit_here = commit_hit && (comp_rail == rail);
      wire write_here = scale_write_s2 && (scale_rail_s2 == rail);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          scale_act_q[rail*LVR_SCALE_W+:LVR_SCALE_W] <= {LVR_SCALE_W{1'b0}};
          scale_bus_q[rail*LVR_SCALE_W+:LVR_SCALE_W] <= {LVR_SCALE_W{1'b0}};
        end else begin
          if (commit_here) begin
            scale_act_q[rail*LVR_SCALE_W+:LVR_SCALE_W] <=
                scale_bus_q[rail*LVR_SCALE_W+:LVR_SCALE_W];
          end else if (write_here && !scale_bus_s2) begin
            scale_act_q[rail*LVR_SCALE_W+:LVR_SCALE_W] <= scale_s2;
          end
          if (write_here && scale_bus_s2) begin
            scale_bus_q[rail*LVR_SCALE_W+:LVR_SCALE_W] <= scale_s2;
          end
        end
      end
    end
  endgenerate

  // On-time: pick the scale for the record
  reg [LVR_SCALE_W-1:0] rec_scale_s0;

  always @(*) begin : read_scale_s0
    integer r;
    rec_scale_s0 = {LVR_SCALE_W{1'b0}};
    for (r = 0; r < NUM_RAILS; r = r + 1) begin
      if (comp_rail == r[LVR_RAIL_CH_W-1:0]) begin
        rec_scale_s0 = comp_commit ? scale_bus_q[r*LVR_SCALE_W+:LVR_SCALE_W] :
            scale_act_q[r*LVR_SCALE_W+:LVR_SCALE_W];
      end
    end
  end

  reg rec_valid_s1;
  reg [LVR_RAIL_CH_W-1:0] rec_rail_s1;
  reg rec_commit_s1;
  reg rec_swap_s1;
  reg rec_run_s1;
  reg [LVR_U_W-1:0] rec_u_s1;
  reg [LVR_SCALE_W-1:0] rec_scale_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid_s1  <= 1'b0;
      rec_rail_s1   <= {LVR_RAIL_CH_W{1'b0}};
      rec_commit_s1 <= 1'b0;
      rec_swap_s1   <= 1'b0;
      rec_run_s1    <= 1'b0;
      rec_u_s1      <= {LVR_U_W{1'b0}};
      rec_scale_s1  <= {LVR_SCALE_W{1'b0}};
    end else begin
      rec_valid_s1 <= comp_valid;
      if (comp_valid) begin
        rec_rail_s1   <= comp_rail;
        rec_commit_s1 <= comp_commit;
        rec_swap_s1   <= comp_swap;
        rec_run_s1    <= comp_run;
        rec_u_s1      <= comp_u;
        rec_scale_s1  <= rec_scale_s0;
      end
    end
  end

  // u * S, partial products
  reg rec_valid_s2;
  reg [LVR_RAIL_CH_W-1:0] rec_rail_s2;
  reg rec_commit_s2;
  reg rec_swap_s2;
  reg rec_run_s2;
  reg [TPP_LO_W-1:0] tpp_lo_s2;
  reg [TPP_HI_W-1:0] tpp_hi_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid_s2  <= 1'b0;
      rec_rail_s2   <= {LVR_RAIL_CH_W{1'b0}};
      rec_commit_s2 <= 1'b0;
      rec_swap_s2   <= 1'b0;
      rec_run_s2    <= 1'b0;
      tpp_lo_s2     <= {TPP_LO_W{1'b0}};
      tpp_hi_s2     <= {TPP_HI_W{1'b0}};
    end else begin
      rec_valid_s2 <= rec_valid_s1;
      if (rec_valid_s1) begin
        rec_rail_s2   <= rec_rail_s1;
        rec_commit_s2 <= rec_commit_s1;
        rec_swap_s2   <= rec_swap_s1;
        rec_run_s2    <= rec_run_s1;
        tpp_lo_s2     <= rec_u_s1 * rec_scale_s1[S_LO_W-1:0];
        tpp_hi_s2     <= rec_u_s1 * rec_scale_s1[LVR_SCALE_W-1:S_LO_W];
      end
    end
  end

  // Sum, shift by 18 and saturate to 20 bits
  wire [TSUM_W-1:0] tsum_s2 = {1'b0, tpp_hi_s2} +
      {{(TSUM_W - TPP_LO_W + S_LO_W) {1'b0}}, tpp_lo_s2[TPP_LO_W-1:S_LO_W]};
  wire [TVAL_W-1:0] tval_s2 = tsum_s2[TSUM_W-1:TSUM_SHIFT];
  wire [LVR_TON_W-1:0] ton_s2 = (|tval_s2[TVAL_W-1:LVR_TON_W]) ?
      {LVR_TON_W{1'b1}} : tval_s2[LVR_TON_W-1:0];
  wire [S_LO_W-1:0] unused_tpp_lo_s2 = tpp_lo_s2[S_LO_W-1:0];
  wire [TSUM_SHIFT-1:0] unused_tsum_s2 = tsum_s2[TSUM_SHIFT-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ff_valid  <= 1'b0;
      ff_rail   <= {LVR_RAIL_CH_W{1'b0}};
      ff_ton    <= {LVR_TON_W{1'b0}};
      ff_commit <= 1'b0;
      ff_swap   <= 1'b0;
      ff_run    <= 1'b0;
    end else begin
      ff_valid <= rec_valid_s2;
      if (rec_valid_s2) begin
        ff_rail   <= rec_rail_s2;
        ff_ton    <= ton_s2;
        ff_commit <= rec_commit_s2;
        ff_swap   <= rec_swap_s2;
        ff_run    <= rec_run_s2;
      end
    end
  end

  // Duty ceiling, one rail per cycle in turn
  reg [LVR_RAIL_CH_W-1:0] ceil_rail_q;
  reg [LVR_VIN_W-1:0] ceil_vin_s0;
  reg [LVR_DUTY_W-1:0] ceil_dmax_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ceil_rail_q <= {LVR_RAIL_CH_W{1'b0}};
    end else begin
      ceil_rail_q <= (ceil_rail_q == LAST_RAIL) ? {LVR_RAIL_CH_W{1'b0}} : ceil_rail_q + 1'b1;
    end
  end

  always @(*) begin : read_ceil_s0
    integer r;
    ceil_vin_s0  = {LVR_VIN_W{1'b0}};
    ceil_dmax_s0 = {LVR_DUTY_W{1'b0}};
    for (r = 0; r < NUM_RAILS; r = r + 1) begin
      if (ceil_rail_q == r[LVR_RAIL_CH_W-1:0]) begin
        ceil_vin_s0  = ff_vin[r*LVR_VIN_W+:LVR_VIN_W];
        ceil_dmax_s0 = reg_cfg_ff[r*LVR_CFF_W+LVR_CFF_DMAX+:LVR_DUTY_W];
      end
    end
  end

  reg [LVR_RAIL_CH_W-1:0] ceil_rail_s1;
  reg [VD_W-1:0] ceil_vd_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ceil_rail_s1 <= {LVR_RAIL_CH_W{1'b0}};
      ceil_vd_s1   <= {VD_W{1'b0}};
    end else begin
      ceil_rail_s1 <= ceil_rail_q;
      ceil_vd_s1   <= ceil_vin_s0 * ceil_dmax_s0;
    end
  end

  // 5243 = 5216 + 27, one partial product each
  reg [LVR_RAIL_CH_W-1:0] ceil_rail_s2;
  reg [CEIL_A_W-1:0] ceil_a_s2;
  reg [CEIL_B_W-1:0] ceil_b_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ceil_rail_s2 <= {LVR_RAIL_CH_W{1'b0}};
      ceil_a_s2    <= {CEIL_A_W{1'b0}};
      ceil_b_s2    <= {CEIL_B_W{1'b0}};
    end else begin
      ceil_rail_s2 <= ceil_rail_s1;
      ceil_a_s2    <= {{(CEIL_A_W - VD_W) {1'b0}}, ceil_vd_s1} * CEIL_MUL_A;
      ceil_b_s2    <= {{(CEIL_B_W - VD_W) {1'b0}}, ceil_vd_s1} * CEIL_MUL_B;
    end
  end

  wire [CEIL_SUM_W-1:0] ceil_sum_s2 = {1'b0, ceil_a_s2} +
      {{(CEIL_SUM_W - CEIL_B_W) {1'b0}}, ceil_b_s2};
  wire [CEIL_VAL_W-1:0] ceil_val_s2 = ceil_sum_s2[CEIL_SUM_W-1:CEIL_SHIFT];
  wire [LVR_U_W-1:0] ceiling_s2 = (|ceil_val_s2[CEIL_VAL_W-1:LVR_U_W]) ?
      {LVR_U_W{1'b1}} : ceil_val_s2[LVR_U_W-1:0];
  wire [CEIL_SHIFT-1:0] unused_ceil_sum_s2 = ceil_sum_s2[CEIL_SHIFT-1:0];

  generate
    for (rail = 0; rail < NUM_RAILS; rail = rail + 1) begin : g_ceiling
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ff_ceiling[rail*LVR_U_W+:LVR_U_W] <= {LVR_U_W{1'b0}};
        end else if (ceil_rail_s2 == rail) begin
          ff_ceiling[rail*LVR_U_W+:LVR_U_W] <= ceiling_s2;
        end
      end
    end
  endgenerate

endmodule

`default_nettype wire
