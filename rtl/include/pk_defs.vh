// Shared widths, formats and constants of the equalizer.
// A format "S<w>F<f>" is a <w>-bit two's-complement word with <f> fraction bits.
// Every module includes this file and uses only a part of it.
// Modules with ANSI ports see these at compilation-unit scope, and a module
// that includes the file again shadows them with the same values.
// verilator lint_off UNUSEDPARAM
// Files with ANSI ports include this at file scope, others inside the module, which hides it.
// verilator lint_off VARHIDDEN

// CLOCK AND EVENT SCHEDULE
localparam integer PK_ADC_PERIOD = 16;  // cycles between ADC strobes
localparam integer PK_TX_PERIOD = 32;  // cycles between transmit strobes
localparam integer PK_SYM_PERIOD = 32;  // nominal cycles between symbols
localparam integer PK_LAT = 48;  // decision strobe minus cursor strobe minus 16*K
localparam integer PK_ADC_WDOG = 32;  // cycles without an ADC strobe
localparam integer PK_TX_WDOG = 64;  // cycles without a transmit strobe
localparam integer PK_PRESCALE = 32;  // budget tick divider

// Pipeline split of the latency, cycles from the newest sample strobe
localparam integer PK_T_IN = 1;  // strobe supervisor input register
localparam integer PK_T_EC = 1;  // echo subtract
localparam integer PK_T_LC = 3;  // AGC multiply, BLW subtract, saturate
localparam integer PK_T_TR = 36;  // look-ahead of two strobes plus Farrow
localparam integer PK_T_FFE = 4;  // tap 0 product and final sum
localparam integer PK_T_DFE = 3;  // loop add, slicer, output register
localparam integer PK_T_PRE = 16;  // symbol pre strobe ahead of the fin strobe
localparam integer PK_WIN_LEN = 8;  // bank window cycles from the pre strobe

// DATA WORDS
localparam integer PK_ADC_W = 12;  // S12F11
localparam integer PK_ADC_F = 11;
localparam integer PK_SYM_W = 3;  // symbol index d, level 2d-7
localparam integer PK_LEV_W = 4;  // signed level -7..7, 0 for no symbol
localparam integer PK_RES_W = 16;  // echo residual S16F14
localparam integer PK_RES_F = 14;
localparam integer PK_SMP_W = 16;  // conditioned sample and interpolant S16F10
localparam integer PK_SMP_F = 10;
localparam integer PK_NUM_W = 8;  // interpolant running number, modulo 256
localparam integer PK_CURSOR_W = 5;  // cursor tap K
localparam integer PK_LOOP_W = 24;  // FFE output, loop values, error S24F16
localparam integer PK_LOOP_F = 16;
localparam integer PK_SOFT_W = 12;  // soft value and error ports S12F8
localparam integer PK_SOFT_F = 8;

// COEFFICIENTS
localparam integer PK_WORD_W = 24;  // one bank word as stored
localparam integer PK_FFE_TAPS = 32;
localparam integer PK_DFE_TAPS = 16;
localparam integer PK_TAILS = 3;  // two first-order sections and the biquad
localparam integer PK_POLES = 4;  // p1, p2, a1, a2
localparam integer PK_FFE_CW = 18;  // datapath FFE coefficient S18F15
localparam integer PK_FFE_CF = 15;
localparam integer PK_FFE_WF = 21;  // stored FFE word S24F21
localparam integer PK_DFE_CW = 18;  // datapath DFE coefficient S18F15
localparam integer PK_DFE_CF = 15;
localparam integer PK_DFE_WF = 21;  // stored DFE word S24F21
localparam integer PK_GAIN_CW = 18;  // datapath tail gain S18F17
localparam integer PK_GAIN_CF = 17;
localparam integer PK_GAIN_WF = 23;  // stored gain word S24F23
localparam integer PK_POLE_W = 24;  // pole word S24F22, stored as used
localparam integer PK_POLE_F = 22;
localparam integer PK_STATE_W = 32;  // tail state S32F16
localparam integer PK_STATE_F = 16;
localparam integer PK_BQ_SHIFT_W = 4;  // biquad input shift B, 0 to 15
localparam integer PK_BQ_SHIFT_MAX = 15;
localparam integer PK_TAIL_OUT_W = PK_STATE_W + 1 + PK_BQ_SHIFT_MAX;  // section output o, F16
localparam integer PK_EC_TAPS = 96;  // per T/2 phase
localparam integer PK_EC_CW = 24;  // echo coefficient h as stored, S24F23
localparam integer PK_EC_CF = 23;
localparam integer PK_EC_VW = 16;  // estimate coefficient v, upper bits of h, S16F15
localparam integer PK_EC_VF = 15;

