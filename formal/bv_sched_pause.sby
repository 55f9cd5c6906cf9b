[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top bv_sched_pause_formal -I rtl/include rtl/bv_sched_pause.v dv/bv_sched/sva/bv_sched_pause_model.sv bv_sched_pause_formal.sv
prep -top bv_sched_pause_formal
flatten
opt -full

[files]
rtl ../rtl
dv ../dv
bv_sched_pause_formal.sv
