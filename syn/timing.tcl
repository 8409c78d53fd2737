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

# Ten worst endpoints, then the worst path in full
puts "worst paths"
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -format end
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -fields {fanout} \
    > $synth_dir/worst_paths.txt
report_tns
report_wns

# Worst path apart from the input memory's broadcast nets. The feeder's low
# read address bits and the wrapper's pending write address and data each
# drive all of the memory's macros, unbuffered until placement, so we time the
# rest once more with every path through their drivers left out.
set broadcast {}
set first_macro {u_input_memory.g_macros.g_row[0].g_column[0].g_128x64.u_macro}
foreach pin [get_pins -quiet "$first_macro/raddr_in* $first_macro/waddr_in* $first_macro/wdata_in*"] {
  foreach driver [get_pins -of_objects [get_nets -of_objects $pin] -filter "direction == output"] {
    lappend broadcast $driver
  }
}
foreach driver [get_pins -quiet -of_objects [get_nets -quiet u_scheduler/memory_read_address*] \
                    -filter "direction == output"] {
  lappend broadcast $driver
}
if {[llength $broadcast] == 0} {
  error "the input memory's broadcast nets were not found"
}
set_false_path -through $broadcast
set path [lindex [find_timing_paths -path_delay max] 0]
puts [format "apart from the input memory broadcast (%d drivers) slack %8.1f  %s -> %s" \
    [llength $broadcast] [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
