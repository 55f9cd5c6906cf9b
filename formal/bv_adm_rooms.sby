[tasks]
helpers
lanes
pools
pairs

[options]
mode prove
helpers: depth 2
~helpers: depth 1

[engines]
helpers: smtbmc yices
~helpers: smtbmc bitwuzla

[script]
read_verilog bv_clk_gate_open.v
helpers: read_slang --blackboxed-module bv_clk_gate --top bv_adm_rooms_formal -I rtl/include -f rtl/commit.f bv_adm_enq_spec.sv bv_adm_rooms_contract.sv bv_adm_rooms_formal.sv
lanes: read_slang -D ROOMS_CONTRACT=0 --blackboxed-module bv_clk_gate --top bv_adm_rooms_formal -I rtl/include -f rtl/commit.f bv_adm_enq_spec.sv bv_adm_rooms_contract.sv bv_adm_rooms_formal.sv
pools: read_slang -D ROOMS_CONTRACT=1 --blackboxed-module bv_clk_gate --top bv_adm_rooms_formal -I rtl/include -f rtl/commit.f bv_adm_enq_spec.sv bv_adm_rooms_contract.sv bv_adm_rooms_formal.sv
pairs: read_slang -D ROOMS_CONTRACT=2 --blackboxed-module bv_clk_gate --top bv_adm_rooms_formal -I rtl/include -f rtl/commit.f bv_adm_enq_spec.sv bv_adm_rooms_contract.sv bv_adm_rooms_formal.sv
hierarchy -top bv_adm_rooms_formal
proc
cutpoint w:u_commit.u_adm.u_enq.reason0 w:u_commit.u_adm.u_enq.reason1
cutpoint w:u_commit.u_adm.u_enq.enq_g?_s2 w:u_commit.u_adm.u_enq.enq_q?_s2
cutpoint w:u_commit.u_adm.u_rls.grp_ok w:u_commit.u_adm.u_rls.que_ok
cutpoint w:u_commit.u_adm.u_rls.rel_g?_s2 w:u_commit.u_adm.u_rls.rel_q?_s2
cutpoint w:u_commit.u_acct.g?_total w:u_commit.u_acct.q?_total
prep -top bv_adm_rooms_formal
flatten
script enables.ys
wreduce
peepopt
opt -full

[files]
bv_clk_gate_open.v
enables.ys
rtl ../rtl
bv_adm_enq_spec.sv
bv_adm_rooms_contract.sv
bv_adm_rooms_formal.sv
