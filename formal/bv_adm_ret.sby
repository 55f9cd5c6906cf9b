[options]
mode bmc
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --top bv_adm_ret_formal -I rtl/include rtl/bv_adm_ret.v bv_adm_ret_contract.sv bv_adm_ret_formal.sv
prep -top bv_adm_ret_formal
flatten
wreduce
peepopt
opt -full

[files]
rtl ../rtl
bv_adm_ret_contract.sv
bv_adm_ret_formal.sv
