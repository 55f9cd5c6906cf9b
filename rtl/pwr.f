+incdir+rtl/include
rtl/bv_pwr.v
