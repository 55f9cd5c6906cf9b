[options]
mode prove

[engines]
abc pdr

[script]
read_verilog bv_clk_gate_open.v
read_slang --blackboxed-module bv_clk_gate --top bv_pfc_formal -I rtl/include -f rtl/pfc.f bv_pfc_formal.sv
prep -top bv_pfc_formal
flatten
script enables.ys
wreduce
peepopt
opt -full
techmap -map +/techmap.v t:$shiftx
opt_expr -mux_undef
setundef -undriven -anyseq

[files]
bv_clk_gate_open.v
enables.ys
rtl ../rtl
bv_pfc_formal.sv
