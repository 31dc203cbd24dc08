# Timing constraints of both builds and of their layout units, clk_core at 480 MHz and TCK at 50 MHz

set clk_period 2083
set tck_period 20000
set clusters 16
set cluster_chains 60
set shared_partition 16
set shared_chain_base 960
set shared_chains 64

# Core clock
# A layout unit that is a single RTL module has the clock port clk.
set core_clock_port [get_ports -quiet clk_core]
if {[llength $core_clock_port] == 0} {
  set core_clock_port [get_ports clk]
}
create_clock -name clk_core -period $clk_period $core_clock_port

# Partition clocks
# Each lbist_part_clk[p] is clk_core through its partition's clock gate, so it is
# declared as a generated clock of the same period and phase. Scan ports of a
# partition are timed against its own clock.
for {set p 0} {$p <= $shared_partition} {incr p} {
  set clock_port [get_ports -quiet "lbist_part_clk\[$p\]"]
  if {[llength $clock_port] > 0} {
    create_generated_clock -name part_clk_$p -source $core_clock_port -divide_by 1 $clock_port
  }
}

set setup_uncertainty 80

# Port budgets
# Other logic on the SoC side of every port gets 30 % of the period. The flop that
# launches an input sits behind a clock tree too, so an input's minimum delay is the
# smallest clock insertion delay measured among the layout units plus the fastest
# clock to output. The insertion delay is 38.9 ps, the smallest clk_core latency at
# the BC corner after clock-tree synthesis of tester_io, the smallest unit (OpenSTA
# report_clock_latency on 4_cts.odb). The clock to output is 32.2 ps, the fastest
# CLK to QN of DFFHQNx1 in the BC library at its smallest slew and load. Without the
# insertion delay every input that goes straight into a flop needs a tree's worth of
# hold buffers that the chip's shared tree does not need.
set input_delay_max [expr {0.30 * $clk_period}]
set input_delay_min 71
set output_delay_max [expr {0.30 * $clk_period}]
set output_delay_min -20

# Nets between layout units are referred to the clock pin of a flop of the unit, which
# already carries the unit's insertion delay, and the TAP's inputs come from the
# tester. Their minimum delay is the clock to output and the wire, 40 ps.
set referred_delay_min 40

proc constrain_inputs {clock ports} {
  if {[llength $ports] == 0} {
    return
  }
  set_input_delay -clock $clock -max $::input_delay_max $ports
  set_input_delay -clock $clock -min $::input_delay_min $ports
}

proc constrain_outputs {clock ports} {
  if {[llength $ports] == 0} {
    return
  }
  set_output_delay -clock $clock -max $::output_delay_max $ports
  set_output_delay -clock $clock -min $::output_delay_min $ports
}

# Core-domain ports
# Ports are picked by bus name, because a pattern such as name[*] stops the
# SDC reader when a layout unit does not have the port.
proc ports_named {names} {
  set ports {}
  foreach port [concat [all_inputs] [all_outputs]] {
    regsub {\[[0-9]+\]$} [get_full_name $port] {} name
    if {[lsearch -exact $names $name] >= 0} {
      lappend ports $port
    }
  }
  return $ports
}

constrain_inputs clk_core [ports_named {
  rst_core_n rst_axi_n pll_lock soc_lbist_abort
  apb_psel apb_penable apb_pwrite apb_paddr apb_pwdata apb_pstrb apb_pprot
  acc_lbist_quiesce_ack acc_wrap_out soc_wrap_in
  tester_lbist_chan
  axi_lbist_arready axi_lbist_rvalid axi_lbist_rdata axi_lbist_rresp axi_lbist_rlast axi_lbist_rid
  axi_lbist_r
}]
constrain_outputs clk_core [ports_named {
  apb_pready apb_prdata apb_pslverr
  lbist_acc_quiesce_req wrap_soc_out wrap_acc_in
  lbist_soc_busy lbist_soc_fence lbist_soc_irq lbist_soc_alarm
  lbist_tester_chan lbist_tester_strobe
  lbist_axi_arvalid lbist_axi_araddr lbist_axi_arlen lbist_axi_arsize lbist_axi_arburst
  lbist_axi_arid lbist_axi_arcache lbist_axi_arprot lbist_axi_rready
  lbist_axi_ar
}]

