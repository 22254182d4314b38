# =============================================================================
# tmr.tcl  Counts the flops and voters of triplicated registers
# =============================================================================

# Copy flops are named <register>.g_tmr.copy<n>_q[<bit>] and voters
# <register>.g_tmr.u_vote and u_feedback<n>, in pag_tmr_reg and pag_tmr_loop
# alike. The cell of a register bit ends in a tag such as $_DFF_PN0_.
set tmr_copy_name {^(.*)\.g_tmr\.copy([012])_q(?:\[([0-9]+)\])?(?:\$_.*)?$}

# Cells between a feedback voter and the D pin of a copy that it loads. The
# walk stops at flops. In pag_tmr_reg the voter sits behind the write
# multiplexer, but in pag_tmr_loop it sits behind the copy's own next-state
# logic, which in the packer's write limit is more than six cells deep after
# synthesis of the full build.
set tmr_voter_levels 24
set tmr_voter_name {^(.*)\.g_tmr\.u_(feedback[012])}

# Reset synchronizer chains are named <instance>.g_tmr.chain<n>_q[<stage>],
# and the voter in front of the last stage of chain n u_release<n>. Chain n's
# last stage is copy n of the reset. A synchronizer laid out alone has no
# instance and is keyed ".". Names are matched in the dotted form of tmr_key.
set tmr_chain_name {^(?:(.*)\.)?g_tmr\.chain([012])_q(?:\[([0-9]+)\])?(?:\$_.*)?$}
set tmr_release_name {(?:^|\.)g_tmr\.u_release([012])\.}

proc tmr_copies {cells} {
  set copies [dict create]
  foreach cell $cells {
    set name [get_full_name $cell]
    if {[regexp $::tmr_copy_name $name -> register number bit]} {
      if {$bit eq ""} {
        set bit 0
      }
      dict lappend copies "$register $bit" $number $name
    }
  }
  return $copies
}

# A flat netlist read from its file names every level with a dot, where
# synthesis parts kept modules with a slash, so names are compared in this form.
proc tmr_key {name} {
  return [string map {/ .} $name]
}

# Chain flops of every synchronizer, as {instance chain stage} -> cells
proc tmr_chain_flops {cells} {
  set flops [dict create]
  foreach cell $cells {
    if {[regexp $::tmr_chain_name [tmr_key [get_full_name $cell]] -> instance chain stage]} {
      if {$instance eq ""} {
        set instance .
      }
      if {$stage eq ""} {
        set stage 0
      }
      dict lappend flops "$instance $chain $stage" $cell
    }
  }
  return $flops
}

# Problems of one synchronizer in the netlist, none when each copy flop is
# fed through gates of its own from exactly the three chains' stages before
# the last, with cells of its own release voter among them. The function of
# those gates is left to the equivalence check. Only a buffer or inverter
# driven from one of those stages alone may feed more than one copy, such as
# a hold buffer of layout: a transient in it acts as an upset of that stage,
# which the votes mask. Such cells are returned in the variable named by
# shared_name.
proc tmr_sync_problems {flops registers instance stages shared_name} {
  upvar 1 $shared_name shared
  set shared {}
  set problems {}
  for {set stage 0} {$stage < $stages} {incr stage} {
    foreach chain {0 1 2} {
      set key "$instance $chain $stage"
      set found [expr {[dict exists $flops $key] ? [llength [dict get $flops $key]] : 0}]
      if {$found != 1} {
        lappend problems "chain$chain stage $stage has $found flops"
      }
    }
  }
  if {$problems ne {}} {
    return $problems
  }

  set last [expr {$stages - 1}]
  set sources {}
  foreach chain {0 1 2} {
    lappend sources [tmr_key [get_full_name [dict get $flops "$instance $chain [expr {$stages - 2}]"]]]
  }
  set sources [lsort $sources]
  set owner [dict create]
  set gate_cell [dict create]
  foreach chain {0 1 2} {
    set copy [dict get $flops "$instance $chain $last"]
    set data {}
    foreach pin [get_pins -of_objects $copy -filter {direction == input}] {
      if {[string match */D [get_full_name $pin]]} {
        set data $pin
      }
    }
    if {$data eq ""} {
      lappend problems "copy$chain has no D pin"
      continue
    }
    set starts {}
    foreach pin [get_fanin -to $data -startpoints_only] {
      lappend starts [tmr_key [regsub {/[^/]*$} [get_full_name $pin] {}]]
    }
    set starts [lsort -unique $starts]
    if {$starts ne $sources} {
      lappend problems "copy$chain is fed from [join $starts {, }], not from the three stages before it"
    }
    set voters {}
    set gates 0
    foreach cell [get_fanin -to $data -only_cells -levels $::tmr_voter_levels] {
      set name [tmr_key [get_full_name $cell]]
      if {[dict exists $registers $name]} {
        continue
      }
      incr gates
      dict lappend owner $name $chain
      dict set gate_cell $name $cell
      if {[regexp $::tmr_release_name $name -> voter]} {
        lappend voters $voter
      }
    }
    set voters [lsort -unique $voters]
    if {$gates == 0} {
      lappend problems "copy$chain has no voter in front of it"
    } elseif {$voters ne $chain} {
      lappend problems "copy$chain is behind [expr {$voters eq {} ? {no release voter} : "release voters [join $voters {, }]"}]"
    }
  }

  dict for {name copies} $owner {
    if {[llength $copies] < 2} {
      continue
    }
    set cell [dict get $gate_cell $name]
    set starts {}
    foreach pin [get_pins -of_objects $cell -filter {direction == input}] {
      foreach start [get_fanin -to $pin -startpoints_only] {
        lappend starts [tmr_key [regsub {/[^/]*$} [get_full_name $start] {}]]
      }
    }
    set starts [lsort -unique $starts]
    if {([get_property $cell is_buffer] || [get_property $cell is_inverter])
        && [llength $starts] == 1 && [lindex $starts 0] in $sources} {
      lappend shared "$name ([lindex $starts 0])"
    } else {
      lappend problems "copies [join $copies { and }] share $name"
    }
  }
  return $problems
}

