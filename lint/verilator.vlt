`verilator_config

// Localparam include files are shared by every module, and each module uses only a part of them
lint_off -rule UNUSEDPARAM -file "*rtl/include/*"

// Signals kept for the tail sections, timing recovery and adaptation, which read them in later builds
lint_off -rule UNUSEDSIGNAL -file "*rtl/pk_dfe_top.v" -match "*dfe_z_loop*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pk_dfe_top.v" -match "*dfe_fb_level*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pk_dfe_top.v" -match "*mon_tail_cfg*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pk_dfe_top.v" -match "*seq_tx_valid_s1*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pk_dfe_top.v" -match "*seq_tx_level_s1*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pk_dfe_top.v" -match "*seq_adc_missing_s1*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pk_dfe_top.v" -match "*ffe_num*"
