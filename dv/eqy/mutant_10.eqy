# Mutant 10 against the CDR lock detector, from reset

# Both copies start from the state that one reset cycle leaves. The limit flag of the mutant
# differs only while captured_q is clear, so only the ports are matched and the
# property-directed engine can find that relation inside the module.
[gold]
read_slang --top jw_cdr_lock -F rtl/jw_rxdsp.f
prep -top jw_cdr_lock
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w jw_cdr_lock

[gate]
read_slang --top jw_cdr_lock -F build/mutants/10/rtl/jw_rxdsp.f
prep -top jw_cdr_lock
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w jw_cdr_lock

[match *]
nodefault
gold-match clk
gold-match rst_n
gold-match *_i
gold-match *_o

[strategy pdr]
use sby
engine abc pdr
