# Synthesis of one top on ASAP7

yosys -import

set top $::env(ZM_TOP)
set out $::env(ZM_OUT)
set libs $::env(ZM_LIBS)
set dff_lib $::env(ZM_DFF_LIB)
set keep $::env(ZM_KEEP)
set macros $::env(ZM_MACRO_LIBS)

# Read the macros as black boxes and the design around them
set blackboxes {}
foreach lib $macros {
  read_liberty -lib $lib
  lappend blackboxes --blackboxed-module [file rootname [file tail $lib]]
}
# Raise the loop unroll limit of the reader above its default of 4,000,
# which a loop nest over the lanes of the P = 64 build can pass
set hier [expr {[info exists ::env(ZM_HIER)] && $::env(ZM_HIER) ne ""}]
set reader [list -F rtl/zm.f --top $top --unroll-limit 65536 {*}$blackboxes {*}$::env(ZM_PARAMS)]
if {$hier} {
  read_slang {*}$reader --keep-hierarchy
} else {
  read_slang {*}$reader
}
hierarchy -check -top $top

# Number the private names that rename -enumerate leaves (memories) by their
# first use, so that two copies of one module dump the same text
proc canonical {text} {
  set out ""
  set last 0
  set ids [dict create]
  foreach pair [regexp -all -inline -indices {\$[0-9]+} $text] {
    lassign $pair from to
    set token [string range $text $from $to]
    if {![dict exists $ids $token]} {
      dict set ids $token "\$[dict size $ids]"
    }
    append out [string range $text $last [expr {$from - 1}]] [dict get $ids $token]
    set last [expr {$to + 1}]
  }
  append out [string range $text $last end]
  return $out
}

# Merge identical copies of a module, deepest first, until none is left
# Retype all copies found in a pass with one chtype, because chtype walks
# every cell of the design and the reader gives the P = 64 mimo 20,000
# modules.
proc merge_copies {top} {
  yosys rename -enumerate
  set merged 1
  while {$merged} {
    set merged 0
    set seen [dict create]
    set maps {}
    foreach module [split [string trim [tee -q -s result.string select -list-mod *]] "\n"] {
      set cut [string first "\$" $module]
      if {$cut < 0} {
        continue
      }
      yosys cd $module
      set text [tee -q -s result.string dump]
      yosys cd ..
      set key [string range $module 0 [expr {$cut - 1}]]
      set text [regsub -all -line {^ *attribute \\module .*$} $text ""]
      append key [canonical [regsub -line {^module .*$} $text ""]]
      if {[dict exists $seen $key]} {
        lappend maps -map $module [dict get $seen $key]
        set merged 1
      } else {
        dict set seen $key $module
      }
    }
    if {$merged} {
      chtype {*}$maps
    }
    hierarchy -top $top
  }
}

# Keep the unit's own modules and fold the shared leaves into them, so
# that constant operands (twiddles, table phases) still fold
if {$hier} {
  setattr -mod -set keep_hierarchy 1 *
  foreach leaf $::env(ZM_HIER) {
    setattr -mod -unset keep_hierarchy "$leaf\$*"
  }

  # Merge the copies before folding the leaves. The reader gives every
  # instance its own module, and folding and cleaning the 64 mimo lanes one
  # by one held 4 GB for more than 8 minutes. The second pass catches
  # copies that differ only in what the cleanup removes.
  merge_copies $top
  flatten
  opt_clean
  merge_copies $top

  # Name each remaining module after its source module
  set count [dict create]
  foreach module [split [string trim [tee -q -s result.string select -list-mod *]] "\n"] {
    set cut [string first "\$" $module]
    if {$cut < 0} {
      continue
    }
    set base [string range $module 0 [expr {$cut - 1}]]
    dict incr count $base
    set name "${base}_[dict get $count $base]"
    yosys rename $module $name
    chtype -map $module $name
  }
  tee -q -o $out/modules.txt select -list-mod *
}

# Coarse synthesis, each distinct module once
# Skip resource sharing, because its SAT search stalled the synthesis of
# zm_adapt
synth -top $top -run :fine -noabc -noshare

