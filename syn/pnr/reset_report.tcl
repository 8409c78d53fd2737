# Reset paths of a finished layout run, per corner
#
# make pnr runs this on a run's final database. The flow buffers rst_n
# like any other high-fanout net, so these paths include its buffer tree.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set report [open $::env(REPORTS_DIR)/6_reset.rpt w]
set reset_port [get_ports -quiet rst_n]
if {[llength $reset_port] == 0} {
  puts $report "reset none"
} else {
  # One path per endpoint, with a limit doubled until it is not reached
  set limit 65536
  while {[set endpoints [llength [find_timing_paths -from $reset_port -path_delay max \
      -group_path_count $limit -endpoint_path_count 1]]] == $limit} {
    set limit [expr {2 * $limit}]
  }

  # A found path is read at once, because the next search frees it
  foreach corner $::env(CORNERS) {
    set scene [sta::find_scene $corner]
    set setup [get_property [lindex [find_timing_paths -from $reset_port -path_delay max \
        -scenes $scene] 0] slack]
    set hold [get_property [lindex [find_timing_paths -from $reset_port -path_delay min \
        -scenes $scene] 0] slack]
    puts $report [format "corner %s reset setup %.1f hold %.1f endpoints %d" $corner $setup \
        $hold $endpoints]
  }
  report_checks -from $reset_port -path_delay max -fields {fanout} -format full_clock
}
close $report
