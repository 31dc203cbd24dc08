[options]
mode prove

[engines]
# The model is rewritten and its equivalent flops merged before PDR. The second -l
# turns off the anytime schedule that sby adds, so PDR works on every assertion at
# once and does the same work in every run.
abc dc2; scorr; dc2; pdr -l -y

[script]
read_slang --top wkl_mbist_collar_formal wkl_pkg.sv wkl_mbist_collar.sv wkl_mbist_collar_ref.sv wkl_mbist_collar_formal.sv
prep -top wkl_mbist_collar_formal
async2sync

[files]
rtl/wkl_pkg.sv
rtl/wkl_mbist_collar.sv
dv/unit/collar/wkl_mbist_collar_ref.sv
formal/wkl_mbist_collar_formal.sv
