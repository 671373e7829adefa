# Mutant 52 against the lane sum at 48 lanes

# At 48 lanes the sum has trees of 16 inputs and of 3 inputs, so both a full tree and a padded one
# are compared.
[gold]
read_slang --top jw_lane_sum -G N_LANES=48 -G VALUE_W=2 -F rtl/jw_rxdsp.f
prep -top jw_lane_sum

[gate]
read_slang --top jw_lane_sum -G N_LANES=48 -G VALUE_W=2 -F build/mutants/52/rtl/jw_rxdsp.f
prep -top jw_lane_sum

[strategy sat]
use sat
depth 2
timeout 5

[strategy pdr]
use sby
engine abc pdr
