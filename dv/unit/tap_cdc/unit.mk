# TAP and TAP crossing unit tests
TAP_CDC_SOURCES := rtl/wkl_pkg.sv rtl/wkl_sync.sv rtl/wkl_reset_sync.sv rtl/wkl_tap.sv \
  rtl/wkl_tap_cdc.sv rtl/checkers/wkl_tap_checker.sv rtl/checkers/wkl_tap_cdc_checker.sv \
  dv/unit/tap_cdc/wkl_tap_cdc_tb.sv

$(eval $(call verilator_unit_test,unit_tap_cdc,wkl_tap_cdc_tb,--timescale 1ps/1ps -GSEED=1,$(TAP_CDC_SOURCES)))
$(eval $(call verilator_unit_test,unit_tap_cdc_seed9,wkl_tap_cdc_tb,--timescale 1ps/1ps -GSEED=9,$(TAP_CDC_SOURCES)))
$(eval $(call verilator_unit_test,unit_tap_cdc_ack_reset,wkl_tap_cdc_tb,--timescale 1ps/1ps -GSEED=3 -GACCESSES=100 -GACK_RESET_SWEEP=1,$(TAP_CDC_SOURCES)))