# Partition-facing ports
# The clock ports themselves carry no delay. Scan-in and scan-out are kept at
# one cycle, since their registered paths meet it without a multicycle path. A
# layout unit without the partition clocks times these ports against clk_core.
proc chain_ports {name first count} {
  set ports {}
  for {set chain $first} {$chain < $first + $count} {incr chain} {
    lappend ports "$name\[$chain\]"
  }
  return [get_ports -quiet $ports]
}

# The collar ports carry the same names on the block and on the collar, in opposite
# directions, so each budget keeps the ports of its own direction.
proc of_direction {ports direction} {
  set kept {}
  foreach port $ports {
    if {[get_property $port direction] == $direction} {
      lappend kept $port
    }
  }
  return $kept
}

for {set p 0} {$p <= $shared_partition} {incr p} {
  if {$p == $shared_partition} {
    set first $shared_chain_base
    set count $shared_chains
  } else {
    set first [expr {$p * $cluster_chains}]
    set count $cluster_chains
  }
  set clock part_clk_$p
  if {[llength [get_clocks -quiet $clock]] == 0} {
    set clock clk_core
  }
  constrain_inputs $clock [chain_ports chain_lbist_scan_out $first $count]
  constrain_outputs $clock [chain_ports lbist_chain_scan_in $first $count]
  set controls [get_ports -quiet [list \
    "lbist_part_se\[$p\]" \
    "lbist_part_rst_n\[$p\]" \
    "lbist_part_iso\[$p\]" \
    "lbist_part_macro_hold\[$p\]" \
    "lbist_part_macro_wblock\[$p\]"]]
  constrain_outputs $clock $controls
  if {$p < $clusters} {
    constrain_outputs $clock [get_ports -quiet "lbist_clu_pe_clk_force\[$p\]"]
  }
  # Collar paths of the partition, 32 positions and a 20-bit command each
  set collar_outputs [concat \
    [chain_ports lbist_mem_active [expr {32 * $p}] 32] \
    [chain_ports lbist_mem_cmd [expr {20 * $p}] 20] \
    [chain_ports lbist_mem_chain [expr {4 * $p}] 4]]
  set collar_inputs [concat \
    [chain_ports mem_lbist_fail [expr {32 * $p}] 32] \
    [chain_ports mem_lbist_chain $p 1]]
  constrain_outputs $clock [of_direction $collar_outputs output]
  constrain_inputs $clock [of_direction $collar_inputs input]
}

# Memory collar ports, when the collar is synthesized alone
# Every collar port meets a flop of the integrator's stages, the accelerator or
# the macro within the cycle, so each side gets the block's port budget. The
# functional read data passes the collar's multiplexer between the two.
constrain_inputs clk_core [of_direction [ports_named {
  lbist_mem_active lbist_mem_cmd lbist_mem_chain
  acc_mem_rd_en acc_mem_rd_addr acc_mem_wr_en acc_mem_wr_addr acc_mem_wr_data
  macro_mem_rd_data
}] input]
constrain_outputs clk_core [of_direction [ports_named {
  mem_lbist_fail mem_lbist_chain mem_acc_rd_data
  mem_macro_rd_en mem_macro_rd_addr mem_macro_wr_en mem_macro_wr_addr mem_macro_wr_data
}] output]

# Asynchronous inputs
# pll_lock and soc_lbist_abort enter through two-flop synchronizers, so their
# first flop has no timing relation to the pin. rst_core_n reaches the reset
# synchronizers and the unbuffered reset tree, which is checked only after
# placement, and so do the collar's power-on reset and the bus reset of the
# pattern fetch unit.
set async_inputs [get_ports -quiet {pll_lock soc_lbist_abort rst_core_n rst_por_n rst_axi_n}]
if {[llength $async_inputs] > 0} {
  set_false_path -from $async_inputs
}

# Ports between layout units
# A net between two layout units is given an arrival time at the boundary,
# measured from the clock edge at the unit's flops, since the block's clock
# tree reaches the flops of both units at about the same time. The driving
# unit must deliver the net by then and the receiving unit has the rest of the
# period less the setup uncertainty, which is charged once, on the receiving
# side. The two budgets of every net therefore add up to one period less the
# uncertainty, as the block has it on a path through both units. The delays
# refer to the clock pin of one flop of the unit, so that they follow the clock
# tree after its synthesis.
set setup_uncertainty 80
set default_arrival 400
set unit_arrival [dict create]

# Nets launched by a flop at the port take clock to output and the wire
# between units, 400 ps. The TAP crossing's request is given 300 ps, which
# leaves the register decode behind it more room.
dict set unit_arrival tap_regs_req 300

