+incdir+rtl/include
rtl/common/bv_rst_sync.v
rtl/common/bv_clk_gate.v
rtl/common/bv_fifo.v
rtl/bv_sched_backlog.v
rtl/bv_sched_shaper.v
rtl/bv_sched_pause.v
rtl/bv_sched_rr.v
rtl/bv_sched_pick.v
rtl/bv_sched_deficit.v
rtl/bv_sched_encode.v
rtl/bv_sched_arb.v
rtl/bv_sched_csr_read.v
rtl/bv_sched_csr.v
rtl/bv_sched_top.v
