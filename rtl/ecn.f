+incdir+rtl/include
rtl/bv_ecn_lfsr.v
rtl/bv_ecn_curve.v
rtl/bv_ecn.v
