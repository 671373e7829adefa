# Mutant 8 against the AGC and baseline loop at 16 lanes

[gold]
read_slang --top jw_agc_baseline -G N_LANES=16 -F rtl/jw_rxdsp.f
prep -top jw_agc_baseline

[gate]
read_slang --top jw_agc_baseline -G N_LANES=16 -F build/mutants/8/rtl/jw_rxdsp.f
prep -top jw_agc_baseline

[strategy sat]
use sat
depth 2
timeout 5

[strategy pdr]
use sby
engine abc pdr
