[options]
mode prove

[engines]
# The model is rewritten and its equivalent flops merged before PDR. The second -l
# turns off the anytime schedule that sby adds, so PDR works on every assertion at
# once and does the same work in every run.
abc dc2; scorr; dc2; pdr -l -y

[script]
read_slang --top wkl_occ_formal wkl_pkg.sv wkl_clock_gate.sv wkl_occ.sv wkl_occ_formal.sv
prep -top wkl_occ_formal

[files]
rtl/wkl_pkg.sv
rtl/wkl_clock_gate.sv
rtl/wkl_occ.sv
formal/wkl_occ_formal.sv
