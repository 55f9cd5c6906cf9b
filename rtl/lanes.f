+incdir+rtl/include
rtl/common/bv_clk_gate.v
rtl/common/bv_fifo.v
rtl/common/bv_credit.v
rtl/bv_lane.v
rtl/bv_lanes.v
