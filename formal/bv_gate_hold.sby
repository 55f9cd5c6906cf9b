[tasks]
csr
commit
ecn
stat
lanes

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_verilog bv_clk_gate_open.v
setattr -mod -set keep_hierarchy 1 bv_clk_gate
read_slang --top bv_gate_formal --blackboxed-module bv_clk_gate -I rtl/include -f rtl/bv.f bv_gate_formal.sv
hierarchy -top bv_gate_formal
proc
flatten
csr: tcl bv_gate_hold.tcl bv_gate_formal clk_core gate_hold.il u_top.u_csr.*
commit: tcl bv_gate_hold.tcl bv_gate_formal clk_core gate_hold.il u_top.u_commit.*
ecn: tcl bv_gate_hold.tcl bv_gate_formal clk_core gate_hold.il u_top.u_ecn.*
stat: tcl bv_gate_hold.tcl bv_gate_formal clk_core gate_hold.il u_top.u_stat.*
lanes: tcl bv_gate_hold.tcl bv_gate_formal clk_core gate_hold.il *,!u_top.u_csr.*,!u_top.u_commit.*,!u_top.u_ecn.*,!u_top.u_stat.*
setattr -mod -unset keep_hierarchy bv_clk_gate
flatten
hierarchy -top bv_gate_formal
select -assert-none t:bv_clk_gate
delete -output
opt_clean
techmap t:$shiftx
setundef -undriven -anyseq
opt
splitcells
simplemap t:$*dff* t:$ff
opt
setundef -anyseq

[files]
rtl ../rtl
bv_clk_gate_open.v
bv_gate_hold.tcl
bv_gate_formal.sv
