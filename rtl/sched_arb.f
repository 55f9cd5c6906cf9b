+incdir+rtl/include
rtl/common/bv_clk_gate.v
rtl/common/bv_fifo.v
rtl/bv_sched_rr.v
rtl/bv_sched_pick.v
rtl/bv_sched_deficit.v
rtl/bv_sched_encode.v
rtl/bv_sched_arb.v
