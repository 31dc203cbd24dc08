[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top wkl_mbist_collar_formal -G DEPTH=2 -G WIDTH=1 -G SPARES=3 wkl_pkg.sv wkl_mbist_collar.sv wkl_mbist_collar_ref.sv wkl_mbist_collar_formal.sv
prep -top wkl_mbist_collar_formal
async2sync

[files]
rtl/wkl_pkg.sv
rtl/wkl_mbist_collar.sv
dv/unit/collar/wkl_mbist_collar_ref.sv
formal/wkl_mbist_collar_formal.sv
