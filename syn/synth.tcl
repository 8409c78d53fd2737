# Synthesis of mcf_top to the ASAP7 RVT cells at the slow corner
#
# Run from the repository root through the Makefile's synth target. The
# elaborate stage reads the design and runs the coarse passes once, and the map
# stage then maps one unit (or the glue of mcf_top) to cells, so the units can
# be mapped in parallel. SYNTH_DIR names the output folder and must already
# hold the unzipped Liberty files listed in SYNTH_LIBS.
yosys -import

set synth_dir $::env(SYNTH_DIR)
set liberty_files $::env(SYNTH_LIBS)
set stage $::env(SYNTH_STAGE)
set platform_dir $::env(FLOW_HOME)/platforms/asap7
set clock_period 2034
set macro_bits 4096
set units {u_ingress u_scheduler u_derotator u_fft u_retention u_window_combiner u_registers
           u_acquisition u_estimator u_track_capture u_track_loop}
set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set synth_args [list -noabc -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v]

set liberty_args {}
set dont_use_args {}
foreach lib $liberty_files {
  lappend liberty_args -liberty $lib
}
foreach cell $dont_use {
  lappend dont_use_args -dont_use $cell
}

if {$stage eq "elaborate"} {
  # Read
  read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions \
      --top mcf_top -I rtl -f rtl/mcf_top.f
  setattr -unset init
  hierarchy -check -top mcf_top

  # RAM wrappers over the macro threshold become black boxes with a generated
  # Liberty view, so register paths into and out of the macros are still timed.
  yosys proc {mcf_ram_1r1w$*}
  memory_collect {mcf_ram_1r1w$*}

  proc liberty_bus_type {file name width} {
    puts $file "  type ($name) {"
    puts $file "    base_type : array ;"
    puts $file "    data_type : bit ;"
    puts $file "    bit_width : $width ;"
    puts $file "    bit_from : [expr {$width - 1}] ;"
    puts $file "    bit_to : 0 ;"
    puts $file "    downto : true ;"
    puts $file "  }"
  }

  proc liberty_input {file pin setup} {
    puts $file "    timing () {"
    puts $file "      related_pin : \"clk\" ;"
    puts $file "      timing_type : setup_rising ;"
    puts $file "      rise_constraint (scalar) { values (\"$setup\") ; }"
    puts $file "      fall_constraint (scalar) { values (\"$setup\") ; }"
    puts $file "    }"
    puts $file "    timing () {"
    puts $file "      related_pin : \"clk\" ;"
    puts $file "      timing_type : hold_rising ;"
    puts $file "      rise_constraint (scalar) { values (\"10\") ; }"
    puts $file "      fall_constraint (scalar) { values (\"10\") ; }"
    puts $file "    }"
  }

  set macro_lib [open $synth_dir/ram_macros.lib w]
  puts $macro_lib "library (mcf_ram_macros) {"
  puts $macro_lib "  delay_model : table_lookup ;"
  puts $macro_lib "  time_unit : \"1ps\" ;"
  puts $macro_lib "  voltage_unit : \"1V\" ;"
  puts $macro_lib "  current_unit : \"1mA\" ;"
  puts $macro_lib "  capacitive_load_unit (1, ff) ;"
  puts $macro_lib "  pulling_resistance_unit : \"1kohm\" ;"
  puts $macro_lib "  nom_voltage : 0.63 ;"
  puts $macro_lib "  nom_temperature : 100 ;"
  puts $macro_lib "  nom_process : 1 ;"
  puts $macro_lib "  input_threshold_pct_rise : 50 ;"
  puts $macro_lib "  input_threshold_pct_fall : 50 ;"
  puts $macro_lib "  output_threshold_pct_rise : 50 ;"
  puts $macro_lib "  output_threshold_pct_fall : 50 ;"
  puts $macro_lib "  slew_lower_threshold_pct_rise : 10 ;"
  puts $macro_lib "  slew_upper_threshold_pct_rise : 90 ;"
  puts $macro_lib "  slew_lower_threshold_pct_fall : 10 ;"
  puts $macro_lib "  slew_upper_threshold_pct_fall : 90 ;"

  set macro_report [open $synth_dir/macros.txt w]
  set macro_names {}
  foreach memory [tee -q -s result.string select -list t:\$mem_v2] {
    set split [string first "/" $memory]
    set module [string range $memory 0 [expr {$split - 1}]]
    set cell [string range $memory [expr {$split + 1}] end]
    set depth [rtlil::get_param -uint $module $cell SIZE]
    set width [rtlil::get_param -uint $module $cell WIDTH]
    set abits [rtlil::get_param -uint $module $cell ABITS]
    set instance [string range $module [string length "mcf_ram_1r1w\$mcf_top."] end]
    if {$depth * $width <= $macro_bits} {
      puts $macro_report "flops  $instance $depth x $width"
      continue
    }

    # Name the macro by its shape, with a suffix for repeats
    set name mcf_ram_${depth}x${width}
    set suffix 1
    while {[lsearch $macro_names $name] >= 0} {
      set name mcf_ram_${depth}x${width}_$suffix
      incr suffix
    }
    lappend macro_names $name
    blackbox $module
    yosys rename $module $name
    chtype -map $module $name
    puts $macro_report "macro  $instance $depth x $width as $name"

    liberty_bus_type $macro_lib ${name}_address $abits
    liberty_bus_type $macro_lib ${name}_data $width
    puts $macro_lib "  cell ($name) {"
    puts $macro_lib "    area : 0 ;"
    puts $macro_lib "    dont_use : true ;"
    puts $macro_lib "    interface_timing : true ;"
    puts $macro_lib "    pin (clk) { direction : input ; capacitance : 5 ; clock : true ; }"
    foreach pin {write_enable read_enable} {
      puts $macro_lib "    pin ($pin) {"
      puts $macro_lib "      direction : input ;"
      puts $macro_lib "      capacitance : 1 ;"
      liberty_input $macro_lib $pin 50
      puts $macro_lib "    }"
    }
    foreach {bus type} [list write_address address read_address address write_data data] {
      puts $macro_lib "    bus ($bus) {"
      puts $macro_lib "      bus_type : ${name}_$type ;"
      puts $macro_lib "      direction : input ;"
      puts $macro_lib "      capacitance : 1 ;"
      liberty_input $macro_lib $bus 50
      puts $macro_lib "    }"
    }
    puts $macro_lib "    bus (read_data) {"
    puts $macro_lib "      bus_type : ${name}_data ;"
    puts $macro_lib "      direction : output ;"
    puts $macro_lib "      timing () {"
    puts $macro_lib "        related_pin : \"clk\" ;"
    puts $macro_lib "        timing_type : rising_edge ;"
    puts $macro_lib "        cell_rise (scalar) { values (\"218\") ; }"
    puts $macro_lib "        cell_fall (scalar) { values (\"218\") ; }"
    puts $macro_lib "        rise_transition (scalar) { values (\"30\") ; }"
    puts $macro_lib "        fall_transition (scalar) { values (\"30\") ; }"
    puts $macro_lib "      }"
    puts $macro_lib "    }"
    puts $macro_lib "  }"
  }
  puts $macro_lib "}"
  close $macro_lib
  close $macro_report

  # Keep one module per unit and flatten everything below it
  foreach unit $units {
    set module [lindex [tee -q -s result.string select -list-mod "*\$mcf_top.$unit"] 0]
    setattr -mod -set keep_hierarchy 1 $module
  }

  synth -top mcf_top -flatten -run :fine {*}$synth_args

  foreach unit $units {
    set module [lindex [tee -q -s result.string select -list-mod "*\$mcf_top.$unit"] 0]
    set name [string range $module 0 [expr {[string first "\$" $module] - 1}]]
    yosys rename $module $name
    chtype -map $module $name
  }

  write_rtlil $synth_dir/coarse.il
  exit
}

