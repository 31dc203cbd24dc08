[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang --top wkl_fifo_formal -G DEPTH=5 -G WIDTH=3 wkl_fifo.sv wkl_fifo_formal.sv
prep -top wkl_fifo_formal

[files]
rtl/wkl_fifo.sv
formal/wkl_fifo_formal.sv
