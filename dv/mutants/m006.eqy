# m006 clamps the EWMA weight at >= WEIGHT_MAX instead of > WEIGHT_MAX, and both
# give WEIGHT_MAX when the weight equals it. Gold is bv_csr_cfg read through
# rtl/bv.f, gate the same with the mutated copy that scripts/mutants.py names in
# mutant/bv.f, both at the module's default parameters (the default build).
#
# The changed line only loads cfg_ewma_weight, and the rest of the module is the
# same text on both sides. Both sides are therefore cut down to the input cone of
# cfg_ewma_weight, with the shadow register ewma_weight as a free input, so that
# the proof covers every value it can hold. The whole module has over 5,000
# partitions, too many for a run of the table.

[gold]
read_slang --top bv_csr_cfg -f rtl/bv.f
prep -top bv_csr_cfg
expose -cut bv_csr_cfg/w:ewma_weight
delete -port bv_csr_cfg/o:* bv_csr_cfg/o:cfg_ewma_weight %d
opt_clean -purge

[gate]
read_slang --top bv_csr_cfg -f mutant/bv.f
prep -top bv_csr_cfg
expose -cut bv_csr_cfg/w:ewma_weight
delete -port bv_csr_cfg/o:* bv_csr_cfg/o:cfg_ewma_weight %d
opt_clean -purge

[strategy sat]
use sat
depth 5
