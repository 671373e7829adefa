# Mutant 35 against the monitor terms at 16 lanes

# The adder trees are the same in both copies, so they stay black boxes.
[gold]
read_slang --keep-hierarchy --top jw_mon_terms -G N_LANES=16 -F rtl/jw_rxdsp.f
prep -top jw_mon_terms
blackbox jw_csa_tree*
hierarchy -top jw_mon_terms

[gate]
read_slang --keep-hierarchy --top jw_mon_terms -G N_LANES=16 -F build/mutants/35/rtl/jw_rxdsp.f
prep -top jw_mon_terms
blackbox jw_csa_tree*
hierarchy -top jw_mon_terms

[strategy sat]
use sat
depth 2
timeout 5

[strategy pdr]
use sby
engine abc pdr
