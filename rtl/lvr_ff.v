`default_nettype none

// Input-voltage feed-forward. Each compensator record's command is filtered
// over the rail's last records and turned into an on-time t_on = u * S / 2^18,
// where the scale S = 25 P R / 2^14 comes from the period and the reciprocal
// of Vin. One background multiplier visits every rail in turn and keeps
// three values up to date: the scale for the committed values that records
// use now, the scale for the values on the configuration bus, which the
// record carrying a commit switches to, and the duty ceiling for the
// compensator, v * (DMAX * 5243) / 2^16. The load line's droop comes from
// its own filter and shift-add multiplier (lvr_ff_ll).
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
    comp_start,
    comp_fill,
    comp_preset,
    nlt_fill,
    nlt_fill_u,
    isn_total,
    isn_total_valid,
    reg_cfg_ff,
    ff_valid,
    ff_rail,
    ff_ton,
    ff_commit,
    ff_swap,
    ff_run,
    ff_ceiling,
    ff_vin,
    ff_vin_valid,
    ff_filt_u,
    ff_scale,
    ff_period,
    ff_droop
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
  localparam integer CEIL_SSUM_SHIFT = 16 - RECIP_LO_W;
  localparam integer CEIL_VAL_W = SSUM_W - CEIL_SSUM_SHIFT;
  localparam integer DMAX_K_W = LVR_RECIP_W;
  localparam [DMAX_K_W-1:0] DMAX_SCALE = 5243;
  localparam integer VIN_PAD_W = P25_W - LVR_VIN_W;

  // Engine slot kinds
  localparam [1:0] SLOT_ACT = 2'd0;
  localparam [1:0] SLOT_BUS = 2'd1;
  localparam [1:0] SLOT_CEIL = 2'd2;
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
  input wire comp_start;
  input wire comp_fill;
  input wire [LVR_U_W-1:0] comp_preset;
  input wire [NUM_RAILS-1:0] nlt_fill;
  input wire [NUM_RAILS*LVR_U_W-1:0] nlt_fill_u;
  input wire [NUM_RAILS*LVR_ITOT_W-1:0] isn_total;
  input wire [NUM_RAILS-1:0] isn_total_valid;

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
  output wire [LVR_U_W-1:0] ff_filt_u;
  output wire [NUM_RAILS*LVR_SCALE_W-1:0] ff_scale;
  output wire [NUM_RAILS*LVR_PER_W-1:0] ff_period;
  output wire [NUM_RAILS*LVR_DACX_W-1:0] ff_droop;

  genvar rail;

  // Vin samples
  reg ff_vin_valid_s1;
  reg [LVR_RAIL_CH_W-1:0] ff_vin_rail_s1;
  reg [LVR_VIN_W-1:0] ff_vin_code_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ff_vin_valid_s1 <= 1'b0;
      ff_vin_rail_s1  <= {LVR_RAIL_CH_W{1'b0}};
      ff_vin_code_s1  <= {LVR_VIN_W{1'b0}};
    end else begin
      ff_vin_valid_s1 <= vadc_ok;
      if (vadc_ok) begin
        ff_vin_rail_s1 <= vadc_chan;
        ff_vin_code_s1 <= vadc_data;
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
  wire ff_recip_valid;
  wire [LVR_RAIL_CH_W-1:0] ff_recip_rail;
  wire [LVR_RECIP_W-1:0] ff_recip_value;

  lvr_ff_recip u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ff_vin_valid_s1),
      .in_rail  (ff_vin_rail_s1),
      .in_vin   (ff_vin_code_s1),
      .out_valid(ff_recip_valid),
      .out_rail (ff_recip_rail),
      .out_recip(ff_recip_value)
  );

  // Zero until the rail's first Vin sample has gone through
  reg [NUM_RAILS*LVR_RECIP_W-1:0] ff_meas_recip_q;

  generate
    for (rail = 0; rail < NUM_RAILS; rail = rail + 1) begin : g_meas
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ff_meas_recip_q[rail*LVR_RECIP_W+:LVR_RECIP_W] <= {LVR_RECIP_W{1'b0}};
        end else if (ff_recip_valid && (ff_recip_rail == rail)) begin
          ff_meas_recip_q[rail*LVR_RECIP_W+:LVR_RECIP_W] <= ff_recip_value;
        end
      end
    end
  endgenerate

  // We limit the period to 200 to 1333 as lvr_pwm does when it takes it, so
  // that every scale is for the period the phases run.
  wire [NUM_RAILS*LVR_PER_W-1:0] ff_bus_period;

  generate
    for (rail = 0; rail < NUM_RAILS; rail = rail + 1) begin : g_period
      wire [LVR_PER_W-1:0] ff_cfg_period = reg_cfg_ff[rail*LVR_CFF_W+LVR_CFF_PERIOD+:LVR_PER_W];

      assign ff_bus_period[rail*LVR_PER_W+:LVR_PER_W] = (ff_cfg_period < LVR_PER_MIN) ? LVR_PER_MIN :
          (ff_cfg_period > LVR_PER_MAX) ? LVR_PER_MAX : ff_cfg_period;
    end
  endgenerate

  // Committed values in use, taken from the bus with each commit record. The
  // first cycle after reset copies the bus, which holds the reset values.
  wire ff_commit_hit = comp_valid && comp_commit;
  reg ff_act_loaded_q;
  reg [NUM_RAILS-1:0] ff_act_en_q;
  reg [NUM_RAILS*LVR_RECIP_W-1:0] ff_act_recip_q;
  reg [NUM_RAILS*LVR_PER_W-1:0] ff_act_period_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ff_act_loaded_q <= 1'b0;
    end else begin
      ff_act_loaded_q <= 1'b1;
    end
  end

  generate
    for (rail = 0; rail < NUM_RAILS; rail = rail + 1) begin : g_act
      wire ff_load = !ff_act_loaded_q || (ff_commit_hit && (comp_rail == rail));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ff_act_en_q[rail] <= 1'b0;
          ff_act_recip_q[rail*LVR_RECIP_W+:LVR_RECIP_W] <= {LVR_RECIP_W{1'b0}};
          ff_act_period_q[rail*LVR_PER_W+:LVR_PER_W] <= {LVR_PER_W{1'b0}};
        end else if (ff_load) begin
          ff_act_en_q[rail] <= reg_cfg_ff[rail*LVR_CFF_W+LVR_CFF_EN];
          ff_act_recip_q[rail*LVR_RECIP_W+:LVR_RECIP_W] <=
              reg_cfg_ff[rail*LVR_CFF_W+LVR_CFF_RECIP+:LVR_RECIP_W];
          ff_act_period_q[rail*LVR_PER_W+:LVR_PER_W] <= ff_bus_period[rail*LVR_PER_W+:LVR_PER_W];
        end
      end
    end
  endgenerate

  // Command filter, with the same commit timing as the values above
  wire [NUM_RAILS*LVR_FILT_W-1:0] ff_filt_bus;

  generate
    for (rail = 0; rail < NUM_RAILS; rail = rail + 1) begin : g_filt_bus
      assign ff_filt_bus[rail*LVR_FILT_W+:LVR_FILT_W] = reg_cfg_ff[rail*LVR_CFF_W+LVR_CFF_FILT+:LVR_FILT_W];
    end
  endgenerate

  lvr_ff_filt #(
      .NUM_RAILS(NUM_RAILS)
  ) u_filt (
      .clk        (clk),
      .rst_n      (rst_n),
      .comp_valid (comp_valid),
      .comp_rail  (comp_rail),
      .comp_u     (comp_u),
      .comp_commit(comp_commit),
      .comp_run   (comp_run),
      .comp_start (comp_start),
      .comp_fill  (comp_fill),
      .comp_preset(comp_preset),
      .nlt_fill   (nlt_fill),
      .nlt_fill_u (nlt_fill_u),
      .filt_bus   (ff_filt_bus),
      .filt_load  (!ff_act_loaded_q),
      .ff_filt_u  (ff_filt_u)
  );

  // Load line, with the same commit timing
  wire [NUM_RAILS*LVR_LL_R_W-1:0] ff_ll_r_bus;
  wire [NUM_RAILS*LVR_LL_FILT_W-1:0] ff_ll_filt_bus;

  generate
    for (rail = 0; rail < NUM_RAILS; rail = rail + 1) begin : g_ll_bus
      assign ff_ll_r_bus[rail*LVR_LL_R_W+:LVR_LL_R_W] = reg_cfg_ff[rail*LVR_CFF_W+LVR_CFF_LL_R+:LVR_LL_R_W];
      assign ff_ll_filt_bus[rail*LVR_LL_FILT_W+:LVR_LL_FILT_W] =
          reg_cfg_ff[rail*LVR_CFF_W+LVR_CFF_LL_FILT+:LVR_LL_FILT_W];
    end
  endgenerate

  lvr_ff_ll #(
      .NUM_RAILS(NUM_RAILS)
  ) u_ll (
      .clk            (clk),
      .rst_n          (rst_n),
      .isn_total      (isn_total),
      .isn_total_valid(isn_total_valid),
      .comp_valid     (comp_valid),
      .comp_rail      (comp_rail),
      .comp_commit    (comp_commit),
      .comp_run       (comp_run),
      .ll_bus_r       (ff_ll_r_bus),
      .ll_bus_filt    (ff_ll_filt_bus),
      .ll_load        (!ff_act_loaded_q),
      .ff_droop       (ff_droop)
  );

  // DMAX * 5243 per rail, for the ceiling slot
  reg [NUM_RAILS*DMAX_K_W-1:0] ff_dmax_k_q;

  generate
    for (rail = 0; rail < NUM_RAILS; rail = rail + 1) begin : g_dmax
      wire [DMAX_K_W-1:0] ff_dmax = {
        {(DMAX_K_W - LVR_DUTY_W) {1'b0}}, reg_cfg_ff[rail*LVR_CFF_W+LVR_CFF_DMAX+:LVR_DUTY_W]
      };

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) ff_dmax_k_q[rail*DMAX_K_W+:DMAX_K_W] <= {DMAX_K_W{1'b0}};
        else ff_dmax_k_q[rail*DMAX_K_W+:DMAX_K_W] <= ff_dmax * DMAX_SCALE;
      end
    end
  endgenerate

  // Engine slot: rail, then committed scale, bus scale and ceiling
  reg [LVR_RAIL_CH_W-1:0] ff_slot_rail_q;
  reg [1:0] ff_slot_kind_q;
  wire ff_slot_bus_q = ff_slot_kind_q == SLOT_BUS;
  wire ff_slot_ceil_q = ff_slot_kind_q == SLOT_CEIL;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ff_slot_rail_q <= {LVR_RAIL_CH_W{1'b0}};
      ff_slot_kind_q <= SLOT_ACT;
    end else begin
      ff_slot_kind_q <= ff_slot_ceil_q ? SLOT_ACT : ff_slot_kind_q + 1'b1;
      if (ff_slot_ceil_q) begin
        ff_slot_rail_q <= (ff_slot_rail_q == LAST_RAIL) ? {LVR_RAIL_CH_W{1'b0}} : ff_slot_rail_q + 1'b1;
      end
    end
  end

  reg ff_slot_en_s0;
  reg [LVR_RECIP_W-1:0] ff_slot_cfg_recip_s0;
  reg [LVR_PER_W-1:0] ff_slot_period_s0;
  reg [LVR_RECIP_W-1:0] ff_slot_meas_recip_s0;
  reg [LVR_VIN_W-1:0] ff_slot_vin_s0;
  reg [DMAX_K_W-1:0] ff_slot_dmax_k_s0;

  always @(*) begin : read_slot_s0
    integer r;
    ff_slot_en_s0 = 1'b0;
    ff_slot_cfg_recip_s0 = {LVR_RECIP_W{1'b0}};
    ff_slot_period_s0 = {LVR_PER_W{1'b0}};
    ff_slot_meas_recip_s0 = {LVR_RECIP_W{1'b0}};
    ff_slot_vin_s0 = {LVR_VIN_W{1'b0}};
    ff_slot_dmax_k_s0 = {DMAX_K_W{1'b0}};
    for (r = 0; r < NUM_RAILS; r = r + 1) begin
      if (ff_slot_rail_q == r[LVR_RAIL_CH_W-1:0]) begin
        ff_slot_meas_recip_s0 = ff_meas_recip_q[r*LVR_RECIP_W+:LVR_RECIP_W];
        ff_slot_vin_s0 = ff_vin[r*LVR_VIN_W+:LVR_VIN_W];
        ff_slot_dmax_k_s0 = ff_dmax_k_q[r*DMAX_K_W+:DMAX_K_W];
        if (ff_slot_bus_q) begin
          ff_slot_en_s0 = reg_cfg_ff[r*LVR_CFF_W+LVR_CFF_EN];
          ff_slot_cfg_recip_s0 = reg_cfg_ff[r*LVR_CFF_W+LVR_CFF_RECIP+:LVR_RECIP_W];
          ff_slot_period_s0 = ff_bus_period[r*LVR_PER_W+:LVR_PER_W];
        end else begin
          ff_slot_en_s0 = ff_act_en_q[r];
          ff_slot_cfg_recip_s0 = ff_act_recip_q[r*LVR_RECIP_W+:LVR_RECIP_W];
          ff_slot_period_s0 = ff_act_period_q[r*LVR_PER_W+:LVR_PER_W];
        end
      end
    end
  end

  // Period times 25 and the reciprocal in use
  wire [P25_W-1:0] ff_slot_period_wide_s0 = {{(P25_W - LVR_PER_W) {1'b0}}, ff_slot_period_s0};
  wire [P25_W-1:0] ff_p25_s0 = (ff_slot_period_wide_s0 << 4) + (ff_slot_period_wide_s0 << 3) +
      ff_slot_period_wide_s0;
  wire [LVR_RECIP_W-1:0] ff_recip_s0 = ff_slot_en_s0 ? ff_slot_meas_recip_s0 : ff_slot_cfg_recip_s0;

  // Operands of the shared multiplier: P * 25 and R, or Vin and DMAX * 5243
  wire [P25_W-1:0] ff_mul_a_s0 = ff_slot_ceil_q ? {{VIN_PAD_W{1'b0}}, ff_slot_vin_s0} : ff_p25_s0;
  wire [LVR_RECIP_W-1:0] ff_mul_b_s0 = ff_slot_ceil_q ? ff_slot_dmax_k_s0 : ff_recip_s0;

  // A commit record makes the rail's committed-set scales in flight stale. We
  // drop them in the first two stages, and the copy of the bus scale wins
  // over the last one.
  wire ff_kill_s0 = ff_commit_hit && (comp_rail == ff_slot_rail_q) && (ff_slot_kind_q == SLOT_ACT);

  reg ff_scale_valid_s1;
  reg [LVR_RAIL_CH_W-1:0] ff_scale_rail_s1;
  reg [1:0] ff_scale_kind_s1;
  reg [P25_W-1:0] ff_p25_s1;
  reg [LVR_RECIP_W-1:0] ff_recip_s1;
  wire ff_kill_s1 = ff_commit_hit && (comp_rail == ff_scale_rail_s1) && (ff_scale_kind_s1 == SLOT_ACT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ff_scale_valid_s1 <= 1'b0;
      ff_scale_rail_s1  <= {LVR_RAIL_CH_W{1'b0}};
      ff_scale_kind_s1  <= SLOT_ACT;
      ff_p25_s1         <= {P25_W{1'b0}};
      ff_recip_s1       <= {LVR_RECIP_W{1'b0}};
    end else begin
      ff_scale_valid_s1 <= !ff_kill_s0;
      ff_scale_rail_s1  <= ff_slot_rail_q;
      ff_scale_kind_s1  <= ff_slot_kind_q;
      ff_p25_s1         <= ff_mul_a_s0;
      ff_recip_s1       <= ff_mul_b_s0;
    end
  end

  // Shared multiplier, partial products
  reg ff_scale_valid_s2;
  reg [LVR_RAIL_CH_W-1:0] ff_scale_rail_s2;
  reg [1:0] ff_scale_kind_s2;
  reg [SPP_LO_W-1:0] ff_spp_lo_s2;
  reg [SPP_HI_W-1:0] ff_spp_hi_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ff_scale_valid_s2 <= 1'b0;
      ff_scale_rail_s2  <= {LVR_RAIL_CH_W{1'b0}};
      ff_scale_kind_s2  <= SLOT_ACT;
      ff_spp_lo_s2      <= {SPP_LO_W{1'b0}};
      ff_spp_hi_s2      <= {SPP_HI_W{1'b0}};
    end else begin
      ff_scale_valid_s2 <= ff_scale_valid_s1 && !ff_kill_s1;
      ff_scale_rail_s2  <= ff_scale_rail_s1;
      ff_scale_kind_s2  <= ff_scale_kind_s1;
      ff_spp_lo_s2      <= ff_p25_s1 * ff_recip_s1[RECIP_LO_W-1:0];
      ff_spp_hi_s2      <= ff_p25_s1 * ff_recip_s1[LVR_RECIP_W-1:RECIP_LO_W];
    end
  end

  // Sum, then shift by 14 and saturate to 24 bits for a scale, or shift by
  // 16 and saturate to 18 bits for a ceiling
  wire [SSUM_W-1:0] ff_ssum_s2 = {1'b0, ff_spp_hi_s2} +
      {{(SSUM_W - SPP_LO_W + RECIP_LO_W) {1'b0}}, ff_spp_lo_s2[SPP_LO_W-1:RECIP_LO_W]};
  wire [SVAL_W-1:0] ff_sval_s2 = ff_ssum_s2[SSUM_W-1:SSUM_SHIFT];
  wire [LVR_SCALE_W-1:0] ff_scale_s2 = (|ff_sval_s2[SVAL_W-1:LVR_SCALE_W]) ?
      {LVR_SCALE_W{1'b1}} : ff_sval_s2[LVR_SCALE_W-1:0];
  wire [CEIL_VAL_W-1:0] ff_ceil_val_s2 = ff_ssum_s2[SSUM_W-1:CEIL_SSUM_SHIFT];
  wire [LVR_U_W-1:0] ff_ceiling_s2 = (|ff_ceil_val_s2[CEIL_VAL_W-1:LVR_U_W]) ?
      {LVR_U_W{1'b1}} : ff_ceil_val_s2[LVR_U_W-1:0];
  wire ff_scale_write_s2 = ff_scale_valid_s2 && (ff_scale_kind_s2 != SLOT_CEIL);
  wire ff_ceil_write_s2 = ff_scale_kind_s2 == SLOT_CEIL;
  wire ff_scale_bus_s2 = ff_scale_kind_s2 == SLOT_BUS;
  wire [RECIP_LO_W-1:0] ff_unused_spp_lo_s2 = ff_spp_lo_s2[RECIP_LO_W-1:0];
  wire [SSUM_SHIFT-1:0] ff_unused_ssum_s2 = ff_ssum_s2[SSUM_SHIFT-1:0];

  reg [NUM_RAILS*LVR_SCALE_W-1:0] ff_scale_act_q;
  reg [NUM_RAILS*LVR_SCALE_W-1:0] ff_scale_bus_q;

  generate
    for (rail = 0; rail < NUM_RAILS; rail = rail + 1) begin : g_scale
      wire ff_commit_here = ff_commit_hit && (comp_rail == rail);
      wire ff_write_here = ff_scale_write_s2 && (ff_scale_rail_s2 == rail);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ff_scale_act_q[rail*LVR_SCALE_W+:LVR_SCALE_W] <= {LVR_SCALE_W{1'b0}};
          ff_scale_bus_q[rail*LVR_SCALE_W+:LVR_SCALE_W] <= {LVR_SCALE_W{1'b0}};
        end else begin
          if (ff_commit_here) begin
            ff_scale_act_q[rail*LVR_SCALE_W+:LVR_SCALE_W] <=
                ff_scale_bus_q[rail*LVR_SCALE_W+:LVR_SCALE_W];
          end else if (ff_write_here && !ff_scale_bus_s2) begin
            ff_scale_act_q[rail*LVR_SCALE_W+:LVR_SCALE_W] <= ff_scale_s2;
          end
          if (ff_write_here && ff_scale_bus_s2) begin
            ff_scale_bus_q[rail*LVR_SCALE_W+:LVR_SCALE_W] <= ff_scale_s2;
          end
        end
      end
    end
  endgenerate

  assign ff_scale = ff_scale_act_q;
  // The taken period of each rail, which moves with the scale at a commit
  // record
  assign ff_period = ff_act_period_q;

  // On-time: pick the scale for the record
  reg [LVR_SCALE_W-1:0] ff_rec_scale_s0;

  always @(*) begin : read_scale_s0
    integer r;
    ff_rec_scale_s0 = {LVR_SCALE_W{1'b0}};
    for (r = 0; r < NUM_RAILS; r = r + 1) begin
      if (comp_rail == r[LVR_RAIL_CH_W-1:0]) begin
        ff_rec_scale_s0 = comp_commit ? ff_scale_bus_q[r*LVR_SCALE_W+:LVR_SCALE_W] :
            ff_scale_act_q[r*LVR_SCALE_W+:LVR_SCALE_W];
      end
    end
  end

  reg ff_rec_valid_s1;
  reg [LVR_RAIL_CH_W-1:0] ff_rec_rail_s1;
  reg ff_rec_commit_s1;
  reg ff_rec_swap_s1;
  reg ff_rec_run_s1;
  reg [LVR_U_W-1:0] ff_rec_u_s1;
  reg [LVR_SCALE_W-1:0] ff_rec_scale_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ff_rec_valid_s1  <= 1'b0;
      ff_rec_rail_s1   <= {LVR_RAIL_CH_W{1'b0}};
      ff_rec_commit_s1 <= 1'b0;
      ff_rec_swap_s1   <= 1'b0;
      ff_rec_run_s1    <= 1'b0;
      ff_rec_u_s1      <= {LVR_U_W{1'b0}};
      ff_rec_scale_s1  <= {LVR_SCALE_W{1'b0}};
    end else begin
      ff_rec_valid_s1 <= comp_valid;
      if (comp_valid) begin
        ff_rec_rail_s1   <= comp_rail;
        ff_rec_commit_s1 <= comp_commit;
        ff_rec_swap_s1   <= comp_swap;
        ff_rec_run_s1    <= comp_run;
        ff_rec_u_s1      <= ff_filt_u;
        ff_rec_scale_s1  <= ff_rec_scale_s0;
      end
    end
  end

  // u * S, partial products
  reg ff_rec_valid_s2;
  reg [LVR_RAIL_CH_W-1:0] ff_rec_rail_s2;
  reg ff_rec_commit_s2;
  reg ff_rec_swap_s2;
  reg ff_rec_run_s2;
  reg [TPP_LO_W-1:0] ff_tpp_lo_s2;
  reg [TPP_HI_W-1:0] ff_tpp_hi_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ff_rec_valid_s2  <= 1'b0;
      ff_rec_rail_s2   <= {LVR_RAIL_CH_W{1'b0}};
      ff_rec_commit_s2 <= 1'b0;
      ff_rec_swap_s2   <= 1'b0;
      ff_rec_run_s2    <= 1'b0;
      ff_tpp_lo_s2     <= {TPP_LO_W{1'b0}};
      ff_tpp_hi_s2     <= {TPP_HI_W{1'b0}};
    end else begin
      ff_rec_valid_s2 <= ff_rec_valid_s1;
      if (ff_rec_valid_s1) begin
        ff_rec_rail_s2   <= ff_rec_rail_s1;
        ff_rec_commit_s2 <= ff_rec_commit_s1;
        ff_rec_swap_s2   <= ff_rec_swap_s1;
        ff_rec_run_s2    <= ff_rec_run_s1;
        ff_tpp_lo_s2     <= ff_rec_u_s1 * ff_rec_scale_s1[S_LO_W-1:0];
        ff_tpp_hi_s2     <= ff_rec_u_s1 * ff_rec_scale_s1[LVR_SCALE_W-1:S_LO_W];
      end
    end
  end

  // Sum, shift by 18 and saturate to 20 bits
  wire [TSUM_W-1:0] ff_tsum_s2 = {1'b0, ff_tpp_hi_s2} +
      {{(TSUM_W - TPP_LO_W + S_LO_W) {1'b0}}, ff_tpp_lo_s2[TPP_LO_W-1:S_LO_W]};
  wire [TVAL_W-1:0] ff_tval_s2 = ff_tsum_s2[TSUM_W-1:TSUM_SHIFT];
  wire [LVR_TON_W-1:0] ff_ton_s2 = (|ff_tval_s2[TVAL_W-1:LVR_TON_W]) ?
      {LVR_TON_W{1'b1}} : ff_tval_s2[LVR_TON_W-1:0];
  wire [S_LO_W-1:0] ff_unused_tpp_lo_s2 = ff_tpp_lo_s2[S_LO_W-1:0];
  wire [TSUM_SHIFT-1:0] ff_unused_tsum_s2 = ff_tsum_s2[TSUM_SHIFT-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ff_valid  <= 1'b0;
      ff_rail   <= {LVR_RAIL_CH_W{1'b0}};
      ff_ton    <= {LVR_TON_W{1'b0}};
      ff_commit <= 1'b0;
      ff_swap   <= 1'b0;
      ff_run    <= 1'b0;
    end else begin
      ff_valid <= ff_rec_valid_s2;
      if (ff_rec_valid_s2) begin
        ff_rail   <= ff_rec_rail_s2;
        ff_ton    <= ff_ton_s2;
        ff_commit <= ff_rec_commit_s2;
        ff_swap   <= ff_rec_swap_s2;
        ff_run    <= ff_rec_run_s2;
      end
    end
  end

  // Duty ceiling
  generate
    for (rail = 0; rail < NUM_RAILS; rail = rail + 1) begin : g_ceiling
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ff_ceiling[rail*LVR_U_W+:LVR_U_W] <= {LVR_U_W{1'b0}};
        end else if (ff_ceil_write_s2 && (ff_scale_rail_s2 == rail)) begin
          ff_ceiling[rail*LVR_U_W+:LVR_U_W] <= ff_ceiling_s2;
        end
      end
    end
  endgenerate

endmodule

`default_nettype wire
