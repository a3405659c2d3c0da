// Register offsets and fields of the APB slave.
// Every module includes this file and uses only a part of it.
// Modules with ANSI ports see these at compilation-unit scope, and a module
// that includes the file again shadows them with the same values.
// verilator lint_off UNUSEDPARAM
// Files with ANSI ports include this at file scope, others inside the module, which hides it.
// verilator lint_off VARHIDDEN

localparam integer PK_APB_AW = 12;
localparam integer PK_REG_W = 32;  // APB data and whole-register width
localparam integer PK_APB_STRB_W = 4;
// verilator lint_off VARHIDDEN

localparam integer PK_APB_PROT_W = 3;

// CONTROL AND STATUS
localparam [11:0] PK_REG_BUILD = 12'h000;
localparam [11:0] PK_REG_CTRL = 12'h004;
localparam [11:0] PK_REG_CMD = 12'h008;
localparam [11:0] PK_REG_STATUS = 12'h00C;
localparam [11:0] PK_REG_EVENT = 12'h010;
localparam [11:0] PK_REG_ALARM_CAUSE = 12'h014;
localparam [11:0] PK_REG_ALARM_MASK = 12'h018;

// DATAPATH CONFIGURATION
localparam [11:0] PK_REG_CURSOR = 12'h01C;
localparam [11:0] PK_REG_FFE_MASK = 12'h020;
localparam [11:0] PK_REG_DFE_MASK = 12'h024;
localparam [11:0] PK_REG_TAIL_CFG = 12'h028;
localparam [11:0] PK_REG_RMAX = 12'h02C;
localparam [11:0] PK_REG_AGC_TARGET = 12'h030;
localparam [11:0] PK_REG_AGC_GEAR = 12'h034;
localparam [11:0] PK_REG_AGC_GAIN = 12'h038;
localparam [11:0] PK_REG_BLW_CFG = 12'h03C;
localparam [11:0] PK_REG_BLW_EST = 12'h040;

// SEQUENCER AND MONITOR CONFIGURATION
localparam [11:0] PK_REG_MSE_CFG = 12'h044;
localparam [11:0] PK_REG_THR_BLIND = 12'h048;
localparam [11:0] PK_REG_THR_HANDOVER = 12'h04C;
localparam [11:0] PK_REG_THR_LOCK_ON = 12'h050;
localparam [11:0] PK_REG_THR_LOCK_OFF = 12'h054;
localparam [11:0] PK_REG_THR_ROLLBACK = 12'h058;
localparam [11:0] PK_REG_THR_SNAP = 12'h05C;
localparam [11:0] PK_REG_SNAP_COUNT = 12'h060;
localparam [11:0] PK_REG_ROLLBACK_CFG = 12'h064;
localparam [11:0] PK_REG_AGC_LEN = 12'h068;
localparam [11:0] PK_REG_TRAIN_CFG = 12'h06C;
localparam [11:0] PK_REG_BUDGET_AGC = 12'h070;
localparam [11:0] PK_REG_BUDGET_BLIND = 12'h074;
localparam [11:0] PK_REG_BUDGET_SYNC = 12'h078;
localparam [11:0] PK_REG_BUDGET_TRAIN = 12'h07C;
localparam [11:0] PK_REG_BUDGET_DATA = 12'h080;

// ADAPTATION, ECHO AND TIMING CONFIGURATION
localparam [11:0] PK_REG_ADAPT_CFG = 12'h0A0;
localparam [11:0] PK_REG_GEAR_FFE = 12'h0A4;
localparam [11:0] PK_REG_GEAR_DFE = 12'h0A8;
localparam [11:0] PK_REG_GEAR_GAIN = 12'h0AC;
localparam [11:0] PK_REG_GEAR_POLE = 12'h0B0;
localparam [11:0] PK_REG_GEAR_LEN = 12'h0B4;
localparam [11:0] PK_REG_FREEZE = 12'h0B8;
localparam [11:0] PK_REG_EC_CFG = 12'h0BC;
localparam [11:0] PK_REG_TR_CFG = 12'h0C0;
localparam [11:0] PK_REG_TR_STATUS = 12'h0C4;
localparam [11:0] PK_REG_TR_GEAR = 12'h0C8;
localparam [11:0] PK_REG_TR_ANCHOR = 12'h0CC;
localparam [11:0] PK_REG_EC_ERR = 12'h0D0;
localparam [11:0] PK_REG_EC_ERR_GEAR = 12'h0D4;

