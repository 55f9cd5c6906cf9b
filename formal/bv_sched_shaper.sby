[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --top bv_sched_shaper_formal -I rtl/include rtl/bv_sched_shaper.v bv_sched_shaper_formal.sv
prep -top bv_sched_shaper_formal
flatten
opt -full

[files]
rtl ../rtl
bv_sched_shaper_formal.sv
