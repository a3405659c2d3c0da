`verilator_config

// Signals that only the echo canceller and timing recovery read, in builds without them
// Signals kept for the tail sections, timing recovery and the monitor's proposal port, which read them in later builds
lint_off -rule UNUSEDSIGNAL -file "*rtl/pk_dfe_top.v" -match "*dfe_z_loop*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pk_dfe_top.v" -match "*seq_tx_valid_s1*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pk_dfe_top.v" -match "*seq_tx_level_s1*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pk_dfe_top.v" -match "*seq_adc_missing_s1*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pk_dfe_top.v" -match "*regs_ec_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pk_dfe_top.v" -match "*tr_cur_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pk_dfe_top.v" -match "*regs_tr_cfg*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pk_dfe_top.v" -match "*regs_tr_gear*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pk_dfe_top.v" -match "*regs_tr_anchor*"

// The rmax in force is read by the monitor's own checker, not by another unit
lint_off -rule UNUSEDSIGNAL -file "*rtl/pk_dfe_top.v" -match "*mon_rmax*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pk_dfe_top.v" -match "*dfe_fb_level*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pk_dfe_top.v" -match "*ffe_num*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pk_dfe_top.v" -match "*dfe_tail_valid*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pk_dfe_top.v" -match "*dfe_tail_state*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pk_dfe_top.v" -match "*dfe_tail_clear*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pk_dfe_top.v" -match "*dfe_tail_rb_req*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pk_dfe_top.v" -match "*adapt_wr_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pk_dfe_top.v" -match "*adapt_prop*"

// Whole-register buses carry reserved bits that no unit reads
lint_off -rule UNUSEDSIGNAL -file "*rtl/pk_dfe_top.v" -match "*regs_agc_gear*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pk_dfe_top.v" -match "*regs_blw_cfg*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pk_dfe_top.v" -match "*regs_gear_*"


// TR_CFG is read only by timing recovery, which TR_ENABLE = 0 builds leave out
