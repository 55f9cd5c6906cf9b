[options]
mode bmc
depth 1

[engines]
smtbmc yices

[script]
read_verilog bv_clk_gate_open.v
read_slang --blackboxed-module bv_clk_gate --top bv_acct_formal -I rtl/include rtl/bv_acct.v bv_acct_slot_contract.sv bv_acct_formal.sv
prep -top bv_acct_formal
flatten
script enables.ys
wreduce
peepopt
opt -full

[files]
bv_clk_gate_open.v
enables.ys
rtl ../rtl
bv_acct_slot_contract.sv
bv_acct_formal.sv
