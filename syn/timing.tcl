# Slow-corner timing of the synthesized mcf_top, before placement
set synth_dir $::env(SYNTH_DIR)
set units {u_ingress u_scheduler u_derotator u_fft u_retention u_window_combiner u_registers
           u_acquisition u_estimator u_track_capture u_track_loop}

# The ASAP7 Liberty files put timing groups on some output pins
suppress_msg 1212

foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}
foreach macro {fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46} {
  read_liberty $::env(FLOW_HOME)/platforms/asap7/lib/NLDM/$macro.lib
}
foreach netlist [glob $synth_dir/netlist_*.v] {
  read_verilog $netlist
}
link_design mcf_top
read_sdc syn/constraints.sdc

# Worst setup slack by the unit that holds the endpoint. A found path is read
# at once, because the next search frees it.
proc worst_path {label pins} {
  set worst ""
  if {[llength $pins] > 0} {
    set paths [find_timing_paths -path_delay max -to $pins]
    if {[llength $paths] > 0} {
      set path [lindex $paths 0]
      set worst [list [get_property $path slack] \
          [get_full_name [get_property $path startpoint]] \
          [get_full_name [get_property $path endpoint]]]
    }
  }
  return $worst
}

proc print_worst {label worst} {
  if {$worst eq ""} {
    puts [format "unit %-18s slack none" $label]
  } else {
    puts [format "unit %-18s slack %8.1f  %s -> %s" $label {*}$worst]
  }
}

foreach unit $units {
  print_worst $unit [worst_path $unit [get_pins -quiet -filter "direction == input" $unit/*/*]]
}

# The top's own level, with the input memory and its macros, and the outputs
set glue_pins {}
foreach pin [get_pins -quiet -filter "direction == input" */*] {
  if {[lsearch -exact $units [lindex [split [get_full_name $pin] /] 0]] < 0} {
    lappend glue_pins $pin
  }
}
print_worst top [worst_path top [concat $glue_pins [all_outputs]]]

# Setup of the reset paths, with the reset net as an ideal wire (see
# constraints.sdc). Hold is left out here, because every input, rst_n
# included, has one delay for both checks.
set reset_port [get_ports rst_n]
set reset_path [lindex [find_timing_paths -from $reset_port -path_delay max] 0]
set reset_slack [get_property $reset_path slack]
set reset_end [get_full_name [get_property $reset_path endpoint]]

# One path per endpoint, with a limit doubled until it is not reached
set limit 65536
while {[set reset_endpoints [llength [find_timing_paths -from $reset_port -path_delay max \
    -group_path_count $limit -endpoint_path_count 1]]] == $limit} {
  set limit [expr {2 * $limit}]
}
puts [format "reset setup %8.1f endpoints %d worst %s" $reset_slack $reset_endpoints $reset_end]

# Ten worst endpoints, then the worst path in full
puts "worst paths"
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -format end
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -fields {fanout} \
    > $synth_dir/worst_paths.txt
report_tns
report_wns
