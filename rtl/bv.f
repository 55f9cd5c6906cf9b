+incdir+rtl/include
rtl/common/bv_rst_sync.v
rtl/common/bv_fifo.v
rtl/common/bv_credit.v
rtl/common/bv_ram_1r1w.v
rtl/common/bv_clk_gate.v
rtl/bv_csr_decode.v
rtl/bv_csr_reg.v
rtl/bv_csr_cfg.v
rtl/bv_csr_live.v
rtl/bv_csr.v
rtl/bv_adm_dec.v
rtl/bv_adm_fwd.v
rtl/bv_adm_enq.v
rtl/bv_adm_grp.v
rtl/bv_adm_que.v
rtl/bv_adm_ret.v
rtl/bv_adm_rls.v
rtl/bv_adm_operands.v
rtl/bv_adm.v
rtl/bv_acct.v
rtl/bv_commit.v
rtl/bv_pfc.v
rtl/bv_ecn_lfsr.v
rtl/bv_ecn_curve.v
rtl/bv_ecn.v
rtl/bv_stat.v
rtl/bv_pwr.v
rtl/bv_lane.v
rtl/bv_lanes.v
rtl/bv_top.v
