# Reset crossings of the pattern fetch unit
#
# Run as: yosys -c syn/reset_crossing.tcl with CROSSING_FILELIST and CROSSING_DIR set
# in the environment. A finding, or a set of flops or nets that comes out empty, ends
# yosys with an error.

set filelist $::env(CROSSING_FILELIST)
set work_dir $::env(CROSSING_DIR)

# Bit-level netlist
# read_slang flattens the unit and names each flop's output after its variable, so the
# drain stage's flops are those whose output wire starts with u_drain.
yosys read_slang --top wkl_fetch -f $filelist
yosys hierarchy -check -top wkl_fetch
yosys proc
yosys memory
yosys techmap
yosys opt_clean
yosys splitnets -format _

# Objects of a selection, written to a file and read back
proc members {name args} {
  global work_dir
  set path [file join $work_dir "$name.txt"]
  yosys select -write $path {*}$args
  set handle [open $path r]
  set objects [split [string trim [read $handle]] "\n"]
  close $handle
  return [lsearch -all -inline -not -exact $objects ""]
}

set failures 0
proc finding {text objects} {
  global failures
  puts "FINDING: $text"
  foreach object [lrange [lsort $objects] 0 11] {
    puts "  $object"
  }
  if {[llength $objects] > 12} {
    puts "  and [expr {[llength $objects] - 12}] more"
  }
  incr failures
}

proc require {name text args} {
  set objects [members $name {*}$args]
  if {[llength $objects] == 0} {
    finding "$text not found" {}
  }
  return $objects
}

# Flops
# Plain and asynchronously loaded flops are the only storage left at this point. Any
# other kind would need rules of its own, so it fails the check.
yosys select -set flops {t:$_DFF_P_} {t:$_ALDFF_PN_} {t:$_ALDFF_PP_} {t:$_DFF_PN0_} {t:$_DFF_PN1_}
set others [members other_storage {t:$_*DFF*} {t:$_*LATCH*} {t:$_SR_*} {t:$mem*} %u %u %u @flops %d]
if {[llength $others] > 0} {
  finding "storage of a kind the check has no rule for" $others
}
require flops "flops" @flops

# Reset domains
# A net in the combinational output cone of a reset pin is a reset net, and a flop whose
# asynchronous reset or load input is on one is in that reset's domain.
yosys select -set axi_nets w:rst_axi_n w:axi_rst_n %u %a %coe* w:* %i
yosys select -set axi_flops @axi_nets {%x:+[L,R]} @flops %i
yosys select -set core_nets w:rst_n %a %coe* w:* %i
yosys select -set core_flops @core_nets {%x:+[L,R]} @flops %i
require axi_flops "flops on the bus reset" @axi_flops
require core_flops "flops on the core reset" @core_flops

# The drain stage and the first stages of the two synchronizers
yosys select -set drain_flops {w:u_drain.*} {%ci1:+[Q]} @flops %i
yosys select -set first_stages w:u_bus_reset_sync.stage_q_0 w:u_drain_sync.stage_q_0 %u {%ci1:+[Q]} @flops %i
require drain_flops "drain stage flops" @drain_flops
if {[llength [members first_stages @first_stages]] != 2} {
  finding "first stages of u_bus_reset_sync and u_drain_sync" {}
}

# Core side
# Every flop outside the drain stage and the bus reset's domain, and every output port
# but the AXI4 ones, is on the core side.
yosys select -set core_side @flops @drain_flops %d @axi_flops %d @first_stages %d
yosys select -set core_ports o:* {o:lbist_axi_*} %d
require core_ports "core side output ports" @core_ports
yosys select -set core_cone @core_side {%ci1:+[D,AD]} @core_ports %u w:* %i %cie* w:* %i
yosys select -set axi_sources @axi_nets @axi_flops {%co1:+[Q]} w:* %i %u
require cone_reach "core side inputs that the drain stage drives" @core_cone w:u_drain.beat_valid_q %i

set crossings [members core_crossings @core_cone @axi_sources %i]
if {[llength $crossings] > 0} {
  finding "core side logic reads the bus reset or a flop on it" $crossings
  finding "core side flops and outputs that read them" [members core_victims @core_cone @axi_sources %i \
      %coe* {%co1:+[D,AD]} @core_side %i {%co1:+[Q]} w:* %i @core_ports %u]
}

# Drain stage
# No drain stage flop may read a flop that the core reset clears asynchronously, the
# core reset itself, or a port driven from the core side.
yosys select -set drain_cone @drain_flops {%ci1:+[D,AD]} w:* %i %cie* w:* %i
yosys select -set core_inputs i:* i:clk i:rst_axi_n {i:axi_lbist_*} %u %u %d
yosys select -set core_sources @core_nets @core_flops {%co1:+[Q]} w:* %i %u @core_inputs %u
require drain_reach "drain stage inputs that the core side drives" @drain_cone w:u_issue.request_q %i

set crossings [members drain_crossings @drain_cone @core_sources %i]
if {[llength $crossings] > 0} {
  finding "drain stage logic reads the core reset, a flop on it or a core side port" $crossings
  finding "drain stage flops that read them" [members drain_victims @drain_cone @core_sources %i \
      %coe* {%co1:+[D,AD]} @drain_flops %i {%co1:+[Q]} w:* %i]
}

if {$failures > 0} {
  error "$failures reset crossing findings in wkl_fetch"
}
yosys log "RESET CROSSING PASS wkl_fetch"
