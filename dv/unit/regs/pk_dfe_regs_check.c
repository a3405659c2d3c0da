#include "pk_dfe_regs.h"

/* Address helpers against the register map */
typedef char pk_check_cnt_last[(PK_REG_CNT(PK_CNT_SLIP) == 0x17Cu) ? 1 : -1];
typedef char pk_check_shadow_last[(PK_REG_SHADOW_WORD(PK_BK_A2) == 0x2D8u) ? 1 : -1];
typedef char pk_check_ec_last[(PK_REG_EC_WORD(1u, PK_EC_TAPS - 1u) == 0x6FCu) ? 1 : -1];

/* Field helpers */
typedef char pk_check_gear_last[((PK_GEAR_STEP_MASK << PK_GEAR_STEP_SHIFT(3u)) == 0x000F8000u) ? 1 : -1];
typedef char pk_check_gear_len_last[((PK_GEAR_LEN_FIELD_MASK << PK_GEAR_LEN_SHIFT(2u)) == 0x3FF00000u) ? 1 : -1];
typedef char pk_check_seq_field[((PK_SEQ_FAIL << PK_STAT_SEQ_SHIFT) & ~PK_STAT_SEQ_MASK) == 0u ? 1 : -1];
typedef char pk_check_bank_end[(PK_BK_A2 + 1u == PK_BANK_WORDS) ? 1 : -1];

/* Every field mask sits inside the writable bits of its register */
typedef char pk_check_tail_fields[((PK_TAIL_CFG_N1_MASK | PK_TAIL_CFG_N2_MASK | PK_TAIL_CFG_NB_MASK |
                                    PK_TAIL_CFG_BQ_SHIFT_MASK | PK_TAIL_CFG_T1_EN_MASK | PK_TAIL_CFG_T2_EN_MASK |
                                    PK_TAIL_CFG_TB_EN_MASK | PK_TAIL_CFG_SAT_LIMIT_MASK) ==
                                   PK_TAIL_CFG_MASK) ? 1 : -1];
typedef char pk_check_gear_fields[((PK_AGC_GEAR_SH0_MASK | PK_AGC_GEAR_SH1_MASK | PK_AGC_GEAR_LEN0_MASK) ==
                                   PK_AGC_GEAR_MASK) ? 1 : -1];
typedef char pk_check_blw_fields[((PK_BLW_CFG_MU_MASK | PK_BLW_CFG_LEAK_MASK) == PK_BLW_CFG_MASK) ? 1 : -1];
typedef char pk_check_freeze_fields[((PK_FREEZE_THR_MASK | PK_FREEZE_HOLD_MASK) == PK_FREEZE_MASK) ? 1 : -1];
typedef char pk_check_train_fields[((PK_TRAIN_CFG_MIN_MASK | PK_TRAIN_CFG_VERIFY_MASK |
                                     PK_TRAIN_CFG_MISMATCH_MASK) == PK_TRAIN_CFG_MASK) ? 1 : -1];
typedef char pk_check_adapt_fields[((PK_ADAPT_CFG_FFE_MASK | PK_ADAPT_CFG_DFE_MASK | PK_ADAPT_CFG_GAIN_MASK |
                                     PK_ADAPT_CFG_POLE_MASK | PK_ADAPT_CFG_BLIND_MASK | PK_ADAPT_CFG_TRACK_MASK |
                                     PK_ADAPT_CFG_DFE_HOLD_MASK | PK_ADAPT_CFG_GEAR_TRAIN_MASK |
                                     PK_ADAPT_CFG_GAIN_START_MASK | PK_ADAPT_CFG_POLE_START_MASK) ==
                                    PK_ADAPT_CFG_MASK) ? 1 : -1];
typedef char pk_check_adapt_pole_bit[(PK_ADAPT_CFG_POLE_MASK == (1u << PK_ADAPT_POLE)) ? 1 : -1];
typedef char pk_check_adapt_start[(PK_ADAPT_CFG_POLE_START_MASK ==
                                   (((1u << PK_ADAPT_START_W) - 1u) << PK_ADAPT_POLE_START_LSB)) ? 1 : -1];
typedef char pk_check_gear_width[(PK_GEAR_MASK == ((1u << (PK_GEARS * PK_GEAR_SH_W)) - 1u)) ? 1 : -1];
typedef char pk_check_gear_len_width[(PK_GEAR_LEN_MASK == ((1u << (PK_GEAR_LENS * PK_GEAR_LEN_W)) - 1u)) ? 1 : -1];
typedef char pk_check_freeze_hold[(PK_FREEZE_HOLD_MASK ==
                                   (((1u << PK_FREEZE_HOLD_W) - 1u) << PK_FREEZE_HOLD_LSB)) ? 1 : -1];
typedef char pk_check_tail_limit[(PK_TAIL_CFG_SAT_LIMIT_MASK ==
                                  (((1u << PK_TAIL_SAT_LIMIT_W) - 1u) << PK_TAIL_SAT_LIMIT_LSB)) ? 1 : -1];
