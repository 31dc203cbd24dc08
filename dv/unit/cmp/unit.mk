# Comparator unit tests
CMP_RTL := rtl/wkl_pkg.sv rtl/wkl_fifo.sv rtl/wkl_cmp_vote.sv rtl/wkl_cmp.sv
CMP_CHECKERS := rtl/checkers/wkl_fifo_checker.sv rtl/checkers/wkl_cmp_checker.sv

# Unrolling the model's loops only makes the C++ larger and slower to build
CMP_RANDOM_OPTIONS := -GSEED=1 --unroll-count 1 --unroll-stmts 1

$(eval $(call verilator_unit_test,unit_cmp,wkl_cmp_tb,$(CMP_RANDOM_OPTIONS),$(CMP_RTL) $(CMP_CHECKERS) dv/unit/cmp/wkl_cmp_tb.sv))
$(eval $(call verilator_unit_test,unit_cmp_directed,wkl_cmp_directed_tb,,$(CMP_RTL) $(CMP_CHECKERS) dv/unit/cmp/wkl_cmp_directed_tb.sv))
$(eval $(call icarus_unit_test,unit_cmp_directed_icarus,wkl_cmp_directed_tb,,$(CMP_RTL) dv/unit/cmp/wkl_cmp_directed_tb.sv))
