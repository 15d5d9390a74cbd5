// Loire-VRC shared widths and number formats
// Included inside module bodies; every name is a localparam.

// APB
localparam integer LVR_APB_AW = 12;
localparam integer LVR_APB_DW = 32;

// Error ADC and reference DAC
localparam integer LVR_EADC_W = 9;
localparam integer LVR_RAIL_CH_W = 2;
localparam integer LVR_DAC_W = 13;
localparam integer LVR_DAC_FRAC = 4;
localparam integer LVR_DACX_W = LVR_DAC_W + LVR_DAC_FRAC + 1;

// Calibrated error: ADC LSB / 16, signed
localparam integer LVR_ERR_W = 18;
localparam integer LVR_ERR_FRAC = 4;

// Current, temperature and input-voltage converters
localparam integer LVR_IADC_W = 10;
localparam integer LVR_TADC_W = 10;
localparam integer LVR_VIN_W = 12;
localparam integer LVR_PH_CH_W = 5;

// Compensator and shared MAC
localparam integer LVR_COEF_W = 18;
localparam integer LVR_PROD_W = 36;
localparam integer LVR_ACC_W = 40;
localparam integer LVR_DST_W = 35;
localparam integer LVR_DST_LO_W = 17;
localparam integer LVR_ACC_FRAC = 12;
localparam integer LVR_POLE_FRAC = 17;
localparam [17:0] LVR_POLE_MAX = 18'h1F800;
localparam integer LVR_ILIM_W = 20;
localparam integer LVR_GS_W = 12;
localparam integer LVR_GS_FRAC = 10;
localparam integer LVR_U_W = 18;

// Feed-forward
localparam integer LVR_RECIP_W = 23;
localparam integer LVR_SCALE_W = 24;
localparam integer LVR_SCALE_SHIFT = 18;
localparam integer LVR_DUTY_W = 10;

// PWM timing
localparam integer LVR_TON_W = 20;
localparam integer LVR_PER_W = 11;
localparam [LVR_PER_W-1:0] LVR_PER_MIN = 11'd200;
localparam [LVR_PER_W-1:0] LVR_PER_MAX = 11'd1333;
localparam integer LVR_FINE_W = 5;
localparam integer LVR_SD_W = 4;
localparam integer LVR_SUB_W = LVR_FINE_W + LVR_SD_W;
localparam integer LVR_EDGE_W = LVR_PER_W + LVR_FINE_W + 1;
localparam integer LVR_GUARD_W = 12;
// Minimum on-time: floor that lvr_pwm takes and the register's reset value,
// cycles
localparam [LVR_GUARD_W-1:0] LVR_MIN_ON_FLOOR = 12'd32;
localparam [LVR_GUARD_W-1:0] LVR_MIN_ON_RESET = 12'd128;
localparam integer LVR_TRIM_W = 12;
localparam integer LVR_STALE_W = 4;
localparam integer LVR_RAMP_W = 5;

// Phase manager
localparam integer LVR_CNT_W = 5;
localparam integer LVR_STEP_W = 8;
localparam integer LVR_RLEN_W = 8;
localparam integer LVR_PHM_DWELL_W = 12;
localparam integer LVR_PHM_TH_W = 16;
localparam integer LVR_PHM_FILT_W = 4;

// Nonlinear transient response and load line
localparam integer LVR_NLT_K_W = 3;
localparam integer LVR_NLT_DUR_W = 8;
localparam integer LVR_NLT_EXIT_W = 8;
localparam integer LVR_NLT_TH_W = 9;
localparam integer LVR_RPATH_W = 16;
localparam integer LVR_NLT_LATE_W = 4;
localparam integer LVR_COUT_W = 16;
localparam integer LVR_LL_R_W = 16;
localparam integer LVR_LL_FILT_W = 4;
localparam integer LVR_CAP_W = 16;

// Protection
localparam integer LVR_NCLASS = 7;
localparam integer LVR_TS_W = 32;
localparam integer LVR_LOST_W = 4;
localparam integer LVR_WAIT_W = 16;
localparam integer LVR_WAIT_UNIT_LOG2 = 10;
localparam integer LVR_RETRY_W = 8;
localparam integer LVR_LOF_W = 16;
localparam integer LVR_CAPV_W = 16;

// Status counters
localparam integer LVR_DROP_W = 16;

// Current: 62.5 mA / 16 per LSB, signed
localparam integer LVR_I_W = 16;
localparam integer LVR_ITOT_W = 20;
localparam integer LVR_ICNT_W = 5;
localparam integer LVR_DUTYQ_W = 16;
localparam integer LVR_IND_W = 10;

// Current-sense calibration and compensation
localparam integer LVR_ISN_OFS_W = 10;
localparam integer LVR_ISN_GAIN_W = 11;
localparam integer LVR_ISN_GAIN_FRAC = 10;
localparam integer LVR_ISN_CAL_W = LVR_ISN_OFS_W + LVR_ISN_GAIN_W;
localparam integer LVR_TC_W = 12;
localparam integer LVR_TREF_W = LVR_TADC_W;
localparam integer LVR_VF_W = 12;
localparam integer LVR_RETIRE_W = 4;

// Balance
localparam integer LVR_BAL_GAIN_W = 8;
localparam integer LVR_BAL_LIM_W = LVR_TRIM_W;

// Overcurrent and overvoltage hold
localparam integer LVR_OC_LIM_W = 15;
localparam integer LVR_OC_CNT_W = 4;
localparam integer LVR_TOC_LIM_W = 20;
localparam integer LVR_OV_HOLD_W = 16;

// Minimum board slew of the held voltage thresholds
localparam integer LVR_PROT_SLEW_W = 16;

// Command filter length, log2
localparam integer LVR_FILT_W = 3;

// Loop identification injection, calibrated-error units
localparam integer LVR_INJ_W = LVR_ERR_W;

// Output capacitor time constant C x ESR, ns
localparam integer LVR_TAU_W = 16;
