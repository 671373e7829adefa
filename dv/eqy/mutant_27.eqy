# Mutant 27 against the MLSE at 16 lanes, from reset

# The window module is the same in both copies, so it stays a black box. Both copies start from the
# state that one reset cycle leaves, because the mutant changes a reset value, and the two flag
# registers that meet it are left unmatched so that the proof runs through them.
[gold]
read_slang --keep-hierarchy --top jw_mlse -G N_LANES=16 -F rtl/jw_rxdsp.f
prep -top jw_mlse
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w jw_mlse
blackbox jw_mlse_window*
hierarchy -top jw_mlse

[gate]
read_slang --keep-hierarchy --top jw_mlse -G N_LANES=16 -F build/mutants/27/rtl/jw_rxdsp.f
prep -top jw_mlse
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w jw_mlse
blackbox jw_mlse_window*
hierarchy -top jw_mlse

[match *]
gold-nomatch prev_valid_s11
gold-nomatch flags_s11

[strategy sat]
use sat
depth 4
timeout 5

[strategy pdr]
use sby
engine abc pdr
