# Elaboration checks for one build
#
# Run as: yosys -c syn/elab.tcl with ELAB_TOP, ELAB_FILELIST and ELAB_DIR set
# in the environment. Any finding ends yosys with an error.

set top $::env(ELAB_TOP)
set filelist $::env(ELAB_FILELIST)
set work_dir $::env(ELAB_DIR)

yosys read_slang --top $top -f $filelist
yosys hierarchy -check -top $top
yosys proc

# Latches
# The clock gate is the only place that may hold one.
puts "Checking for latches outside wkl_clock_gate"
yosys select -assert-none {t:$dlatch} {t:$adlatch} %u {t:$dlatchsr} %u {t:$sr} %u {a:src=*wkl_clock_gate.sv:*} %d

# Loops, undriven and multiply driven nets
yosys flatten
yosys check -assert

# Undriven variables
# read_slang ties a variable that nothing assigns to constant x, which check
# does not report, so we look for x constants on connections instead. The
# clock input of an asynchronous memory read and the hold input of the clock
# gate latch are x by construction and are skipped.
set netlist_file [file join $work_dir "$top.il"]
yosys write_rtlil $netlist_file
set netlist [open $netlist_file r]
set findings 0
set source ""
set cell ""
set cell_type ""
set cell_source ""
set pending ""
while {[gets $netlist line] >= 0} {
  if {[regexp {^\s*attribute \\src "(.*)"} $line -> src_value]} {
    set source $src_value
    continue
  }
  if {[regexp {^\s*cell (\S+) (\S+)} $line -> cell_type cell]} {
    set cell_source $source
  }
  if {$pending eq "" && [regexp {^  end$} $line]} {
    set cell_type ""
    set cell ""
    set cell_source ""
  }
  set source ""
  if {$pending ne "" && [regexp {^\s*connect \\Y (\S+)} $line -> driven]} {
    append pending " driving $driven"
  }
  if {$pending ne "" && [regexp {^\s*end} $line]} {
    puts "ERROR: constant x $pending"
    set pending ""
  }
  if {![regexp {^\s*connect (\S+) .*[0-9]+'[01]*x} $line -> port]} {
    continue
  }
  if {[string match {$memrd*} $cell_type] && $port eq "\\CLK"} {
    continue
  }
  # A case statement without an assignment on every path gives a mux with an x
  # data input that a later mux overrides. An undriven variable still shows up,
  # as a module-level connection of the variable to x.
  if {$cell_type in {$mux $pmux $bmux} && $port in {"\\A" "\\B"}} {
    continue
  }
  if {[string match {*wkl_clock_gate.sv*} $cell_source]} {
    continue
  }
  set pending "on $cell_type $cell $port ($cell_source)"
  incr findings
}
close $netlist
if {$findings > 0} {
  error "$findings undriven variables in $top"
}

yosys log "ELAB PASS $top"
