// Loire-VRC state and code encodings

// Rail sequencer (lvr_prot)
localparam integer LVR_RAIL_ST_W = 3;
localparam [2:0] LVR_RAIL_OFF = 3'd0;
localparam [2:0] LVR_RAIL_SOFTSTART = 3'd1;
localparam [2:0] LVR_RAIL_ON = 3'd2;
localparam [2:0] LVR_RAIL_SOFTSTOP = 3'd3;
localparam [2:0] LVR_RAIL_SHUTDOWN = 3'd4;
localparam [2:0] LVR_RAIL_WAIT = 3'd5;
localparam [2:0] LVR_RAIL_LATCHED = 3'd6;

// Reference generator (lvr_ref)
localparam integer LVR_REF_ST_W = 3;
localparam [2:0] LVR_REF_IDLE = 3'd0;
localparam [2:0] LVR_REF_PARK = 3'd1;
localparam [2:0] LVR_REF_RAMP = 3'd2;
localparam [2:0] LVR_REF_REG = 3'd3;
localparam [2:0] LVR_REF_STOP = 3'd4;
localparam [2:0] LVR_REF_HOLD = 3'd5;

// Nonlinear transient event (lvr_nlt)
localparam integer LVR_NLT_ST_W = 2;
localparam [1:0] LVR_NLT_NONE = 2'd0;
localparam [1:0] LVR_NLT_OVERLAP = 2'd1;
localparam [1:0] LVR_NLT_BLANK = 2'd2;

// Fault classes, bit positions in status, mask and first-fault registers
localparam integer LVR_FC_PHASE_OC = 0;
localparam integer LVR_FC_TOTAL_OC = 1;
localparam integer LVR_FC_OV = 2;
localparam integer LVR_FC_UV = 3;
localparam integer LVR_FC_OT = 4;
localparam integer LVR_FC_VIN_UV = 5;
localparam integer LVR_FC_LOF = 6;

// Event bits in the rail status register above the fault classes
localparam integer LVR_EV_EFE_SAT = 8;
localparam integer LVR_EV_EFE_OUTLIER = 9;
localparam integer LVR_EV_COMP_OVERRUN = 10;
localparam integer LVR_EV_STALE = 11;
localparam integer LVR_EV_ISN_UNEXP = 12;
localparam integer LVR_EV_ISN_OVERRUN = 13;
localparam integer LVR_EV_ISN_TEMP = 14;
localparam integer LVR_EV_NLT_EVENT = 15;
localparam integer LVR_EV_PHM_FAST = 16;
localparam integer LVR_EV_W = 17;

// Fault responses
localparam integer LVR_RESP_W = 2;
localparam [1:0] LVR_RESP_LATCH = 2'd0;
localparam [1:0] LVR_RESP_HICCUP = 2'd1;
localparam [1:0] LVR_RESP_RETRY = 2'd2;
// Response word of one class: the PROT_RESP code in the low bits and the
// PROT_RETRY count that budgets a retry above it, both from one committed copy
localparam integer LVR_RWORD_W = LVR_RESP_W + LVR_RETRY_W;

// Margin select
localparam [1:0] LVR_MARGIN_NONE = 2'd0;
localparam [1:0] LVR_MARGIN_HIGH = 2'd1;
localparam [1:0] LVR_MARGIN_LOW = 2'd2;
