# Elaboration check with Yosys: no latch, loop, undriven or multiply driven net.
# Run as: KGL_TOP=top KGL_PARAMS="NAME=VALUE ..." KGL_FILELIST=rtl/kgl_rtl.f yosys -c syn/elab.tcl

# abc can hang on a long TMPDIR
set ::env(TMPDIR) /tmp

foreach name {KGL_TOP KGL_FILELIST FLOW_HOME} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "elab: $name is not set"
    exit 1
  }
}

# Macros are blackboxes taken from the platform Liberty files
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach macro {
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
  fakeram_256x128 fakeram7_256x32 fakeram_256x64 fakeram_512x8
} {
  yosys read_liberty -lib $lib_dir/$macro.lib
}

set overrides {}
if {[info exists ::env(KGL_PARAMS)]} {
  foreach param $::env(KGL_PARAMS) {
    lappend overrides -G $param
  }
}

yosys read_slang -f $::env(KGL_FILELIST) --top $::env(KGL_TOP) {*}$overrides
yosys hierarchy -check -top $::env(KGL_TOP)

# read_slang drives every variable bit that nothing assigns from a constant
# x through a $buf cell, which check does not report, so we look for them.
set netlist [file join /tmp kgl_elab_[pid].il]
yosys write_rtlil $netlist
set handle [open $netlist]
set lines [split [read $handle] "\n"]
close $handle
file delete $netlist

set module ""
set cell_type ""
set undriven 0
set x_input 0
foreach line $lines {
  if {[regexp {^module (\S+)} $line -> module]} {
    continue
  }
  if {[regexp {^\s+cell (\S+) } $line -> cell_type]} {
    set x_input 0
    continue
  }
  if {$cell_type eq "\$buf" && [regexp {^\s+connect \\A .*[0-9]+'[01xz]*x} $line]} {
    set x_input 1
  } elseif {$x_input && [regexp {^\s+connect \\Y (.*)$} $line -> wire]} {
    puts stderr "elab: undriven variable $wire in $module"
    incr undriven
    set x_input 0
  } elseif {[regexp {^\s+end$} $line]} {
    set cell_type ""
  }
}
if {$undriven > 0} {
  puts stderr "elab: $undriven undriven variables"
  exit 1
}

yosys proc
yosys flatten
yosys opt_clean

# check -assert covers loops, undriven nets and multiple drivers
yosys check -assert
yosys select -assert-none {t:$dlatch} {t:$adlatch} {t:$dlatchsr} {t:$sr} {t:$_DLATCH_*} {t:$_SR_*}
yosys stat
