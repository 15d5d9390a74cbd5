// Compensator checks: windows, record timing, one coefficient set per sample,
// the conduction mode, the integrator preset, the hand-back fill and the slew
// feed-forward
module lvr_comp_chk #(
    parameter int NUM_RAILS = 1
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        efe_valid,
    input logic [                 1:0] efe_rail,
    input logic [       NUM_RAILS-1:0] reg_active_bank,
    input logic [       NUM_RAILS-1:0] reg_swap_pending,
    input logic [ 2*NUM_RAILS*202-1:0] reg_bank,
    input logic [       NUM_RAILS-1:0] comp_boundary,
    input logic [       NUM_RAILS-1:0] comp_swap_ready,
    input logic [       NUM_RAILS-1:0] comp_swap_taken,
    input logic                        comp_valid,
    input logic [                 1:0] comp_rail,
    input logic                        comp_swap,
    input logic [       NUM_RAILS-1:0] comp_overrun,
    input logic [       NUM_RAILS-1:0] comp_dsat,
    input logic [                 4:0] win_pass,
    input logic [                 1:0] ctx_rail,
    input logic [                17:0] ctx_kp,
    input logic [                17:0] ctx_ki,
    input logic [                17:0] ctx_kd,
    input logic [                17:0] ctx_pole,
    input logic [                17:0] mac_coef,
    input logic [NUM_RAILS*2*3*18-1:0] scl_gain,
    input logic [       NUM_RAILS-1:0] prot_run,
    input logic [       NUM_RAILS-1:0] ref_prebias,
    input logic [    NUM_RAILS*13-1:0] ref_dac,
    input logic [       NUM_RAILS-1:0] ref_de,
    input logic [       NUM_RAILS-1:0] ref_down,
    input logic [    NUM_RAILS*50-1:0] reg_cfg_pwm,
    input logic                        sched_run,
    input logic                        ctx_run,
    input logic                        ctx_hold,
    input logic [                17:0] ctx_err,
    input logic [                19:0] ctx_int_max,
    input logic [                19:0] ctx_int_min,
    input logic                        ctx_preset,
    input logic [                13:0] ctx_step,
    input logic [                17:0] ctx_u_hi,
    input logic [                39:0] pre_value,
    input logic [    NUM_RAILS*40-1:0] st_integ,
    input logic [       NUM_RAILS-1:0] nlt_fill,
    input logic [    NUM_RAILS*18-1:0] nlt_fill_u,
    input logic                        ctx_fill,
    input logic [                17:0] ctx_fill_u,
    input logic [       NUM_RAILS-1:0] dcm_light,
    input logic [    NUM_RAILS*18-1:0] dcm_u,
    input logic [    NUM_RAILS*18-1:0] dcm_load_u,
    input logic [       NUM_RAILS-1:0] ref_ramp_end,
    input logic                        ctx_dcm,
    input logic [                17:0] ctx_dcm_u,
    input logic [                17:0] ctx_drop_u,
    input logic [       NUM_RAILS-1:0] comp_dcm,
    input logic                        ctx_capped,
    input logic                        ctx_q_pos
);

  localparam int LATENCY = 11;
  localparam int PASSES = 5;
  localparam int RECORD_MAX = 16;
  localparam int SAMPLE_PERIOD = 16;
  localparam int COEF_W = 18;
  localparam int SET_W = 3 * COEF_W;
  localparam int BANK_W = 202;
  localparam int BANK_POLE = 54;
  localparam int BANK_KP_DCM = 148;
  localparam int CPWM_W = 50;
  localparam int CPWM_DE_EN = 49;

  // Conduction mode of each rail in the cycle: diode emulation as lvr_pwm
  // applies it, below the critical current
  logic [NUM_RAILS-1:0] de_req;
  logic [NUM_RAILS-1:0] dcm_req;
  always_comb begin
    for (int rail = 0; rail < NUM_RAILS; rail++) begin
      de_req[rail]  = ref_de[rail] || (reg_cfg_pwm[rail*CPWM_W+CPWM_DE_EN] && !ref_down[rail]);
      dcm_req[rail] = de_req[rail] && reg_cfg_pwm[rail*CPWM_W+CPWM_DE_EN] && dcm_light[rail];
    end
  end
  localparam logic [COEF_W-1:0] POLE_MAX = 18'h1F800;

  // Boundary history, newest first, and last cycle's arrivals. These are
  // reset, so no check looks back across a reset.
  logic [NUM_RAILS-1:0] boundary_hist[LATENCY];
  logic [NUM_RAILS-1:0] swap_hist[LATENCY];
  logic [NUM_RAILS-1:0] arrive_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrive_q <= '0;
      for (int stage = 0; stage < LATENCY; stage++) begin
        boundary_hist[stage] <= '0;
        swap_hist[stage] <= '0;
      end
    end else begin
      for (int rail = 0; rail < NUM_RAILS; rail++)
      arrive_q[rail] <= efe_valid && int'(efe_rail) == rail;
      boundary_hist[0] <= comp_boundary;
      swap_hist[0] <= comp_swap_taken;
      for (int stage = 1; stage < LATENCY; stage++) begin
        boundary_hist[stage] <= boundary_hist[stage-1];
        swap_hist[stage] <= swap_hist[stage-1];
      end
    end
  end

  // Record timing: a record exactly LATENCY cycles after every boundary
  a_record_after_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) comp_valid == (|boundary_hist[LATENCY-1]))
  else
    $error(
        "record valid %0b, boundary %0d cycles ago %b",
        comp_valid,
        LATENCY,
        boundary_hist[LATENCY-1]
    );

  a_record_rail :
  assert property (@(posedge clk) disable iff (!rst_n)
      comp_valid |-> boundary_hist[LATENCY-1] == (NUM_RAILS'(1) << comp_rail))
  else $error("record for rail %0d, boundary %b", comp_rail, boundary_hist[LATENCY-1]);

  a_record_swap :
  assert property (@(posedge clk) disable iff (!rst_n)
      comp_valid |-> comp_swap == (|swap_hist[LATENCY-1]))
  else $error("record swap flag %0b against the boundary", comp_swap);

  // Windows: one boundary at a time, none within a window, one pass a cycle
  a_boundary_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(comp_boundary))
  else $error("boundaries %b in one cycle", comp_boundary);

  a_window_free :
  assert property (@(posedge clk) disable iff (!rst_n) |comp_boundary |-> !(|win_pass[PASSES-2:0]))
  else $error("boundary inside a window, passes %b", win_pass[PASSES-1:0]);

  a_one_pass :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(win_pass[PASSES-1:0]))
  else $error("passes %b issued together", win_pass[PASSES-1:0]);

  a_window_follows_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) win_pass[0] == (|boundary_hist[0]))
  else $error("first pass without its boundary");

  // One set per sample. The context loaded after a boundary is the set of
  // the bank in use there (the other bank when a swap was taken) for the
  // rail's mode there, the bank's own discontinuous gains or its scaled
  // set, and it does not change until the window's last pass.
  logic [ SET_W-1:0] expect_gain;
  logic [COEF_W-1:0] expect_pole;
  always_comb begin
    expect_gain = '0;
    expect_pole = '0;
    for (int rail = 0; rail < NUM_RAILS; rail++) begin
      int bank;
      logic [COEF_W-1:0] pole;
      bank = (reg_active_bank[rail] ^ comp_swap_taken[rail]) ? 1 : 0;
      pole = reg_bank[(2*rail+bank)*BANK_W+BANK_POLE+:COEF_W];
      if (comp_boundary[rail]) begin
        if (dcm_req[rail]) expect_gain = reg_bank[(2*rail+bank)*BANK_W+BANK_KP_DCM+:SET_W];
        else expect_gain = scl_gain[(2*rail+bank)*SET_W+:SET_W];
        expect_pole = pole > POLE_MAX ? POLE_MAX : pole;
      end
    end
  end

  a_context_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_pass[0] |-> {ctx_kd, ctx_ki, ctx_kp} == $past(
      expect_gain
  ) && ctx_pole == $past(
      expect_pole
  ))
  else $error("context gains differ from the bank in use at the boundary");

  a_context_stable :
  assert property (@(posedge clk) disable iff (!rst_n) |win_pass[PASSES-1:1] |-> $stable(
      {ctx_rail, ctx_kp, ctx_ki, ctx_kd, ctx_pole, ctx_dcm, ctx_dcm_u}
  ))
  else $error("context changed inside a window");

  // The mode and command in the context are the rail's at the boundary
  logic expect_dcm;
  logic [17:0] expect_dcm_u;
  logic expect_ramp;
  always_comb begin
    expect_dcm = 1'b0;
    expect_dcm_u = '0;
    for (int rail = 0; rail < NUM_RAILS; rail++) begin
      if (comp_boundary[rail]) begin
        expect_dcm = dcm_req[rail];
        expect_dcm_u = expect_ramp ? dcm_load_u[rail*18+:18] : dcm_u[rail*18+:18];
      end
    end
  end

  a_context_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_pass[0] |-> ctx_dcm == $past(expect_dcm) && ctx_dcm_u == $past(expect_dcm_u))
  else $error("context mode %0b command %0d against the boundary", ctx_dcm, ctx_dcm_u);

  a_pass_pole :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_pass[0] || win_pass[1] |-> mac_coef == ctx_pole)
  else $error("derivative pass coefficient is not the context pole");

  a_pass_kd :
  assert property (@(posedge clk) disable iff (!rst_n) win_pass[2] |-> mac_coef == ctx_kd)
  else $error("Kd pass coefficient is not from the context");

  a_pass_ki :
  assert property (@(posedge clk) disable iff (!rst_n) win_pass[3] |-> mac_coef == ctx_ki)
  else $error("Ki pass coefficient is not from the context");

  a_pass_kp :
  assert property (@(posedge clk) disable iff (!rst_n) win_pass[4] |-> mac_coef == ctx_kp)
  else $error("Kp pass coefficient is not from the context");

  // Sample to record. Each rail's latest arrival is stamped; the boundary
  // takes it and the stamp travels with the window to the record. The bound
  // holds while both rails keep to the converter rate, so a rail whose
  // samples come closer than the sample period is exempt for a while.
  int unsigned cycle;
  int unsigned arrival[NUM_RAILS];
  int unsigned stamp_pipe[LATENCY];
  logic [LATENCY-1:0] stamp_valid;
  logic [NUM_RAILS-1:0] seen;
  int unsigned dense_until;
  int unsigned latency_worst;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      stamp_valid <= '0;
      dense_until <= 0;
      latency_worst <= 0;
      seen <= '0;
      for (int rail = 0; rail < NUM_RAILS; rail++) arrival[rail] <= 0;
    end else begin
      cycle <= cycle + 1;
      if (comp_valid && stamp_valid[LATENCY-1] && cycle >= dense_until
          && cycle - stamp_pipe[LATENCY-1] > latency_worst)
        latency_worst <= cycle - stamp_pipe[LATENCY-1];
      for (int stage = LATENCY - 1; stage > 0; stage--) begin
        stamp_pipe[stage]  <= stamp_pipe[stage-1];
        stamp_valid[stage] <= stamp_valid[stage-1];
      end
      stamp_valid[0] <= 1'b0;
      for (int rail = 0; rail < NUM_RAILS; rail++) begin
        if (comp_boundary[rail]) begin
          stamp_pipe[0]  <= arrival[rail];
          stamp_valid[0] <= 1'b1;
        end
        if (efe_valid && int'(efe_rail) == rail) begin
          if (seen[rail] && cycle - arrival[rail] < SAMPLE_PERIOD)
            dense_until <= cycle + 2 * SAMPLE_PERIOD;
          arrival[rail] <= cycle;
          seen[rail] <= 1'b1;
        end
      end
    end
  end

  a_record_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      comp_valid && cycle >= dense_until |-> cycle - stamp_pipe[LATENCY-1] <= RECORD_MAX)
  else $error("record %0d cycles after its sample", cycle - stamp_pipe[LATENCY-1]);

  // Swaps and events
  for (genvar rail = 0; rail < NUM_RAILS; rail++) begin : g_rail
    a_swap_taken_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        comp_swap_taken[rail] |-> comp_swap_ready[rail] && comp_boundary[rail]
        && reg_swap_pending[rail])
    else $error("rail %0d: swap taken without a prepared set", rail);

    a_swap_taken_every :
    assert property (@(posedge clk) disable iff (!rst_n)
        comp_boundary[rail] && comp_swap_ready[rail] |-> comp_swap_taken[rail])
    else $error("rail %0d: boundary with a prepared set took no swap", rail);

    a_swap_ready_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
        comp_swap_ready[rail] |-> reg_swap_pending[rail])
    else $error("rail %0d: swap ready with no swap pending", rail);

    a_boundary_spacing :
    assert property (@(posedge clk) disable iff (!rst_n)
        comp_boundary[rail] |-> !boundary_hist[0][rail] && !boundary_hist[1][rail]
        && !boundary_hist[2][rail] && !boundary_hist[3][rail])
    else $error("rail %0d: two boundaries in one window", rail);

    a_overrun_after_sample :
    assert property (@(posedge clk) disable iff (!rst_n) comp_overrun[rail] |-> arrive_q[rail])
    else $error("rail %0d: overrun without a new sample", rail);

    a_dsat_after_boundary :
    assert property (@(posedge clk) disable iff (!rst_n) comp_dsat[rail] |-> boundary_hist[0][rail])
    else $error("rail %0d: difference saturation outside a boundary", rail);

    c_swap_taken :
    cover property (@(posedge clk) disable iff (!rst_n) comp_swap_taken[rail]);

    c_overrun :
    cover property (@(posedge clk) disable iff (!rst_n) comp_overrun[rail]);
  end

  // Integrator preset and slew feed-forward. The checker keeps its own
  // record of each rail's start, conduction mode and DAC code to predict
  // which samples preset and what step they scale.
  localparam int DAC_W = 13;
  localparam int ACC_W = 40;
  localparam int ACC_FRAC = 12;
  localparam longint PRESET_SCALE = 16777;
  localparam int INT_WRITE = 3;

  logic [NUM_RAILS-1:0] fresh;
  logic [NUM_RAILS-1:0] de_last;
  logic [NUM_RAILS-1:0] dcm_last;
  logic [DAC_W-1:0] dac_last[NUM_RAILS];
  logic expect_preset;
  logic signed [DAC_W:0] expect_step;

  always_comb begin
    expect_preset = 1'b0;
    expect_step = '0;
    for (int rail = 0; rail < NUM_RAILS; rail++) begin
      if (comp_boundary[rail]) begin
        expect_preset = fresh[rail] || (dcm_last[rail] != dcm_req[rail]) ||
            (de_last[rail] && !de_req[rail]) || expect_ramp;
        if (expect_preset) expect_step = $signed({1'b0, ref_dac[rail*DAC_W+:DAC_W]});
        else if (!de_req[rail]) begin
          expect_step = $signed({1'b0, ref_dac[rail*DAC_W+:DAC_W]}) - $signed({1'b0, dac_last[rail]});
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh    <= '1;
      de_last  <= '0;
      dcm_last <= '0;
      for (int rail = 0; rail < NUM_RAILS; rail++) dac_last[rail] <= '0;
    end else begin
      for (int rail = 0; rail < NUM_RAILS; rail++) begin
        if (comp_boundary[rail] && sched_run) dac_last[rail] <= ref_dac[rail*DAC_W+:DAC_W];
        if (!prot_run[rail] || ref_prebias[rail]) begin
          fresh[rail]    <= 1'b1;
          de_last[rail]  <= 1'b0;
          dcm_last[rail] <= 1'b0;
        end else if (comp_boundary[rail] && sched_run) begin
          fresh[rail]    <= 1'b0;
          de_last[rail]  <= de_req[rail];
          dcm_last[rail] <= dcm_req[rail];
        end
      end
    end
  end

  a_preset_decision :
  assert property (@(posedge clk) disable iff (!rst_n) win_pass[0] && ctx_run |-> ctx_preset == $past(
      expect_preset
  ) && ctx_step == $past(
      expect_step
  ))
  else $error("preset %0b with DAC step %0d against the boundary", ctx_preset, $signed(ctx_step));

  a_preset_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_pass[PASSES-1] |-> longint'($signed(pre_value)) == longint'($signed(ctx_step)) * PRESET_SCALE)
  else $error("shift-add %0d for DAC step %0d", $signed(pre_value), $signed(ctx_step));

  // A preset or fill sample's integrator is its start value plus its own Ki
  // term, clamped. The clamp flags count as clear there, so only hold and a
  // capped pulse with q > 0 drop the Ki term.
  logic [INT_WRITE-1:0] last_pass_hist;
  logic [1:0] snap_rail;
  logic snap_check;
  logic signed [ACC_W-1:0] snap_expect;
  logic signed [ACC_W-1:0] preset_sum;
  logic signed [ACC_W-1:0] int_hi;
  logic signed [ACC_W-1:0] int_lo;

  always_comb begin
    preset_sum = ACC_W'(longint'($signed(ctx_step)) * PRESET_SCALE + (longint'(ctx_drop_u) <<< 12));
    if (ctx_dcm) preset_sum = ACC_W'({ctx_dcm_u, 12'b0});
    if (ctx_fill) preset_sum = ACC_W'({ctx_fill_u, 12'b0});
    if (!ctx_hold && !(ctx_capped && ctx_q_pos))
      preset_sum = preset_sum + ACC_W'($signed(ctx_ki) * $signed(ctx_err));
    int_hi = ACC_W'($signed(ctx_int_max)) <<< ACC_FRAC;
    if ($signed(ctx_int_max) > $signed({2'b00, ctx_u_hi})) int_hi = ACC_W'({2'b00, ctx_u_hi}) <<< ACC_FRAC;
    int_lo = ACC_W'($signed(ctx_int_min)) <<< ACC_FRAC;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_pass_hist <= '0;
      snap_rail <= '0;
      snap_check <= 1'b0;
      snap_expect <= '0;
    end else begin
      last_pass_hist <= {last_pass_hist[INT_WRITE-2:0], win_pass[PASSES-1]};
      if (win_pass[PASSES-1]) begin
        snap_rail  <= ctx_rail;
        snap_check <= ctx_run && (ctx_preset || ctx_fill);
        if (preset_sum > int_hi || int_lo > int_hi) snap_expect <= int_hi;
        else if (preset_sum < int_lo) snap_expect <= int_lo;
        else snap_expect <= preset_sum;
      end
    end
  end

  logic signed [ACC_W-1:0] integ_now;
  assign integ_now = st_integ[snap_rail*ACC_W+:ACC_W];

  a_preset_integrator :
  assert property (@(posedge clk) disable iff (!rst_n)
      last_pass_hist[INT_WRITE-1] && snap_check |-> integ_now == snap_expect)
  else
    $error(
        "rail %0d: integrator %0d after a preset, expected %0d", snap_rail, integ_now, snap_expect
    );

  // RAIL_STATUS mode: the mode of the rail's last run sample
  for (genvar rail = 0; rail < NUM_RAILS; rail++) begin : g_mode
    a_status_mode :
    assert property (@(posedge clk) disable iff (!rst_n) comp_dcm[rail] == dcm_last[rail])
    else $error("rail %0d: comp_dcm %0b against the last run sample", rail, comp_dcm[rail]);

    c_dcm_switch :
    cover property (@(posedge clk) disable iff (!rst_n) $rose(comp_dcm[rail]));
  end

  // Hand-back fill: kept from the pulse until the next run sample, which
  // takes it unless it is a start, and dropped while the rail does not run
  logic [NUM_RAILS-1:0] fill_pend;
  logic [17:0] fill_pend_u[NUM_RAILS];
  logic expect_fill;
  logic [17:0] expect_fill_u;

  always_comb begin
    expect_fill   = 1'b0;
    expect_fill_u = '0;
    for (int rail = 0; rail < NUM_RAILS; rail++) begin
      if (comp_boundary[rail]) begin
        expect_fill   = fill_pend[rail] && !fresh[rail];
        expect_fill_u = fill_pend_u[rail];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_pend <= '0;
      for (int rail = 0; rail < NUM_RAILS; rail++) fill_pend_u[rail] <= '0;
    end else begin
      for (int rail = 0; rail < NUM_RAILS; rail++) begin
        if (!prot_run[rail] || ref_prebias[rail]) fill_pend[rail] <= 1'b0;
        else if (nlt_fill[rail]) begin
          fill_pend[rail]   <= 1'b1;
          fill_pend_u[rail] <= nlt_fill_u[rail*18+:18];
        end else if (comp_boundary[rail] && sched_run) fill_pend[rail] <= 1'b0;
      end
    end
  end

  // End of a ramp: pending from the pulse until the next run sample, which
  // presets to the load command when it runs in discontinuous mode and is
  // neither a start nor a fill
  logic [NUM_RAILS-1:0] ramp_pend;

  always_comb begin
    expect_ramp = 1'b0;
    for (int rail = 0; rail < NUM_RAILS; rail++) begin
      if (comp_boundary[rail]) begin
        expect_ramp = ramp_pend[rail] && !fresh[rail] && !fill_pend[rail] && dcm_req[rail];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ramp_pend <= '0;
    end else begin
      for (int rail = 0; rail < NUM_RAILS; rail++) begin
        if (!prot_run[rail] || ref_prebias[rail]) ramp_pend[rail] <= 1'b0;
        else if (ref_ramp_end[rail]) ramp_pend[rail] <= 1'b1;
        else if (comp_boundary[rail] && sched_run) ramp_pend[rail] <= 1'b0;
      end
    end
  end

  for (genvar rail = 0; rail < NUM_RAILS; rail++) begin : g_ramp
    c_ramp_preset :
    cover property (@(posedge clk) disable iff (!rst_n) comp_boundary[rail] && expect_ramp);
  end

  a_fill_decision :
  assert property (@(posedge clk) disable iff (!rst_n) win_pass[0] && ctx_run |-> ctx_fill == $past(
      expect_fill
  ) && (!ctx_fill || ctx_fill_u == $past(
      expect_fill_u
  )))
  else $error("fill %0b with %0d against the pending fill", ctx_fill, ctx_fill_u);

  for (genvar rail = 0; rail < NUM_RAILS; rail++) begin : g_preset
    c_fill :
    cover property (@(posedge clk) disable iff (!rst_n) comp_boundary[rail] && sched_run && fill_pend[rail]);

    c_preset_dcm_exit :
    cover property (@(posedge clk) disable iff (!rst_n)
        comp_boundary[rail] && sched_run && !fresh[rail] && dcm_last[rail] && !dcm_req[rail]);
  end

  final $display("lvr_comp_chk: worst sample-to-record latency %0d cycles", latency_worst);

endmodule

bind lvr_comp lvr_comp_chk #(
    .NUM_RAILS(NUM_RAILS)
) u_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .efe_valid       (efe_valid),
    .efe_rail        (efe_rail),
    .reg_active_bank (reg_active_bank),
    .reg_swap_pending(reg_swap_pending),
    .reg_bank        (reg_bank),
    .comp_boundary   (comp_boundary),
    .comp_swap_ready (comp_swap_ready),
    .comp_swap_taken (comp_swap_taken),
    .comp_valid      (comp_valid),
    .comp_rail       (comp_rail),
    .comp_swap       (comp_swap),
    .comp_overrun    (comp_overrun),
    .comp_dsat       (comp_dsat),
    .win_pass        (win_pipe[4:0]),
    .ctx_rail        (ctx_rail),
    .ctx_kp          (ctx_kp),
    .ctx_ki          (ctx_ki),
    .ctx_kd          (ctx_kd),
    .ctx_pole        (ctx_pole),
    .mac_coef        (mac_coef),
    .scl_gain        (scl_gain),
    .prot_run        (prot_run),
    .ref_prebias     (ref_prebias),
    .ref_dac         (ref_dac),
    .ref_de          (ref_de),
    .ref_down        (ref_down),
    .reg_cfg_pwm     (reg_cfg_pwm),
    .sched_run       (sched_run),
    .ctx_run         (ctx_run),
    .ctx_hold        (ctx_hold),
    .ctx_err         (ctx_err),
    .ctx_int_max     (ctx_int_max),
    .ctx_int_min     (ctx_int_min),
    .ctx_preset      (ctx_preset),
    .ctx_step        (ctx_step),
    .ctx_u_hi        (ctx_u_hi),
    .pre_value       (pre_value),
    .st_integ        (u_acc.st_integ),
    .nlt_fill        (nlt_fill),
    .nlt_fill_u      (nlt_fill_u),
    .ctx_fill        (ctx_fill),
    .ctx_fill_u      (ctx_fill_u),
    .dcm_light       (dcm_light),
    .dcm_u           (dcm_u),
    .dcm_load_u      (dcm_load_u),
    .ref_ramp_end    (ref_ramp_end),
    .ctx_dcm         (ctx_dcm),
    .ctx_dcm_u       (ctx_dcm_u),
    .ctx_drop_u      (ctx_drop_u),
    .comp_dcm        (comp_dcm),
    .ctx_capped      (ctx_capped),
    .ctx_q_pos       (ctx_q_pos)
);
