# Mutant 6 against the ADC front at 16 lanes

[gold]
read_slang --top jw_adc_front -G N_LANES=16 -F rtl/jw_rxdsp.f
prep -top jw_adc_front

[gate]
read_slang --top jw_adc_front -G N_LANES=16 -F build/mutants/6/rtl/jw_rxdsp.f
prep -top jw_adc_front

[strategy sat]
use sat
depth 2
timeout 5

[strategy pdr]
use sby
engine abc pdr
