# Elaboration check: read the design as synthesis sees it and stop on any latch,
# combinational loop, undriven, multiply driven or initialised net.
# Environment: ELAB_FILELIST (file list, read with -F), ELAB_TOP (top module),
# ELAB_EXTRA (optional extra sources, such as a test wrapper top), ELAB_RTLIL (netlist dump).
set filelist $::env(ELAB_FILELIST)
set top $::env(ELAB_TOP)
set rtlil $::env(ELAB_RTLIL)
set extra {}
if {[info exists ::env(ELAB_EXTRA)]} {
  set extra $::env(ELAB_EXTRA)
}

yosys read_slang -F $filelist {*}$extra --top $top
yosys hierarchy -check -top $top
yosys proc
yosys flatten
yosys opt_clean

# No latch or set/reset storage cell is intended anywhere in the design.
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
# Combinational loops, conflicting drivers, used wires without a driver, initial values.
yosys check -assert -nolatches -noinit

# The frontend ties every undriven bit (a variable never or only partly assigned, an
# output left open, an unconnected input port) to 'x, which check does not report:
# find those ties in the netlist.
yosys write_rtlil $rtlil
set handle [open $rtlil r]
set undriven {}
foreach line [split [read $handle] "\n"] {
  if {[regexp {^  connect (.*)$} $line -> connection]
      && [regexp {[0-9]+'[01xzm-]*x} $connection]} {
    lappend undriven $connection
  }
}
close $handle
if {[llength $undriven] > 0} {
  foreach connection $undriven {
    puts "ERROR: undriven bits: $connection"
  }
  error "[llength $undriven] connections tie undriven bits to x in $top"
}
puts "elab: $top has no latch, loop, undriven or multiply driven net"
