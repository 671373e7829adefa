# Mutant 15 against the DFE prefix network at 144 lanes

[gold]
read_slang --top jw_dfe_prefix -G N_LANES=144 -F rtl/jw_rxdsp.f
prep -top jw_dfe_prefix

[gate]
read_slang --top jw_dfe_prefix -G N_LANES=144 -F build/mutants/15/rtl/jw_rxdsp.f
prep -top jw_dfe_prefix

[strategy sat]
use sat
depth 2
timeout 5

[strategy pdr]
use sby
engine abc pdr