// MEASUREMENTS
localparam [11:0] PK_REG_MSE = 12'h100;
localparam [11:0] PK_REG_SNR = 12'h104;
localparam [11:0] PK_REG_GOOD_MSE = 12'h108;

// EVENT COUNTERS, 16 bits, saturating, a write clears
localparam [11:0] PK_REG_CNT_BASE = 12'h140;
localparam integer PK_CNT_NUM = 16;
localparam integer PK_CNT_W = 16;
localparam integer PK_CNT_ADC_SPACING = 0;
localparam integer PK_CNT_ADC_MISSING = 1;
localparam integer PK_CNT_TX_SPACING = 2;
localparam integer PK_CNT_TX_MISSING = 3;
localparam integer PK_CNT_SAT_LC = 4;
localparam integer PK_CNT_SAT_FFE = 5;
localparam integer PK_CNT_SAT_DFE = 6;
localparam integer PK_CNT_SAT_TAIL = 7;
localparam integer PK_CNT_SAT_EC = 8;
localparam integer PK_CNT_SAT_TR = 9;
localparam integer PK_CNT_SAT_ADAPT = 10;
localparam integer PK_CNT_COMMIT_REFUSED = 11;
localparam integer PK_CNT_ROLLBACK = 12;
localparam integer PK_CNT_PROJECT = 13;
localparam integer PK_CNT_REJECT = 14;
localparam integer PK_CNT_SLIP = 15;

// COEFFICIENT WINDOWS
localparam [11:0] PK_REG_SHADOW = 12'h200;  // 55 words
localparam [11:0] PK_REG_EC_COEF = 12'h400;  // 192 words

// FIELD WIDTHS
localparam integer PK_CTRL_W = 8;
localparam integer PK_RMAX_W = 22;  // U22F22
localparam integer PK_SNAP_COUNT_W = 16;
localparam integer PK_ROLLBACK_LIMIT_W = 8;
localparam integer PK_AGC_LEN_W = 20;
localparam integer PK_BUDGET_W = 24;  // ticks of 32 cycles
localparam integer PK_BUDGETS = 5;  // AGC, BLIND, SYNC, TRAIN, DATA
localparam integer PK_EC_WORDS = 192;

// CTRL FIELDS
localparam integer PK_CTRL_RESTART = 0;
localparam integer PK_CTRL_AUTO_RESTART = 1;
localparam integer PK_CTRL_AGC_TRACK = 2;
localparam integer PK_CTRL_AGC_FREEZE = 3;
localparam integer PK_CTRL_BLW_EN = 4;
localparam integer PK_CTRL_REJECT_MODE = 5;
localparam integer PK_CTRL_ADAPT_EN = 6;
localparam integer PK_CTRL_SNAP_EN = 7;
localparam [31:0] PK_CTRL_RESET = 32'h0000_0091;  // restart held, BLW and snapshots on
localparam [31:0] PK_CTRL_MASK = 32'h0000_00FF;

// CMD FIELDS, exactly one bit per write
localparam integer PK_CMD_COMMIT = 0;
localparam integer PK_CMD_CAPTURE = 1;
localparam integer PK_CMD_ROLLBACK = 2;

// STATUS FIELDS
localparam integer PK_STAT_LOCK = 0;
localparam integer PK_STAT_ALARM = 1;
localparam integer PK_STAT_SEQ_LSB = 2;  // three bits
localparam integer PK_STAT_COMMIT_PEND = 5;
localparam integer PK_STAT_CAPTURE_PEND = 6;
localparam integer PK_STAT_ROLLBACK_PEND = 7;
localparam integer PK_STAT_SNAP_VALID = 8;
localparam integer PK_STAT_RMAX_PEND = 9;
localparam integer PK_STAT_RESTART = 10;
localparam integer PK_STAT_HOLD = 11;
localparam integer PK_STAT_ARMED = 12;

