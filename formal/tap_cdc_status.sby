[options]
mode prove
multiclock on

[engines]
# Signal correspondence first merges the flops that provably track each other,
# which shortens the PDR run
abc scorr; pdr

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
