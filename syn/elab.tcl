# Elaboration check: one build read whole, no latch, loop or bad driver.
set top $::env(ELAB_TOP)
set lists {}
foreach list $::env(ELAB_FLISTS) {
  lappend lists -f $list
}

yosys read_slang {*}$lists --top $top
yosys hierarchy -check -top $top
yosys proc
yosys flatten
yosys opt_clean

# Latches fail the run, and check -assert fails on loops and driver conflicts
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys check -assert -noinit

# The frontend ties a never-assigned variable to x, so x drivers mark undriven nets
set rtlil [file join $::env(TMPDIR) "elab_$top.il"]
yosys write_rtlil $rtlil
set handle [open $rtlil]
set undriven {}
while {[gets $handle line] >= 0} {
  if {[regexp {^  connect (\S+) [0-9]+'[01]*x[01x]*$} $line -> wire]} {
    lappend undriven $wire
  }
}
close $handle
file delete $rtlil
if {[llength $undriven] != 0} {
  yosys log -stderr "ERROR: undriven nets in $top: [join $undriven { }]"
  exit 1
}
yosys log "elab clean: $top"
