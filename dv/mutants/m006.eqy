# m006 clamps the EWMA weight at >= WEIGHT_MAX instead of > WEIGHT_MAX, and both
# give WEIGHT_MAX when the weight equals it. Gold is bv_csr_cfg as shipped, gate
# the copy under mutant/ that scripts/mutants.py writes, both at the module's
# default parameters, which are those of the default build.

[gold]
read_slang --top bv_csr_cfg -I rtl/include rtl/bv_csr_cfg.v
prep -top bv_csr_cfg

[gate]
read_slang --top bv_csr_cfg -I rtl/include mutant/rtl/bv_csr_cfg.v
prep -top bv_csr_cfg

[strategy sat]
use sat
depth 5
