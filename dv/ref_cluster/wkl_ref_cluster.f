dv/ref_cluster/wkl_ref_pkg.sv
rtl/wkl_clock_gate.sv
dv/ref_cluster/wkl_ref_scan_flop.sv
dv/ref_cluster/wkl_ref_scan_reg.sv
dv/ref_cluster/wkl_ref_rf_array.sv
dv/ref_cluster/wkl_ref_rf_macro.sv
dv/ref_cluster/wkl_ref_bounded_rf.sv
dv/ref_cluster/wkl_ref_pe_mac.sv
dv/ref_cluster/wkl_ref_pe.sv
dv/ref_cluster/wkl_ref_cluster.sv
