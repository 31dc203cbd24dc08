# Timing constraints of both builds, clk_core at 480 MHz and TCK at 50 MHz

set clk_period 2083
set tck_period 20000
set clusters 16
set cluster_chains 60
set shared_partition 16
set shared_chain_base 960
set shared_chains 64

# Core clock
create_clock -name clk_core -period $clk_period [get_ports clk_core]

# Partition clocks
# Each lbist_part_clk[p] is clk_core through its partition's clock gate, so it is
# declared as a generated clock of the same period and phase. Scan ports of a
# partition are timed against its own clock.
for {set p 0} {$p <= $shared_partition} {incr p} {
  create_generated_clock -name part_clk_$p -source [get_ports clk_core] -divide_by 1 \
    [get_ports "lbist_part_clk\[$p\]"]
}

set_clock_uncertainty -setup 80 [all_clocks]
set_clock_uncertainty -hold 20 [all_clocks]

# Port budgets
# Other logic on the SoC side of every port gets 30 % of the period. The minimum
# delays model the fastest launching flop and a receiving flop's hold time.
set input_delay_max [expr {0.30 * $clk_period}]
set input_delay_min 40
set output_delay_max [expr {0.30 * $clk_period}]
set output_delay_min -20

proc constrain_inputs {clock ports} {
  set_input_delay -clock $clock -max $::input_delay_max $ports
  set_input_delay -clock $clock -min $::input_delay_min $ports
}

proc constrain_outputs {clock ports} {
  set_output_delay -clock $clock -max $::output_delay_max $ports
  set_output_delay -clock $clock -min $::output_delay_min $ports
}

# Core-domain ports
constrain_inputs clk_core [get_ports {
  rst_core_n pll_lock soc_lbist_abort
  apb_psel apb_penable apb_pwrite apb_paddr[*] apb_pwdata[*] apb_pstrb[*] apb_pprot[*]
  acc_lbist_quiesce_ack acc_wrap_out[*] soc_wrap_in[*]
}]
constrain_outputs clk_core [get_ports {
  apb_pready apb_prdata[*] apb_pslverr
  lbist_acc_quiesce_req wrap_soc_out[*] wrap_acc_in[*]
  lbist_soc_busy lbist_soc_fence[*] lbist_soc_irq lbist_soc_alarm[*]
}]

# Partition-facing ports
# The clock ports themselves carry no delay. Scan-in and scan-out are kept at
# one cycle, since their registered paths meet it without a multicycle path.
proc chain_ports {name first count} {
  set ports {}
  for {set chain $first} {$chain < $first + $count} {incr chain} {
    lappend ports "$name\[$chain\]"
  }
  return [get_ports $ports]
}

for {set p 0} {$p <= $shared_partition} {incr p} {
  if {$p == $shared_partition} {
    set first $shared_chain_base
    set count $shared_chains
  } else {
    set first [expr {$p * $cluster_chains}]
    set count $cluster_chains
  }
  constrain_inputs part_clk_$p [chain_ports chain_lbist_scan_out $first $count]
  constrain_outputs part_clk_$p [chain_ports lbist_chain_scan_in $first $count]
  set controls [get_ports [list \
    "lbist_part_se\[$p\]" \
    "lbist_part_rst_n\[$p\]" \
    "lbist_part_iso\[$p\]" \
    "lbist_part_macro_hold\[$p\]" \
    "lbist_part_macro_wblock\[$p\]"]]
  constrain_outputs part_clk_$p $controls
  if {$p < $clusters} {
    constrain_outputs part_clk_$p [get_ports "lbist_clu_pe_clk_force\[$p\]"]
  }
}

# Asynchronous inputs
# pll_lock and soc_lbist_abort enter through two-flop synchronizers, so their
# first flop has no timing relation to the pin. rst_core_n reaches the reset
# synchronizers and the unbuffered reset tree, which is checked only after
# placement.
set_false_path -from [get_ports {pll_lock soc_lbist_abort rst_core_n}]

# Hybrid build: tester channels and TAP
if {[llength [get_ports -quiet tck]] > 0} {
  constrain_inputs clk_core [get_ports {tester_lbist_chan[*]}]
  constrain_outputs clk_core [get_ports {lbist_tester_chan[*] lbist_tester_strobe}]

  create_clock -name tck -period $tck_period [get_ports tck]

  # TMS and TDI are launched by the tester on the falling edge of TCK and
  # sampled here on the rising edge. TDO and its enable leave on the falling
  # edge and are sampled by the tester on the next rising edge.
  set tap_delay_max [expr {0.30 * $tck_period}]
  set_input_delay -clock tck -clock_fall -max $tap_delay_max [get_ports {tms tdi}]
  set_input_delay -clock tck -clock_fall -min $input_delay_min [get_ports {tms tdi}]
  set_output_delay -clock tck -max $tap_delay_max [get_ports {tdo tdo_en}]
  set_output_delay -clock tck -min $output_delay_min [get_ports {tdo tdo_en}]

  # trst_n resets the TAP asynchronously, and the tester holds TMS high while
  # it rises, so the controller stays in Test-Logic-Reset.
  set_false_path -from [get_ports trst_n]

  # TCK is asynchronous to the core clock. Every path between the two domains
  # ends in a wkl_sync stage or in a flop that loads data held still under a
  # synchronized handshake, so its only requirement is a delay well within one
  # core period, which keeps the skew between the bits of a word below the
  # synchronizer latency. The groups are declared with -allow_paths so that the
  # maximum delays still apply, and hold is not checked across them.
  set core_clocks [get_clocks {clk_core part_clk_*}]
  set_clock_groups -asynchronous -allow_paths -group $core_clocks -group [get_clocks tck]
  set_max_delay -ignore_clock_latency -from [get_clocks tck] -to $core_clocks $clk_period
  set_max_delay -ignore_clock_latency -from $core_clocks -to [get_clocks tck] $clk_period
  set_false_path -hold -from [get_clocks tck] -to $core_clocks
  set_false_path -hold -from $core_clocks -to [get_clocks tck]
}
