[options]
mode bmc
depth 1

[engines]
smtbmc bitwuzla

[script]
read_verilog bv_clk_gate_open.v
read_slang --blackboxed-module bv_clk_gate --top bv_adm_rls_formal -I rtl/include -f rtl/commit.f bv_adm_fwd_contract.sv bv_adm_ret_contract.sv bv_adm_rls_spec.sv bv_adm_rls_contract.sv bv_adm_rls_formal.sv
hierarchy -top bv_adm_rls_formal
proc
cutpoint w:u_rls.*u_fwd_*.sum w:u_rls.*u_fwd_*.carry
cutpoint w:u_rls.*u_ret*.grp_ok w:u_rls.*u_ret*.que_ok w:u_rls.*u_ret*.part_gr w:u_rls.*u_ret*.part_gs
cutpoint w:u_rls.*u_ret*.part_gh w:u_rls.*u_ret*.part_qr w:u_rls.*u_ret*.part_qs
prep -top bv_adm_rls_formal
flatten
script enables.ys
wreduce
peepopt
opt -full

[files]
bv_clk_gate_open.v
enables.ys
rtl ../rtl
bv_adm_fwd_contract.sv
bv_adm_ret_contract.sv
bv_adm_rls_spec.sv
bv_adm_rls_contract.sv
bv_adm_rls_formal.sv
