[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_verilog bv_clk_gate_open.v
read_slang --blackboxed-module bv_clk_gate --top bv_adm_enq_window_formal -I rtl/include -f rtl/commit.f bv_adm_enq_window.sv bv_adm_enq_window_formal.sv
hierarchy -top bv_adm_enq_window_formal
proc
cutpoint w:u_adm.u_enq.enq_admit_s2 w:u_adm.u_enq.enq_reason_s2
cutpoint w:u_adm.u_enq.enq_g?_s2 w:u_adm.u_enq.enq_q?_s2
cutpoint w:u_adm.u_rls.rel_fine_s2 w:u_adm.u_rls.rel_count_err_s2
cutpoint w:u_adm.u_rls.rel_g?_s2 w:u_adm.u_rls.rel_q?_s2
prep -top bv_adm_enq_window_formal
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
bv_adm_enq_window_formal.sv
