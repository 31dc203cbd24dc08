[options]
mode prove

[engines]
# The model is rewritten and its equivalent flops merged before PDR. The second -l
# turns off the anytime schedule that sby adds, so PDR works on every assertion at
# once and does the same work in every run.
abc dc2; scorr; dc2; pdr -l -y

[script]
read_slang --top wkl_fetch_formal wkl_pkg.sv wkl_fifo.sv wkl_fetch_drain.sv wkl_fetch_issue.sv wkl_fetch_formal.sv
prep -top wkl_fetch_formal

[files]
rtl/wkl_pkg.sv
rtl/wkl_fifo.sv
rtl/wkl_fetch_drain.sv
rtl/wkl_fetch_issue.sv
formal/wkl_fetch_formal.sv
