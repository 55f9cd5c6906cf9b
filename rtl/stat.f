+incdir+rtl/include
rtl/common/bv_ram_1r1w.v
rtl/bv_stat.v
