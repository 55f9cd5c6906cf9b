+incdir+rtl/include
rtl/common/bv_clk_gate.v
rtl/common/bv_ram_1r1w.v
rtl/bv_stat.v
