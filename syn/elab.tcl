# Elaboration check: one build read whole, no latch, loop or bad driver.
yosys -import
set top $::env(ELAB_TOP)
set flist $::env(ELAB_FLIST)

read_slang -f $flist --top $top
hierarchy -check -top $top
proc
flatten
opt_clean

# Latches and loops fail the run
set latches [llength [get_selection t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr]]
if {$latches != 0} {
  log -stderr "ERROR: $latches latches in $top"
  select -list t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  exit 1
}
check -assert -noinit
log "elab clean: $top"
