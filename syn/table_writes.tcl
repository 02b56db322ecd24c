# Table write check: an asserting reset never raises a write into the walk,
# position or calibration tables, nor moves one or changes its data.
# Run as: KGL_PARAMS="NAME=VALUE ..." yosys -c syn/table_writes.tcl
#
# We prove with sat that, from any state that meets the invariant below and
# for three clock steps (two edges), kgl_top with rst_n reaching any of its
# asynchronously reset flops at any steps and in any order writes a table RAM
# only in a step in which the same design without reset writes it, at the same
# address and with the same data, so a write that the reset only delays or
# brings forward fails too. We assume that both runs see the same inputs and
# read the same data from every RAM, whose contents are not modelled. Anything
# that sat cannot decide, or a RAM, port or flop that is not found, fails the
# check.
#
# The start state is any state that meets an invariant of the access states of
# kgl_ctrl_apb and kgl_build_tables (one flop a state, at most one set in each
# unit, a start only to an idle block builder, the block builder busy only
# while kgl_ctrl waits for it, no access in the first cycle after reset). The
# invariant holds after reset, when all these flops are 0, and we prove first
# that a step of the design keeps it, so it holds in every state that the
# design reaches before reset.
#
# The valid flops of the block builder's hit pipeline (the stage valids of
# kgl_blockbuild and kgl_build_anger and the lookup valids of
# kgl_build_tables) get the same reset arrival in both copies. Clearing one
# only frees a table RAM for a write that waits for the lookup, which then
# completes as addressed a cycle or more early; the rule allows that, and a
# comparison step by step cannot tell it from a moved write. So this check
# does not cover a reset that reaches only those flops.
#
# The two runs are two copies of kgl_top without its RAMs, whose read data
# become shared inputs and whose table write ports become outputs. The flop
# models are in syn/table_writes_map.v. Every other RAM (FIFOs, history and
# snapshot buffers, per-channel filter state) is not checked, because reset
# empties or refills it before use, so what a write at reset leaves there is
# never read.

set overrides {}
set blocks 16
if {[info exists ::env(KGL_PARAMS)]} {
  foreach param $::env(KGL_PARAMS) {
    lappend overrides -G $param
    regexp {^NUM_BLOCKS=([0-9]+)$} $param -> blocks
  }
}
set steps 3
set scratch /tmp/kgl_table_writes_[pid]

yosys read_slang -f rtl/kgl_sim.f --top kgl_top {*}$overrides
yosys hierarchy -check -top kgl_top
yosys proc
yosys flatten
yosys opt_clean
yosys memory_collect

proc give_up {message} {
  puts stderr "table_writes: $message"
  exit 1
}

# Runs a command and returns what it logged
proc logged {args} {
  global scratch
  set failed [catch {yosys tee -q -o $scratch.log {*}$args}]
  set handle [open $scratch.log]
  set text [read $handle]
  close $handle
  file delete $scratch.log
  if {$failed} {
    puts stderr [string range $text end-2000 end]
    give_up "[lindex $args 0] stopped with an error"
  }
  return $text
}

# Names of the selected objects of the miter
proc selected {args} {
  set names {}
  foreach name [split [string trim [logged select -list {*}$args]] "\n"] {
    regsub {^kgl_table_writes_miter/} [string trim $name] {} name
    if {$name ne ""} {
      lappend names $name
    }
  }
  return $names
}

# Table RAMs, each of which must be found
yosys select -set walk t:\$mem_v2 r:MEMID=*.u_cft.walk_q %i
yosys select -set position t:\$mem_v2 r:MEMID=*.u_tables.g_block*.u_position.* %i
yosys select -set calibration t:\$mem_v2 r:MEMID=*.u_tables.g_block*.u_calibration.* %i
yosys select -assert-count $blocks @walk
yosys select -assert-count $blocks @position
yosys select -assert-count $blocks @calibration
set table_rams [dict create]
foreach name [split [string trim [logged select -list @walk @position @calibration %u %u]] "\n"] {
  regsub {^kgl_top/} [string trim $name] {} name
  dict set table_rams $name 1
}

