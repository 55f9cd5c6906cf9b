+incdir+rtl/include
rtl/bv_csr_decode.v
rtl/bv_csr_cfg.v
rtl/bv_csr_live.v
rtl/bv_csr.v
