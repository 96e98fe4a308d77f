# Run as: yosys -c syn/elab.tcl, with ELAB_TOP, ELAB_FILELIST, ELAB_PARAMS (NAME=VALUE list)
# and ELAB_OUT set in the environment.
set top $::env(ELAB_TOP)
set out $::env(ELAB_OUT)
set parameters {}
foreach assignment $::env(ELAB_PARAMS) {
  lappend parameters -G $assignment
}

yosys read_slang -D SYNTHESIS --top $top -f $::env(ELAB_FILELIST) {*}$parameters
yosys hierarchy -check -top $top
yosys proc

# House style has synchronous resets only, so asynchronous flops are rejected with the latches.
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys select -assert-none t:\$adff t:\$adffe t:\$aldff t:\$aldffe t:\$dffsr t:\$dffsre

yosys flatten
yosys opt_clean

# loops, conflicting drivers, undriven wires in use and registers with initial values
yosys check -assert -noinit

# The slang frontend ties a variable that nothing drives to x, which check cannot see, so
# every wire connected to a constant with x bits is reported as undriven.
yosys write_rtlil $out/$top.il
set undriven {}
set netlist [open $out/$top.il]
while {[gets $netlist line] >= 0} {
  if {[regexp {^  connect (.*)$} $line -> connection] && [regexp {'[01xz-]*x} $connection]} {
    lappend undriven $connection
  }
}
close $netlist
foreach connection $undriven {
  puts "undriven: $connection"
}
if {[llength $undriven] > 0} {
  error "[llength $undriven] connections in $top have undriven bits"
}

yosys tee -q -o $out/stat.txt stat
