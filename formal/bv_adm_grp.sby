[tasks]
term0
term1
term3
term4
term5
term6
hdrm0
hdrm1
hdrm2
hdrm3
hdrm4
hdrm5
hdrm6_0
hdrm6_1
hdrm6_2
hdrm6_3
hdrm7

[options]
mode bmc
depth 1

[engines]
smtbmc bitwuzla

[script]
term0: read_slang -D GRP_TERM=0 --top bv_adm_grp_formal -I rtl/include rtl/bv_adm_grp.v bv_adm_grp_contract.sv bv_adm_grp_formal.sv
term1: read_slang -D GRP_TERM=1 --top bv_adm_grp_formal -I rtl/include rtl/bv_adm_grp.v bv_adm_grp_contract.sv bv_adm_grp_formal.sv
term3: read_slang -D GRP_TERM=3 --top bv_adm_grp_formal -I rtl/include rtl/bv_adm_grp.v bv_adm_grp_contract.sv bv_adm_grp_formal.sv
term4: read_slang -D GRP_TERM=4 --top bv_adm_grp_formal -I rtl/include rtl/bv_adm_grp.v bv_adm_grp_contract.sv bv_adm_grp_formal.sv
term5: read_slang -D GRP_TERM=5 --top bv_adm_grp_formal -I rtl/include rtl/bv_adm_grp.v bv_adm_grp_contract.sv bv_adm_grp_formal.sv
term6: read_slang -D GRP_TERM=6 --top bv_adm_grp_formal -I rtl/include rtl/bv_adm_grp.v bv_adm_grp_contract.sv bv_adm_grp_formal.sv
hdrm0: read_slang -D GRP_TERM=2 -D GRP_CASE=0 --top bv_adm_grp_formal -I rtl/include rtl/bv_adm_grp.v bv_adm_grp_contract.sv bv_adm_grp_formal.sv
hdrm1: read_slang -D GRP_TERM=2 -D GRP_CASE=1 --top bv_adm_grp_formal -I rtl/include rtl/bv_adm_grp.v bv_adm_grp_contract.sv bv_adm_grp_formal.sv
hdrm2: read_slang -D GRP_TERM=2 -D GRP_CASE=2 --top bv_adm_grp_formal -I rtl/include rtl/bv_adm_grp.v bv_adm_grp_contract.sv bv_adm_grp_formal.sv
hdrm3: read_slang -D GRP_TERM=2 -D GRP_CASE=3 --top bv_adm_grp_formal -I rtl/include rtl/bv_adm_grp.v bv_adm_grp_contract.sv bv_adm_grp_formal.sv
hdrm4: read_slang -D GRP_TERM=2 -D GRP_CASE=4 --top bv_adm_grp_formal -I rtl/include rtl/bv_adm_grp.v bv_adm_grp_contract.sv bv_adm_grp_formal.sv
hdrm5: read_slang -D GRP_TERM=2 -D GRP_CASE=5 --top bv_adm_grp_formal -I rtl/include rtl/bv_adm_grp.v bv_adm_grp_contract.sv bv_adm_grp_formal.sv
hdrm6_0: read_slang -D GRP_TERM=2 -D GRP_CASE=6 -D GRP_SPLIT=0 --top bv_adm_grp_formal -I rtl/include rtl/bv_adm_grp.v bv_adm_grp_contract.sv bv_adm_grp_formal.sv
hdrm6_1: read_slang -D GRP_TERM=2 -D GRP_CASE=6 -D GRP_SPLIT=1 --top bv_adm_grp_formal -I rtl/include rtl/bv_adm_grp.v bv_adm_grp_contract.sv bv_adm_grp_formal.sv
hdrm6_2: read_slang -D GRP_TERM=2 -D GRP_CASE=6 -D GRP_SPLIT=2 --top bv_adm_grp_formal -I rtl/include rtl/bv_adm_grp.v bv_adm_grp_contract.sv bv_adm_grp_formal.sv
hdrm6_3: read_slang -D GRP_TERM=2 -D GRP_CASE=6 -D GRP_SPLIT=3 --top bv_adm_grp_formal -I rtl/include rtl/bv_adm_grp.v bv_adm_grp_contract.sv bv_adm_grp_formal.sv
hdrm7: read_slang -D GRP_TERM=2 -D GRP_CASE=7 --top bv_adm_grp_formal -I rtl/include rtl/bv_adm_grp.v bv_adm_grp_contract.sv bv_adm_grp_formal.sv
prep -top bv_adm_grp_formal
flatten
wreduce
peepopt
opt -full

[files]
rtl ../rtl
bv_adm_grp_contract.sv
bv_adm_grp_formal.sv
