# Memory BIST controller unit tests, at the default and the extreme stage counts
MBIST_SOURCES := rtl/wkl_pkg.sv rtl/wkl_fifo.sv rtl/wkl_mbist_march.sv rtl/wkl_mbist_log.sv \
  rtl/wkl_mbist_chain.sv rtl/wkl_mbist.sv rtl/checkers/wkl_fifo_checker.sv \
  $(wildcard rtl/checkers/wkl_mbist_checker.sv) dv/unit/mbist/wkl_mbist_tb.sv

$(eval $(call verilator_unit_test,unit_mbist,wkl_mbist_tb,-GSTAGES=2 -GSEED=1,$(MBIST_SOURCES)))
$(eval $(call verilator_unit_test,unit_mbist_k0,wkl_mbist_tb,-GSTAGES=0 -GSEED=2,$(MBIST_SOURCES)))
$(eval $(call verilator_unit_test,unit_mbist_k8,wkl_mbist_tb,-GSTAGES=8 -GSEED=3,$(MBIST_SOURCES)))
