# Alpha search bounds and states, N_LANES = 16
#
# Every input of the search is free, the configuration included, so the proof covers writes in
# any cycle. The compare pipeline is three stages deep, and the properties close by induction
# within it; depth 6 leaves a margin. The sums and products take any value, so the proof says
# nothing about which way the search steps, only that it steps by one grid step with its c[5]
# pulse, once per block, and keeps its value within 0 to alpha_max.

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
prove: depth 6
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang --top jw_alpha_search_formal -G N_LANES=16 rtl/jw_rxdsp_pkg.sv rtl/jw_add_tree.sv rtl/jw_alpha_search.sv jw_alpha_search_formal.sv
prep -top jw_alpha_search_formal

[files]
rtl
dv/formal/jw_alpha_search_formal.sv
