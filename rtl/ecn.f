+incdir+rtl/include
rtl/common/bv_clk_gate.v
rtl/bv_ecn_lfsr.v
rtl/bv_ecn_curve.v
rtl/bv_ecn.v
