# Elaboration check of the whole design: latches, loops, undriven and multiply driven nets
read_slang -I rtl -f rtl/mcf_top.f --top mcf_top
hierarchy -check -top mcf_top
proc
check -assert
flatten
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
tee -o build/elab/stat.txt stat
