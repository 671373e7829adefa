# Mutant 16 against the DFE at 16 lanes

[gold]
read_slang --top jw_dfe -G N_LANES=16 -F rtl/jw_rxdsp.f
prep -top jw_dfe

[gate]
read_slang --top jw_dfe -G N_LANES=16 -F build/mutants/16/rtl/jw_rxdsp.f
prep -top jw_dfe

[strategy sat]
use sat
depth 2
timeout 5

[strategy pdr]
use sby
engine abc pdr
