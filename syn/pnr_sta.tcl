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
