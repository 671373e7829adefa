# Mutant 51 against the level adaptation at 16 lanes

# The level adaptation is the one caller of the clamp whose high bound comes from a register
# (alpha_max), and that bound is never below its low bound of 0. Every other caller passes
# constant bounds with the low bound below the high bound.
[gold]
read_slang --top jw_level_adapt -G N_LANES=16 -F rtl/jw_rxdsp.f
prep -top jw_level_adapt

[gate]
read_slang --top jw_level_adapt -G N_LANES=16 -F build/mutants/51/rtl/jw_rxdsp.f
prep -top jw_level_adapt

[strategy sat]
use sat
depth 2
timeout 5

[strategy pdr]
use sby
engine abc pdr
