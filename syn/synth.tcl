# ============================================================================
# synth.tcl : Yosys synthesis to ASAP7 cells
# ============================================================================
# Run as: yosys -c synth.tcl, with SYN_STEP, SYN_TOP, SYN_OUT and, by step,
# SYN_PARAMS, SYN_FLIST, SYN_SRC, SYN_RTLIL and SYN_BLACKBOX set in the
# environment.
#
#   split  elaborate SYN_TOP, flatten each unit below it, write design.il
#   map    map one module of SYN_RTLIL, the modules of SYN_BLACKBOX empty
#   full   elaborate and map SYN_TOP, the modules of SYN_BLACKBOX empty

yosys -import

set step      $::env(SYN_STEP)
set top       $::env(SYN_TOP)
set out       $::env(SYN_OUT)
set platform  $::env(FLOW_HOME)/platforms/asap7
set blackbox  [expr {[info exists ::env(SYN_BLACKBOX)] ? $::env(SYN_BLACKBOX) : ""}]

# ----------------------------------------------------------------------------
# Libraries
# ----------------------------------------------------------------------------
set cell_libs [list \
  $platform/lib/NLDM/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $platform/lib/NLDM/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $platform/lib/NLDM/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $platform/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $platform/lib/NLDM/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]
set dff_lib $platform/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
set macros {fakeram7_256x256 fakeram7_256x32 fakeregfile_128x64 fakeregfile_64x64
  fakeregfile_32x46}

set lib_args {}
foreach lib $cell_libs {
  lappend lib_args -liberty $lib
}
set dont_use {}
foreach cell {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $cell
}

# Cells and macros are read as black boxes, so the final check knows their
# pin directions.
foreach lib $cell_libs {
  read_liberty -lib $lib
}
foreach macro $macros {
  read_liberty -lib $platform/lib/NLDM/$macro.lib
}

# ----------------------------------------------------------------------------
# Read
# ----------------------------------------------------------------------------
if {$step eq "map"} {
  read_rtlil $::env(SYN_RTLIL)
} else {
  set src $::env(SYN_SRC)
  set slang_args [list -D SYNTHESIS -D SHN_ASAP7 --keep-hierarchy --ignore-assertions \
    -I $src/rtl/include --top $top]
  foreach {name value} $::env(SYN_PARAMS) {
    lappend slang_args -G $name=$value
  }
  foreach macro $macros {
    lappend slang_args --blackboxed-module $macro
  }
  foreach module $blackbox {
    lappend slang_args --blackboxed-module $module
  }
  set fh [open $::env(SYN_FLIST) r]
  foreach line [split [read $fh] "\n"] {
    if {[string match rtl/*.v $line]} {
      lappend slang_args $src/$line
    }
  }
  close $fh
  lappend slang_args $src/rtl/common/shn_ram_1rw_asap7.v $src/rtl/common/shn_ram_1r1w_asap7.v
  read_slang {*}$slang_args
  setattr -unset init
}
hierarchy -check -top $top

# ----------------------------------------------------------------------------
# Split into units
# ----------------------------------------------------------------------------
# Every unit directly below the top is flattened into one module named after
# its own RTL module, and the units are then mapped one by one.

if {$step eq "split"} {
  set units {}
  foreach module [tee -q -s result.string select -list-mod *] {
    if {[regexp "^(\[A-Za-z0-9_\]+)\\\$$top\\.u_\[A-Za-z0-9_\]+\$" $module -> name]} {
      setattr -mod -set keep_hierarchy 1 $module
      lappend units [list $module $name]
    }
  }
  flatten
  opt_clean
  set fh [open $out/units.txt w]
  foreach unit $units {
    lassign $unit module name
    yosys rename $module $name
    chtype -map $module $name $top
    puts $fh $name
  }
  close $fh
  write_rtlil $out/design.il
  return
}

foreach module $blackbox {
  if {$step eq "map"} {
    blackbox $module
  }
}

# ----------------------------------------------------------------------------
# Generic synthesis
# ----------------------------------------------------------------------------
synth -top $top -flatten -noabc -run :fine \
  -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v

# Flop arrays up to the flow's limit are accepted, and anything larger must
# have been mapped to macros by the RAM wrappers.
set memory_max_bits 4096
set fh [open $out/memories.txt w]
foreach path [split [string trim [tee -q -s result.string select -list t:\$mem_v2]] "\n"] {
  if {$path eq ""} {
    continue
  }
  set index [string first "/" $path]
  set module [string range $path 0 [expr {$index - 1}]]
  set instance [string range $path [expr {$index + 1}] end]
  set bits [expr {[rtlil::get_param -uint $module $instance WIDTH] * \
                  [rtlil::get_param -uint $module $instance SIZE]}]
  puts $fh "$bits $path"
  if {$bits > $memory_max_bits} {
    error "memory $path has $bits bits and is not mapped to macros"
  }
}
close $fh
synth -top $top -flatten -noabc -run fine: \
  -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
chformal -remove
delete t:\$print
opt -purge
yosys rename -wire
tee -o $out/generic.txt stat

# ----------------------------------------------------------------------------
# Technology mapping
# ----------------------------------------------------------------------------
dfflibmap -liberty $dff_lib {*}$dont_use
opt
setundef -zero

set constr [open $out/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
# The mapping is ABC's delay-oriented mapper (&nf) with the buffering and
# gate sizing of the flow's delay script, but without its structural choice
# rounds (&dch, &synch2). One &synch2 round alone made the tracker's run
# take 42 minutes, where &nf, buffering and sizing take under 3 minutes. The
# netlist check needs function only, so SYN_FAST maps with ABC's default
# script.
set script [open $out/abc.script w]
puts $script [join {
  "&get -n" "&st" "&nf" "&put"
  "buffer -c" "topo" "stime -c" "upsize -c" "dnsize -c"} "\n"]
close $script
if {[info exists ::env(SYN_FAST)] && $::env(SYN_FAST) eq "1"} {
  abc {*}$lib_args {*}$dont_use
} else {
  abc -script $out/abc.script {*}$lib_args {*}$dont_use -constr $out/abc.constr
}

splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
insbuf -buf BUFx2_ASAP7_75t_R A Y

# ----------------------------------------------------------------------------
# Reports and netlist
# ----------------------------------------------------------------------------
# The netlist is written ahead of the final check so that a design with
# check problems can still be timed. report.py counts the problems.
tee -o $out/stat.txt stat {*}$lib_args
write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v

# OpenSTA reads no parameter list on an instance, so the parameters of the
# black-box instances are dropped from the netlist.
if {$blackbox ne ""} {
  set fh [open $out/netlist.v r]
  set lines [split [read $fh] "\n"]
  close $fh
  set kept {}
  set in_params 0
  foreach line $lines {
    if {[regexp {^(\s*\S+) #\($} $line -> head]} {
      set in_params 1
      continue
    }
    if {$in_params && [regexp {^\s*\) (.*)$} $line -> tail]} {
      set in_params 0
      lappend kept "$head $tail"
      continue
    }
    if {!$in_params} {
      lappend kept $line
    }
  }
  set fh [open $out/netlist.v w]
  puts -nonewline $fh [join $kept "\n"]
  close $fh
}
tee -o $out/check.txt check -mapped
