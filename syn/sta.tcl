set results $::env(SYNTH_RESULTS)
set platform $::env(PLATFORM_DIR)

read_db $results/1_synth.odb
set block [ord::get_db_block]

# LIBRARIES
# Standard cells at the slow corner, then the Liberty view of every macro master in use.
foreach family {AO INVBUF OA SEQ SIMPLE} {
  foreach lib [glob $platform/lib/NLDM/asap7sc7p5t_${family}_RVT_SS_nldm_*.lib*] {
    read_liberty $lib
  }
}
set cells 0
set macros 0
set masters {}
foreach inst [$block getInsts] {
  incr cells
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
    dict set masters [$master getName] 1
  }
}
foreach master [dict keys $masters] {
  read_liberty $platform/lib/NLDM/$master.lib
}
read_sdc $results/1_synth.sdc

proc print_slack {label} {
  puts "${label}wns [format %.1f [sta::time_sta_ui [sta::worst_slack_cmd max]]]"
  puts "${label}tns [format %.1f [sta::time_sta_ui [sta::total_negative_slack_cmd max]]]"
}

# One path per endpoint, so the report can group them by unit
proc print_endpoints {slack_max} {
  set ends [find_timing_paths -path_delay max -group_path_count 1000000 -endpoint_path_count 1 \
      -slack_max $slack_max]
  foreach path_end $ends {
    set start [get_full_name [get_property $path_end startpoint]]
    set end [get_full_name [get_property $path_end endpoint]]
    puts "path [format %.1f [get_property $path_end slack]] $start $end"
  }
}

# NETLIST AS SYNTHESIZED
set margin 200
puts "SECTION summary"
puts "design [$block getName]"
puts "clocks [llength [all_clocks]]"
puts "margin $margin"
puts "instances $cells"
puts "macros $macros"
print_slack ""
puts "hold_wns [format %.1f [sta::time_sta_ui [sta::worst_slack_cmd min]]]"
puts "SECTION failing"
print_endpoints 0

# AFTER ELECTRICAL REPAIR
# Yosys leaves nets to macro pins and other wide fanouts unbuffered. The flow's own
# repair_design, which placement would run first, buffers and sizes them. The libraries
# have no wire load model, so wires count as zero.
puts "SECTION repair_log"
repair_design
puts "SECTION repaired"
print_slack "repaired_"
puts "SECTION endpoints"
print_endpoints $margin
puts "SECTION end"

# WORST PATH DETAIL
report_checks -path_delay max -group_path_count 5 -fields {fanout cap slew} -digits 1
