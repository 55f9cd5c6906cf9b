[tasks]
picks
clear

[options]
mode prove
picks: depth 1
clear: depth 2

[engines]
smtbmc bitwuzla

[script]
read_verilog bv_clk_gate_open.v
picks: read_slang --blackboxed-module bv_clk_gate --top bv_sched_top_formal -I rtl/include -f rtl/sched.f bv_sched_top_formal.sv -G CHECK=0
clear: read_slang --blackboxed-module bv_clk_gate --top bv_sched_top_formal -I rtl/include -f rtl/sched.f bv_sched_top_formal.sv -G CHECK=1
prep -top bv_sched_top_formal
flatten
opt -full
memory_map
opt -full

[files]
bv_clk_gate_open.v
rtl ../rtl
bv_sched_top_formal.sv
