# Routed timing at both corners

set results $::env(PNR_RESULTS)
set out $::env(PNR_OUT)

# Load the libraries of both corners
define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
set_propagated_clock [all_clocks]

# Use extracted parasitics where the flow wrote them
if {[file exists $results/6_final.spef]} {
  read_spef $results/6_final.spef
  puts "parasitics: extracted"
} else {
  estimate_parasitics -global_routing
  puts "parasitics: global route estimate"
}

# Report the worst setup and hold path of each corner
foreach corner {WC BC} {
  report_checks -scenes $corner -path_delay max -digits 1 > $out/final_setup_$corner.txt
  report_checks -scenes $corner -path_delay min -digits 1 > $out/final_hold_$corner.txt
}

# Count the cells and the signal nets left without wires
set cells 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  set type [[$inst getMaster] getType]
  if {$type == "BLOCK"} {
    incr macros
  } elseif {[string match CORE* $type] && $type != "CORE_SPACER" && $type != "CORE_WELLTAP"} {
    incr cells
  }
}
set nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] == "POWER" || [$net getSigType] == "GROUND"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] == "NULL"} {
    incr unrouted
  }
}
set report [open $out/final_nets.txt w]
puts $report "cells $cells"
puts $report "macros $macros"
puts $report "nets $nets"
puts $report "unrouted $unrouted"
close $report
