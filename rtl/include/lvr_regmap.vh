// Loire-VRC register map: byte offsets on the APB

// Global block
localparam [11:0] LVR_A_ID = 12'h000;
localparam [11:0] LVR_A_BUILD = 12'h004;
localparam [11:0] LVR_A_IRQ_SUMMARY = 12'h008;
localparam [11:0] LVR_A_PHASE_MAP = 12'h010;
localparam [11:0] LVR_A_PHASE_EN = 12'h014;
localparam [11:0] LVR_A_TIMESTAMP = 12'h018;
localparam [11:0] LVR_A_CVT_STATUS = 12'h020;
localparam [11:0] LVR_A_CVT_IRQ_MASK = 12'h024;
localparam [11:0] LVR_A_CVT_DROP0 = 12'h028;
localparam [11:0] LVR_A_CVT_DROP1 = 12'h02C;

localparam [31:0] LVR_ID_VALUE = 32'h4C56_5243;
localparam [3:0] LVR_VERSION = 4'd1;

// Rail blocks: rail r at LVR_A_RAIL_BASE + r * LVR_A_RAIL_STRIDE
localparam [11:0] LVR_A_RAIL_BASE = 12'h100;
localparam [11:0] LVR_A_RAIL_STRIDE = 12'h100;

// Shadowed rail registers
localparam [7:0] LVR_R_REF_SETPOINT = 8'h00;
localparam [7:0] LVR_R_REF_SLEW = 8'h04;
localparam [7:0] LVR_R_REF_SS_SLEW = 8'h08;
localparam [7:0] LVR_R_REF_MARGIN = 8'h0C;
localparam [7:0] LVR_R_REF_TRIM = 8'h10;
localparam [7:0] LVR_R_REF_CTRL = 8'h14;
localparam [7:0] LVR_R_EFE_CAL = 8'h18;
localparam [7:0] LVR_R_EFE_OUTLIER = 8'h1C;
localparam [7:0] LVR_R_FF_CTRL = 8'h20;
localparam [7:0] LVR_R_FF_RECIP = 8'h24;
localparam [7:0] LVR_R_PWM_PERIOD = 8'h28;
localparam [7:0] LVR_R_PWM_MIN_ON = 8'h2C;
localparam [7:0] LVR_R_PWM_MIN_OFF = 8'h30;
localparam [7:0] LVR_R_PWM_MAX_DUTY = 8'h34;
localparam [7:0] LVR_R_PWM_CTRL = 8'h38;
localparam [7:0] LVR_R_PHM_CTRL = 8'h3C;
localparam [7:0] LVR_R_PROT_VOUT = 8'h40;
localparam [7:0] LVR_R_PROT_OV_ABS = 8'h44;
localparam [7:0] LVR_R_PROT_VIN = 8'h48;
localparam [7:0] LVR_R_PROT_LOF = 8'h4C;
localparam [7:0] LVR_R_PROT_RESP = 8'h50;
localparam [7:0] LVR_R_PROT_RETRY = 8'h54;
localparam [7:0] LVR_R_PROT_OT = 8'h58;
localparam [7:0] LVR_R_ISN_CTRL = 8'h5C;
localparam [7:0] LVR_R_ISN_TEMP = 8'h60;
localparam [7:0] LVR_R_BAL_CTRL = 8'h64;
localparam [7:0] LVR_R_BAL_LIMIT = 8'h68;
localparam [7:0] LVR_R_PROT_OC = 8'h6C;
localparam [7:0] LVR_R_PROT_TOC = 8'h70;
localparam [7:0] LVR_R_PROT_OV_HOLD = 8'h74;
localparam [7:0] LVR_R_PROT_SLEW = 8'h78;