# Feedback voter cells of every register, such as {u_a.u_b feedback1} {cells}
proc tmr_voter_cells {} {
  set voters [dict create]
  foreach cell [get_cells -quiet -filter {full_name =~ *.g_tmr.u_feedback*} *] {
    if {[regexp $::tmr_voter_name [get_full_name $cell] -> register voter]} {
      dict lappend voters "[tmr_key $register] $voter" $cell
    }
  }
  return $voters
}

# Voters of the register that reach each of its copies' D pins, by copy
# cell. The walk starts at the voters and goes forward, because the logic
# in front of a copy can be thousands of cells wide within the walk's depth
# (the bus write path of the weight words), and walking it back from every
# copy ran the script out of its budget of steps.
proc tmr_loaded_by {voters register levels} {
  set loaded [dict create]
  foreach voter {feedback0 feedback1 feedback2} {
    if {![dict exists $voters "$register $voter"]} {
      continue
    }
    set pins [get_pins -of_objects [dict get $voters "$register $voter"] -filter {direction == output}]
    if {$pins eq {}} {
      continue
    }
    foreach pin [get_fanout -from $pins -endpoints_only -levels $levels] {
      set name [get_full_name $pin]
      if {[regexp {^(.*)/D$} $name -> cell]
          && [regexp $::tmr_copy_name $cell -> reached]
          && [tmr_key $reached] eq $register} {
        dict lappend loaded $cell $voter
      }
    }
  }
  return $loaded
}

# -----------------------------------------------------------------------------
# RTL side, before synthesis
# -----------------------------------------------------------------------------
# One line per register: name, width, and 1 where no copy's next state reads
# its own feedback voter (an enable tied to 1). Such a register has no hold
# path, so synthesis drops its feedback voters. The feedback nets are declared
# in the register's module, so they keep their names whatever the voters'
# attributes are.
proc tmr_write_design {file} {
  set widths [dict create]
  dict for {key found} [tmr_copies [all_registers -cells]] {
    lassign $key register bit
    if {![dict exists $widths $register] || $bit >= [dict get $widths $register]} {
      dict set widths $register [expr {$bit + 1}]
    }
  }
  set channel [open $file w]
  foreach register [lsort [dict keys $widths]] {
    set always 1
    foreach number {0 1 2} {
      # A register of one bit has nets without an index.
      set net [get_nets -quiet "$register.g_tmr.feedback$number\[0\]"]
      if {$net eq ""} {
        set net [get_nets -quiet "$register.g_tmr.feedback$number"]
      }
      if {$net eq ""} {
        set always 0
        continue
      }
      foreach cell [get_fanout -from $net -only_cells -levels 100] {
        if {[regexp $::tmr_copy_name [get_full_name $cell] -> reached copy]
            && $reached eq $register && $copy == $number} {
          set always 0
        }
      }
    }
    puts $channel "$register\t[dict get $widths $register]\t$always"
  }

  # One line per reset synchronizer: sync, instance, stages
  set stages [dict create]
  dict for {key found} [tmr_chain_flops [all_registers -cells]] {
    lassign $key instance chain stage
    if {![dict exists $stages $instance] || $stage >= [dict get $stages $instance]} {
      dict set stages $instance [expr {$stage + 1}]
    }
  }
  foreach instance [lsort [dict keys $stages]] {
    puts $channel "sync\t$instance\t[dict get $stages $instance]"
  }
  close $channel
}

