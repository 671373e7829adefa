# Yosys synthesis of one module for ASAP7
yosys -import

set top $::env(SYN_TOP)
set out $::env(SYN_OUT)
set libs $::env(SYN_LIBS)

# Read the sources with the requested parameters
set params {}
foreach pair $::env(SYN_PARAMS) {
  lappend params -G $pair
}
read_slang --top $top {*}$params {*}$::env(SYN_SOURCES)
hierarchy -check -top $top

# Elaborate and optimize
synth -top $top -flatten -noabc
opt -purge

# Map flops, then logic with abc against the slow corner
set lib_args {}
foreach lib $libs {
  lappend lib_args -liberty $lib
}
set dont_use {-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*}
dfflibmap {*}$lib_args {*}$dont_use
abc -D 2710 {*}$lib_args {*}$dont_use
setundef -zero
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
opt_clean -purge

# Report and write the netlist
tee -q -o $out/stat.txt stat -top $top {*}$lib_args
write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
