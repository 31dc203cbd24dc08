# Memory BIST controller unit tests, at the default and the extreme stage counts
MBIST_SOURCES := rtl/wkl_pkg.sv rtl/wkl_fifo.sv rtl/wkl_mbist_march.sv rtl/wkl_mbist_log.sv \
  rtl/wkl_mbist_chain.sv rtl/wkl_mbist.sv rtl/checkers/wkl_fifo_checker.sv \
  rtl/checkers/wkl_mbist_checker.sv dv/unit/mbist/wkl_mbist_tb.sv

# Unrolling the reference's loops only makes the C++ larger and slower to build
MBIST_OPTIONS := --unroll-count 1 --unroll-stmts 1

$(eval $(call verilator_unit_test,unit_mbist,wkl_mbist_tb,-GSTAGES=2 -GSEED=1 $(MBIST_OPTIONS),$(MBIST_SOURCES)))
$(eval $(call verilator_unit_test,unit_mbist_k0,wkl_mbist_tb,-GSTAGES=0 -GSEED=2 $(MBIST_OPTIONS),$(MBIST_SOURCES)))
$(eval $(call verilator_unit_test,unit_mbist_k8,wkl_mbist_tb,-GSTAGES=8 -GSEED=3 $(MBIST_OPTIONS),$(MBIST_SOURCES)))

# Four-state run from unknown flops: every output known from reset through a session
$(eval $(call icarus_unit_test,unit_mbist_reset_icarus,wkl_mbist_reset_tb,,rtl/wkl_pkg.sv rtl/wkl_fifo.sv rtl/wkl_mbist_march.sv rtl/wkl_mbist_log.sv rtl/wkl_mbist_chain.sv rtl/wkl_mbist.sv dv/unit/mbist/wkl_mbist_reset_tb.sv))
