+incdir+rtl/include
rtl/common/bv_clk_gate.v
rtl/bv_adm_dec.v
rtl/bv_adm_fwd.v
rtl/bv_adm_grp.v
rtl/bv_adm_que.v
rtl/bv_adm_ret.v
rtl/bv_adm_enq.v
rtl/bv_adm_rls.v
rtl/bv_adm_operands.v
rtl/bv_adm.v
