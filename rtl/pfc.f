+incdir+rtl/include
rtl/bv_pfc.v
