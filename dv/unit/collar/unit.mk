# Memory collar unit tests against the reference model, with the port checker and the
# collar's own checker bound
COLLAR_SOURCES := rtl/wkl_pkg.sv rtl/wkl_mbist_collar.sv rtl/checkers/wkl_mbist_collar_checker.sv \
  dv/unit/collar/wkl_mbist_collar_ref.sv \
  dv/unit/collar/wkl_mbist_collar_port_checker.sv dv/unit/collar/wkl_mbist_macro_model.sv \
  dv/unit/collar/wkl_mbist_collar_tb.sv

# $(1) test name, $(2) DEPTH, WIDTH, SINGLE_PORT, WORDS_PER_ROW, SPARES and SEED as -G
# options. SPARES=0 makes the loops over the spares empty, which Verilator reports as
# UNSIGNED.
collar_unit_test = $(call verilator_unit_test,$(1),wkl_mbist_collar_tb,--unroll-count 1 -Wno-UNSIGNED $(2),$(COLLAR_SOURCES))

$(eval $(call collar_unit_test,unit_collar,-GDEPTH=24 -GWIDTH=8 -GSPARES=2 -GSEED=1))
$(eval $(call collar_unit_test,unit_collar_bank,-GDEPTH=20 -GWIDTH=16 -GSINGLE_PORT=1 -GWORDS_PER_ROW=4 -GSPARES=4 -GSEED=2))
$(eval $(call collar_unit_test,unit_collar_one_spare,-GDEPTH=16 -GWIDTH=5 -GWORDS_PER_ROW=2 -GSPARES=1 -GSEED=3))
$(eval $(call collar_unit_test,unit_collar_no_spare,-GDEPTH=10 -GWIDTH=3 -GSINGLE_PORT=1 -GSPARES=0 -GSEED=4))
$(eval $(call collar_unit_test,unit_collar_wide,-GDEPTH=300 -GWIDTH=64 -GWORDS_PER_ROW=16 -GSPARES=4 -GSEED=5))
$(eval $(call collar_unit_test,unit_collar_shared_address,-GDEPTH=24 -GWIDTH=8 -GSPARES=4 -GSHARED_ADDRESS_CASE=1))

# Four-state run from unknown flops in Icarus, which has no concurrent assertions, so
# the checkers are left out
$(eval $(call icarus_unit_test,unit_collar_icarus,wkl_mbist_collar_x_tb,-Idv/unit/collar_smoke,rtl/wkl_pkg.sv rtl/wkl_mbist_collar.sv dv/unit/collar/wkl_mbist_collar_x_tb.sv))
