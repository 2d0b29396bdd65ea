# Unit timing at the slow corner

set top $::env(SYN_TOP)
set out $::env(SYN_OUT)
set lib_dir $::env(SYN_LIB_DIR)

foreach lib [glob $lib_dir/ss/*.lib] {
  read_liberty $lib
}

# Read the timing models of the black boxes
if {[info exists ::env(SYN_MODELS)]} {
  foreach model $::env(SYN_MODELS) {
    read_liberty $model
  }
}
read_verilog $out/netlist.v
link_design $top
read_sdc $::env(SYN_ROOT)/syn/constraints.sdc

# Drive the ports that a register of the parent unit feeds from that register
if {[info exists ::env(SYN_REGISTERED)]} {
  foreach name $::env(SYN_REGISTERED) {
    set ports [get_ports $name]
    if {[llength $ports] == 0} {
      error "no port $name on $top"
    }
    set_input_delay 0 -clock clk $ports
    set_driving_cell -lib_cell DFFHQx4_ASAP7_75t_R -pin Q -from_pin CLK $ports
  }
}

# Report setup and hold, then check that every endpoint is constrained
report_checks -path_delay max -format full_clock_expanded -fields {fanout cap slew} -digits 1 > $out/setup.txt
report_checks -path_delay min -digits 1 > $out/hold.txt
report_check_types -violators > $out/violators.txt
check_setup -verbose > $out/check_setup.txt

# List the endpoints that only a constant output of a black box drives,
# which have no path to time
set idle [open $out/idle_endpoints.txt w]
# Match the model names in Tcl, because a name can hold a quote that the
# filter of get_cells does not parse
if {[info exists ::env(SYN_MODELS)] && [llength $::env(SYN_MODELS)] > 0} {
  set names {}
  foreach model $::env(SYN_MODELS) {
    dict set names [file tail [file dirname $model]] 1
  }
  foreach cell [get_cells *] {
    if {![dict exists $names [get_property $cell ref_name]]} {
      continue
    }
    foreach pin [get_pins -quiet -of_objects $cell -filter "direction == output"] {
      if {[llength [get_timing_edges -to $pin]] == 0} {
        foreach load [get_fanout -from $pin -flat -endpoints_only] {
          puts $idle [get_full_name $load]
        }
      }
    }
  }
}
close $idle
report_worst_slack -max -digits 1 > $out/slack.txt
report_worst_slack -min -digits 1 >> $out/slack.txt
report_tns -digits 1 >> $out/slack.txt

# Time the named registers alone
if {[info exists ::env(SYN_ENDPOINTS)]} {
  set index 0
  foreach pattern $::env(SYN_ENDPOINTS) {
    set cells [get_cells $pattern]
    if {[llength $cells] == 0} {
      error "no register $pattern in $top"
    }
    report_checks -path_delay max -to $cells -format full_clock_expanded \
      -fields {fanout cap slew} -digits 1 > $out/endpoint$index.txt
    incr index
  }
}

# Write the timing model for the parent
if {[info exists ::env(SYN_MODEL)] && $::env(SYN_MODEL)} {
  write_timing_model -library_name $::env(SYN_CELL) -cell_name $::env(SYN_CELL) $out/model.lib
}

# Time the paths between registers and black boxes alone, for a unit whose
# ports are timed through its model in the parent. The ports are cut only
# after the model is written.
set_false_path -from [delete_from_list [all_inputs] [get_ports clk]]
set_false_path -to [all_outputs]
report_checks -path_delay max -format full_clock_expanded -fields {fanout cap slew} -digits 1 \
  > $out/internal.txt