# -----------------------------------------------------------------------------
# Netlist side
# -----------------------------------------------------------------------------
proc tmr_check {name design record summary rad_hard {show 20}} {
  set registers {}
  set syncs {}
  set channel [open $design r]
  foreach line [split [string trim [read $channel]] "\n"] {
    if {[string match "sync\t*" $line]} {
      lappend syncs [lrange [split $line "\t"] 1 2]
    } elseif {$line ne ""} {
      lappend registers [split $line "\t"]
    }
  }
  close $channel
  set fates [dict create]
  set channel [open $record r]
  foreach line [split [read $channel] "\n"] {
    set fields [split $line "\t"]
    if {[llength $fields] >= 6 && ![string match "#*" $line]} {
      dict set fates [tmr_key [lindex $fields 0]] "[lindex $fields 1] ([lindex $fields 5])"
    }
  }
  close $channel

  if {$rad_hard && [llength $registers] == 0 && [llength $syncs] == 0} {
    return [tmr_end $summary "tmr $name: FAILED, no triplicated registers or synchronizers in a RAD_HARD=1 build" 1]
  }
  if {!$rad_hard && [llength $registers] > 0} {
    return [tmr_end $summary "tmr $name: FAILED, [llength $registers] triplicated registers in a RAD_HARD=0 build" 1]
  }
  if {!$rad_hard && [llength $syncs] > 0} {
    return [tmr_end $summary "tmr $name: FAILED, [llength $syncs] triplicated synchronizers in a RAD_HARD=0 build" 1]
  }

  # Each protected bit must hold three distinct copy flops, each loaded
  # through a feedback voter of its own. The written value may read the
  # register's own output, so the output voter may stand behind any copy.
  set copies [dict create]
  dict for {key found} [tmr_copies [all_registers -cells]] {
    lassign $key register bit
    dict lappend copies "[tmr_key $register] $bit" {*}$found
  }
  set voters [tmr_voter_cells]
  array set count {}
  set units {}
  set short {}
  set shared {}
  set always {}
  set bits 0
  set always_bits 0
  foreach entry $registers {
    lassign $entry register width written
    set unit [lindex [split $register .] 0]
    lappend units $unit
    foreach {column value} [list registers 1 bits $width flops 0 voters 0 \
        expected [expr {$written ? 0 : 3 * $width}]] {
      incr count($unit,$column) $value
      incr count(total,$column) $value
    }
    incr bits $width
    if {$written} {
      lappend always "  $register ($width bits)"
      incr always_bits $width
      set loaded {}
    } else {
      set loaded [tmr_loaded_by $voters [tmr_key $register] $::tmr_voter_levels]
    }
    for {set bit 0} {$bit < $width} {incr bit} {
      set key "[tmr_key $register] $bit"
      set found [expr {[dict exists $copies $key] ? [dict get $copies $key] : {}}]
      dict unset copies $key
      incr count($unit,flops) [expr {[llength $found] / 2}]
      incr count(total,flops) [expr {[llength $found] / 2}]
      set numbers [lsort [dict keys $found]]
      if {$numbers ne {0 1 2} || [llength $found] != 6} {
        set notes {}
        foreach number {0 1 2} {
          if {$number in $numbers} {
            continue
          }
          set note "copy$number absent"
          foreach source [list "[tmr_key $register].g_tmr.copy${number}_q\[$bit\]" "[tmr_key $register].g_tmr.copy${number}_q"] {
            if {[dict exists $fates $source]} {
              set note "copy$number [dict get $fates $source]"
            }
          }
          lappend notes $note
        }
        lappend short "  $register bit $bit: [llength $numbers] copies; [join $notes {; }]"
        continue
      }
      if {$written} {
        continue
      }
      set wrong {}
      dict for {number cell} $found {
        set behind [expr {[dict exists $loaded $cell] ? [lsort -unique [dict get $loaded $cell]] : {}}]
        if {$behind eq "feedback$number"} {
          incr count($unit,voters)
          incr count(total,voters)
        } else {
          lappend wrong "copy$number behind [expr {$behind eq {} ? {no voter} : [join $behind {, }]}]"
        }
      }
      if {$wrong ne {}} {
        lappend shared "  $register bit $bit: [join $wrong {; }]"
      }
    }
  }

  # Table by unit
  set lines [list "Triplicated registers of $name" "" [format "%-10s %9s %7s %14s %11s %15s %12s" \
      Unit Registers Bits "Flops expected" "Flops found" "Voters expected" "Voters found"]]
  foreach unit [concat [lsort -unique $units] total] {
    set row {}
    foreach column {registers bits flops expected voters} {
      lappend row [expr {[info exists count($unit,$column)] ? $count($unit,$column) : 0}]
    }
    lassign $row count_registers count_bits count_flops count_expected count_voters
    lappend lines [format "%-10s %9d %7d %14d %11d %15d %12d" $unit $count_registers $count_bits \
        [expr {3 * $count_bits}] $count_flops $count_expected $count_voters]
  }
  lappend lines ""
  lappend lines "[llength $registers] triplicated registers"
  if {$always ne {}} {
    lappend lines "[llength $always] registers ($always_bits bits) are written in every cycle and have no feedback voters:"
    lappend lines {*}$always
  }
  foreach list {short shared} {
    lappend lines {*}[lrange [set $list] 0 [expr {$show - 1}]]
    if {[llength [set $list]] > $show} {
      lappend lines "  and [expr {[llength [set $list]] - $show}] more bits"
    }
  }
  set stray [dict keys $copies]
  if {$stray ne {}} {
    regexp $::tmr_copy_name [lindex [dict get $copies [lindex $stray 0]] 1] -> register number bit
    lappend lines "[llength $stray] copy flops match no register of the RTL, such as $register [expr {$bit eq {} ? 0 : $bit}]"
  }

  # Reset synchronizers: each copy behind a vote of its own
  set all_flops [dict create]
  foreach cell [all_registers -cells] {
    dict set all_flops [tmr_key [get_full_name $cell]] 1
  }
  set chains [tmr_chain_flops [all_registers -cells]]
  set sync_failed {}
  foreach entry $syncs {
    lassign $entry instance stages
    set problems [tmr_sync_problems $chains $all_flops $instance $stages sync_shared]
    set where [expr {$instance eq "." ? $name : $instance}]
    if {$problems eq {}} {
      lappend lines "Reset synchronizer $where: $stages stages, each copy fed through gates of its own from the three chains' stage [expr {$stages - 2}]"
      if {$sync_shared ne {}} {
        lappend lines "  buffers of one stage that feed several copies: [join $sync_shared {, }]"
      }
    } else {
      lappend sync_failed $where
      lappend lines "Reset synchronizer $where:"
      foreach problem $problems {
        lappend lines "  $problem"
      }
    }
  }
  set sync_stray {}
  dict for {key found} $chains {
    set instance [lindex $key 0]
    if {[lsearch -exact -index 0 $syncs $instance] < 0 && $instance ni $sync_stray} {
      lappend sync_stray $instance
    }
  }
  if {$sync_stray ne {}} {
    lappend lines "synchronizer chains match no synchronizer of the RTL, such as [lindex $sync_stray 0]"
  }

  # Verdict
  lappend lines ""
  if {$sync_failed ne {}} {
    lappend lines "FAILED: [llength $sync_failed] of [llength $syncs] reset synchronizers lack a vote of their own in front of each copy"
  }
  if {$sync_stray ne {}} {
    lappend lines "FAILED: the netlist and the RTL disagree on the synchronizers"
  }
  if {$short ne {}} {
    lappend lines "FAILED: [llength $short] of $bits protected bits have fewer than 3 flops"
  }
  if {$shared ne {}} {
    lappend lines "FAILED: [llength $shared] of $bits protected bits lack a feedback voter of their own for each copy"
  }
  if {$stray ne {}} {
    lappend lines "FAILED: the netlist and the RTL disagree on the copies"
  }
  set failed [expr {$short ne {} || $shared ne {} || $stray ne {} || $sync_failed ne {} || $sync_stray ne {}}]
  if {!$failed && $rad_hard} {
    lappend lines "PASS tmr $name: $bits bits, [expr {3 * $bits}] copy flops, $count_voters feedback voters, [llength $syncs] reset synchronizers"
  } elseif {!$failed} {
    lappend lines "PASS tmr $name: no triplicated registers in this build"
  }
  return [tmr_end $summary [join $lines "\n"] $failed]
}

proc tmr_end {summary text failed} {
  set channel [open $summary w]
  puts $channel $text
  close $channel
  puts $text
  return $failed
}

# -----------------------------------------------------------------------------
# Routed netlist
# -----------------------------------------------------------------------------
# gatesyn tools/tmr.tcl -netlist NET.v -top T -lib LIB.. -design F -record R
#   -summary S -name N
if {[lindex $argv 0] eq "-netlist"} {
  array set option {lib {}}
  foreach {name value} $argv {
    if {$name eq "-lib"} {
      lappend option(lib) $value
    } else {
      set option([string range $name 1 end]) $value
    }
  }
  foreach library $option(lib) {
    read_liberty $library
  }
  read_rtl -top $option(top) $option(netlist)
  exit [tmr_check $option(name) $option(design) $option(record) $option(summary) 1]
}
