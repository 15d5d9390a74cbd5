The units talk through the signals below. A signal is named after the unit
that drives it. Streams are one-cycle ``valid`` pulses with their fields
valid in the same cycle. Levels change at most once per cycle. Configuration
buses come from lvr_reg with the field layout of ``rtl/include/lvr_cfg.vh``.
The testbench monitors these streams at the ``lvr_top`` level, so their
names and timing are part of this specification.

================================  ======  =============  ====================================================
signal                            width   from           meaning
================================  ======  =============  ====================================================
eadc_ok, iadc_ok, vadc_ok,        1       lvr_cvt_gate   converter valid with an in-range channel (one gate
tadc_ok                                                  per converter port)
cvt_drop                          4       lvr_cvt_gate   one-cycle pulse per dropped sample: error, current,
                                                         Vin, temperature ADC
efe_valid, efe_rail               1, 2    lvr_efe        calibrated sample stream, 3 cycles after eadc_valid
efe_err, efe_sat, efe_outlier     18,1,1  lvr_efe        calibrated error and its flags
ref_dac                           R*13    lvr_ref        DAC code, also the ``dac_code`` port
ref_state                         R*3     lvr_ref        reference state
ref_prebias                       R       lvr_ref        pre-bias hold: phases stay off, tracking OV blanked
ref_de                            R       lvr_ref        diode emulation required (soft-start)
ref_down                          R       lvr_ref        down-slew or soft-stop: forced continuous conduction
ref_ss_done, ref_stop_done        R, R    lvr_ref        soft-start reached the target; soft-stop reached
                                                         zero (levels)
ref_abs_check                     R       lvr_ref        the DAC sits at PROT_OV_ABS and samples now measure
                                                         against it
ref_slew                          R       lvr_ref        the reference moves towards a new target in REG
                                                         (commanded slew, margin or trim change)
comp_boundary                     R       lvr_comp       the rail's sample boundary (pulse)
comp_swap_ready                   R       lvr_comp       the other bank's effective set is prepared
comp_swap_taken                   R       lvr_comp       pulse in the boundary that took a swap
comp_valid, comp_rail             1, 2    lvr_comp       compensator record, 11 cycles after the boundary
comp_u, comp_commit, comp_swap,   18,1,   lvr_comp       u and the record's commit flag, swap flag and run
comp_run                          1,1                    bit
comp_clamp_hi, comp_clamp_lo      R, R    lvr_comp       clamp flags of the rail's latest record
comp_overrun, comp_dsat           R, R    lvr_comp       event pulses: overrun, saturated difference
comp_start, comp_preset           1, 18   lvr_comp       the record is the first run sample after a
                                                         start, and the preset's command (0 otherwise)
comp_fill                         1       lvr_comp       the record preset on a change of conduction
                                                         mode; comp_preset carries that command
comp_dcm                          R       lvr_comp       mode of the rail's last run sample is
                                                         discontinuous (RAIL_STATUS.DCM)
dcm_light, dcm_u                  R,R*18  lvr_comp_dcm   per-phase current below half the ripple, with
                                                         hysteresis, and the discontinuous command, u LSB
hand_fill_u                       R*18    lvr_top        hand-back fill of the applied mode: dcm_u when
                                                         comp_dcm, else nlt_fill_u
ff_filt_u                         18      lvr_ff         filtered command u_f of the record on
                                                         comp_valid (same cycle), the u that lvr_ff
                                                         scales; 0 for a record that did not run
ff_valid, ff_rail, ff_ton,        1,2,    lvr_ff         on-time record, 3 cycles after the comp record,
ff_commit, ff_swap, ff_run        20,1,                  flags and run bit passed through
                                  1,1
ff_ceiling                        R*18    lvr_ff         duty ceiling in u LSB
ff_scale                          R*24    lvr_ff         scale S that the rail's records use now
ff_period                         R*11    lvr_ff         taken period that S was formed with, cycles
ff_vin, ff_vin_valid              R*12,R  lvr_ff         latest Vin code per rail and its update pulse
ff_droop                          R*18    lvr_ff         load-line droop, 1/16 DAC LSB, never negative;
                                                         lvr_ref subtracts it before rounding
