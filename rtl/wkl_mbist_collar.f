rtl/wkl_pkg.sv
rtl/wkl_mbist_collar.sv
