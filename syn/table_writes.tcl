# Table write check: an asserting reset never starts a write into the walk,
# position or calibration tables, which keep their contents through reset.
# Run as: KGL_PARAMS="NAME=VALUE ..." yosys -c syn/table_writes.tcl
#
# rst_n reaches the flops in any order within the reset tree's skew, so any
# subset of the flops with an asynchronous reset can hold its reset value
# while the rest hold their state. For every table RAM we prove, with the
# flops as free state, that no such subset raises the write enable from 0.
# The check is a two-step sat run: step 1 is the state before reset and step
# 2 the same state with some reset flops at their reset value (see
# syn/table_writes_map.v). Inputs and RAM read data are free in both steps.
# Every other RAM (FIFOs, history and snapshot buffers, per-channel filter
# state) is left out, because reset empties or refills it before use, so what
# a write at reset leaves there is never read.

set overrides {}
set blocks 16
if {[info exists ::env(KGL_PARAMS)]} {
  foreach param $::env(KGL_PARAMS) {
    lappend overrides -G $param
    regexp {^NUM_BLOCKS=([0-9]+)$} $param -> blocks
  }
}

yosys read_slang -f rtl/kgl_sim.f --top kgl_top {*}$overrides
yosys hierarchy -check -top kgl_top
yosys proc
yosys flatten
yosys opt_clean
yosys memory_collect

# Table RAMs, each of which must be found
yosys select -set walk t:\$mem_v2 r:MEMID=*.u_cft.walk_q %i
yosys select -set position t:\$mem_v2 r:MEMID=*.u_tables.g_block*.u_position.* %i
yosys select -set calibration t:\$mem_v2 r:MEMID=*.u_tables.g_block*.u_calibration.* %i
yosys select -assert-count $blocks @walk
yosys select -assert-count $blocks @position
yosys select -assert-count $blocks @calibration
yosys select -set tables @walk @position @calibration %u %u
yosys setattr -set keep 1 @tables %ci1:+\$mem_v2\[WR_EN\] w:* %i

set dump /tmp/kgl_table_writes_[pid].il
yosys tee -q -o $dump dump @tables
set handle [open $dump]
set text [read $handle]
close $handle
file delete $dump

# Write enables as sat signals
set enables {}
set memory ""
foreach line [split $text "\n"] {
  if {[regexp {^\s+cell \$mem_v2 (\S+)} $line -> memory]} {
    continue
  }
  if {[regexp {^\s+connect \\WR_EN (.*)$} $line -> spec]} {
    if {[regexp {[0-9]+'[01x]*1} $spec]} {
      puts stderr "table_writes: $memory is written unconditionally"
      exit 1
    }
    set bits {}
    foreach {token name index} [regexp -all -inline {([\\$][^\s\{\}]+)(?: (\[[0-9:]+\]))?} $spec] {
      lappend bits "$name$index"
    }
    if {[llength $bits] == 0} {
      puts stderr "table_writes: $memory has no write enable"
      exit 1
    }
    lappend enables $memory [join $bits ,]
  }
}
if {[llength $enables] != 6 * $blocks} {
  puts stderr "table_writes: found [expr {[llength $enables] / 2}] write ports, expected [expr {3 * $blocks}]"
  exit 1
}

# Flops become free state that holds or, with an asynchronous reset, may
# take the reset value. Any other kind of storage element stops the check.
yosys techmap -max_iter 1 -map syn/table_writes_map.v t:\$aldff t:\$adff t:\$dff
yosys select -assert-none t:\$adffe t:\$aldffe t:\$dffe t:\$dffsr t:\$dffsre t:\$sdff \
  t:\$sdffe t:\$sdffce t:\$dlatch t:\$adlatch t:\$sr t:\$ff t:\$_*FF*_ t:\$_*LATCH*_ t:\$_SR_*
yosys opt_clean

# Runs sat and tells whether the proof held
proc proved {args} {
  set log /tmp/kgl_table_writes_[pid].log
  yosys tee -q -o $log sat -ignore_unknown_cells {*}$args
  set handle [open $log]
  set text [read $handle]
  close $handle
  file delete $log
  if {[regexp {SUCCESS!} $text]} {
    return 1
  }
  if {![regexp {FAIL!} $text]} {
    puts stderr "table_writes: sat gave no result"
    exit 1
  }
  puts $text
  return 0
}

set failed 0
foreach {memory enable} $enables {
  # The enable must be able to rise at all, or the proof below is empty
  if {[proved -prove $enable 0]} {
    puts stderr "table_writes: FAIL $memory, the write enable is constant"
    incr failed
  } elseif {![proved -seq 2 -set-at 1 $enable 0 -prove $enable 0 -prove-skip 1 -show $enable]} {
    puts stderr "table_writes: FAIL $memory, a reset can raise its write enable"
    incr failed
  } else {
    puts "table_writes: PASS $memory"
  }
}
if {$failed > 0} {
  puts stderr "table_writes: $failed of [expr {[llength $enables] / 2}] write ports can be written at reset"
  exit 1
}
