# Mutant 1 against the shadow register group

[gold]
read_slang --top jw_reg_shadow  -F rtl/jw_rxdsp.f
prep -top jw_reg_shadow

[gate]
read_slang --top jw_reg_shadow  -F build/mutants/1/rtl/jw_rxdsp.f
prep -top jw_reg_shadow

[strategy sat]
use sat
depth 2
timeout 5

[strategy pdr]
use sby
engine abc pdr
