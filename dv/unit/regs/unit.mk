# Register access unit tests: APB slave, register file and reporting together
REGS_SOURCES := rtl/wkl_pkg.sv rtl/wkl_reset_sync.sv rtl/wkl_apb.sv rtl/wkl_regs_copies.sv \
  rtl/wkl_regs_mbist.sv rtl/wkl_regs_config.sv rtl/wkl_regs_image.sv rtl/wkl_regs.sv rtl/wkl_report.sv \
  rtl/checkers/wkl_apb_checker.sv rtl/checkers/wkl_regs_checker.sv \
  rtl/checkers/wkl_report_checker.sv dv/unit/regs/wkl_regs_tb.sv

$(eval $(call verilator_unit_test,unit_regs,wkl_regs_tb,-GHYBRID=0 -GSEED=1,$(REGS_SOURCES)))
$(eval $(call verilator_unit_test,unit_regs_hybrid,wkl_regs_tb,-GHYBRID=1 -GSEED=3,$(REGS_SOURCES)))

# Four-state run from unknown flops: every output must be known once reset is asserted
REGS_RESET_SOURCES := rtl/wkl_pkg.sv rtl/wkl_reset_sync.sv rtl/wkl_apb.sv \
  rtl/wkl_regs_copies.sv rtl/wkl_regs_mbist.sv rtl/wkl_regs_config.sv rtl/wkl_regs_image.sv rtl/wkl_regs.sv \
  rtl/wkl_report.sv dv/unit/regs/wkl_regs_reset_tb.sv

$(eval $(call icarus_unit_test,unit_regs_reset_icarus,wkl_regs_reset_tb,,$(REGS_RESET_SOURCES)))
