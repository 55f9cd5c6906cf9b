[tasks]
pick
list
deficit
cover

[options]
~cover: mode prove
~cover: depth 1
cover: mode cover
cover: depth 36

[engines]
smtbmc yices

[script]
read_verilog bv_clk_gate_open.v
pick: read_slang --blackboxed-module bv_clk_gate --top bv_sched_arb_formal -I rtl/include -f rtl/sched_arb.f bv_sched_arb_formal.sv -G CHECK=0
list: read_slang --blackboxed-module bv_clk_gate --top bv_sched_arb_formal -I rtl/include -f rtl/sched_arb.f bv_sched_arb_formal.sv -G CHECK=1
deficit: read_slang --blackboxed-module bv_clk_gate --top bv_sched_arb_formal -I rtl/include -f rtl/sched_arb.f bv_sched_arb_formal.sv -G CHECK=2
cover: read_slang --blackboxed-module bv_clk_gate --top bv_sched_arb_formal -I rtl/include -f rtl/sched_arb.f bv_sched_arb_formal.sv -G CHECK=3
prep -top bv_sched_arb_formal
flatten
techmap -map +/techmap.v t:$shiftx
setundef -undriven -anyseq
opt -keepdc -full

[files]
bv_clk_gate_open.v
rtl ../rtl
bv_sched_arb_formal.sv
