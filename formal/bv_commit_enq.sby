[tasks]
window
split
carried
pools
gr
gh
qr

[options]
mode prove
window: depth 2
~window: depth 1

[engines]
window: smtbmc yices
split: smtbmc yices
carried: smtbmc yices
pools: smtbmc bitwuzla
gr: smtbmc bitwuzla
gh: smtbmc bitwuzla
qr: smtbmc bitwuzla

[script]
read_verilog bv_clk_gate_open.v
window: read_slang --blackboxed-module bv_clk_gate --top bv_commit_enq_formal -I rtl/include -f rtl/commit.f bv_adm_enq_window.sv bv_adm_enq_spec.sv bv_adm_enq_contract.sv bv_adm_rooms_contract.sv bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_commit_enq_charge.sv bv_commit_enq_formal.sv -G CHECK=0
split: read_slang --blackboxed-module bv_clk_gate --top bv_commit_enq_formal -I rtl/include -f rtl/commit.f bv_adm_enq_window.sv bv_adm_enq_spec.sv bv_adm_enq_contract.sv bv_adm_rooms_contract.sv bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_commit_enq_charge.sv bv_commit_enq_formal.sv -G CHECK=1
carried: read_slang --blackboxed-module bv_clk_gate --top bv_commit_enq_formal -I rtl/include -f rtl/commit.f bv_adm_enq_window.sv bv_adm_enq_spec.sv bv_adm_enq_contract.sv bv_adm_rooms_contract.sv bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_commit_enq_charge.sv bv_commit_enq_formal.sv -G CHECK=3
pools: read_slang --blackboxed-module bv_clk_gate --top bv_commit_enq_formal -I rtl/include -f rtl/commit.f bv_adm_enq_window.sv bv_adm_enq_spec.sv bv_adm_enq_contract.sv bv_adm_rooms_contract.sv bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_commit_enq_charge.sv bv_commit_enq_formal.sv -G CHECK=2 -G KIND=0
gr: read_slang --blackboxed-module bv_clk_gate --top bv_commit_enq_formal -I rtl/include -f rtl/commit.f bv_adm_enq_window.sv bv_adm_enq_spec.sv bv_adm_enq_contract.sv bv_adm_rooms_contract.sv bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_commit_enq_charge.sv bv_commit_enq_formal.sv -G CHECK=2 -G KIND=1
gh: read_slang --blackboxed-module bv_clk_gate --top bv_commit_enq_formal -I rtl/include -f rtl/commit.f bv_adm_enq_window.sv bv_adm_enq_spec.sv bv_adm_enq_contract.sv bv_adm_rooms_contract.sv bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_commit_enq_charge.sv bv_commit_enq_formal.sv -G CHECK=2 -G KIND=2
qr: read_slang --blackboxed-module bv_clk_gate --top bv_commit_enq_formal -I rtl/include -f rtl/commit.f bv_adm_enq_window.sv bv_adm_enq_spec.sv bv_adm_enq_contract.sv bv_adm_rooms_contract.sv bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_commit_enq_charge.sv bv_commit_enq_formal.sv -G CHECK=2 -G KIND=3
hierarchy -top bv_commit_enq_formal
proc
cutpoint w:u_commit.u_adm.u_enq.enq_admit_s2 w:u_commit.u_adm.u_enq.enq_reason_s2
cutpoint w:u_commit.u_adm.u_enq.enq_g?_s2 w:u_commit.u_adm.u_enq.enq_q?_s2
cutpoint w:u_commit.u_adm.u_rls.rel_fine_s2 w:u_commit.u_adm.u_rls.rel_count_err_s2
cutpoint w:u_commit.u_adm.u_rls.rel_g?_s2 w:u_commit.u_adm.u_rls.rel_q?_s2
cutpoint w:u_commit.u_acct.g?_total w:u_commit.u_acct.q?_total w:u_commit.u_acct.in_total w:u_commit.u_acct.out_total
prep -top bv_commit_enq_formal
flatten
script enables.ys
wreduce
peepopt
opt -full

[files]
bv_clk_gate_open.v
enables.ys
rtl ../rtl
bv_adm_enq_window.sv
bv_adm_enq_spec.sv
bv_adm_enq_contract.sv
bv_adm_rooms_contract.sv
bv_acct_slot_contract.sv
bv_acct_update_contract.sv
bv_commit_enq_charge.sv
bv_commit_enq_formal.sv
