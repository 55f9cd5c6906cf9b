[tasks]
order
ready

[options]
order: mode prove
order: depth 3
ready: mode bmc
ready: depth 30

[engines]
smtbmc yices

[script]
read_verilog bv_clk_gate_open.v
order: read_slang --top bv_top_formal --blackboxed-module bv_clk_gate -I rtl/include -f rtl/bv.f bv_lane_formal.sv bv_top_formal.sv
ready: read_slang -D TOP_READY --top bv_top_formal --blackboxed-module bv_clk_gate -I rtl/include -f rtl/bv.f bv_lane_formal.sv bv_top_formal.sv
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