// Live rail registers
localparam [7:0] LVR_R_RAIL_CTRL = 8'h80;
localparam [7:0] LVR_R_COMMIT = 8'h84;
localparam [7:0] LVR_R_BANK_CTRL = 8'h88;
localparam [7:0] LVR_R_RAIL_STATUS = 8'h8C;
localparam [7:0] LVR_R_STATUS = 8'h90;
localparam [7:0] LVR_R_IRQ_MASK = 8'h94;
localparam [7:0] LVR_R_FIRST_FAULT = 8'h98;
localparam [7:0] LVR_R_REF_STATUS = 8'h9C;
localparam [7:0] LVR_R_COUNTS = 8'hA0;
localparam [7:0] LVR_R_RETRY_COUNT = 8'hA4;
localparam [7:0] LVR_R_LOST = 8'hA8;
localparam [7:0] LVR_R_LAST_U = 8'hAC;
localparam [7:0] LVR_R_LAST_TON = 8'hB0;
localparam [7:0] LVR_R_VIN = 8'hB4;
localparam [7:0] LVR_R_ISN_TOTAL = 8'hB8;
localparam [7:0] LVR_R_CAP_BASE = 8'hC0;
localparam [7:0] LVR_R_CAP_STRIDE = 8'h08;
localparam [7:0] LVR_R_CAP_VALUE = 8'h00;
localparam [7:0] LVR_R_CAP_TIME = 8'h04;

// Rail transient blocks: rail r at
// LVR_A_TRANS_BASE + r * LVR_A_TRANS_STRIDE
localparam [11:0] LVR_A_TRANS_BASE = 12'h300;
localparam [11:0] LVR_A_TRANS_STRIDE = 12'h040;
localparam [5:0] LVR_T_NLT_CTRL = 6'h00;
localparam [5:0] LVR_T_NLT_UNDER = 6'h04;
localparam [5:0] LVR_T_NLT_OVER = 6'h08;
localparam [5:0] LVR_T_NLT_RPATH = 6'h0C;
localparam [5:0] LVR_T_LL_CTRL = 6'h10;
localparam [5:0] LVR_T_PHM_AUTO = 6'h14;
localparam [5:0] LVR_T_PHM_THR = 6'h18;
localparam [5:0] LVR_T_PHM_CAP = 6'h1C;
localparam [5:0] LVR_T_NLT_STATUS = 6'h20;
localparam [5:0] LVR_T_NLT_COUT = 6'h24;

// Coefficient banks: bank b of rail r at
// LVR_A_BANK_BASE + r * LVR_A_RAIL_STRIDE + b * LVR_A_BANK_STRIDE
localparam [11:0] LVR_A_BANK_BASE = 12'h400;
localparam [11:0] LVR_A_BANK_STRIDE = 12'h080;
localparam [6:0] LVR_B_KP = 7'h00;
localparam [6:0] LVR_B_KI = 7'h04;
localparam [6:0] LVR_B_KD = 7'h08;
localparam [6:0] LVR_B_POLE = 7'h0C;
localparam [6:0] LVR_B_INT_MAX = 7'h10;
localparam [6:0] LVR_B_INT_MIN = 7'h14;
localparam [6:0] LVR_B_U_MAX = 7'h18;
localparam [6:0] LVR_B_U_MIN = 7'h1C;
localparam [6:0] LVR_B_GS_BASE = 7'h20;
localparam [6:0] LVR_B_KP_DCM = 7'h60;
localparam [6:0] LVR_B_KI_DCM = 7'h64;
localparam [6:0] LVR_B_KD_DCM = 7'h68;

// Phase blocks: phase p at LVR_A_PHASE_BASE + p * LVR_A_PHASE_STRIDE
localparam [11:0] LVR_A_PHASE_BASE = 12'h800;
localparam [11:0] LVR_A_PHASE_STRIDE = 12'h010;
localparam [3:0] LVR_P_STATUS = 4'h0;
localparam [3:0] LVR_P_TON = 4'h4;
localparam [3:0] LVR_P_SAMPLE = 4'h8;
localparam [3:0] LVR_P_OFFSET = 4'hC;

// Phase configuration blocks: phase p at LVR_A_PHCFG_BASE + p * LVR_A_PHASE_STRIDE
localparam [11:0] LVR_A_PHCFG_BASE = 12'h900;
localparam [3:0] LVR_Q_ISN_CAL = 4'h0;
localparam [3:0] LVR_Q_IND = 4'h4;
localparam [3:0] LVR_Q_CURRENT = 4'h8;
localparam [3:0] LVR_Q_TRIM = 4'hC;

// Telemetry windows, decoded by lvr_tel
localparam [11:0] LVR_A_TEL_LID_BASE = 12'h040;
localparam [11:0] LVR_A_TEL_LID_SIZE = 12'h040;
localparam [11:0] LVR_A_TEL_RAIL_BASE = 12'h600;
localparam [11:0] LVR_A_TEL_PH_BASE = 12'hA00;
localparam [11:0] LVR_A_TEL_PH_SIZE = 12'h040;
