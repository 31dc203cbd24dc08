# Stimulus and response datapath unit tests
DATAPATH_SOURCES := rtl/wkl_pkg.sv rtl/wkl_tables_pkg.sv \
  rtl/wkl_prpg.sv rtl/wkl_phase_shifter.sv rtl/wkl_xctl.sv rtl/wkl_compactor.sv rtl/wkl_misr.sv \
  rtl/wkl_tester_io.sv \
  rtl/checkers/wkl_prpg_checker.sv rtl/checkers/wkl_phase_shifter_checker.sv \
  rtl/checkers/wkl_xctl_checker.sv rtl/checkers/wkl_compactor_checker.sv \
  rtl/checkers/wkl_misr_checker.sv rtl/checkers/wkl_tester_io_checker.sv \
  dv/unit/datapath/wkl_datapath_tb.sv

$(eval $(call verilator_unit_test,unit_datapath,wkl_datapath_tb,-GSEED=1 -GSESSIONS=80,$(DATAPATH_SOURCES)))