phm_active                        N       lvr_phm        phase is switching (ramping phases included)
phm_count                         R*5     lvr_phm        active phase count per rail
phm_offset                        N*11    lvr_phm        interleave offset from the rail's period start
phm_ramping, phm_ramp_scale       N, N*5  lvr_phm        ramp-in state and on-time scale (0 to 16, /16)
pwm_period_start                  R       lvr_pwm        pulse when the rail's period counter wraps
pwm_period                        R*11    lvr_pwm        period in use
pwm_ph_ton_valid, pwm_ph_ton      N,N*20  lvr_pwm        applied on-time of each pulse, at its falling edge
pwm_de                            N       lvr_pwm        phase runs in diode emulation
pwm_stale                         R       lvr_pwm        the rail's on-time command is stale
pwm_strobe_ton                    N*20    lvr_pwm        per phase, on-time of the pulse whose ``istrobe``
                                                         is high, 1/512 cycle; updated in the strobe cycle
                                                         and held until the next strobe
pwm_strobe_de                     N       lvr_pwm        per phase, the pulse of the latest strobe ran in
                                                         diode emulation; updated and held the same way
pwm_ph_skip                       N       lvr_pwm        one-cycle pulse per period start decided as a
                                                         skip below the minimum on-time
pwm_skipping                      R       lvr_pwm        the rail's command is below its minimum on-time
                                                         (level, registered)
pwm_capped                        R       lvr_pwm        a pulse of the rail was held to the
                                                         cycle-by-cycle limit in one of the 16 cycles
                                                         before the last one; for lvr_comp's anti-windup
phm_respace                       R       lvr_phm        some active phase of the rail has an offset that
                                                         differs from its target (level)
phm_track                         N       lvr_phm        phase enabled in PHASE_EN on a running rail;
                                                         lvr_pwm keeps its period starts and offset
                                                         running while phm_active is low
phm_fast                          R       lvr_phm        pulse: every enabled phase of the rail became
                                                         active at once (STATUS.PHM_FAST)
nlt_overlap, nlt_blank            R, R    lvr_nlt        the rail is in an overlap or a blanking event
                                                         (registered)
nlt_hold                          R       lvr_nlt        integrator hold and balance freeze, high through
                                                         an event and low in the nlt_fill cycle
nlt_fast_add                      R       lvr_nlt        pulse at the start of an undershoot event
nlt_event                         R       lvr_nlt        pulse at the start of any event
                                                         (STATUS.NLT_EVENT)
nlt_fill, nlt_fill_u              R,R*18  lvr_nlt        pulse at hand-back (never at an abort by
                                                         protection) or after a fast add outside an
                                                         event, and the fill command, u LSB
prot_state                        R*3     lvr_prot       rail sequencer state
prot_start                        R       lvr_prot       start pulse (enable, hiccup or retry)
prot_run                          R       lvr_prot       sequencer in SOFTSTART, ON or SOFTSTOP
prot_shutdown                     R       lvr_prot       phases off at the first moment the guard allows
prot_hold_low                     R       lvr_prot       overvoltage: phases held low
prot_phase_fault                  N       lvr_prot       latched per-phase fault
prot_fault_status                 R*7     lvr_prot       sticky fault class bits (STATUS[6:0])
prot_first_fault                  R*7     lvr_prot       FIRST_FAULT
prot_lost                         R*28    lvr_prot       LOST
prot_cap_value, prot_cap_time     R*224   lvr_prot       CAP_VALUE and CAP_TIME of every class
prot_retry_count                  R*8     lvr_prot       RETRY_COUNT
prot_oc_cut                       N       lvr_prot       phase overcurrent event (pulse): lvr_pwm ends the
                                                         phase's pulse in flight, or skips its next pulse
                                                         when none is in flight
isn_valid, isn_rail, isn_phase    1,2,5   lvr_isn        one record per accepted current sample or
                                                         retirement
isn_retire                        1       lvr_isn        the record is a retirement (currents zero)
isn_mid, isn_avg                  16, 16  lvr_isn        i_t, calibrated and temperature-compensated
                                                         mid-on current; i_avg, period-average current
isn_ton, isn_duty, isn_de         20,16,  lvr_isn        on-time of the sampled pulse, its duty (Q0.16) and
                                  1                      its diode emulation flag
isn_phase_i                       N*16    lvr_isn        every phase's current in the totals (i_avg, zero
                                                         when retired)
isn_total, isn_count              R*20,   lvr_isn        per-rail total current and the phases in it
                                  R*5
isn_total_valid                   R       lvr_isn        pulse: the rail's total changed, new value visible
                                                         the next cycle