// EVENT FIELDS, sticky, write one to clear
localparam integer PK_EVT_COMMIT_DONE = 0;
localparam integer PK_EVT_COMMIT_REFUSED = 1;
localparam integer PK_EVT_CAPTURE_DONE = 2;
localparam integer PK_EVT_ROLLBACK_DONE = 3;
localparam integer PK_EVT_RMAX_DONE = 4;
localparam integer PK_EVT_SAT = 5;
localparam integer PK_EVT_W = 6;

// ALARM CAUSES, sticky, write one to clear
localparam integer PK_ALM_ADC_STROBE = 0;
localparam integer PK_ALM_TX_STROBE = 1;
localparam integer PK_ALM_ADC_WDOG = 2;
localparam integer PK_ALM_TX_WDOG = 3;
localparam integer PK_ALM_SEQ_TIMEOUT = 4;
localparam integer PK_ALM_ROLLBACK = 5;
localparam integer PK_ALM_ROLLBACK_LIMIT = 6;
localparam integer PK_ALM_RELOCK = 7;
localparam integer PK_ALM_W = 8;

// RESET VALUES OF CONFIGURATION
localparam [21:0] PK_RMAX_MAX = 22'h3F_FC00;  // 1 - 2^-12 in U22F22
localparam [15:0] PK_AGC_TARGET_RESET = 16'd2048;  // mean |u| of 2.0
localparam [15:0] PK_AGC_GAIN_RESET = 16'd256;  // gain 1.0

// BUILD FIELDS
localparam [7:0] PK_BUILD_VERSION = 8'd1;
localparam integer PK_BUILD_EC = 8;
localparam integer PK_BUILD_TR = 9;
localparam integer PK_BUILD_BIQUAD = 10;
localparam integer PK_BUILD_LAT_LSB = 16;  // eight bits

// REGISTER RESET VALUES AND WRITABLE BITS
localparam [31:0] PK_STATUS_RESET = 32'h0000_0400;
localparam [7:0] PK_ALARM_MASK_RESET = 8'hFF;
localparam [31:0] PK_FFE_MASK_RESET = 32'hFFFF_FFFF;
localparam [15:0] PK_DFE_MASK_RESET = 16'hFFFF;
localparam [31:0] PK_TAIL_CFG_MASK = 32'hFF07_FFFF;
localparam [21:0] PK_RMAX_MIN = 22'h20_0000;  // 0.5 in U22F22
localparam [31:0] PK_AGC_GEAR_RESET = 32'h0040_01C8;
localparam [31:0] PK_AGC_GEAR_MASK = 32'hFFFF_03FF;
localparam [31:0] PK_BLW_CFG_RESET = 32'h0000_0C0A;
localparam [31:0] PK_BLW_CFG_MASK = 32'h0000_1F1F;
localparam [3:0] PK_MSE_SHIFT_RESET = 4'd6;
localparam [3:0] PK_MSE_SHIFT_MIN = 4'd4;
localparam [3:0] PK_MSE_SHIFT_MAX = 4'd8;
localparam [23:0] PK_THR_BLIND_RESET = 24'h04_0000;
localparam [23:0] PK_THR_HANDOVER_RESET = 24'h00_4000;
localparam [23:0] PK_THR_LOCK_ON_RESET = 24'h00_2000;
localparam [23:0] PK_THR_LOCK_OFF_RESET = 24'h00_4000;
localparam [23:0] PK_THR_ROLLBACK_RESET = 24'h00_8000;
localparam [23:0] PK_THR_SNAP_RESET = 24'h00_2000;
localparam [15:0] PK_SNAP_COUNT_RESET = 16'h0400;
localparam [7:0] PK_ROLLBACK_LIMIT_RESET = 8'd4;
localparam [19:0] PK_AGC_LEN_RESET = 20'h0_0400;
localparam [31:0] PK_TRAIN_CFG_RESET = 32'h0040_0400;
localparam [31:0] PK_TRAIN_CFG_MASK = 32'hFFFF_FFFF;
localparam [23:0] PK_BUDGET_AGC_RESET = 24'h00_2000;
localparam [23:0] PK_BUDGET_BLIND_RESET = 24'h01_0000;
localparam [23:0] PK_BUDGET_SYNC_RESET = 24'h00_4000;
localparam [23:0] PK_BUDGET_TRAIN_RESET = 24'h04_0000;
localparam [23:0] PK_BUDGET_DATA_RESET = 24'h01_0000;
localparam [31:0] PK_GEAR_MASK = 32'h000F_FFFF;
localparam [31:0] PK_GEAR_LEN_MASK = 32'h3FFF_FFFF;
localparam [31:0] PK_FREEZE_MASK = 32'h0FFF_0FFF;

