[tasks]
fields
regs
split
verdicts
stage2

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_verilog bv_clk_gate_open.v
fields: read_slang --blackboxed-module bv_clk_gate --top bv_commit_formal -I rtl/include -f rtl/commit.f bv_adm_rls_spec.sv bv_adm_rls_contract.sv bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_commit_formal.sv -G CHECK=0
regs: read_slang --blackboxed-module bv_clk_gate --top bv_commit_formal -I rtl/include -f rtl/commit.f bv_adm_rls_spec.sv bv_adm_rls_contract.sv bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_commit_formal.sv -G CHECK=5
split: read_slang --blackboxed-module bv_clk_gate --top bv_commit_formal -I rtl/include -f rtl/commit.f bv_adm_rls_spec.sv bv_adm_rls_contract.sv bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_commit_formal.sv -G CHECK=1
verdicts: read_slang --blackboxed-module bv_clk_gate --top bv_commit_formal -I rtl/include -f rtl/commit.f bv_adm_rls_spec.sv bv_adm_rls_contract.sv bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_commit_formal.sv -G CHECK=2
stage2: read_slang --blackboxed-module bv_clk_gate --top bv_commit_formal -I rtl/include -f rtl/commit.f bv_adm_rls_spec.sv bv_adm_rls_contract.sv bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_commit_formal.sv -G CHECK=3
hierarchy -top bv_commit_formal
proc
cutpoint w:u_commit.u_adm.u_enq.enq_admit_s2 w:u_commit.u_adm.u_enq.enq_reason_s2
cutpoint w:u_commit.u_adm.u_enq.enq_g?_s2 w:u_commit.u_adm.u_enq.enq_q?_s2
cutpoint w:u_commit.u_adm.u_rls.rel_fine_s2 w:u_commit.u_adm.u_rls.rel_count_err_s2
cutpoint w:u_commit.u_adm.u_rls.rel_g?_s2 w:u_commit.u_adm.u_rls.rel_q?_s2
cutpoint w:u_commit.u_acct.g?_total w:u_commit.u_acct.q?_total w:u_commit.u_acct.in_total w:u_commit.u_acct.out_total
flatten
opt_expr -keepdc
opt_clean
check
opt -noff -keepdc
memory
opt_clean
script enables.ys
opt -noff -keepdc -fast

[files]
bv_clk_gate_open.v
enables.ys
rtl ../rtl
bv_adm_rls_spec.sv
bv_adm_rls_contract.sv
bv_acct_slot_contract.sv
bv_acct_update_contract.sv
bv_commit_formal.sv
