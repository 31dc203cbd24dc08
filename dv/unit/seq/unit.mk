# Session sequencer unit test
SEQ_SOURCES := rtl/wkl_pkg.sv rtl/wkl_regfile_1r1w.sv rtl/checkers/wkl_regfile_checker.sv \
  rtl/wkl_seq_history.sv rtl/wkl_seq_check.sv rtl/wkl_seq.sv \
  rtl/checkers/wkl_seq_history_checker.sv rtl/checkers/wkl_seq_checker.sv \
  rtl/wkl_quiesce.sv rtl/checkers/wkl_quiesce_checker.sv \
  dv/unit/seq/wkl_seq_tb.sv

$(eval $(call verilator_unit_test,unit_seq,wkl_seq_tb,,$(SEQ_SOURCES)))
