+incdir+rtl/include
rtl/common/bv_clk_gate.v
rtl/bv_acct.v
