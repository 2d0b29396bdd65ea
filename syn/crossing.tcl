# Paths into and out of one instance of a flattened unit netlist

set top $::env(SYN_TOP)
set out $::env(SYN_OUT)
set prefix $::env(SYN_INSTANCE).

foreach lib [glob $::env(SYN_LIB_DIR)/ss/*.lib] {
  read_liberty $lib
}
set boxes {}
foreach model $::env(SYN_MODELS) {
  read_liberty $model
  lappend boxes [file tail [file dirname $model]]
}
read_verilog $out/netlist.v
link_design $top
read_sdc $::env(SYN_ROOT)/syn/constraints.sdc

# Split the register pins and the black-box pins by the instance
proc inside {object} {
  global prefix
  return [string match "$prefix*" [get_full_name $object]]
}
set in_starts {}
set out_starts [all_inputs]
foreach pin [all_registers -clock_pins] {
  if {[inside $pin]} { lappend in_starts $pin } else { lappend out_starts $pin }
}
set in_ends {}
set out_ends [all_outputs]
foreach pin [all_registers -data_pins] {
  if {[inside $pin]} { lappend in_ends $pin } else { lappend out_ends $pin }
}
foreach cell [get_cells *] {
  if {[lsearch -exact $boxes [get_property $cell ref_name]] >= 0} {
    foreach pin [get_pins -of_objects $cell -filter "direction == output"] { lappend out_starts $pin }
    foreach pin [get_pins -of_objects $cell -filter "direction == input"] { lappend out_ends $pin }
  }
}
if {[llength $in_starts] == 0 || [llength $in_ends] == 0} {
  error "no register below $prefix"
}

# Report the worst path each way
report_checks -from $out_starts -to $in_ends -digits 1 > $out/crossing_in.txt
report_checks -from $in_starts -to $out_ends -digits 1 > $out/crossing_out.txt