// FIELDS OF THE CONFIGURATION REGISTERS
localparam integer PK_AGC_GEAR_SH0_LSB = 0;
localparam integer PK_AGC_GEAR_SH1_LSB = 5;
localparam integer PK_AGC_GEAR_SH_W = 5;
localparam integer PK_AGC_GEAR_LEN0_LSB = 16;
localparam integer PK_AGC_GEAR_LEN0_W = 16;
localparam integer PK_BLW_MU_LSB = 0;
localparam integer PK_BLW_MU_W = 5;
localparam integer PK_BLW_LEAK_LSB = 8;
localparam integer PK_BLW_LEAK_W = 5;
localparam integer PK_TRAIN_MIN_LSB = 0;
localparam integer PK_TRAIN_MIN_W = 16;
localparam integer PK_TRAIN_VERIFY_LSB = 16;
localparam integer PK_TRAIN_VERIFY_W = 8;
localparam integer PK_TRAIN_MISMATCH_LSB = 24;
localparam integer PK_TRAIN_MISMATCH_W = 8;
localparam integer PK_TAIL_N1_LSB = 0;  // start count minus one
localparam integer PK_TAIL_N2_LSB = 4;
localparam integer PK_TAIL_NB_LSB = 8;
localparam integer PK_TAIL_N_W = 4;
localparam integer PK_TAIL_BQ_SHIFT_LSB = 12;  // biquad input shift B
localparam integer PK_TAIL_T1_EN = 16;
localparam integer PK_TAIL_T2_EN = 17;
localparam integer PK_TAIL_TB_EN = 18;
localparam integer PK_TAIL_SAT_LIMIT_LSB = 24;
localparam integer PK_TAIL_SAT_LIMIT_W = 8;

// ADAPTATION FIELDS
localparam integer PK_ADAPT_FFE = 0;  // group enables
localparam integer PK_ADAPT_DFE = 1;
localparam integer PK_ADAPT_GAIN = 2;
localparam integer PK_ADAPT_POLE = 3;
localparam integer PK_ADAPT_BLIND = 4;  // FFE and DFE in BLIND and SYNC
localparam integer PK_ADAPT_TRACK = 5;  // every group in DATA
localparam integer PK_ADAPT_DFE_HOLD = 6;  // FFE alone in BLIND and SYNC
localparam integer PK_ADAPT_GEAR_TRAIN = 7;  // gear count from TRAIN
localparam integer PK_ADAPT_GAIN_START_LSB = 8;  // units of 64 decisions in TRAIN
localparam integer PK_ADAPT_POLE_START_LSB = 16;
localparam integer PK_ADAPT_START_W = 8;
localparam [31:0] PK_ADAPT_CFG_MASK = 32'h00FF_FFFF;
localparam integer PK_GEARS = 4;
localparam integer PK_GEAR_SH_W = 5;  // gear g at [5g+4:5g]
localparam integer PK_GEAR_LEN_W = 10;  // length l at [10l+9:10l], units of 64 decisions
localparam integer PK_GEAR_LEN_UNIT = 64;
localparam integer PK_GEAR_LENS = 3;  // gear 3 runs on without a length
localparam integer PK_FREEZE_THR_LSB = 0;
localparam integer PK_FREEZE_THR_W = 12;
localparam integer PK_FREEZE_HOLD_LSB = 16;
localparam integer PK_FREEZE_HOLD_W = 12;

