yosys -import

set top $::env(MPIM_TOP)
set out_dir $::env(MPIM_OUT)
set period $::env(MPIM_PERIOD)
set libs $::env(MPIM_LIBS)
set dff_lib $::env(MPIM_DFF_LIB)
set flow_dir $::env(FLOW_HOME)

set lib_args {}
foreach lib $libs {
  lappend lib_args -liberty $lib
}
set dont_use_args {}
foreach cell {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use_args -dont_use $cell
}

# standard cells and the ram macro as black boxes
foreach lib $libs {
  read_liberty -lib $lib
}

# units synthesized on their own come in as black boxes, declared by the port
# lists that run.sh cuts out of their netlists
set unit_netlists [split [string trim $::env(MPIM_UNIT_NETLISTS)]]
set slang_args {}
foreach netlist $unit_netlists {
  lappend slang_args --blackboxed-module [file tail [file dirname $netlist]]
  read_verilog -lib [file dirname $netlist]/ports.v
}

foreach setting [split [string trim $::env(MPIM_PARAMS)]] {
  lappend slang_args -G $setting
}
read_slang -D SYNTHESIS --ignore-assertions --top $top {*}$slang_args \
  -f $::env(MPIM_FILELIST)
setattr -unset init

# unit netlists are built with default parameters, so the instances must use
# the defaults too and drop their parameter lists
foreach netlist $unit_netlists {
  set unit [file tail [file dirname $netlist]]
  set cells [tee -q -s result.string dump t:$unit]
  foreach name [lsort -unique [regexp -all -inline {parameter \\\S+} $cells]] {
    setparam -unset [string range $name 11 end] t:$unit
  }
}
hierarchy -check -top $top

synth -flatten -top $top -run :fine -booth \
  -extra-map $flow_dir/platforms/common/lcu_kogge_stone.v

# the layout flow refuses a memory over 4096 bits, so stop here as well
set too_big 0
foreach path [split [string trim [tee -q -s result.string select -list t:\$mem_v2]] "\n"] {
  if {$path eq ""} {
    continue
  }
  set slash [string first "/" $path]
  set module [string range $path 0 [expr {$slash - 1}]]
  set cell [string range $path [expr {$slash + 1}] end]
  set bits [expr {[rtlil::get_param -uint $module $cell WIDTH] * [rtlil::get_param -uint $module $cell SIZE]}]
  if {$bits > 4096} {
    puts "memory $path has $bits bits"
    set too_big 1
  }
}
if {$too_big} {
  error "memories over 4096 bits must go through mpim_ram_1rw"
}

# fine synthesis without the generic abc pass, the liberty abc below maps once
synth -top $top -run fine: -noabc -booth \
  -extra-map $flow_dir/platforms/common/lcu_kogge_stone.v
chformal -remove
delete t:\$print
renames -wire
opt -purge

dfflibmap -liberty $dff_lib {*}$dont_use_args
opt
setundef -zero

set constr_file $out_dir/abc.constr
set constr [open $constr_file w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
# the flow's speed script repeats its mapping five times, which takes too long
# on the buffer crossbars, where MPIM_ABC_FAST keeps the built-in single pass
set abc_script_args [list -script $flow_dir/scripts/abc_speed.script]
if {$::env(MPIM_ABC_FAST) ne ""} {
  set abc_script_args {}
}
abc {*}$abc_script_args {*}$lib_args {*}$dont_use_args \
  -constr $constr_file -D $period

splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
insbuf -buf BUFx2_ASAP7_75t_R A Y

tee -o $out_dir/check.txt check -mapped
write_verilog -noattr -noexpr -nohex -nodec $out_dir/netlist.v
tee -o $out_dir/stat.txt stat -top $top {*}$lib_args
