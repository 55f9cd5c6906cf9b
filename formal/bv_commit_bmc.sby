[tasks]
gr
gs
gh
qr
qs
domain

[options]
mode bmc
gr: depth 5
qr: depth 6
domain: depth 5
gs: depth 6
gh: depth 6
qs: depth 6

[engines]
btor btormc

[script]
read_verilog bv_clk_gate_open.v
gr: read_slang --blackboxed-module bv_clk_gate --top bv_commit_bmc_formal -I rtl/include -f rtl/commit.f bv_adm_rls_spec.sv bv_adm_rls_contract.sv bv_acct_update_contract.sv bv_commit_enq_charge.sv bv_commit_bmc_formal.sv -G KIND=0
gs: read_slang --blackboxed-module bv_clk_gate --top bv_commit_bmc_formal -I rtl/include -f rtl/commit.f bv_adm_rls_spec.sv bv_adm_rls_contract.sv bv_acct_update_contract.sv bv_commit_enq_charge.sv bv_commit_bmc_formal.sv -G KIND=1
gh: read_slang --blackboxed-module bv_clk_gate --top bv_commit_bmc_formal -I rtl/include -f rtl/commit.f bv_adm_rls_spec.sv bv_adm_rls_contract.sv bv_acct_update_contract.sv bv_commit_enq_charge.sv bv_commit_bmc_formal.sv -G KIND=2
qr: read_slang --blackboxed-module bv_clk_gate --top bv_commit_bmc_formal -I rtl/include -f rtl/commit.f bv_adm_rls_spec.sv bv_adm_rls_contract.sv bv_acct_update_contract.sv bv_commit_enq_charge.sv bv_commit_bmc_formal.sv -G KIND=3
qs: read_slang --blackboxed-module bv_clk_gate --top bv_commit_bmc_formal -I rtl/include -f rtl/commit.f bv_adm_rls_spec.sv bv_adm_rls_contract.sv bv_acct_update_contract.sv bv_commit_enq_charge.sv bv_commit_bmc_formal.sv -G KIND=4
domain: read_slang --blackboxed-module bv_clk_gate --top bv_commit_bmc_formal -I rtl/include -f rtl/commit.f bv_adm_rls_spec.sv bv_adm_rls_contract.sv bv_acct_update_contract.sv bv_commit_enq_charge.sv bv_commit_bmc_formal.sv -G KIND=5
hierarchy -top bv_commit_bmc_formal
proc
cutpoint w:u_commit.u_adm.u_enq.enq_admit_s2 w:u_commit.u_adm.u_enq.enq_reason_s2
cutpoint w:u_commit.u_adm.u_enq.enq_g?_s2 w:u_commit.u_adm.u_enq.enq_q?_s2
cutpoint w:u_commit.u_adm.u_rls.rel_fine_s2 w:u_commit.u_adm.u_rls.rel_count_err_s2
cutpoint w:u_commit.u_adm.u_rls.rel_g?_s2 w:u_commit.u_adm.u_rls.rel_q?_s2
flatten
script enables.ys
opt -full
techmap t:$shiftx
setundef -undriven -anyseq
opt
setundef -anyseq

[files]
bv_clk_gate_open.v
enables.ys
rtl ../rtl
bv_adm_rls_spec.sv
bv_adm_rls_contract.sv
bv_acct_update_contract.sv
bv_commit_enq_charge.sv
bv_commit_bmc_formal.sv
