[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top wkl_cmp_formal wkl_pkg.sv wkl_fifo.sv wkl_cmp_vote.sv wkl_cmp.sv wkl_cmp_formal.sv
prep -top wkl_cmp_formal

[files]
rtl/wkl_pkg.sv
rtl/wkl_fifo.sv
rtl/wkl_cmp_vote.sv
rtl/wkl_cmp.sv
formal/wkl_cmp_formal.sv
