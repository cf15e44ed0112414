# netlist of the small build for the gate-level run, with the settings of syn/config.mk
# (slang, BTM_ASAP7, the macros as black boxes, the flow's flop mapping and excluded cells); abc maps
# without timing, because the flow's timed script more than doubles the run time at this size
yosys -import

set root $::env(BTM_ROOT)
set out $::env(BTM_OUT)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

set std_libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]
set macros [list fakeram7_64x256 fakeram7_128x64 fakeram7_256x34 fakeram7_256x256 fakeram7_2048x39]
set macro_libs [lmap m $macros { string cat $lib_dir/$m.lib }]

set files {}
set list_file [open $root/rtl/btm_dfe.f r]
foreach line [split [read $list_file] "\n"] {
  regsub {#.*} $line {} line
  set line [string trim $line]
  if { $line ne "" } { lappend files $root/$line }
}
close $list_file

foreach lib [concat $std_libs $macro_libs] {
  read_liberty -overwrite -setattr liberty_cell -lib $lib
}

set slang_args [list -D SYNTHESIS -D BTM_ASAP7 --compat=vcs --ignore-assertions --top btm_dfe]
dict for {name value} $::env(BTM_PARAMS) {
  lappend slang_args -G $name=$value
}
foreach m $macros { lappend slang_args --blackboxed-module $m }
read_slang {*}$slang_args {*}$files

hierarchy -check -top btm_dfe
synth -flatten -top btm_dfe -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v \
  -noabc
chformal -remove
delete t:\$print
opt -purge

set dont_use {-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*}
dfflibmap -liberty $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib {*}$dont_use
opt
setundef -zero

set lib_args {}
foreach lib $std_libs { lappend lib_args -liberty $lib }
abc -script +strash\;dc2\;map {*}$lib_args {*}$dont_use

splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

foreach lib $macro_libs { lappend lib_args -liberty $lib }
tee -o $out/stat.txt stat {*}$lib_args
check -assert -mapped
write_verilog -noattr -nohex -nodec $out/btm_dfe_gate.v
