# Gate netlists of the reference cluster
#
# Run as: yosys -c dv/ref_cluster/ref_netlist.tcl with REF_NETLIST and REF_SIM_NETLIST
# set to the output files. The scan flop stays one cell per flop. REF_SIM_NETLIST keeps
# the macro and clock-gate instances, for simulation with their RTL models. In
# REF_NETLIST, for the fault grader, they are turned into ports, so their read data
# and gated clocks become inputs and their pins outputs. Both share every gate and
# net name.

set netlist $::env(REF_NETLIST)
set sim_netlist $::env(REF_SIM_NETLIST)

yosys read_slang --top wkl_ref_cluster --keep-hierarchy \
  --blackboxed-module wkl_ref_scan_flop --blackboxed-module wkl_clock_gate \
  --blackboxed-module wkl_ref_rf_macro \
  -f dv/ref_cluster/wkl_ref_cluster.f

# read_slang makes one black box for the macro at its default WIDTH, and hierarchy
# would cut the ports of the 32-bit instances down to it. Those get a black box of
# their own, sized from their connections, and are turned back into wkl_ref_rf_macro
# with their WIDTH only while the simulation netlist is written.
yosys chtype -set wkl_ref_rf_macro_wide t:wkl_ref_rf_macro r:WIDTH=32 %i
yosys setparam -unset WIDTH t:wkl_ref_rf_macro_wide
yosys hierarchy -generate wkl_ref_rf_macro_wide i:clk i:write_enable i:write_addr i:write_data \
  i:read_enable i:read_addr o:read_data
yosys hierarchy -check -top wkl_ref_cluster
yosys synth -top wkl_ref_cluster -noabc
yosys abc -g AND,NAND,OR,NOR,XOR,XNOR,ANDNOT,ORNOT,MUX
yosys opt_clean
yosys flatten

# Constant enables of the scan registers reach their muxes only after flattening
yosys opt_expr -fine
yosys opt_clean

# Every flop must be a scan flop, and nothing else may be left but gates
yosys select -assert-none {t:$_DFF*} {t:$_SDFF*} %u {t:$_DLATCH*} %u {t:$_ALDFF*} %u {t:$_DFFSR*} %u
yosys select -assert-count 12 t:wkl_clock_gate
yosys select -assert-count 12 t:wkl_ref_rf_macro r:WIDTH=16 %i
yosys select -assert-count 6 t:wkl_ref_rf_macro_wide

yosys setparam -set WIDTH 32'd32 t:wkl_ref_rf_macro_wide
yosys chtype -set wkl_ref_rf_macro t:wkl_ref_rf_macro_wide
yosys write_verilog -noexpr -noattr -norename $sim_netlist
yosys chtype -set wkl_ref_rf_macro_wide t:wkl_ref_rf_macro r:WIDTH=32 %i

yosys select -module wkl_ref_cluster t:wkl_ref_rf_macro t:wkl_ref_rf_macro_wide %u {t:wkl_clock_gate} %u
yosys expose -evert
yosys select -clear
yosys opt_clean -purge
yosys check -assert
yosys stat
yosys write_verilog -noexpr -noattr -norename $netlist
