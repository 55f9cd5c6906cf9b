# m006 clamps the EWMA weight at >= WEIGHT_MAX instead of > WEIGHT_MAX, and both
# give WEIGHT_MAX when the weight equals it. Gold is bv_csr_cfg read through
# rtl/bv.f, gate the same with the mutated copy that scripts/mutants.py names in
# mutant/bv.f, both at the module's default parameters, which are those of the
# default build.

[gold]
read_slang --top bv_csr_cfg -f rtl/bv.f
prep -top bv_csr_cfg

[gate]
read_slang --top bv_csr_cfg -f mutant/bv.f
prep -top bv_csr_cfg

[strategy sat]
use sat
depth 5
