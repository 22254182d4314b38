# =============================================================================
# synth.tcl  Synthesis of one build at one corner
# =============================================================================

# -----------------------------------------------------------------------------
# Arguments
# -----------------------------------------------------------------------------
array set single {top "" files "" sdc "" out "" threads 1 stages "" reference "" hier "" tmr "" rad_hard 1}
array set multi {param {} define {} lib {} lef {} dont_use {} keep {} rebuild {} reset {}}

set words $argv
while {[llength $words] > 0} {
  set words [lassign $words option value]
  set name [string range $option 1 end]
  if {[info exists single($name)]} {
    set single($name) $value
  } elseif {[info exists multi($name)]} {
    lappend multi($name) $value
  } else {
    error "synth.tcl: unknown option $option"
  }
}
foreach name {top files sdc out} {
  if {$single($name) eq ""} {
    error "synth.tcl: -$name is required"
  }
}
if {[llength $multi(lib)] == 0} {
  error "synth.tcl: no -lib given"
}

# File lists name paths from the current folder and nest with -f.
proc expand_list {path} {
  set channel [open $path r]
  set text [read $channel]
  close $channel
  regsub -all {//[^\n]*} $text "" text
  set files {}
  set words [regexp -all -inline {\S+} $text]
  while {[llength $words] > 0} {
    set words [lassign $words word]
    if {$word eq "-f" || $word eq "-F"} {
      set words [lassign $words nested]
      lappend files {*}[expand_list $nested]
    } elseif {[string match {[-+]*} $word]} {
      error "synth.tcl: $path: option $word is not taken in file lists"
    } else {
      lappend files $word
    }
  }
  return $files
}

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------
set_thread_count $single(threads)

# The first library sets the units, so the standard cells come before the
# macros. The first LEF is the technology LEF.
foreach library $multi(lib) {
  read_liberty $library
}
if {[llength $multi(dont_use)] > 0} {
  set_dont_use $multi(dont_use)
}

set lefs $multi(lef)
if {[llength $lefs] > 0} {
  read_lef -tech [lindex $lefs 0]
  foreach lef [lrange $lefs 1 end] {
    read_lef $lef
  }
}

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
set options [list -top $single(top)]
foreach define $multi(define) {
  lappend options -define $define
}
foreach param $multi(param) {
  lappend options -parameter $param
}
read_rtl {*}$options [expand_list $single(files)]

if {[llength $multi(reset)] == 0} {
  set multi(reset) rst_n
}
set_reset_inputs $multi(reset)
set_design_rules -same_polarity
if {[llength $multi(rebuild)] > 0} {
  set_design_rules -rebuild [join $multi(rebuild) ,]
}
if {[llength $multi(keep)] > 0} {
  set_keep_hierarchy $multi(keep)
}

read_sdc $single(sdc)

# Triplicated registers of the RTL, counted again in the netlist below
source [file join [file dirname [info script]] tmr.tcl]
if {$single(tmr) ne ""} {
  tmr_write_design $single(out)/tmr_design.tsv
}

# -----------------------------------------------------------------------------
# Build and reports
# -----------------------------------------------------------------------------
# Inner stages guide the equivalence checker and leave the netlist as it is.
if {$single(stages) ne ""} {
  file mkdir $single(stages)
  synthesize -stages $single(stages)
} else {
  synthesize
}

set out $single(out)
if {$single(reference) ne ""} {
  write_reference -findings $single(reference).findings $single(reference)
}
write_netlist -flat -paths $out/$single(top).v
if {$single(hier) ne ""} {
  write_netlist $single(hier)
}
write_register_record -flat $out/registers.tsv

report_results > $out/results.rpt
report_checks -path_count 10 -digits 3 > $out/paths.rpt
report_checks -path_count 1000000 -format end -digits 3 > $out/endpoints.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_cell_usage > $out/cells.rpt

# Cells, flops, macros and area of each kept unit, named by the first part
# of the cell's name, for the report's check against the totals
set flops [dict create]
foreach cell [all_registers -cells] {
  dict set flops [get_full_name $cell] 1
}
array set count {}
foreach cell [get_cells *] {
  set name [get_full_name $cell]
  if {![regexp {^\\?([A-Za-z_][A-Za-z0-9_]*)[./]} $name -> unit]} {
    set unit top
  }
  foreach kind {cells flops macros area} {
    if {![info exists count($unit,$kind)]} {
      set count($unit,$kind) 0
    }
  }
  incr count($unit,cells)
  if {[get_property $cell is_macro]} {
    incr count($unit,macros)
  } elseif {[dict exists $flops $name]} {
    incr count($unit,flops)
  }
  set count($unit,area) [expr {$count($unit,area) + [get_property $cell area]}]
}
set channel [open $out/units.tsv w]
foreach key [lsort [array names count *,cells]] {
  set unit [lindex [split $key ,] 0]
  puts $channel [join [list $unit $count($unit,cells) $count($unit,flops) $count($unit,macros) \
      [format %.4f $count($unit,area)]] "\t"]
}
close $channel

# The verdict stands in tmr.txt, so the reports above are written either way.
if {$single(tmr) ne ""} {
  tmr_check $single(tmr) $out/tmr_design.tsv $out/registers.tsv $out/tmr.txt $single(rad_hard)
}