# Refuse a memory over 4,096 bits that is not a macro
# Two arrays stay in flops on purpose. A delay line is a shift register, and
# the adapt regressor history is written and read in every clock while the
# RAM wrapper has one port.
set flop_arrays {*dl_pipe_q *hs_mem_q}
memory_collect
set too_big 0

# An array written only at constant addresses is a register bank (a
# pipeline stage written in a loop over its lanes), not a RAM
set addressed [split [string trim [tee -q -s result.string select -list \
  t:\$mem_v2 %ci:+\$mem_v2\[WR_ADDR\] t:\$mem_v2 %d %co:+\$mem_v2\[WR_ADDR\] t:\$mem_v2 %i]] "\n"]
foreach path [split [string trim [tee -q -s result.string select -list t:\$mem_v2]] "\n"] {
  if {$path eq ""} {
    continue
  }
  set slash [string first "/" $path]
  set module [string range $path 0 [expr {$slash - 1}]]
  set cell [string range $path [expr {$slash + 1}] end]
  set bits [expr {[rtlil::get_param -uint $module $cell WIDTH] * [rtlil::get_param -uint $module $cell SIZE]}]
  set writes [rtlil::get_param -uint $module $cell WR_PORTS]
  puts "synth: memory $path has $bits bits and $writes write ports"
  set kept 0
  foreach pattern $flop_arrays {
    if {[string match $pattern $path]} {
      set kept 1
    }
  }
  # A read-only table (a case statement turned ROM) becomes logic, not a RAM.
  if {$writes > 0 && $bits > 4096 && $kept} {
    puts "synth: memory $path is kept in flops"
  } elseif {$writes > 0 && $bits > 4096 && [lsearch -exact $addressed $path] < 0} {
    puts "synth: memory $path is written at constant addresses and kept in flops"
  } elseif {$writes > 0 && $bits > 4096} {
    puts "synth: memory $path is over 4,096 bits and not a macro"
    set too_big 1
  }
}
if {$too_big} {
  error "synth: a memory over 4,096 bits is not mapped to a macro"
}

# Map to the slow-corner cells, one module at a time when the unit keeps
# its hierarchy, so that only one module is ever held as single gates
set constr [open $out/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
# Map with one choice pass and delay-driven sizing. The default abc script
# starts with &fraig and scorr, which did not finish on the multiplier
# arrays of zm_ingress in 95 minutes.
set script [open $out/abc.script w]
puts $script "strash; &get -n; &dch -f; &nf -D 2500; &put"
puts $script "buffer -c; topo; stime -c; upsize -c -D 2500; dnsize -c -D 2500; stime -p"
close $script
set abc_args [list -script $out/abc.script -constr $out/abc.constr]
foreach lib $libs {
  lappend abc_args -liberty $lib
}
set dont_use [list -dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*]
if {$hier} {
  set parts [split [string trim [tee -q -s result.string select -list-mod A:keep_hierarchy]] "\n"]
} else {
  set parts [list $top]
}
foreach part $parts {
  puts "synth: mapping $part"
  opt -fast -full $part
  memory_map $part
  opt -full $part
  techmap $part
  opt -fast $part
  opt -purge $part
  # Name each register cell after its register, for the path reports
  yosys rename -wire $part/t:*DFF*
  dfflibmap -liberty $dff_lib {*}$dont_use $part
  opt $part
  abc {*}$abc_args {*}$dont_use $part
  setundef -zero $part
  opt_clean -purge $part
}
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
opt_clean -purge

# Report cells and area, submodules included
set stat_args [list -top $top]
foreach lib [concat $libs $macros] {
  lappend stat_args -liberty $lib
}
tee -q -o $out/area.json stat -hierarchy -json {*}$stat_args
tee -q -o $out/area.txt stat -hierarchy {*}$stat_args

# Keep only the unit boundaries for timing
if {$keep ne ""} {
  setattr -mod -set keep_hierarchy 1 {*}$keep
}
if {!$hier} {
  flatten
}
opt_clean -purge
write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
