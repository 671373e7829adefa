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
read_slang --keep-hierarchy --top $top {*}$params {*}$::env(SYN_SOURCES)
hierarchy -check -top $top

# Keep the large repeated blocks as modules and flatten the rest.
# read_slang writes one module per instance, named by its instance path. Instances whose paths
# differ only in generate indices have the same parameters in this design, so each group is mapped
# once, through its first module. OpenROAD flattens the netlist again when it links it.
tee -q -o $out/modules.txt ls
set kept {}
set channel [open $out/modules.txt]
foreach module [lsort -dictionary [split [read $channel] "\n"]] {
  set module [string trim $module]
  foreach pattern $::env(SYN_KEEP) {
    if {![string match $pattern $module]} {
      continue
    }
    set group [regsub -all {\[[0-9]+\]} $module {[]}]
    if {![dict exists $kept $group]} {
      dict set kept $group $module
      setattr -mod -set keep_hierarchy 1 $module
    } else {
      chtype -map $module [dict get $kept $group]
    }
  }
}
close $channel
hierarchy -top $top
flatten
synth -top $top -noabc
opt -purge

# Name every flop after its register, so that path reports are readable
yosys rename -wire -suffix _reg

# Map flops, then logic with abc against the slow corner
set lib_args {}
foreach lib $libs {
  lappend lib_args -liberty $lib
}
set dont_use {-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*}
dfflibmap {*}$lib_args {*}$dont_use

# Map the modules of SYN_ABC_LIGHT without the SAT sweep (&fraig -x) of the default script.
# The sweep did not finish in 88 minutes on the 144 multiplies of the CDR phase detector, and
# the rest of the script maps that module in about a minute.
if {[info exists ::env(SYN_ABC_LIGHT)] && [string trim $::env(SYN_ABC_LIGHT)] ne ""} {
  abc -D 2710 -script {+strash;dc2;dretime;strash;&get,-n;&dch,-f;&nf,{D};&put} \
    {*}$lib_args {*}$dont_use {*}$::env(SYN_ABC_LIGHT)
}
abc -D 2710 {*}$lib_args {*}$dont_use
setundef -zero
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
opt_clean -purge

# Report and write the netlist
tee -q -o $out/stat.txt stat -top $top {*}$lib_args
write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