# RTLIL signal as a comma list that connect and sat accept
proc signal_list {spec} {
  set parts {}
  foreach {token} [regexp -all -inline {[\\$][^\s\{\}]+(?: \[[0-9:]+\])?|[0-9]+'[01xz]+|\S+} $spec] {
    if {$token eq "\{" || $token eq "\}"} {
      continue
    } elseif {[regexp {^([\\$][^\s]+)(?: (\[[0-9:]+\]))?$} $token -> name index]} {
      lappend parts "$name$index"
    } elseif {[regexp {^([0-9]+)'([01xz]+)$} $token -> width bits]} {
      lappend parts "${width}'b$bits"
    } else {
      give_up "cannot read the signal $spec"
    }
  }
  return [join $parts ,]
}

# RAM ports
set rams {}
set memory ""
foreach line [split [logged dump t:\$mem_v2] "\n"] {
  if {[regexp {^\s+cell \$mem_v2 \\?(\S+)} $line -> memory]} {
    dict set rams $memory {}
  } elseif {$memory ne "" && [regexp {^\s+parameter \\(WIDTH|ABITS|RD_PORTS|WR_PORTS|RD_WIDE_CONTINUATION|WR_WIDE_CONTINUATION) (\S+)$} $line -> key value]} {
    dict set rams $memory $key $value
  } elseif {$memory ne "" && [regexp {^\s+connect \\(RD_DATA|WR_EN|WR_ADDR|WR_DATA) (.*)$} $line -> key spec]} {
    dict set rams $memory $key [signal_list $spec]
  }
}
if {[dict size $rams] == 0} {
  give_up "found no RAM"
}

yosys delete t:\$mem_v2
yosys cd kgl_top
set read_data {}
set read_width 0
set tables {}
dict for {memory ports} $rams {
  foreach key {WIDTH ABITS RD_PORTS WR_PORTS RD_DATA} {
    if {![dict exists $ports $key]} {
      give_up "$memory has no $key"
    }
  }
  set width [dict get $ports WIDTH]
  if {[dict get $ports RD_PORTS] > 0} {
    lappend read_data [dict get $ports RD_DATA]
    incr read_width [expr {$width * [dict get $ports RD_PORTS]}]
  }
  if {![dict exists $table_rams $memory]} {
    continue
  }
  if {[dict get $ports WR_PORTS] != 1 || ![regexp {^[0-9]+'0*$} [dict get $ports WR_WIDE_CONTINUATION]]} {
    give_up "$memory has [dict get $ports WR_PORTS] write ports, expected one"
  }
  set table [llength $tables]
  yosys add -output kgl_wr_en_$table $width
  yosys add -output kgl_wr_addr_$table [dict get $ports ABITS]
  yosys add -output kgl_wr_data_$table $width
  yosys connect -set kgl_wr_en_$table [dict get $ports WR_EN]
  yosys connect -set kgl_wr_addr_$table [dict get $ports WR_ADDR]
  yosys connect -set kgl_wr_data_$table [dict get $ports WR_DATA]
  lappend tables [list $memory $width [dict get $ports ABITS]]
}
yosys add -input kgl_read $read_width
yosys connect -set [join $read_data ,] kgl_read

# Access states that the invariant reads
set state_wires {
  apb_decode u_ctrl.u_apb.decode_q
  apb_check u_ctrl.u_apb.check_q
  apb_table u_ctrl.u_apb.table_q
  apb_done u_ctrl.u_apb.pready_q
  apb_start u_ctrl.u_apb.table_valid_q
  apb_synced u_ctrl.u_apb.synced_q
  build_issue u_blockbuild.u_tables.access_issue_q
  build_capture u_blockbuild.u_tables.access_capture_q
  build_write u_blockbuild.u_tables.access_write_q
  build_done u_blockbuild.u_tables.access_done_q
}
foreach {port wire} $state_wires {
  logged select -assert-count 1 w:$wire
  yosys add -output kgl_state_$port 1
  yosys connect -set kgl_state_$port "\\$wire"
}
yosys cd

# Valid flops of the hit pipeline
set hit_wires {
  u_blockbuild.valid_q u_blockbuild.u_anger.valid_q u_blockbuild.u_tables.valid_s14
  u_blockbuild.u_tables.valid_s15 u_blockbuild.u_tables.valid_s16
}
foreach wire $hit_wires {
  logged select -assert-count 1 kgl_top/w:$wire
  logged select -assert-count 1 kgl_top/w:$wire %ci1 kgl_top/t:\$aldff %i
}
if {[llength $tables] != 3 * $blocks} {
  give_up "found [llength $tables] table write ports, expected [expr {3 * $blocks}]"
}

# Gold and mixed copies. Any storage element other than the flops that the
# map models stops the check.
yosys copy kgl_top kgl_table_gold
yosys rename kgl_top kgl_table_mixed
yosys select -set kgl_hit {*}[lmap wire $hit_wires {string cat kgl_table_gold/w:$wire}] \
  {*}[lrepeat [expr {[llength $hit_wires] - 1}] %u] %ci1 kgl_table_gold/t:\$aldff %i
yosys techmap -max_iter 1 -map syn/table_writes_map.v kgl_table_gold/t:\$aldff \
  kgl_table_gold/t:\$dff %u @kgl_hit %d
yosys techmap -max_iter 1 -D KGL_MIXED -map syn/table_writes_map.v @kgl_hit
yosys techmap -max_iter 1 -D KGL_MIXED -map syn/table_writes_map.v \
  kgl_table_mixed/t:\$aldff kgl_table_mixed/t:\$dff
yosys select -assert-none t:\$adff t:\$adffe t:\$aldffe t:\$dffe t:\$dffsr t:\$dffsre t:\$sdff \
  t:\$sdffe t:\$sdffce t:\$dlatch t:\$adlatch t:\$sr t:\$ff t:\$_*FF*_ t:\$_*LATCH*_ t:\$_SR_* \
  t:\$mem* t:\$anyseq t:\$anyconst

# Miter: shared inputs, and one bad bit per table RAM
set inputs {}
set connections {}
foreach line [split [logged dump kgl_table_gold/x:*] "\n"] {
  if {[regexp {^\s+wire (?:width ([0-9]+) )?(?:(?:upto|signed|offset [0-9]+) )*(input|output|inout) [0-9]+ \\(\S+)$} $line -> width direction name]} {
    if {![regexp {^[A-Za-z_][A-Za-z0-9_]*$} $name]} {
      give_up "cannot name the port $name"
    }
    if {$width eq ""} {
      set width 1
    }
    if {$direction eq "input"} {
      lappend inputs "  input \[[expr {$width - 1}]:0\] $name"
      lappend connections ".${name}(${name})"
    }
  }
}
if {[llength $inputs] == 0} {
  give_up "found no input of kgl_top"
}
set miter "module kgl_table_writes_miter (\n[join $inputs ,\n]\n);\n"
foreach copy {gold mixed} {
  set outputs {}
  for {set table 0} {$table < [llength $tables]} {incr table} {
    lassign [lindex $tables $table] memory width abits
    foreach {port size} [list en $width addr $abits data $width] {
      append miter "  wire \[[expr {$size - 1}]:0\] ${copy}_wr_${port}_$table;\n"
      lappend outputs ".kgl_wr_${port}_$table\(${copy}_wr_${port}_$table)"
    }
  }
  if {$copy eq "gold"} {
    foreach {port wire} $state_wires {
      append miter "  wire gold_state_$port;\n"
      lappend outputs ".kgl_state_${port}(gold_state_$port)"
    }
  }
  append miter "  kgl_table_$copy $copy ([join [concat $connections $outputs] {, }]);\n"
}
append miter {  wire [2:0] apb_states = gold_state_apb_decode + gold_state_apb_check +
      gold_state_apb_table + gold_state_apb_done;
  wire [2:0] build_states = gold_state_build_issue + gold_state_build_capture +
      gold_state_build_write + gold_state_build_done;
  wire build_busy = gold_state_build_issue | gold_state_build_capture |
      gold_state_build_write | gold_state_build_done;
  wire kgl_invariant = apb_states <= 3'd1 && build_states <= 3'd1 &&
      (!gold_state_apb_start || (gold_state_apb_table && !build_busy)) &&
      (!build_busy || gold_state_apb_table) && (gold_state_apb_synced || apb_states == 3'd0);
}
for {set table 0} {$table < [llength $tables]} {incr table} {
  append miter "  wire bad_$table = |(mixed_wr_en_$table & ~gold_wr_en_$table) |\n"
  append miter "      (|mixed_wr_en_$table && mixed_wr_addr_$table != gold_wr_addr_$table) |\n"
  append miter "      |(mixed_wr_en_$table & (mixed_wr_data_$table ^ gold_wr_data_$table));\n"
}
append miter "endmodule\n"
set handle [open $scratch.v w]
puts $handle $miter
close $handle
yosys read_verilog $scratch.v
file delete $scratch.v
yosys hierarchy -top kgl_table_writes_miter
yosys flatten
yosys setattr -set keep 1 w:gold_wr_* w:mixed_wr_* w:bad_* w:kgl_invariant
yosys opt_clean

# Flop state of the gold copy by name, with its twin in the mixed copy
set twins [dict create]
foreach name [selected a:kgl_state] {
  if {[regexp {^(\$flatten\\|\\)gold\.(.*)$} $name -> head tail]} {
    dict set twins $name "${head}mixed.$tail"
  }
}
foreach name [selected a:kgl_state] {
  if {[regexp {^(\$flatten\\|\\)mixed\.(.*)$} $name -> head tail] && ![dict exists $twins "${head}gold.$tail"]} {
    give_up "the flop $name has no twin in the gold copy"
  }
}
if {[dict size $twins] == 0} {
  give_up "found no flop"
}
set models [dict create]
foreach name [selected a:kgl_reached a:kgl_value %u] {
  dict set models $name 1
}

# The hit pipeline's reset arrival, shared
set arrivals 0
set arrive_names [selected a:kgl_arrive]
foreach name $arrive_names {
  if {[regexp {^(\$flatten\\|\\)gold\.(.*)$} $name -> head tail]} {
    if {"${head}mixed.$tail" ni $arrive_names} {
      give_up "the arrival $name has no twin"
    }
    logged connect -set $name "${head}mixed.$tail"
    incr arrivals
  }
}
if {$arrivals != [llength $hit_wires]} {
  give_up "tied $arrivals arrivals of the hit pipeline, expected [llength $hit_wires]"
}

# Cone of a signal over the proof's steps. Returns for each flop the
# number of edges between it and the signal.
proc select_cone {name} {
  global steps
  set depth [dict create]
  yosys select -set kgl_cone w:$name %ci*:-\$dff\[D\]
  for {set step 1} {$step <= $steps} {incr step} {
    foreach cell [selected @kgl_cone t:\$dff %i] {
      if {![dict exists $depth $cell]} {
        dict set depth $cell $step
      }
    }
    if {$step < $steps} {
      yosys select -set kgl_cone @kgl_cone @kgl_cone t:\$dff %i %ci1:+\$dff\[D\] %ci*:-\$dff\[D\] %u
    }
  }
  return $depth
}

# Adds the invariant's cone to the cone
proc add_invariant_cone {} {
  yosys select -set kgl_cone @kgl_cone w:kgl_invariant %ci*:-\$dff\[D\] %u
}

# Runs sat and returns 1 if the proof held, 0 with the model if not
proc proved {args} {
  set text [logged sat -timeout 600 {*}$args]
  if {[regexp {SUCCESS!} $text]} {
    return [list 1 {}]
  }
  if {![regexp {FAIL!} $text]} {
    give_up "sat gave no result"
  }
  set model {}
  foreach line [split $text "\n"] {
    if {[regexp {^\s+([0-9]+)\s+(\S+)\s+\S+\s+\S+\s+([01x]+)$} $line -> step name bits]} {
      dict set model $step $name $bits
    }
  }
  if {[dict size $model] == 0} {
    give_up "sat gave no model"
  }
  return [list 0 $model]
}

# Bits as hex, for the report
proc hex {bits} {
  if {![regexp {^[01]+$} $bits]} {
    return "'b$bits"
  }
  set bits [string repeat 0 [expr {(4 - [string length $bits] % 4) % 4}]]$bits
  set digits ""
  for {set at 0} {$at < [string length $bits]} {incr at 4} {
    append digits [format %x [expr "0b[string range $bits $at [expr {$at + 3}]]"]]
  }
  return "'h$digits"
}

# Shows a failing case: where the reset arrives, which flops then differ
# between the copies, and the write port of both. A flop is shown only at
# the steps in which the cone still reads it, because the proof leaves the
# later values of the outermost flops free.
proc show_case {model table depth length} {
  set reached [dict create]
  foreach step [lsort -integer [dict keys $model]] {
    set values [dict get $model $step]
    set arrivals {}
    set changes {}
    dict for {name bits} $values {
      if {![regexp {^(\$flatten\\|\\)mixed\.(.*)\.(reached|value|state)$} $name -> head flop part] ||
          ($part eq "state" && [dict exists $values "${head}mixed.$flop.value"])} {
        continue
      }
      regsub {^\$driver\$} $flop {} label
      # Flops that only the invariant reads are shown at the first step
      set edges $length
      if {[dict exists $depth $flop]} {
        set edges [dict get $depth $flop]
      }
      if {$step + $edges > $length + 1} {
        continue
      }
      if {$part eq "reached"} {
        if {[string first 1 $bits] >= 0 && (![dict exists $reached $flop] || [dict get $reached $flop] ne $bits)} {
          lappend arrivals "    reset reaches $label (bits [hex $bits])"
          dict set reached $flop $bits
        }
      } else {
        set gold [dict get $values "${head}gold.$flop.state"]
        if {$gold ne $bits} {
          lappend changes "    $label: gold [hex $gold], mixed [hex $bits]"
        }
      }
    }
    puts "  step $step:"
    foreach line [concat [lsort $arrivals] [lsort $changes]] {
      puts $line
    }
    foreach port {en addr data} {
      set gold [dict get $values "\\gold_wr_${port}_$table"]
      set mixed [dict get $values "\\mixed_wr_${port}_$table"]
      puts "    write $port: gold [hex $gold], mixed [hex $mixed]"
    }
  }
}

# The invariant is kept by every step
select_cone kgl_invariant
if {![lindex [proved -seq 2 -set-at 1 kgl_invariant 1 -prove kgl_invariant 1 -prove-skip 1 \
        @kgl_cone] 0]} {
  give_up "a step can break the access state invariant"
}
puts "table_writes: PASS access state invariant kept by every step"

set failed 0
for {set table 0} {$table < [llength $tables]} {incr table} {
  set memory [lindex $tables $table 0]

  # The enable must be able to rise at all, or the proof below is empty
  select_cone gold_wr_en_$table
  if {[lindex [proved -seq 1 -prove gold_wr_en_$table 0 @kgl_cone] 0]} {
    puts stderr "table_writes: FAIL $memory, the write enable is constant"
    incr failed
    continue
  }

  set depth [dict create]
  set cone_depth [select_cone bad_$table]
  add_invariant_cone
  dict for {cell edges} $cone_depth {
    if {[regexp {^(?:\$flatten\\|\\)(?:gold|mixed)\.(.*)\.u_state$} $cell -> flop] &&
        (![dict exists $depth $flop] || [dict get $depth $flop] > $edges)} {
      dict set depth $flop $edges
    }
  }
  set flops [dict create]
  set shared {}
  foreach cell [selected @kgl_cone t:\$dff %i] {
    if {[regexp {^(\$flatten\\|\\)gold\.(.*)\.u_arrived$} $cell -> head tail]} {
      lappend shared -set-at 1 "${head}gold.$tail.arrived" "${head}mixed.$tail.arrived"
    }
    if {[regsub {^(\$flatten\\|\\)mixed\.(.*)\.u_state$} $cell {\1gold.\2.state} name] ||
        [regsub {^(\$flatten\\|\\)gold\.(.*)\.u_state$} $cell {\1gold.\2.state} name]} {
      if {![dict exists $twins $name]} {
        give_up "the flop $cell has no twin"
      }
      dict set flops $name 1
    }
  }
  set show {}
  foreach name [dict keys $flops] {
    set twin [dict get $twins $name]
    lappend shared -set-at 1 $name $twin
    lappend show $name
    regsub {\.state$} $twin {} flop
    if {[dict exists $models $flop.value]} {
      lappend show $flop.reached $flop.value
    } else {
      lappend show $twin
    }
  }
  foreach copy {gold mixed} {
    foreach port {en addr data} {
      lappend show ${copy}_wr_${port}_$table
    }
  }

  # Shortest case first
  for {set length 1} {$length <= $steps} {incr length} {
    lassign [proved -seq $length -set-at 1 kgl_invariant 1 -prove bad_$table 0 {*}$shared \
               -show [join $show ,] @kgl_cone] held model
    if {!$held} {
      break
    }
  }
  if {$held} {
    puts "table_writes: PASS $memory"
  } else {
    puts "table_writes: FAIL $memory, a reset changes its writes"
    show_case $model $table $depth $length
    incr failed
  }
}
if {$failed > 0} {
  puts stderr "table_writes: $failed of [llength $tables] table write ports fail"
  exit 1
}
