[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top bv_sched_pause_formal -I rtl/include rtl/bv_sched_pause.v bv_sched_pause_formal.sv
prep -top bv_sched_pause_formal
flatten
opt -full

[files]
rtl ../rtl
bv_sched_pause_formal.sv
