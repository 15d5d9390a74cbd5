// Loire-VRC configuration buses from lvr_reg
// Each bus is per rail; rail r occupies [r*W +: W]. Fields are named by
// their least significant bit and width. Requires lvr_params.vh first.

// Reference generator (committed)
localparam integer LVR_CREF_SETPOINT = 0;
localparam integer LVR_CREF_SLEW = 13;
localparam integer LVR_CREF_SS_SLEW = 29;
localparam integer LVR_CREF_MARGIN_HI = 45;
localparam integer LVR_CREF_MARGIN_LO = 55;
localparam integer LVR_CREF_TRIM = 65;
localparam integer LVR_CREF_HYST = 77;
localparam integer LVR_CREF_MARGIN_SEL = 81;
localparam integer LVR_CREF_OV_ABS = 83;
localparam integer LVR_CREF_W = 96;
localparam integer LVR_SLEW_W = 16;
localparam integer LVR_MARGIN_W = 10;
localparam integer LVR_HYST_W = 4;

// Error front end (committed)
localparam integer LVR_CEFE_OFFSET = 0;
localparam integer LVR_CEFE_GAIN = 9;
localparam integer LVR_CEFE_OUT_TH = 20;
localparam integer LVR_CEFE_OUT_MAX = 29;
localparam integer LVR_CEFE_W = 33;
localparam integer LVR_EFE_GAIN_W = 11;
localparam integer LVR_EFE_GAIN_FRAC = 10;
localparam integer LVR_OUT_MAX_W = 4;

// Feed-forward (committed, taken by lvr_ff with the flagged sample)
localparam integer LVR_CFF_EN = 0;
localparam integer LVR_CFF_RECIP = 1;
localparam integer LVR_CFF_PERIOD = 24;
localparam integer LVR_CFF_DMAX = 35;
localparam integer LVR_CFF_FILT = 45;
localparam integer LVR_CFF_LL_R = 48;
localparam integer LVR_CFF_LL_FILT = 64;
localparam integer LVR_CFF_W = 68;

// PWM (committed, taken by lvr_pwm with the flagged on-time command)
localparam integer LVR_CPWM_PERIOD = 0;
localparam integer LVR_CPWM_MIN_ON = 11;
localparam integer LVR_CPWM_MIN_OFF = 23;
localparam integer LVR_CPWM_DMAX = 35;
localparam integer LVR_CPWM_STALE = 45;
localparam integer LVR_CPWM_DE_EN = 49;
localparam integer LVR_CPWM_W = 50;

// Phase manager (committed)
localparam integer LVR_CPHM_STEP = 0;
localparam integer LVR_CPHM_RLEN = 8;
localparam integer LVR_CPHM_AUTO_EN = 16;
localparam integer LVR_CPHM_MIN = 17;
localparam integer LVR_CPHM_MAX = 22;
localparam integer LVR_CPHM_DWELL = 27;
localparam integer LVR_CPHM_ADD = 39;
localparam integer LVR_CPHM_SHED = 55;
localparam integer LVR_CPHM_CAP = 71;
localparam integer LVR_CPHM_FILT = 87;
localparam integer LVR_CPHM_W = 91;

// Nonlinear transient response (committed)
localparam integer LVR_CNLT_EN = 0;
localparam integer LVR_CNLT_K = 1;
localparam integer LVR_CNLT_MAXDUR = 4;
localparam integer LVR_CNLT_EXIT = 12;
localparam integer LVR_CNLT_UMAG = 20;
localparam integer LVR_CNLT_USLOPE = 29;
localparam integer LVR_CNLT_OMAG = 38;
localparam integer LVR_CNLT_OSLOPE = 47;
localparam integer LVR_CNLT_RPATH = 56;
localparam integer LVR_CNLT_LATE = 72;
localparam integer LVR_CNLT_COUT = 76;
localparam integer LVR_CNLT_TAU = 92;
localparam integer LVR_CNLT_W = 108;

// Protection (committed)
localparam integer LVR_CPROT_OV_TH = 0;
localparam integer LVR_CPROT_OV_REL = 8;
localparam integer LVR_CPROT_UV_TH = 16;
localparam integer LVR_CPROT_OV_ABS = 24;
localparam integer LVR_CPROT_VIN_UV = 37;
localparam integer LVR_CPROT_VIN_REL = 49;
localparam integer LVR_CPROT_LOF = 61;
localparam integer LVR_CPROT_RESP = 77;
localparam integer LVR_CPROT_WAIT = 91;
localparam integer LVR_CPROT_RETRIES = 107;
localparam integer LVR_CPROT_OT_TH = 115;
localparam integer LVR_CPROT_OT_REL = 125;
localparam integer LVR_CPROT_OC_LIM = 135;
localparam integer LVR_CPROT_OC_CNT = 150;
localparam integer LVR_CPROT_TOC_LIM = 154;
localparam integer LVR_CPROT_OV_HOLD = 174;
localparam integer LVR_CPROT_SLEW = 190;
localparam integer LVR_CPROT_W = 206;
localparam integer LVR_VTH_W = 8;

// Current sense (committed)
localparam integer LVR_CISN_VF = 0;
localparam integer LVR_CISN_RETIRE = 12;
localparam integer LVR_CISN_TC = 16;
localparam integer LVR_CISN_TREF = 28;
localparam integer LVR_CISN_W = 38;

// Balance (committed)
localparam integer LVR_CBAL_EN = 0;
localparam integer LVR_CBAL_KP = 1;
localparam integer LVR_CBAL_KI = 9;
localparam integer LVR_CBAL_LIMIT = 17;
localparam integer LVR_CBAL_W = 29;

// Per-phase calibration (live): phase p at [p*LVR_ISN_CAL_W +: LVR_ISN_CAL_W]
localparam integer LVR_CAL_OFS = 0;
localparam integer LVR_CAL_GAIN = 10;

// Coefficient bank, fixed part (storage; one per rail and bank)
// Bank b of rail r occupies [(2*r+b)*W +: W].
localparam integer LVR_BANK_KP = 0;
localparam integer LVR_BANK_KI = 18;
localparam integer LVR_BANK_KD = 36;
localparam integer LVR_BANK_POLE = 54;
localparam integer LVR_BANK_INT_MAX = 72;
localparam integer LVR_BANK_INT_MIN = 92;
localparam integer LVR_BANK_U_MAX = 112;
localparam integer LVR_BANK_U_MIN = 130;
localparam integer LVR_BANK_KP_DCM = 148;
localparam integer LVR_BANK_KI_DCM = 166;
localparam integer LVR_BANK_KD_DCM = 184;
localparam integer LVR_BANK_W = 202;

// Gain-schedule table: entry k (k+1 active phases) of bank b of rail r at
// [((2*r+b)*NUM_PHASES+k)*LVR_GS_W +: LVR_GS_W].