// TIMING LOOP FIELDS
localparam integer PK_TR_KP_LSB = 0;  // proportional shift
localparam integer PK_TR_KI_LSB = 8;  // integral shift
localparam integer PK_TR_SHIFT_W = 5;
localparam integer PK_TR_EN = 16;  // loop on
localparam integer PK_TR_MU0_LSB = 24;  // phase after restart, U8F8
localparam integer PK_TR_MU0_W = 8;
localparam [31:0] PK_TR_CFG_MASK = 32'hFF01_1F1F;

// TIMING LOOP GEAR AND ANCHOR FIELDS
localparam integer PK_TR_GEAR_KP_LSB = 0;  // acquisition proportional shift
localparam integer PK_TR_GEAR_KI_LSB = 8;  // acquisition integral shift
localparam integer PK_TR_GEAR_EN = 16;  // acquisition gear on
localparam integer PK_TR_GEAR_LEN_LSB = 20;  // acquisition length, 64 decisions, 0 through SYNC
localparam integer PK_TR_GEAR_LEN_W = 12;
localparam [31:0] PK_TR_GEAR_MASK = 32'hFFF1_1F1F;
localparam [31:0] PK_TR_GEAR_RESET = 32'h0000_0000;
localparam integer PK_TR_ANCHOR_SHIFT_LSB = 0;  // reference detector gain shift
localparam integer PK_TR_ANCHOR_HOLD_LSB = 8;  // loop held until M < 2^HOLD, 0 for no hold
localparam integer PK_TR_ANCHOR_EN = 16;  // anchor on, cursor tap and b1 adapt
localparam integer PK_TR_ANCHOR_GATE_LSB = 20;  // error gate, U12F8 magnitude, 0 for no gate
localparam integer PK_TR_ANCHOR_GATE_W = 12;
localparam [31:0] PK_TR_ANCHOR_MASK = 32'hFFF1_1F1F;
localparam [31:0] PK_TR_ANCHOR_RESET = 32'h0000_0000;

// ECHO CANCELLER FIELDS
localparam integer PK_EC_CFG_ADAPT_EN = 0;
localparam integer PK_EC_CFG_FREEZE = 1;
localparam integer PK_EC_CFG_SH0_LSB = 4;  // step shifts of gears 0 to 2
localparam integer PK_EC_CFG_SH1_LSB = 8;
localparam integer PK_EC_CFG_SH2_LSB = 12;
localparam integer PK_EC_CFG_SH_W = 4;
localparam integer PK_EC_CFG_LEN0_LSB = 16;  // gear lengths
localparam integer PK_EC_CFG_LEN1_LSB = 24;
localparam integer PK_EC_CFG_LEN_W = 8;
localparam integer PK_EC_GEAR_UNIT = 1024;  // updated samples per unit of gear length
localparam [31:0] PK_EC_CFG_MASK = 32'hFFFF_FFF3;

// ECHO CANCELLER ERROR SOURCE FIELDS
localparam integer PK_EC_ERR_STATE_LSB = 0;  // sequencer state from which decisions count
localparam integer PK_EC_ERR_STATE_W = 3;
localparam integer PK_EC_ERR_AFTER_LSB = 8;  // decisions before the switch, units of 64
localparam integer PK_EC_ERR_AFTER_W = 8;
localparam integer PK_EC_ERR_AFTER_UNIT = 64;
localparam [31:0] PK_EC_ERR_MASK = 32'h0000_FF07;
localparam [31:0] PK_EC_ERR_RESET = 32'h0000_0000;
// EC_ERR_GEAR uses the gear fields of EC_CFG
localparam [31:0] PK_EC_ERR_GEAR_MASK = 32'hFFFF_FFF0;
localparam [31:0] PK_EC_ERR_GEAR_RESET = 32'h0000_0000;

// verilator lint_on VARHIDDEN
// verilator lint_on UNUSEDPARAM
