+incdir+rtl/include
rtl/common/bv_clk_gate.v
rtl/bv_csr_decode.v
rtl/bv_csr_reg.v
rtl/bv_csr_cfg.v
rtl/bv_csr_live.v
rtl/bv_csr.v
