# gatesyn script of tools/synth.sh, which sets the SYNTH_* variables
set top    $env(SYNTH_TOP)
set out    $env(SYNTH_OUT)
set boxes  $env(SYNTH_BLACKBOX)

foreach lib $env(SYNTH_LIBS) {
  read_liberty $lib
}

# A Liberty cell of a black box's name takes the place of its text (SV-003
# cell-text) and gives its pins their timing.
foreach lib $env(SYNTH_BOX_LIBS) {
  read_liberty $lib
}

# plain file lists only, so that nothing in them is skipped unread
set files {}
set list [open $env(SYNTH_FILES)]
foreach line [split [read $list] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  if {[string match "-*" $line] || [string match "+*" $line]} {
    error "file list entry not supported: $line"
  }
  lappend files $line
}
close $list

set options [list -top $top]
foreach box $boxes {
  lappend options -blackbox $box
}
set_thread_count $env(SYNTH_THREADS)
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_design_rules -same_polarity

# Modules kept by name are built once for all their places, which takes far
# less memory in a top that repeats them hundreds of times.
if {$env(SYNTH_KEEP) ne ""} {
  set_keep_hierarchy -ports {*}$env(SYNTH_KEEP)
}

read_rtl {*}$options {*}$files
read_sdc $env(SYNTH_SDC)
foreach sdc $env(SYNTH_BOX_SDC) {
  read_sdc $sdc
}

synthesize
report_results
report_estimate -path_count 4
report_checks -path_count 20 -format end
report_checks
write_netlist $out/$top.v

# Combinational paths from an input port to an output port, one line per
# pair, closed by a count so that a cut file is seen.
set outputs [dict create]
foreach port [all_outputs] {
  dict set outputs [get_full_name $port] 1
}
set pairs 0
set report [open $out/$top.port_paths w]
foreach port [all_inputs -no_clocks] {
  foreach end [get_fanout -from $port -endpoints_only] {
    set name [get_full_name $end]
    if {[dict exists $outputs $name]} {
      puts $report "[get_full_name $port] $name"
      incr pairs
    }
  }
}
puts $report "paths $pairs"
close $report
puts "port-to-port paths: $pairs"
if {$pairs > 0} {
  report_checks -from [all_inputs -no_clocks] -to [all_outputs] -path_count 100 -format end
}

# Paths from and to the ports named in SYNTH_PATHS_FROM and SYNTH_PATHS_TO,
# between markers that synth.sh reads. A name that matches no port stops
# the run.
foreach {kind option} {FROM -from TO -to} {
  set names [expr {[info exists env(SYNTH_PATHS_$kind)] ? $env(SYNTH_PATHS_$kind) : ""}]
  if {$names eq ""} {
    continue
  }
  set ports {}
  foreach name $names {
    set port [get_ports $name]
    if {[llength $port] == 0} {
      error "no port $name"
    }
    lappend ports {*}$port
  }
  puts "named paths [string tolower $kind] begin"
  report_checks $option $ports -path_count 50 -format end
  puts "named paths [string tolower $kind] end"
  report_checks $option $ports
}

# Worst path from the SYNTH_PATHS_FROM ports to each port of SYNTH_PATHS_EACH,
# one "path to NAME" line before each report, for synth.sh to read.
if {[info exists env(SYNTH_PATHS_EACH)] && $env(SYNTH_PATHS_EACH) ne ""} {
  foreach name $env(SYNTH_PATHS_EACH) {
    if {[llength [get_ports $name]] == 0} {
      error "no port $name"
    }
    puts "path to $name"
    report_checks -from [get_ports $env(SYNTH_PATHS_FROM)] -to [get_ports $name] -format end
  }
  puts "paths to each end"
}

# latest paths from and to the black boxes' pins
foreach box $boxes {
  set cells [get_cells -hierarchical -filter "ref_name == $box"]
  if {[llength $cells] == 0} {
    continue
  }
  puts "paths from the outputs of $box"
  report_checks -through [get_pins -of_objects $cells -filter {direction == output}] -path_count 4
  puts "paths to the inputs of $box"
  report_checks -to [get_pins -of_objects $cells -filter {direction == input}] -path_count 4
}
