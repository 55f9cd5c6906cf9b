[tasks]
cells15
cells12

[options]
mode prove

[engines]
abc pdr

[script]
cells15: read_slang --top bv_sched_backlog_formal -I rtl/include rtl/bv_sched_backlog.v dv/bv_sched/sva/bv_sched_backlog_model.sv bv_sched_backlog_formal.sv -G NUM_CELLS=15
cells12: read_slang --top bv_sched_backlog_formal -I rtl/include rtl/bv_sched_backlog.v dv/bv_sched/sva/bv_sched_backlog_model.sv bv_sched_backlog_formal.sv -G NUM_CELLS=12
prep -top bv_sched_backlog_formal
flatten
opt -full

[files]
rtl ../rtl
dv ../dv
bv_sched_backlog_formal.sv