isn_unexp, isn_overrun,           R,R,R   lvr_isn        event pulses per rail (STATUS[14:12])
isn_temp_err
isn_est                           N*16    lvr_isn        per phase, current estimate updated every cycle
                                                         from the pins, current LSB, 0 to 32767
isn_est_total                     R*20    lvr_isn        per rail, sum of isn_est over its phases, 3
                                                         cycles late (small) or 4 (large)
isn_cap                           N*16    lvr_isn        per phase, cycle-by-cycle cap of the next pulse
                                                         from the estimate, 1/32 cycle
bal_trim                          N*12    lvr_bal        per-phase on-time trim, signed, 1/512 cycle
tel_inj                           R*18    lvr_tel        signed injection in calibrated-error units, added
                                                         by lvr_comp to e at the boundary; changes only in
                                                         the cycle after an efe_valid of the rail
tel_rdata, tel_map, tel_wable     32,1,1  lvr_tel        registered from the setup-phase reg_tel_addr: read
                                                         data, the address is a telemetry register, it is
                                                         writable
tel_irq                           1       lvr_tel        level: an unmasked telemetry status bit is set
reg_cfg_ref, reg_cfg_efe,         R*W     lvr_reg        committed configuration per unit
reg_cfg_ff, reg_cfg_pwm,
reg_cfg_phm, reg_cfg_prot,
reg_cfg_isn, reg_cfg_bal,
reg_cfg_nlt
reg_isn_cal, reg_ph_ind           N*21,   lvr_reg        PH_ISN_CAL (offset at [p*21 +: 10], gain at
                                  N*10                   [p*21+10 +: 11]) and PH_IND, live
reg_bank                          2R*148  lvr_reg        bank storage, fixed part
reg_bank_gs                       2RN*12  lvr_reg        bank storage, gain tables
reg_active_bank,                  R,R,R   lvr_reg        ACTIVE_BANK, SWAP_PENDING, COMMIT_PENDING and
reg_swap_pending,                                        eligible at the next boundary
reg_commit_armed
reg_rail_en                       R       lvr_reg        RAIL_CTRL.EN
reg_phase_map, reg_phase_en       N, N    lvr_reg        PHASE_MAP, PHASE_EN
reg_fault_clr                     R*7     lvr_reg        one-cycle W1C strobes for the fault class bits
reg_timestamp                     32      lvr_reg        TIMESTAMP
reg_tel_addr                      12      lvr_reg        ``paddr``, valid from the setup cycle of a transfer
reg_tel_wr, reg_tel_wdata         1, 32   lvr_reg        write strobe in the access-phase cycle of a
                                                         full-width write to a telemetry window, and its
                                                         data. lvr_tel ignores it where tel_map or
                                                         tel_wable is low
================================  ======  =============  ====================================================

The transient block's settings reach the units in three buses:
``reg_cfg_nlt`` (new), and the load-line and automatic phase-count fields
at the top of ``reg_cfg_ff`` and ``reg_cfg_phm``.

Each unit has the parameters NUM_RAILS and NUM_PHASES (lvr_ref has RAIL
instead and is instantiated once per rail), the ports ``clk`` and ``rst_n``,
and exactly the signals below, named as above.

=========  ====================================================================
unit       inputs
=========  ====================================================================
lvr_efe    eadc_ok, eadc_data, eadc_chan, reg_cfg_efe
lvr_ref    efe_valid, efe_rail, efe_err, efe_sat, reg_cfg_ref (the rail's
           slice), prot_state (slice), prot_start (bit), ff_droop (slice)
lvr_comp   efe_valid, efe_rail, efe_err, reg_bank, reg_bank_gs,
           reg_active_bank, reg_swap_pending, reg_commit_armed, phm_count,
           nlt_hold, nlt_fill, hand_fill_u (as nlt_fill_u), dcm_light,
           dcm_u, pwm_capped, ff_ceiling, prot_run, ref_prebias, ref_dac,
           ref_de, ref_down, reg_cfg_pwm, tel_inj
lvr_ff     vadc_ok, vadc_data, vadc_chan, comp_valid, comp_rail, comp_u,
           comp_commit, comp_swap, comp_run, comp_start, comp_fill,
           comp_preset, nlt_fill, hand_fill_u (as nlt_fill_u), isn_total,
           isn_total_valid, reg_cfg_ff
