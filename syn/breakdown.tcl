# Cell and area breakdown of one unit of mcf_top by submodule instance
#
# Maps the unit named by SYNTH_UNIT (for example u_fft) with its hierarchy
# kept, so the figures add up to a little more than the flattened map of
# make synth, which also optimizes across submodule boundaries. SYNTH_DIR and
# SYNTH_LIBS are those of make synth, which must have run first.
yosys -import

set synth_dir $::env(SYNTH_DIR)
set liberty_files $::env(SYNTH_LIBS)
set unit $::env(SYNTH_UNIT)
set platform_dir $::env(FLOW_HOME)/platforms/asap7
set clock_period 2034
set macros {fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46}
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

# RAMs over 4,096 bits are register file macros, black boxes of zero cell
# area, as in make synth
set blackbox_args {}
foreach macro $macros {
  lappend blackbox_args --blackboxed-module $macro
}

read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions \
    --top mcf_top -I rtl -f rtl/mcf_top.f {*}$blackbox_args
setattr -unset init
hierarchy -check -top mcf_top

set top [lindex [tee -q -s result.string select -list-mod "*\$mcf_top.$unit"] 0]
hierarchy -top $top
synth -top $top -run :fine {*}$synth_args
synth -top $top -run fine: {*}$synth_args
chformal -remove
delete t:\$print
opt -purge

techmap -map $platform_dir/yoSys/cells_latch_R.v
dfflibmap {*}$liberty_args {*}$dont_use_args
opt
setundef -zero

set constraint_file [open $synth_dir/abc_breakdown_$unit.constr w]
puts $constraint_file "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constraint_file "set_load 3.898"
close $constraint_file
abc -script $::env(FLOW_HOME)/scripts/abc_speed.script {*}$liberty_args {*}$dont_use_args \
    -constr $synth_dir/abc_breakdown_$unit.constr -D $clock_period
opt_clean -purge

tee -o $synth_dir/breakdown_$unit.txt stat -top $top {*}$liberty_args
