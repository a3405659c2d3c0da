`verilator_config

// Signals kept for the tail sections, timing recovery and adaptation, which read them in later builds
lint_off -rule UNUSEDSIGNAL -file "*rtl/pk_dfe_top.v" -match "*dfe_z_loop*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pk_dfe_top.v" -match "*dfe_fb_level*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pk_dfe_top.v" -match "*mon_tail_cfg*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pk_dfe_top.v" -match "*seq_tx_valid_s1*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pk_dfe_top.v" -match "*seq_tx_level_s1*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pk_dfe_top.v" -match "*seq_adc_missing_s1*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pk_dfe_top.v" -match "*ffe_num*"

// Whole-register buses carry reserved bits that no unit reads
lint_off -rule UNUSEDSIGNAL -file "*rtl/pk_dfe_top.v" -match "*regs_agc_gear*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pk_dfe_top.v" -match "*regs_blw_cfg*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pk_dfe_top.v" -match "*regs_train_cfg*"

// TR_CFG is read only by timing recovery, which TR_ENABLE = 0 builds leave out
lint_off -rule UNUSEDSIGNAL -file "*rtl/pk_dfe_top.v" -match "*regs_tr_cfg*"
