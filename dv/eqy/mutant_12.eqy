# Mutant 12 against the CDR detector at 32 lanes

# The extra pass of the group loop writes only the group past the last one, which does not exist,
# so at 32 lanes both groups and the word sum behind them are compared.
[gold]
read_slang --top jw_cdr_detector -G N_LANES=32 -F rtl/jw_rxdsp.f
prep -top jw_cdr_detector

[gate]
read_slang --top jw_cdr_detector -G N_LANES=32 -F build/mutants/12/rtl/jw_rxdsp.f
prep -top jw_cdr_detector

[strategy sat]
use sat
depth 2
timeout 5

[strategy pdr]
use sby
engine abc pdr
