# Reset paths and hold through block outputs of a finished layout run, per corner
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

# Hold through block outputs
#
# write_timing_model keeps only the latest arrival at each block output, taken
# over both corners, so a run that reads the block times hold from that output
# too late by the spread down to the corner's earliest arrival. Every run
# writes its hold slack through each output of the blocks it reads, and the
# spread at each of its own outputs with the ideal input arrivals that the
# model's maker uses. syn/pnr_report.py takes the one from the other.
set blocks [open $::env(REPORTS_DIR)/6_blocks.rpt w]
if {[info exists ::env(SYNTH_BLACKBOXES)]} {
  foreach module $::env(SYNTH_BLACKBOXES) {
    set cells [get_cells -quiet -filter "ref_name == $module" *]
    foreach pin [get_pins -quiet -of_objects $cells -filter "direction == output"] {
      foreach corner $::env(CORNERS) {
        set path [lindex [find_timing_paths -through $pin -path_delay min \
            -scenes [sta::find_scene $corner]] 0]
        set hold [expr {$path eq "" ? "none" : [format %.3f [get_property $path slack]]}]
        puts $blocks "block $module pin [get_property $pin lib_pin_name] corner $corner hold $hold"
      }
    }
  }
}

proc output_arrival {port delay corner from} {
  set path [lindex [find_timing_paths {*}$from -to $port -path_delay $delay \
      -scenes [sta::find_scene $corner]] 0]
  return [expr {$path eq "" ? "" : [[$path path] arrival]}]
}

# Register launches first, then the paths from the inputs
set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
unset_input_delay -clock clk $inputs
foreach pass [list {} [list -from $inputs]] {
  if {$pass ne {}} {
    set_input_delay 0 -clock clk $inputs
  }
  foreach port [all_outputs] {
    set late ""
    foreach corner $::env(CORNERS) {
      set arrival [output_arrival $port max $corner $pass]
      if {$arrival ne "" && ($late eq "" || $arrival > $late)} {
        set late $arrival
      }
    }
    foreach corner $::env(CORNERS) {
      set early [output_arrival $port min $corner $pass]
      if {$late ne "" && $early ne ""} {
        set key [list [get_full_name $port] $corner]
        if {![info exists spread($key)] || $late - $early > $spread($key)} {
          set spread($key) [expr {$late - $early}]
        }
      }
    }
  }
}
foreach key [lsort [array names spread]] {
  puts $blocks [format "output %s corner %s spread %s" {*}$key [sta::format_time $spread($key) 3]]
}
close $blocks