lvr_pwm    ff_valid, ff_rail, ff_ton, ff_commit, ff_run, reg_cfg_pwm,
           reg_phase_map, bal_trim, phm_active, phm_offset, phm_ramping,
           phm_ramp_scale, phm_track, nlt_overlap, nlt_blank, nlt_fill,
           isn_cap,
           ref_de, ref_down, ref_prebias, prot_run, prot_shutdown,
           prot_hold_low, prot_phase_fault, prot_oc_cut
lvr_phm    reg_phase_map, reg_phase_en, reg_cfg_phm, pwm_period,
           pwm_period_start, prot_run, prot_state, isn_total,
           isn_total_valid, nlt_fast_add
lvr_nlt    efe_valid, efe_rail, efe_err, efe_sat, ref_dac, ref_state,
           ref_slew, ref_down, ref_prebias, prot_state, prot_run,
           prot_shutdown, prot_hold_low, reg_cfg_nlt, reg_cfg_prot (for the
           phase overcurrent limit), reg_phase_map, reg_ph_ind, isn_valid,
           isn_phase, isn_retire, isn_mid, isn_ton, isn_total, ff_vin,
           ff_vin_valid, phm_fast, phm_count
lvr_prot   efe_valid, efe_rail, efe_err, efe_sat, ref_dac, ref_prebias,
           ref_abs_check, ref_ss_done, ref_stop_done, ff_vin, ff_vin_valid,
           tadc_ok, tadc_data, tadc_chan, reg_phase_map, reg_cfg_prot,
           reg_rail_en, reg_fault_clr, reg_timestamp, isn_valid, isn_rail,
           isn_phase, isn_retire, isn_mid, isn_ton, isn_total,
           isn_total_valid, reg_ph_ind
lvr_isn    iadc_ok, iadc_data, iadc_chan, tadc_ok, tadc_data, tadc_chan,
           istrobe, pwm_strobe_ton, pwm_strobe_de, pwm_period,
           pwm_period_start, pwm_level, pwm_drive, phm_active,
           prot_phase_fault, prot_run, reg_phase_map, reg_cfg_isn,
           reg_cfg_prot (for the phase overcurrent limit), reg_isn_cal,
           reg_ph_ind, ff_vin, ref_dac
lvr_bal    isn_valid, isn_rail, isn_phase, isn_retire, isn_avg, isn_total,
           isn_count, phm_active, phm_ramping, phm_respace, nlt_hold,
           prot_run, reg_phase_map, reg_cfg_bal
lvr_tel    efe_valid, efe_rail, efe_err, ref_dac, ff_vin, ff_vin_valid,
           isn_valid, isn_rail, isn_phase, isn_retire, isn_mid, isn_avg,
           isn_duty, isn_total, isn_total_valid, isn_phase_i, pwm_period,
           prot_run, prot_fault_status, comp_swap_taken, nlt_hold,
           reg_timestamp, reg_tel_addr, reg_tel_wr, reg_tel_wdata
lvr_reg    the APB ports, and every status signal of the table above that
           a register shows, with eadc_ok, eadc_chan, iadc_ok, iadc_data,
           iadc_chan, tadc_ok, tadc_data, tadc_chan and cvt_drop; from
           lvr_isn it takes isn_valid, isn_phase and isn_mid for
           PH_CURRENT[31:16], and tel_rdata, tel_map, tel_wable and tel_irq
           from lvr_tel; nlt_overlap, nlt_blank, nlt_event, phm_fast and
           phm_count feed STATUS and NLT_STATUS
=========  ====================================================================

lvr_comp_dcm takes comp_boundary (as dcm_boundary), ref_ramp_end (as
dcm_ramp_end), isn_est_total, nlt_load_est and nlt_load_valid (as load_est
and load_valid), phm_count, ff_vin, ff_scale, ff_period, ff_valid, ff_rail,
ff_ton, ff_commit, ff_run, ref_dac, reg_cfg_isn, reg_cfg_pwm, reg_cfg_nlt,
reg_ph_ind and reg_phase_map.

lvr_ff carries PWM_MAX_DUTY in its own configuration bus (field DMAX), so it
needs no PWM configuration. The outputs of each unit are the signals of the
first table that name it in the "from" column, and lvr_ref's outputs are its
rail's bits. ``lvr_cvt_gate`` has the parameters CH_W and NUM_CH, the inputs
``valid`` and ``chan``, and the outputs ``ok`` and ``drop``.