// FFE product: (v * c) >>> PK_FFE_PSH gives S25F16, the sum of 32 is exact
localparam integer PK_FFE_PSH = PK_SMP_F + PK_FFE_CF - PK_LOOP_F;
localparam integer PK_FFE_SUM_W = 30;

// BANK LAYOUT, word index inside a bank
localparam integer PK_BANK_WORDS = 55;
localparam integer PK_BANK_W = PK_BANK_WORDS * PK_WORD_W;
localparam integer PK_BK_FFE = 0;  // c0..c31
localparam integer PK_BK_DFE = 32;  // b1..b16
localparam integer PK_BK_GAIN = 48;  // g1, g2, gb
localparam integer PK_BK_P1 = 51;
localparam integer PK_BK_P2 = 52;
localparam integer PK_BK_A1 = 53;
localparam integer PK_BK_A2 = 54;

// LINE CONDITIONER
localparam integer PK_AGC_GW = 16;  // gain U16F8 seen by the multiplier
localparam integer PK_AGC_GF = 8;
localparam integer PK_AGC_ACC_W = 24;  // gain integrator U24F16
localparam integer PK_AGC_PWR_W = 24;  // mean |u| U24F18
localparam integer PK_AGC_PWR_SH = 6;  // power detector leak shift
localparam integer PK_BLW_W = 24;  // baseline estimate S24F18
localparam integer PK_BLW_F = 18;
localparam integer PK_AGC_TARGET_W = 16;  // target of mean |u|, U16F10

// MSE AND SNR
localparam integer PK_MSE_W = 24;  // leaky mean of e^2, U24F16
localparam integer PK_MSE_F = 16;
localparam integer PK_SNR_W = 16;  // SNR in dB, S16F8
localparam integer PK_MSE_SHIFT_W = 4;  // averaging shift m
localparam integer PK_RELOCK_SYMS = 2000;

// TRAINING
localparam integer PK_PRBS_ORDER = 15;  // x^15 + x^14 + 1
localparam integer PK_SYM_TRAIN_LO = 1;  // level -5
localparam integer PK_SYM_TRAIN_HI = 6;  // level +5

// REFERENCE MODES
localparam integer PK_MODE_W = 2;
localparam [1:0] PK_MODE_BLIND = 2'd0;  // two-level decisions
localparam [1:0] PK_MODE_TRAIN = 2'd1;  // PRBS reference
localparam [1:0] PK_MODE_DATA = 2'd2;  // PAM-8 decisions

// SEQUENCER STATES
localparam integer PK_SEQ_W = 3;
localparam [2:0] PK_SEQ_IDLE = 3'd0;
localparam [2:0] PK_SEQ_AGC = 3'd1;
localparam [2:0] PK_SEQ_BLIND = 3'd2;
localparam [2:0] PK_SEQ_SYNC = 3'd3;
localparam [2:0] PK_SEQ_TRAIN = 3'd4;
localparam [2:0] PK_SEQ_DATA = 3'd5;
localparam [2:0] PK_SEQ_FAIL = 3'd6;