# Map one unit, or with SYNTH_UNIT=mcf_top only the glue of the top level
set unit $::env(SYNTH_UNIT)
read_rtlil $synth_dir/coarse.il
foreach lib $liberty_files {
  read_liberty -overwrite -setattr liberty_cell -lib $lib
}
if {$unit eq "mcf_top"} {
  foreach module {mcf_ingress mcf_scheduler mcf_derotator mcf_fft mcf_retention mcf_window_combiner
                  mcf_registers mcf_acquisition mcf_fine_estimator mcf_track_capture mcf_track_loop} {
    blackbox $module
  }
}
hierarchy -top $unit
synth -top $unit -run fine: {*}$synth_args

chformal -remove
delete t:\$print
renames -wire
opt -purge

# Cell mapping
techmap -map $platform_dir/yoSys/cells_latch_R.v
dfflibmap {*}$liberty_args {*}$dont_use_args
opt
setundef -zero

set constraint_file [open $synth_dir/abc_$unit.constr w]
puts $constraint_file "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constraint_file "set_load 3.898"
close $constraint_file
abc -script $::env(FLOW_HOME)/scripts/abc_speed.script {*}$liberty_args {*}$dont_use_args \
    -constr $synth_dir/abc_$unit.constr -D $clock_period

splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
insbuf -buf BUFx2_ASAP7_75t_R A Y

# Reports and netlist
tee -o $synth_dir/check_$unit.txt check
tee -o $synth_dir/stat_$unit.txt stat -top $unit {*}$liberty_args
check -assert -mapped
write_verilog -noattr -noexpr -nohex -nodec $synth_dir/netlist_$unit.v
