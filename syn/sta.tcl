# Unit timing at the slow corner

set top $::env(SYN_TOP)
set out $::env(SYN_OUT)
set lib_dir $::env(SYN_LIB_DIR)

foreach lib [glob $lib_dir/ss/*.lib] {
  read_liberty $lib
}
read_verilog $out/netlist.v
link_design $top
read_sdc $::env(SYN_ROOT)/syn/constraints.sdc

# Report setup and hold, then check that every endpoint is constrained
report_checks -path_delay max -format full_clock_expanded -fields {fanout cap slew} -digits 1 > $out/setup.txt
report_checks -path_delay min -digits 1 > $out/hold.txt
report_check_types -violators > $out/violators.txt
check_setup -verbose > $out/check_setup.txt
report_worst_slack -max -digits 1 > $out/slack.txt
report_worst_slack -min -digits 1 >> $out/slack.txt
report_tns -digits 1 >> $out/slack.txt
