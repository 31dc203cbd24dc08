rtl/wkl_pkg.sv
rtl/wkl_tables_pkg.sv
rtl/wkl_clock_gate.sv
rtl/wkl_sync.sv
rtl/wkl_reset_sync.sv
rtl/wkl_regfile_1r1w.sv
rtl/wkl_fifo.sv
rtl/wkl_apb.sv
rtl/wkl_regs_copies.sv
rtl/wkl_regs_mbist.sv
rtl/wkl_regs_config.sv
rtl/wkl_regs_image.sv
rtl/wkl_regs.sv
rtl/wkl_fetch_drain.sv
rtl/wkl_fetch_issue.sv
rtl/wkl_fetch_check.sv
rtl/wkl_fetch.sv
rtl/wkl_seq_history.sv
rtl/wkl_seq_check.sv
rtl/wkl_seq.sv
rtl/wkl_occ.sv
rtl/wkl_prpg.sv
rtl/wkl_phase_shifter.sv
rtl/wkl_decomp.sv
rtl/wkl_xctl.sv
rtl/wkl_compactor.sv
rtl/wkl_misr.sv
rtl/wkl_cmp_vote.sv
rtl/wkl_cmp.sv
rtl/wkl_quiesce.sv
rtl/wkl_report.sv
rtl/wkl_mbist_march.sv
rtl/wkl_mbist_log.sv
rtl/wkl_mbist_chain.sv
rtl/wkl_mbist.sv
rtl/wkl_lbist.sv
rtl/wkl_lbist_insys.sv
