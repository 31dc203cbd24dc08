[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top wkl_quiesce_formal wkl_pkg.sv wkl_quiesce.sv wkl_quiesce_formal.sv
prep -top wkl_quiesce_formal

[files]
rtl/wkl_pkg.sv
rtl/wkl_quiesce.sv
formal/wkl_quiesce_formal.sv
