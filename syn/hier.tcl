# Hierarchical netlist of bsw_top

yosys -import

set root $::env(BSW_ROOT)
set work $::env(HIER_WORK)
set step $::env(HIER_STEP)

# Parameters that select a unit netlist
# SLICE_INDEX is left out because the slice logic never reads it, so every
# slice of one size shares a netlist. The unit list step checks that it is unused.
set unit_params {
  bsw_l1    {ENTRIES L1_INDEX HART_INDEX}
  bsw_slice {NUM_WALK L2_ROWS L2_WAYS L2_CAM MSHR_ENTRIES PWC_ENTRIES}
  bsw_net   {NUM_L1 NUM_SLICES}
  bsw_shoot {NUM_HARTS NUM_SLICES}
  bsw_regs  {NUM_HARTS NUM_SLICES NUM_WALK}
}

proc fail {text} {
  puts stderr "hier: $text"
  exit 1
}

# Read the top with every unit as a black box
set sources {}
set listing [open $root/rtl/bsw_full.f]
foreach line [split [read $listing] "\n"] {
  set line [string trim [regsub {//.*$} $line ""]]
  if {$line eq "" || [string match {[-+]*} $line] || [string match rtl/sva/* $line]} {
    continue
  }
  lappend sources $root/$line
}
close $listing

set slang_args [list -D SYNTHESIS --keep-hierarchy --allow-use-before-declare --top bsw_top \
  -I $root/rtl/include]
dict for {module names} $unit_params {
  lappend slang_args --blackboxed-module $module
}
if {[info exists ::env(HIER_PARAMS)]} {
  foreach {key value} $::env(HIER_PARAMS) {
    lappend slang_args -G $key=$value
  }
}
read_slang {*}$slang_args {*}$sources
hierarchy -top bsw_top

# Give each unit instance the netlist of its parameter set
# Parameters named in HIER_SHARED select no netlist of their own, and every
# instance takes the netlist of the first instance with its other parameters.
set shared [expr {[info exists ::env(HIER_SHARED)] ? $::env(HIER_SHARED) : ""}]
set netlists [dict create]
set instances 0
dict for {module names} $unit_params {
  set count 0
  foreach path [lsort -dictionary [tee -q -s result.string select -list bsw_top/t:$module]] {
    set cell [string range $path [string length bsw_top/] end]
    set params {}
    set selecting {}
    foreach name $names {
      set value [rtlil::get_param -int bsw_top $cell $name]
      lappend params $name $value
      if {[lsearch -exact $shared $name] < 0} {
        lappend selecting $name $value
      }
    }
    set key [list $module $selecting]
    if {![dict exists $netlists $key]} {
      dict set netlists $key "${module}_$count"
      set run_params($key) $params
      incr count
    }
    lappend cells($key) $cell
    incr instances
  }
}
puts "hier: $instances unit instances, [dict size $netlists] unit netlists"

# List the unit runs
if {$step eq "plan"} {
  set slice_rtl [open $root/rtl/slice/bsw_slice.v]
  set uses [regexp -all {\mSLICE_INDEX\M} [read $slice_rtl]]
  close $slice_rtl
  if {$uses != 1} {
    fail "SLICE_INDEX is used in the slice logic, so the slices need netlists of their own"
  }
  set plan [open $work/units.txt w]
  dict for {key name} $netlists {
    set module [lindex $key 0]
    puts $plan "$name $module $run_params($key)"
    puts "hier: $name is $module $run_params($key), [llength $cells($key)] instances"
  }
  close $plan
  exit 0
}

# Retype each instance and drop its parameters
dict for {key name} $netlists {
  foreach cell $cells($key) {
    set unset {}
    foreach line [split [tee -q -s result.string dump bsw_top/$cell] "\n"] {
      if {[regexp {^\s*parameter\s+\\(\S+)} $line -> param]} {
        lappend unset -unset $param
      }
    }
    setparam -type $name {*}$unset bsw_top/$cell
  }
}
write_verilog -noattr -nohex -nodec -selected $work/top_only.v

# Join the top with the unit netlists, each module renamed to its netlist name
set out [open $work/bsw_top.v w]
set top_file [open $work/top_only.v]
puts $out [read $top_file]
close $top_file
dict for {key name} $netlists {
  set module [lindex $key 0]
  set path $work/$name/syn/$module/results/asap7/bandsaw_$module/base/1_2_yosys.v
  if {![file exists $path]} {
    fail "no netlist for $name at $path"
  }
  set unit_file [open $path]
  set text [read $unit_file]
  close $unit_file
  if {[regexp -all -line {^\s*module\s} $text] != 1} {
    fail "$path holds more than one module"
  }
  if {![regsub -line "^module $module\\(" $text "module $name\(" text]} {
    fail "$path does not define $module"
  }
  puts $out $text
  puts "hier: $name from $path"
}
close $out
puts "hier: wrote $work/bsw_top.v"
