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
set units {u_ingress u_scheduler u_derotator u_fft u_retention u_window_combiner u_registers
           u_acquisition u_estimator u_track_capture u_track_loop}
set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set synth_args [list -noabc -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v]

set macros {fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46}

set liberty_args {}
set dont_use_args {}
set blackbox_args {}
foreach macro $macros {
  lappend blackbox_args --blackboxed-module $macro
}
foreach lib $liberty_files {
  lappend liberty_args -liberty $lib
}
foreach cell $dont_use {
  lappend dont_use_args -dont_use $cell
}

if {$stage eq "elaborate"} {
  # Read
  read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions \
      --top mcf_top -I rtl -f rtl/mcf_top.f {*}$blackbox_args
  setattr -unset init
  hierarchy -check -top mcf_top

  # RAM wrappers over 4,096 bits are tiled from the platform's register file
  # macros, read as black boxes and timed with the platform's Liberty views.
  # Smaller wrappers keep their array, which becomes flops. macros.txt lists
  # both.
  yosys proc {mcf_ram_1r1w$*}
  memory_collect {mcf_ram_1r1w$*}
  set macro_report [open $synth_dir/macros.txt w]
  foreach memory [tee -q -s result.string select -list t:\$mem_v2] {
    set split [string first "/" $memory]
    set module [string range $memory 0 [expr {$split - 1}]]
    set cell [string range $memory [expr {$split + 1}] end]
    set depth [rtlil::get_param -uint $module $cell SIZE]
    set width [rtlil::get_param -uint $module $cell WIDTH]
    set instance [string range $module [string length "mcf_ram_1r1w\$mcf_top."] end]
    puts $macro_report "flops  $instance $depth x $width"
  }
  foreach macro [tee -q -s result.string select -list t:fakeregfile_*] {
    set split [string first "/" $macro]
    set module [string range $macro 0 [expr {$split - 1}]]
    set instance [string range $module [string length "mcf_ram_1r1w\$mcf_top."] end]
    puts $macro_report "macro  $instance/[string range $macro [expr {$split + 1}] end]"
  }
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
