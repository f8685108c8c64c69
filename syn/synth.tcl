# ============================================================================
# synth.tcl : Yosys synthesis of one module to ASAP7 cells
# ============================================================================
# Run as: yosys -c synth.tcl, with SYN_TOP, SYN_PARAMS, SYN_FLIST, SYN_SRC,
# SYN_OUT and SYN_BLACKBOX set in the environment.

yosys -import

set top       $::env(SYN_TOP)
set src       $::env(SYN_SRC)
set out       $::env(SYN_OUT)
set platform  $::env(FLOW_HOME)/platforms/asap7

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
set slang_args [list -D SYNTHESIS -D SHN_ASAP7 --keep-hierarchy --ignore-assertions \
  -I $src/rtl/include --top $top]
foreach {name value} $::env(SYN_PARAMS) {
  lappend slang_args -G $name=$value
}
foreach macro $macros {
  lappend slang_args --blackboxed-module $macro
}
foreach module $::env(SYN_BLACKBOX) {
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
hierarchy -check -top $top

# ----------------------------------------------------------------------------
# Hierarchy
# ----------------------------------------------------------------------------
# The units directly below the top keep their boundaries for the per-unit
# count, and everything below a unit is flattened into it.

foreach module [tee -q -s result.string select -list-mod *] {
  if {[regexp {\$[A-Za-z0-9_]+\.u_[A-Za-z0-9_]+$} $module]} {
    setattr -mod -set keep_hierarchy 1 $module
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
# The netlist check needs function only, so SYN_FAST maps with ABC's
# default script, which takes minutes where the delay script takes hours.
if {[info exists ::env(SYN_FAST)] && $::env(SYN_FAST)} {
  abc {*}$lib_args {*}$dont_use
} else {
  abc -script $::env(FLOW_HOME)/scripts/abc_speed.script {*}$lib_args {*}$dont_use \
    -constr $out/abc.constr -D 2500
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
tee -o $out/check.txt check -mapped
