[options]
mode prove
multiclock on

[engines]
# The model is retimed, rewritten and its equivalent flops merged before PDR. The
# second -l turns off the anytime schedule that sby adds, so PDR works on every
# assertion at once and does the same work in every run.
abc dretime; dc2; scorr; dc2; pdr -l -y

[script]
read_slang --top wkl_tap_cdc_formal wkl_pkg.sv wkl_sync.sv wkl_reset_sync.sv wkl_tap_cdc.sv wkl_tap_cdc_formal.sv
prep -top wkl_tap_cdc_formal
# The slang front end has no global clock, so the harness flops on formal_clk are
# turned into flops of the solver step here
select -assert-min 20 w:formal_clk %co:+[CLK] t:$dff %i
formalff -clk2ff w:formal_clk %co:+[CLK] t:$dff %i

[files]
rtl/wkl_pkg.sv
rtl/wkl_sync.sv
rtl/wkl_reset_sync.sv
rtl/wkl_tap_cdc.sv
formal/wkl_tap_cdc_formal.sv
