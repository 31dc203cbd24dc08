[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top wkl_mbist_collar_formal -G DEPTH=3 -G WIDTH=2 -G SINGLE_PORT=1 -G WORDS_PER_ROW=2 -G SPARES=2 wkl_pkg.sv wkl_mbist_collar.sv wkl_mbist_collar_ref.sv wkl_mbist_collar_formal.sv
prep -top wkl_mbist_collar_formal
async2sync

[files]
rtl/wkl_pkg.sv
rtl/wkl_mbist_collar.sv
dv/unit/collar/wkl_mbist_collar_ref.sv
formal/wkl_mbist_collar_formal.sv
