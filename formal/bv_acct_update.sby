[tasks]
match_gr
match_gs
match_gh
match_qr
match_qs
match_ports
match_pools
views
in_totals
out_totals
ports
pools
bounded
total
route
limited
rule
next
regs
init
reach

[options]
~reach: mode prove
~reach: depth 1
reach: mode cover
reach: depth 8

[engines]
smtbmc yices

[script]
read_verilog bv_clk_gate_open.v
match_gr: read_slang --blackboxed-module bv_clk_gate --top bv_acct_update_formal -I rtl/include rtl/bv_acct.v bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_acct_update_sums.sv bv_acct_update_formal.sv -G CHECK=0 -G KIND=0
match_gs: read_slang --blackboxed-module bv_clk_gate --top bv_acct_update_formal -I rtl/include rtl/bv_acct.v bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_acct_update_sums.sv bv_acct_update_formal.sv -G CHECK=0 -G KIND=1
match_gh: read_slang --blackboxed-module bv_clk_gate --top bv_acct_update_formal -I rtl/include rtl/bv_acct.v bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_acct_update_sums.sv bv_acct_update_formal.sv -G CHECK=0 -G KIND=2
match_qr: read_slang --blackboxed-module bv_clk_gate --top bv_acct_update_formal -I rtl/include rtl/bv_acct.v bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_acct_update_sums.sv bv_acct_update_formal.sv -G CHECK=0 -G KIND=3
match_qs: read_slang --blackboxed-module bv_clk_gate --top bv_acct_update_formal -I rtl/include rtl/bv_acct.v bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_acct_update_sums.sv bv_acct_update_formal.sv -G CHECK=0 -G KIND=4
match_ports: read_slang --blackboxed-module bv_clk_gate --top bv_acct_update_formal -I rtl/include rtl/bv_acct.v bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_acct_update_sums.sv bv_acct_update_formal.sv -G CHECK=0 -G KIND=5
match_pools: read_slang --blackboxed-module bv_clk_gate --top bv_acct_update_formal -I rtl/include rtl/bv_acct.v bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_acct_update_sums.sv bv_acct_update_formal.sv -G CHECK=0 -G KIND=6
views: read_slang --blackboxed-module bv_clk_gate --top bv_acct_update_formal -I rtl/include rtl/bv_acct.v bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_acct_update_sums.sv bv_acct_update_formal.sv -G CHECK=1
in_totals: read_slang --blackboxed-module bv_clk_gate --top bv_acct_update_formal -I rtl/include rtl/bv_acct.v bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_acct_update_sums.sv bv_acct_update_formal.sv -G CHECK=2
out_totals: read_slang --blackboxed-module bv_clk_gate --top bv_acct_update_formal -I rtl/include rtl/bv_acct.v bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_acct_update_sums.sv bv_acct_update_formal.sv -G CHECK=3
ports: read_slang --blackboxed-module bv_clk_gate --top bv_acct_update_formal -I rtl/include rtl/bv_acct.v bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_acct_update_sums.sv bv_acct_update_formal.sv -G CHECK=4
pools: read_slang --blackboxed-module bv_clk_gate --top bv_acct_update_formal -I rtl/include rtl/bv_acct.v bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_acct_update_sums.sv bv_acct_update_formal.sv -G CHECK=5
bounded: read_slang --blackboxed-module bv_clk_gate --top bv_acct_update_formal -I rtl/include rtl/bv_acct.v bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_acct_update_sums.sv bv_acct_update_formal.sv -G CHECK=6
total: read_slang --blackboxed-module bv_clk_gate --top bv_acct_update_formal -I rtl/include rtl/bv_acct.v bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_acct_update_sums.sv bv_acct_update_formal.sv -G CHECK=7
route: read_slang --blackboxed-module bv_clk_gate --top bv_acct_update_formal -I rtl/include rtl/bv_acct.v bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_acct_update_sums.sv bv_acct_update_formal.sv -G CHECK=8
limited: read_slang --blackboxed-module bv_clk_gate --top bv_acct_update_formal -I rtl/include rtl/bv_acct.v bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_acct_update_sums.sv bv_acct_update_formal.sv -G CHECK=9
rule: read_slang --blackboxed-module bv_clk_gate --top bv_acct_update_formal -I rtl/include rtl/bv_acct.v bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_acct_update_sums.sv bv_acct_update_formal.sv -G CHECK=10
next: read_slang --blackboxed-module bv_clk_gate --top bv_acct_update_formal -I rtl/include rtl/bv_acct.v bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_acct_update_sums.sv bv_acct_update_formal.sv -G CHECK=11
regs: read_slang --blackboxed-module bv_clk_gate --top bv_acct_update_formal -I rtl/include rtl/bv_acct.v bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_acct_update_sums.sv bv_acct_update_formal.sv -G CHECK=13
init: read_slang --blackboxed-module bv_clk_gate --top bv_acct_update_formal -I rtl/include rtl/bv_acct.v bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_acct_update_sums.sv bv_acct_update_formal.sv -G CHECK=14
reach: read_slang --blackboxed-module bv_clk_gate --top bv_acct_update_formal -I rtl/include rtl/bv_acct.v bv_acct_slot_contract.sv bv_acct_update_contract.sv bv_acct_update_sums.sv bv_acct_update_formal.sv -G CHECK=14
hierarchy -top bv_acct_update_formal
proc
cutpoint w:u_acct.g?_total w:u_acct.q?_total w:u_acct.in_total w:u_acct.out_total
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
bv_acct_slot_contract.sv
bv_acct_update_contract.sv
bv_acct_update_sums.sv
bv_acct_update_formal.sv
