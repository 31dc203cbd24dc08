[options]
mode prove

[engines]
# Signal correspondence first merges the flops that provably track each other,
# which shortens the PDR run
abc scorr; pdr

[script]
read_slang --top wkl_occ_formal wkl_pkg.sv wkl_clock_gate.sv wkl_occ.sv wkl_occ_formal.sv
prep -top wkl_occ_formal

[files]
rtl/wkl_pkg.sv
rtl/wkl_clock_gate.sv
rtl/wkl_occ.sv
formal/wkl_occ_formal.sv
