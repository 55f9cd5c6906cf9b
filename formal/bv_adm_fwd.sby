[options]
mode bmc
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --top bv_adm_fwd_formal -I rtl/include rtl/bv_adm_fwd.v bv_adm_fwd_contract.sv bv_adm_fwd_formal.sv
prep -top bv_adm_fwd_formal
flatten
wreduce
peepopt
opt -full

[files]
rtl ../rtl
bv_adm_fwd_contract.sv
bv_adm_fwd_formal.sv