# The core reset leaves its synchronizer flop and fans out to every flop of
# the block, so it gets half the period.
dict set unit_arrival rst_n 1000

# Register decode outputs depend on the APB or TAP request of the same cycle.
# The start and abort decodes are held early, because the MBIST start pulse
# follows the abort and fans out to every march counter of the controller.
dict set unit_arrival regs_seq_start 900
dict set unit_arrival regs_seq_abort 900
dict set unit_arrival regs_seq_parity_error 800
dict set unit_arrival regs_report_parity_rise 1100
dict set unit_arrival regs_report_write 1200
dict set unit_arrival regs_cmp_fifo_pop 1150
dict set unit_arrival regs_seq_hist_read 950
dict set unit_arrival regs_seq_hist_master 950
dict set unit_arrival regs_seq_hist_index 1150
dict set unit_arrival regs_tap_rsp 1400

# Memory BIST decodes of the register file, from the APB or TAP request of the
# same cycle. The chain commands and their data pass the byte-strobe merge.
dict set unit_arrival regs_seq_mbist 850
dict set unit_arrival regs_mbist 1050
dict set unit_arrival regs_report_mbist_sched 1050
dict set unit_arrival regs_report_mbist_sched_write 900
dict set unit_arrival regs_report_mbist_counter_clear 1000
dict set unit_arrival regs_report_memory_clear 900
dict set unit_arrival regs_report_irq_memory 1050

# The stored-pattern decodes of the register file follow the same request as the
# memory BIST ones.
dict set unit_arrival regs_seq_stored 850
dict set unit_arrival regs_report_stored_sched 1050
dict set unit_arrival regs_report_stored_sched_write 900
dict set unit_arrival regs_report_image_clear 900
dict set unit_arrival regs_report_irq_image 1050

# The scheduler start follows a register start or abort of the same cycle. The
# attempt that locks the register file follows the start permission only.
dict set unit_arrival report_seq_sched_start 1130
dict set unit_arrival report_regs_sched_allowed 750

# Sequencer outputs formed in logic after its flops. The start permission in
# the status is a gate over flops of the sequencer, the register file and
# quiesce, the abort event follows the register decode and the scheduler, and
# the response tag follows the clock controller's sample. The other status and
# event bits leave flops.
dict set unit_arrival {seq_regs_status[297]} 600
dict set unit_arrival seq_start_allowed 600
dict set unit_arrival {seq_report_event[23]} 1500
dict set unit_arrival seq_resp_tag 800
dict set unit_arrival seq_cmp_snapshot 1050
dict set unit_arrival seq_prpg_load 1000
dict set unit_arrival seq_prpg_seed 700
dict set unit_arrival seq_session_clear 600

# The MBIST start permission and the release follow flops of the controller and
# quiesce, the phase in the status shows the controller's COLLECT and COMMIT
# flags, and the MBIST start count follows the scheduler start.
dict set unit_arrival seq_mbist_start_allowed 600
dict set unit_arrival seq_regs_mbist_allowed 600
dict set unit_arrival seq_quiesce_release 600
dict set unit_arrival {seq_regs_status[301]} 650
dict set unit_arrival {seq_regs_status[302]} 650
dict set unit_arrival {seq_regs_status[303]} 650
dict set unit_arrival {seq_regs_status[304]} 650
dict set unit_arrival seq_report_mbist_start 1350

# The MBIST start and discard pulses follow the abort decode of the same cycle,
# because an abort taken on the edge MARCH would begin keeps the session out of
# MARCH. The controller takes them into flops after a few gates.
dict set unit_arrival seq_mbist 1300

# Comparator busy is decoded from the push pipeline. Its status leaves flops,
# the fail FIFO head included.
dict set unit_arrival cmp_seq_busy 700

# The clock controller passes the decompressor's advance through a mux, and
# the decompressor qualifies its outputs with the configuration.
dict set unit_arrival occ_prpg_advance 600
dict set unit_arrival decomp_synced 600
dict set unit_arrival decomp_xctl_stream 600

