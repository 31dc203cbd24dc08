[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top wkl_fifo_formal -G DEPTH=4 -G WIDTH=4 wkl_fifo.sv wkl_fifo_formal.sv
prep -top wkl_fifo_formal

[files]
rtl/wkl_fifo.sv
formal/wkl_fifo_formal.sv
