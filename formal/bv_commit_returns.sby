[tasks]
helpers
forward
totals
parts1
parts2
parts3
parts4
bounds
next
window
ret_gr0
ret_gr1
ret_gs0
ret_gs1
ret_gh0
ret_gh1
ret_qr0
ret_qr1
ret_qs0
ret_qs1
returns

[options]
mode prove
helpers: depth 2
~helpers: depth 1

[engines]
helpers: smtbmc yices
~helpers: smtbmc bitwuzla

[script]
read_verilog bv_clk_gate_open.v
helpers: read_slang --blackboxed-module bv_clk_gate --top bv_commit_returns_formal -I rtl/include -f rtl/commit.f bv_adm_rls_spec.sv bv_adm_rls_contract.sv bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_commit_returns_formal.sv -G CHECK=0
forward: read_slang --blackboxed-module bv_clk_gate --top bv_commit_returns_formal -I rtl/include -f rtl/commit.f bv_adm_rls_spec.sv bv_adm_rls_contract.sv bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_commit_returns_formal.sv -G CHECK=1
totals: read_slang --blackboxed-module bv_clk_gate --top bv_commit_returns_formal -I rtl/include -f rtl/commit.f bv_adm_rls_spec.sv bv_adm_rls_contract.sv bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_commit_returns_formal.sv -G CHECK=7
parts1: read_slang --blackboxed-module bv_clk_gate --top bv_commit_returns_formal -I rtl/include -f rtl/commit.f bv_adm_rls_spec.sv bv_adm_rls_contract.sv bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_commit_returns_formal.sv -G CHECK=8 -G KIND=1
parts2: read_slang --blackboxed-module bv_clk_gate --top bv_commit_returns_formal -I rtl/include -f rtl/commit.f bv_adm_rls_spec.sv bv_adm_rls_contract.sv bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_commit_returns_formal.sv -G CHECK=8 -G KIND=2
parts3: read_slang --blackboxed-module bv_clk_gate --top bv_commit_returns_formal -I rtl/include -f rtl/commit.f bv_adm_rls_spec.sv bv_adm_rls_contract.sv bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_commit_returns_formal.sv -G CHECK=8 -G KIND=3
parts4: read_slang --blackboxed-module bv_clk_gate --top bv_commit_returns_formal -I rtl/include -f rtl/commit.f bv_adm_rls_spec.sv bv_adm_rls_contract.sv bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_commit_returns_formal.sv -G CHECK=8 -G KIND=4
bounds: read_slang --blackboxed-module bv_clk_gate --top bv_commit_returns_formal -I rtl/include -f rtl/commit.f bv_adm_rls_spec.sv bv_adm_rls_contract.sv bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_commit_returns_formal.sv -G CHECK=2
window: read_slang --blackboxed-module bv_clk_gate --top bv_commit_returns_formal -I rtl/include -f rtl/commit.f bv_adm_rls_spec.sv bv_adm_rls_contract.sv bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_commit_returns_formal.sv -G CHECK=3
ret_gr0: read_slang --blackboxed-module bv_clk_gate --top bv_commit_returns_formal -I rtl/include -f rtl/commit.f bv_adm_rls_spec.sv bv_adm_rls_contract.sv bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_commit_returns_formal.sv -G CHECK=4 -G LANE=0 -G KIND=0
ret_gr1: read_slang --blackboxed-module bv_clk_gate --top bv_commit_returns_formal -I rtl/include -f rtl/commit.f bv_adm_rls_spec.sv bv_adm_rls_contract.sv bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_commit_returns_formal.sv -G CHECK=4 -G LANE=1 -G KIND=0
ret_gs0: read_slang --blackboxed-module bv_clk_gate --top bv_commit_returns_formal -I rtl/include -f rtl/commit.f bv_adm_rls_spec.sv bv_adm_rls_contract.sv bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_commit_returns_formal.sv -G CHECK=4 -G LANE=0 -G KIND=1
ret_gs1: read_slang --blackboxed-module bv_clk_gate --top bv_commit_returns_formal -I rtl/include -f rtl/commit.f bv_adm_rls_spec.sv bv_adm_rls_contract.sv bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_commit_returns_formal.sv -G CHECK=4 -G LANE=1 -G KIND=1
ret_gh0: read_slang --blackboxed-module bv_clk_gate --top bv_commit_returns_formal -I rtl/include -f rtl/commit.f bv_adm_rls_spec.sv bv_adm_rls_contract.sv bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_commit_returns_formal.sv -G CHECK=4 -G LANE=0 -G KIND=2
ret_gh1: read_slang --blackboxed-module bv_clk_gate --top bv_commit_returns_formal -I rtl/include -f rtl/commit.f bv_adm_rls_spec.sv bv_adm_rls_contract.sv bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_commit_returns_formal.sv -G CHECK=4 -G LANE=1 -G KIND=2
ret_qr0: read_slang --blackboxed-module bv_clk_gate --top bv_commit_returns_formal -I rtl/include -f rtl/commit.f bv_adm_rls_spec.sv bv_adm_rls_contract.sv bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_commit_returns_formal.sv -G CHECK=4 -G LANE=0 -G KIND=3
ret_qr1: read_slang --blackboxed-module bv_clk_gate --top bv_commit_returns_formal -I rtl/include -f rtl/commit.f bv_adm_rls_spec.sv bv_adm_rls_contract.sv bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_commit_returns_formal.sv -G CHECK=4 -G LANE=1 -G KIND=3
ret_qs0: read_slang --blackboxed-module bv_clk_gate --top bv_commit_returns_formal -I rtl/include -f rtl/commit.f bv_adm_rls_spec.sv bv_adm_rls_contract.sv bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_commit_returns_formal.sv -G CHECK=4 -G LANE=0 -G KIND=4
ret_qs1: read_slang --blackboxed-module bv_clk_gate --top bv_commit_returns_formal -I rtl/include -f rtl/commit.f bv_adm_rls_spec.sv bv_adm_rls_contract.sv bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_commit_returns_formal.sv -G CHECK=4 -G LANE=1 -G KIND=4
next: read_slang --blackboxed-module bv_clk_gate --top bv_commit_returns_formal -I rtl/include -f rtl/commit.f bv_adm_rls_spec.sv bv_adm_rls_contract.sv bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_commit_returns_formal.sv -G CHECK=5
returns: read_slang --blackboxed-module bv_clk_gate --top bv_commit_returns_formal -I rtl/include -f rtl/commit.f bv_adm_rls_spec.sv bv_adm_rls_contract.sv bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_commit_returns_formal.sv -G CHECK=6
hierarchy -top bv_commit_returns_formal
proc
helpers: cutpoint w:u_commit.u_adm.u_enq.reason0 w:u_commit.u_adm.u_enq.reason1
helpers: cutpoint w:u_commit.u_adm.u_rls.grp_ok w:u_commit.u_adm.u_rls.que_ok
~helpers: cutpoint w:u_commit.u_adm.u_enq.enq_admit_s2 w:u_commit.u_adm.u_enq.enq_reason_s2
~helpers: cutpoint w:u_commit.u_adm.u_rls.rel_fine_s2 w:u_commit.u_adm.u_rls.rel_count_err_s2
cutpoint w:u_commit.u_adm.u_enq.enq_g?_s2 w:u_commit.u_adm.u_enq.enq_q?_s2
cutpoint w:u_commit.u_adm.u_rls.rel_g?_s2 w:u_commit.u_adm.u_rls.rel_q?_s2
cutpoint w:u_commit.u_acct.g?_total w:u_commit.u_acct.q?_total w:u_commit.u_acct.in_total w:u_commit.u_acct.out_total
parts2: cutpoint w:g_chain?1?.g? w:g_chain?1?.q?
parts3: cutpoint w:g_chain?2?.g? w:g_chain?2?.q?
parts4: cutpoint w:g_chain?3?.g? w:g_chain?3?.q?
window: cutpoint w:g_chain?4?.g? w:g_chain?4?.q? w:gt_after w:qt_after
ret_gr0: cutpoint w:g_chain?4?.g? w:g_chain?4?.q? w:gt_after w:qt_after
ret_gr1: cutpoint w:g_chain?4?.g? w:g_chain?4?.q? w:gt_after w:qt_after
ret_gs0: cutpoint w:g_chain?4?.g? w:g_chain?4?.q? w:gt_after w:qt_after
ret_gs1: cutpoint w:g_chain?4?.g? w:g_chain?4?.q? w:gt_after w:qt_after
ret_gh0: cutpoint w:g_chain?4?.g? w:g_chain?4?.q? w:gt_after w:qt_after
ret_gh1: cutpoint w:g_chain?4?.g? w:g_chain?4?.q? w:gt_after w:qt_after
ret_qr0: cutpoint w:g_chain?4?.g? w:g_chain?4?.q? w:gt_after w:qt_after
ret_qr1: cutpoint w:g_chain?4?.g? w:g_chain?4?.q? w:gt_after w:qt_after
ret_qs0: cutpoint w:g_chain?4?.g? w:g_chain?4?.q? w:gt_after w:qt_after
ret_qs1: cutpoint w:g_chain?4?.g? w:g_chain?4?.q? w:gt_after w:qt_after
returns: cutpoint w:g_chain?4?.g? w:g_chain?4?.q? w:gt_after w:qt_after
prep -top bv_commit_returns_formal
flatten
script enables.ys
wreduce
peepopt
opt -full

[files]
bv_clk_gate_open.v
enables.ys
rtl ../rtl
bv_adm_rls_spec.sv
bv_adm_rls_contract.sv
bv_acct_slot_contract.sv
bv_acct_update_contract.sv
bv_commit_returns_formal.sv
