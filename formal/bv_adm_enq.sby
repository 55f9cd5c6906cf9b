[tasks]
rooms
split
fits
lane0
lane1

[options]
mode bmc
depth 1

[engines]
smtbmc bitwuzla

[script]
rooms: read_slang -D ENQ_ROOMS --top bv_adm_enq_formal -I rtl/include rtl/bv_adm_fwd.v rtl/bv_adm_grp.v rtl/bv_adm_que.v rtl/bv_adm_enq.v bv_adm_fwd_contract.sv bv_adm_grp_contract.sv bv_adm_que_contract.sv bv_adm_enq_rooms.sv bv_adm_enq_spec.sv bv_adm_enq_window.sv bv_adm_enq_contract.sv bv_adm_enq_formal.sv
split: read_slang -D ENQ_TERM=0 --top bv_adm_enq_formal -I rtl/include rtl/bv_adm_fwd.v rtl/bv_adm_grp.v rtl/bv_adm_que.v rtl/bv_adm_enq.v bv_adm_fwd_contract.sv bv_adm_grp_contract.sv bv_adm_que_contract.sv bv_adm_enq_rooms.sv bv_adm_enq_spec.sv bv_adm_enq_window.sv bv_adm_enq_contract.sv bv_adm_enq_formal.sv
fits: read_slang -D ENQ_TERM=1 --top bv_adm_enq_formal -I rtl/include rtl/bv_adm_fwd.v rtl/bv_adm_grp.v rtl/bv_adm_que.v rtl/bv_adm_enq.v bv_adm_fwd_contract.sv bv_adm_grp_contract.sv bv_adm_que_contract.sv bv_adm_enq_rooms.sv bv_adm_enq_spec.sv bv_adm_enq_window.sv bv_adm_enq_contract.sv bv_adm_enq_formal.sv
lane0: read_slang -D ENQ_TERM=2 --top bv_adm_enq_formal -I rtl/include rtl/bv_adm_fwd.v rtl/bv_adm_grp.v rtl/bv_adm_que.v rtl/bv_adm_enq.v bv_adm_fwd_contract.sv bv_adm_grp_contract.sv bv_adm_que_contract.sv bv_adm_enq_rooms.sv bv_adm_enq_spec.sv bv_adm_enq_window.sv bv_adm_enq_contract.sv bv_adm_enq_formal.sv
lane1: read_slang -D ENQ_TERM=3 --top bv_adm_enq_formal -I rtl/include rtl/bv_adm_fwd.v rtl/bv_adm_grp.v rtl/bv_adm_que.v rtl/bv_adm_enq.v bv_adm_fwd_contract.sv bv_adm_grp_contract.sv bv_adm_que_contract.sv bv_adm_enq_rooms.sv bv_adm_enq_spec.sv bv_adm_enq_window.sv bv_adm_enq_contract.sv bv_adm_enq_formal.sv
hierarchy -top bv_adm_enq_formal
proc
cutpoint w:u_enq.*u_fwd_*.sum w:u_enq.*u_fwd_*.carry
cutpoint w:u_enq.*u_grp*.fit_res w:u_enq.*u_grp*.full_res w:u_enq.*u_grp*.pool_ok w:u_enq.*u_grp*.hdrm_ok
cutpoint w:u_enq.*u_grp*.shared_* w:u_enq.*u_grp*.part_g?
cutpoint w:u_enq.*u_que*.thresh_ok w:u_enq.*u_que*.part_q?
~rooms: cutpoint w:u_enq.gr_rem_* w:u_enq.us_len_* w:u_enq.us_part_* w:u_enq.us_thresh_*
~rooms: cutpoint w:u_enq.uh_len_* w:u_enq.uh_part_* w:u_enq.uh_thresh_* w:u_enq.uh_pool_*
~rooms: cutpoint w:u_enq.pools_*
prep -top bv_adm_enq_formal
flatten
wreduce
peepopt
opt -full

[files]
rtl ../rtl
bv_adm_fwd_contract.sv
bv_adm_grp_contract.sv
bv_adm_que_contract.sv
bv_adm_enq_rooms.sv
bv_adm_enq_spec.sv
bv_adm_enq_window.sv
bv_adm_enq_contract.sv
bv_adm_enq_formal.sv
