[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_verilog bv_clk_gate_open.v
read_slang --top bv_top_formal --blackboxed-module bv_clk_gate -I rtl/include -f rtl/bv.f bv_lane_formal.sv bv_top_formal.sv
prep -top bv_top_formal
flatten
script enables.ys
opt -full
memory_map
opt_expr -mux_undef
setundef -undriven -anyseq
opt -full
splitcells
simplemap t:$*dff* t:$ff
opt -full

[files]
rtl ../rtl
bv_clk_gate_open.v
enables.ys
bv_lane_formal.sv
bv_top_formal.sv
