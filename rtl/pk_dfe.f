+incdir+rtl/include
rtl/pk_rst_sync.v
rtl/pk_seq_grid.v
rtl/pk_seq_strobe.v
rtl/pk_ec_bypass.v
rtl/pk_ec_store.v
rtl/pk_ec.v
rtl/pk_lc.v
rtl/pk_tr_bypass.v
rtl/pk_tr_loop.v
rtl/pk_tr_farrow.v
rtl/pk_tr.v
rtl/pk_ffe.v
rtl/pk_dfe_tail_out.v
rtl/pk_dfe_tail.v
rtl/pk_dfe_biquad.v
rtl/pk_adapt_mul.v
rtl/pk_adapt_lane.v
rtl/pk_adapt_sens.v
rtl/pk_adapt.v
rtl/pk_dfe.v
rtl/pk_mon_region.v
rtl/pk_mon_recip.v
rtl/pk_mon_project.v
rtl/pk_mon_prop.v
rtl/pk_mon_bank.v
rtl/pk_mon.v
rtl/pk_seq_mse.v
rtl/pk_seq.v
rtl/pk_regs_cnt.v
rtl/pk_regs_shadow.v
rtl/pk_regs.v
rtl/pk_dfe_top.v