# Pattern fetch
# The sequencer's start, abort and clear of the fetch unit follow the start and
# abort decodes of the same cycle, as the MBIST pulses do. The fill level and the
# drain flag is an OR of three flops of the unit, and the word on offer is
# qualified with the running flag.
dict set unit_arrival seq_fetch_start 1300
dict set unit_arrival seq_fetch_abort 1300
dict set unit_arrival seq_fetch_clear 1300
# The other units see some of these nets under their own port names. The cause flag
# of the sequencer compares the cause flops with none and adds an error judged after a
# stop, all from flops of the fetch unit.
dict set unit_arrival fetch_seq_filled 650
dict set unit_arrival fetch_occ_filled 650
dict set unit_arrival fetch_drain_busy 450
dict set unit_arrival fetch_seq_drain_busy 450
dict set unit_arrival fetch_regs_drain 550
dict set unit_arrival fetch_seq_cause_set 450
dict set unit_arrival fetch_decomp_available 450

# The clock controller's word request and skip follow the record verdict, which
# leaves the fetch unit's flops through a gate outside both units. The decompressor
# passes the request on as a wire and qualifies the word on offer for the clock
# controller.
dict set unit_arrival fetch_occ_record_ok 450
dict set unit_arrival occ_decomp_request 650
dict set unit_arrival occ_fetch_skip 650
dict set unit_arrival decomp_fetch_request 700
dict set unit_arrival decomp_occ_available 550

# The sequencer passes the drain flag and the image cause on through a gate, into the
# stored-pattern start permission and the image class.
dict set unit_arrival seq_stored_start_allowed 600
dict set unit_arrival seq_regs_stored_allowed 600
dict set unit_arrival seq_report_image 550

set block_port_pattern {^(clk|clk_core|rst_core_n|rst_por_n|rst_axi_n|pll_lock|soc_lbist_abort|apb_.*|acc_.*|axi_lbist_.*|soc_wrap_in|wrap_.*|lbist_.*|mem_.*|macro_mem_rd_data|chain_lbist_scan_out|tester_lbist_chan|tck|trst_n|tms|tdi|tdo|tdo_en)$}

proc unit_port_arrival {port} {
  set name [get_full_name $port]
  regsub {\[[0-9]+\]$} $name {} net
  if {[regexp $::block_port_pattern $net]} {
    return -1
  }
  if {[dict exists $::unit_arrival $name]} {
    return [dict get $::unit_arrival $name]
  }
  if {[dict exists $::unit_arrival $net]} {
    return [dict get $::unit_arrival $net]
  }
  return $::default_arrival
}

set unit_reference [lindex [all_registers -clock clk_core -clock_pins] 0]
foreach port [all_inputs] {
  set arrival [unit_port_arrival $port]
  if {$arrival >= 0} {
    set_input_delay -clock clk_core -reference_pin $unit_reference -max $arrival $port
    set_input_delay -clock clk_core -reference_pin $unit_reference -min $referred_delay_min $port
  }
}
foreach port [all_outputs] {
  set arrival [unit_port_arrival $port]
  if {$arrival >= 0} {
    set_output_delay -clock clk_core -reference_pin $unit_reference \
      -max [expr {$clk_period - $arrival - $setup_uncertainty}] $port
    set_output_delay -clock clk_core -reference_pin $unit_reference -min $output_delay_min $port
  }
}

# Hybrid build: TAP
if {[llength [get_ports -quiet tck]] > 0} {
  create_clock -name tck -period $tck_period [get_ports tck]

  # TMS and TDI are launched by the tester on the falling edge of TCK and
  # sampled here on the rising edge. TDO and its enable leave on the falling
  # edge and are sampled by the tester on the next rising edge.
  set tap_delay_max [expr {0.30 * $tck_period}]
  set_input_delay -clock tck -clock_fall -max $tap_delay_max [get_ports {tms tdi}]
  set_input_delay -clock tck -clock_fall -min $referred_delay_min [get_ports {tms tdi}]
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
  set core_clocks [get_clocks -quiet {clk_core part_clk_*}]
  set_clock_groups -asynchronous -allow_paths -group $core_clocks -group [get_clocks tck]
  set_max_delay -ignore_clock_latency -from [get_clocks tck] -to $core_clocks $clk_period
  set_max_delay -ignore_clock_latency -from $core_clocks -to [get_clocks tck] $clk_period
  set_false_path -hold -from [get_clocks tck] -to $core_clocks
  set_false_path -hold -from $core_clocks -to [get_clocks tck]
}

# Clock uncertainty
# Set last, once every clock exists, so that tck has the same margins as the core
# clocks.
set_clock_uncertainty -setup $setup_uncertainty [all_clocks]
set_clock_uncertainty -hold 20 [all_clocks]