// ADAPTATION
localparam integer PK_ERR_W = 12;  // port error S12F8, the LMS error
localparam integer PK_SENS_W = 32;  // sensitivities and gradient factors S32F12
localparam integer PK_SENS_F = 12;
localparam integer PK_POLE_EXT = 8;  // extra pole fraction bits kept by the engine
localparam integer PK_POLE_EXT_W = PK_WORD_W + PK_POLE_EXT;  // S32F30
localparam integer PK_BANK_AW = 6;  // bank word index
localparam integer PK_ADAPT_LANES = 6;  // bank words the engine writes per cycle
localparam integer PK_ADAPT_RD_LANES = 4;  // FFE buffer reads of the engine per cycle
localparam integer PK_INV_W = 24;  // floor(2^44 / rmax), rmax >= 0.5
// verilator lint_on VARHIDDEN
localparam integer PK_ADAPT_KIND_W = 2;  // word group of an update lane slot
localparam [1:0] PK_ADAPT_KIND_FFE = 2'd0;
localparam [1:0] PK_ADAPT_KIND_DFE = 2'd1;
localparam [1:0] PK_ADAPT_KIND_GAIN = 2'd2;
localparam [1:0] PK_ADAPT_KIND_POLE = 2'd3;
localparam integer PK_ADAPT_FFE_LSH = 3;  // e * v * 2^3
localparam integer PK_ADAPT_DFE_LSH = 14;  // e * D * 2^14
localparam integer PK_ADAPT_POLE_LSH = 10;  // e * h * 2^10
localparam integer PK_ADAPT_SENS_RSH = 22;  // pole times sensitivity
localparam integer PK_ADAPT_GRAD_RSH = 17;  // gain times sensitivity
localparam integer PK_ADAPT_STATE_RSH = 4;  // tail state S32F16 to S32F12

// ECHO CANCELLER
localparam integer PK_EC_PHASES = 2;
localparam integer PK_EC_LANES = 6;  // coefficients read and updated per cycle
localparam integer PK_EC_STEPS = 16;  // rows of one phase
localparam integer PK_EC_STEP_W = 4;
localparam integer PK_EC_ROW_W = 5;  // phase and step
localparam integer PK_EC_IDX_W = 8;  // coefficient index 96 p + j
localparam integer PK_EC_HIST = 97;  // transmit levels kept, one behind a late newest symbol
localparam integer PK_EC_PROD_W = 19;  // v * t
localparam integer PK_EC_DELTA_W = 16;  // update step 2^(15 - s) in LSBs of h
localparam integer PK_EC_SUM_W = 22;  // six products
localparam integer PK_EC_EST_W = 26;  // echo estimate S26F15
localparam integer PK_EC_GEAR_CNT_W = 19;  // updated samples, saturating
localparam integer PK_EC_FHIST = 98;  // filtered levels kept per tap parity
localparam integer PK_EC_FTAPS = 16;  // FFE taps of one parity
localparam integer PK_EC_Q_LSB = 11;  // FFE coefficient S18F15 to S7F4
localparam integer PK_EC_Q_W = 7;
localparam integer PK_EC_FPROD_W = 10;  // q * t
localparam integer PK_EC_FILT_W = 14;  // filtered level F, exact
localparam integer PK_EC_SW_CNT_W = 14;  // decisions towards the switch
localparam integer PK_EC_HALF_N = 32;  // cursor fractions waiting for their decision
localparam integer PK_EC_HALF_PTR_W = 5;

// TIMING RECOVERY
localparam integer PK_TR_PHASE_W = 32;  // NCO phase U32F32 in samples
localparam integer PK_TR_MU_W = 12;  // interpolator fraction U12F12
localparam integer PK_TR_COEF_W = 17;  // interpolator coefficient S17F15
localparam integer PK_TR_COEF_F = 15;
localparam integer PK_TR_SIXTH = 5461;  // round(2^15 / 6)
localparam integer PK_TR_TAU_W = 28;  // detector output S28F16
localparam integer PK_TR_TAU_UP = 16;  // detector to step scale, F16 to F32
localparam integer PK_TR_INT_W = 22;  // integrator, 2^-32 sample per interpolant
localparam integer PK_TR_INT_MAX = 1717987;  // 400 ppm
localparam integer PK_TR_STEP_W = 26;  // step correction
localparam integer PK_TR_STEP_MAX = 16777216;  // 2^24, 1/256 sample
localparam integer PK_TR_SLIP_GAP = 64;  // interpolants between two slips, at least
localparam integer PK_TR_ADV_W = 2;  // basepoint advance 0, 1 or 2
localparam integer PK_TR_AGE_W = 6;  // interpolants since the last slip, saturating at 63
localparam integer PK_TR_MU0_SH = 24;  // TR_CFG.MU0 to phase
localparam integer PK_TR_RND_W = 4;  // cycle of a 16-cycle sample round
localparam integer PK_TR_SCHED = 33;  // rounds from a cursor to its pre strobe, plus one
// verilator lint_on UNUSEDPARAM
