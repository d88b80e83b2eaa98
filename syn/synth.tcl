yosys -import

set out_dir $::env(SYN_OUT)
set cell_libs $::env(SYN_CELL_LIBS)
set macro_libs $::env(SYN_MACRO_LIBS)
set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

set lib_args {}
foreach lib [concat $cell_libs $macro_libs] {
  lappend lib_args -liberty $lib
}
set dont_use_args {}
foreach cell $dont_use {
  lappend dont_use_args -dont_use $cell
}

# a rest block comes back from synth.py after its cut children were removed, with the macro
# boxes in the same file
if {$::env(SYN_MODE) eq "rest"} {
  read_json $out_dir/rest.json
  hierarchy -top $::env(SYN_TOP)
} else {
  # macros are black boxes
  foreach lib $macro_libs {
    read_liberty -lib $lib
  }

  read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions \
    -f $::env(SYN_FILE_LIST) --top dzh_t2t
}

# each unit instance gets its own netlist so the instances can be synthesized
# in parallel, and the top keeps them as black boxes under plain module names
if {$::env(SYN_MODE) eq "top"} {
  hierarchy -top dzh_t2t
  set list [open $out_dir/units.txt w]
  foreach module [tee -q -s result.string select -list-mod {*}$::env(SYN_UNITS)] {
    regsub {^[^$]*\$} $module {} path
    set name [regsub -all {[^A-Za-z0-9]+} $path _]
    puts $list "$module $name"
    yosys blackbox $module
    yosys chtype -set $name t:$module
    yosys rename $module $name
  }
  close $list
} elseif {$::env(SYN_MODE) ne "rest"} {
  hierarchy -top $::env(SYN_UNITS)
  yosys rename $::env(SYN_UNITS) $::env(SYN_TOP)
}

# Every module is elaborated once per instance path, so the children to cut are found by the
# path in their module name and kept as boxes through the flattening. synth.py then takes them
# out of the flat module and reads the result back in rest mode.
if {$::env(SYN_MODE) eq "cut"} {
  regsub {^[^$]*\$} $::env(SYN_UNITS) {} block_path
  set matches [open $out_dir/matches.txt w]
  foreach module [tee -q -s result.string select -list-mod *] {
    if {![regsub {^[^$]*\$} $module {} path]
        || [string first "$block_path." $path] != 0} {
      continue
    }
    set child [string range $path [string length "$block_path."] end]
    set index 0
    foreach pattern [split $::env(SYN_CUT) " "] {
      if {[regexp "^(?:$pattern)\$" $child]} {
        puts $matches "$index $child"
        yosys blackbox $module
      }
      incr index
    }
  }
  close $matches
  hierarchy -top $::env(SYN_TOP)
  yosys proc
  flatten
  opt_clean
  write_json $out_dir/cut.json
  return
}

synth -top $::env(SYN_TOP) -flatten -noabc \
  -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
opt -purge

dfflibmap -liberty $::env(SYN_DFF_LIB) {*}$dont_use_args
opt
setundef -zero

set constr [open $out_dir/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
# the fast mapping serves the gate-level run only, because the speed script takes hours on the
# large flat units of the small build
if {$::env(SYN_ABC) eq "fast"} {
  set abc_script [file dirname [info script]]/abc_fast.script
} else {
  set abc_script $::env(FLOW_HOME)/scripts/abc_speed.script
}
abc -script $abc_script {*}$lib_args {*}$dont_use_args -constr $out_dir/abc.constr \
  -D $::env(SYN_PERIOD_PS)

splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

tee -o $out_dir/check.txt check
tee -q -o $out_dir/stat.json stat -json {*}$lib_args
write_verilog -noexpr -noattr -nohex -nodec $out_dir/netlist.v

# the port check of a rest block needs the pin directions of the cells
if {$::env(SYN_MODE) eq "rest"} {
  foreach lib $cell_libs {
    read_liberty -lib $lib
  }
  write_json $out_dir/netlist.json
}
