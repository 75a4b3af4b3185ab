# Synthesis and timing of one top

# Take the top, output folder, constraints, then source files and -f lists
if {[llength $argv] < 4} {
  puts stderr "usage: gatesyn synth_imc.tcl TOP OUT_DIR SDC SOURCES.."
  exit 2
}
set top [lindex $argv 0]
set out_dir [lindex $argv 1]
set sdc_file [lindex $argv 2]
set source_words [lrange $argv 3 end]

# Read settings from the environment
proc env_or {name fallback} {
  global env
  if {[info exists env($name)] && $env($name) ne ""} {
    return $env($name)
  }
  return $fallback
}

set threads [env_or SYNTH_THREADS 4]
set vt_tags [env_or SYNTH_VT R]
set effort [env_or SYNTH_EFFORT medium]
set macro_names [env_or SYNTH_MACROS ""]
set reset_port [env_or SYNTH_RESET i_rst_n]
set memory_bits [env_or SYNTH_MEMORY_MAX_BITS 4096]
set layout_figures [env_or SYNTH_FIGURES ""]
set parameters [env_or SYNTH_PARAMS ""]
set stages_dir [env_or SYNTH_STAGES ""]
if {![info exists env(FLOW_HOME)]} {
  puts stderr "synth: FLOW_HOME is not set"
  exit 2
}
set lib_dir [file join $env(FLOW_HOME) platforms asap7 lib NLDM]

# Expand file lists the way the simulator and lint read them
proc read_list {path} {
  set words {}
  set handle [open $path r]
  set text [read $handle]
  close $handle
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    foreach word $line {
      lappend words $word
    }
  }
  return [expand_sources $words]
}

proc expand_sources {words} {
  set files {}
  set index 0
  while {$index < [llength $words]} {
    set word [lindex $words $index]
    if {$word eq "-f"} {
      incr index
      set files [concat $files [read_list [lindex $words $index]]]
    } elseif {[string index $word 0] in {- +}} {
      error "synth: option $word in a source list is not handled"
    } else {
      lappend files $word
    }
    incr index
  }
  return $files
}

set sources [expand_sources $source_words]
puts "synth: $top from [llength $sources] files"

# Find the slow-corner cell libraries of each threshold flavour
set cell_libs {}
foreach vt $vt_tags {
  foreach group {AO INVBUF OA SIMPLE SEQ} {
    set found [lsort [glob -nocomplain -directory $lib_dir \
      "asap7sc7p5t_${group}_${vt}VT_SS_nldm_*.lib*"]]
    if {[llength $found] == 0} {
      puts stderr "synth: no slow-corner library for $group ${vt}VT"
      exit 2
    }
    lappend cell_libs [lindex $found 0]
  }
}

# Find the macro libraries, which must come after the cells for the time unit
set macro_libs {}
foreach macro $macro_names {
  set path [file join $lib_dir "$macro.lib"]
  if {![file exists $path]} {
    puts stderr "synth: no library for macro $macro"
    exit 2
  }
  lappend macro_libs $path
}

set_thread_count $threads
foreach lib [concat $cell_libs $macro_libs] {
  puts "synth: library [file tail $lib]"
  read_liberty $lib
}

# Keep out the cells that the platform bars from placement
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Read the design with the macros as black boxes
set read_words [list -top $top]
foreach macro $macro_names {
  lappend read_words -blackbox $macro
}
foreach parameter $parameters {
  lappend read_words -parameter $parameter
}
read_rtl {*}$read_words {*}$sources

# Keep every register in its own polarity for the equivalence check
set_design_rules -same_polarity
set_reset_inputs $reset_port
set_memory_limit $memory_bits
if {$layout_figures ne ""} {
  set_layout_estimate -figures $layout_figures
}

read_sdc $sdc_file
if {$stages_dir ne ""} {
  synthesize -effort $effort -stages $stages_dir
} else {
  synthesize -effort $effort
}

file mkdir $out_dir
write_netlist [file join $out_dir netlist.v]

# Write the summary, the ten worst paths and the cells
report_results > [file join $out_dir results.rpt]
report_worst_slack -as_given > [file join $out_dir worst_slack.rpt]
report_checks -as_given -path_count 10 -format end > [file join $out_dir worst_endpoints.rpt]
report_checks -as_given -path_count 10 > [file join $out_dir worst_paths.rpt]
report_cell_usage > [file join $out_dir cells.rpt]
report_design_area > [file join $out_dir area.rpt]
report_estimate > [file join $out_dir estimate.rpt]
report_memories > [file join $out_dir memories.rpt]

# Gather every timing endpoint: register data pins, macro inputs and outputs
set endpoints {}
foreach pin [all_registers -data_pins] {
  lappend endpoints $pin
}
foreach cell [get_cells -quiet -filter "is_macro==true" *] {
  foreach pin [get_pins -quiet -of_objects $cell -filter "direction==input"] {
    if {![get_property $pin is_register_clock]} {
      lappend endpoints $pin
    }
  }
}
foreach port [all_outputs] {
  lappend endpoints $port
}

# Group endpoints by the instance below the top
array set unit_worst {}
array set unit_pin {}
array set unit_count {}
array set unit_failing {}
foreach endpoint $endpoints {
  set name [get_full_name $endpoint]
  set slack [get_property $endpoint slack_max]
  if {[get_property $endpoint is_port]} {
    set unit "(ports)"
  } else {
    set parts [split $name "."]
    set unit [expr {[llength $parts] > 1 ? [lindex $parts 0] : "(top)"}]
  }
  if {![info exists unit_count($unit)]} {
    set unit_count($unit) 0
    set unit_failing($unit) 0
    set unit_worst($unit) 1e30
    set unit_pin($unit) $endpoint
  }
  incr unit_count($unit)
  if {$slack < 0} {
    incr unit_failing($unit)
  }
  if {$slack < $unit_worst($unit)} {
    set unit_worst($unit) $slack
    set unit_pin($unit) $endpoint
  }
}

# Write the worst path into each unit and count its cells
set rows {}
foreach unit [array names unit_count] {
  lappend rows [list $unit $unit_worst($unit) $unit_count($unit) $unit_failing($unit)]
}
set rows [lsort -real -index 1 $rows]
set unit_paths [file join $out_dir unit_paths.rpt]
set one_path [file join $out_dir unit_path.tmp]
set paths_handle [open $unit_paths w]
array set unit_depth {}
foreach row $rows {
  lassign $row unit worst
  set unit_depth($unit) "-"
  if {$worst >= 1e29} {
    continue
  }
  report_checks -as_given -to $unit_pin($unit) > $one_path
  set handle [open $one_path r]
  set text [read $handle]
  close $handle
  set unit_depth($unit) [regexp -all -line {^\s+\S+\s+\S+\s+[\^v].* -> } $text]
  puts $paths_handle "unit $unit"
  puts -nonewline $paths_handle $text
}
close $paths_handle
file delete $one_path

# Write the worst slack of each unit, worst first
set handle [open [file join $out_dir units.rpt] w]
puts $handle [format "%-24s %10s %6s %10s %8s  %s" \
  unit worst_ps depth endpoints failing worst_endpoint]
foreach row $rows {
  lassign $row unit worst count failing
  set shown [expr {$worst >= 1e29 ? "untimed" : [format "%.1f" $worst]}]
  puts $handle [format "%-24s %10s %6s %10d %8d  %s" $unit $shown $unit_depth($unit) \
    $count $failing [get_full_name $unit_pin($unit)]]
}
close $handle

puts "synth: worst setup slack [format %.1f [worst_slack -as_given]] ps"
puts "synth: reports in $out_dir"
