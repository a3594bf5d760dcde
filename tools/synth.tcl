# Synthesis of one build

# Read the settings from the environment
proc setting {name {default ""}} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  if {$default eq ""} {
    puts stderr "synth: $name is not set"
    exit 1
  }
  return $default
}

set top [setting SYNTH_TOP]
set filelist [setting SYNTH_FILELIST]
set libs [setting SYNTH_LIBS]
set lefs [setting SYNTH_LEFS " "]
set sdc [setting SYNTH_SDC]
set params [setting SYNTH_PARAMS " "]
set boxes [setting SYNTH_BLACKBOXES " "]
set dont_use [setting SYNTH_DONT_USE " "]
set threads [setting SYNTH_THREADS 1]
set out [setting SYNTH_OUT]
set stages [setting SYNTH_STAGES " "]
set derate [setting SYNTH_DERATE 0]

# Expand a file list into sources and include folders
proc expand_list {path sources_var includes_var} {
  upvar $sources_var sources
  upvar $includes_var includes
  set handle [open $path r]
  set text [read $handle]
  close $handle
  foreach line [split $text "\n"] {
    set line [string trim [regsub {//.*$} $line ""]]
    if {$line eq "" || [string match "#*" $line]} {
      continue
    }
    set line [regsub -all {\$\{(\w+)\}} $line {$::env(\1)}]
    set line [subst -nocommands -nobackslashes $line]
    if {[string match "+incdir+*" $line]} {
      lappend includes [string range $line 8 end]
    } elseif {[string match "-f *" $line]} {
      expand_list [string trim [string range $line 3 end]] sources includes
    } else {
      lappend sources $line
    }
  }
}

set sources {}
set includes {}
expand_list $filelist sources includes
puts "synth: $top, [llength $sources] sources, [llength $libs] libraries"

# Read libraries, standard cells first for the units
set_thread_count $threads
foreach lib $libs {
  read_liberty $lib
}
if {[llength $dont_use] > 0} {
  set_dont_use -quiet $dont_use
}
foreach lef $lefs {
  read_lef $lef
}

# Keep registers at the polarity and under the names of the RTL, and write the inner stages and
# the hints, when the netlist is to be proved against the RTL
set synth_options {}
set proved [expr {[string trim $stages] ne ""}]
if {$proved} {
  set_design_rules -same_polarity
  set_register_policy keep
  lappend synth_options -stages $stages
}

# Read the design
set options [list -top $top -ignore_assertions]
foreach dir $includes {
  lappend options -include $dir
}
foreach param $params {
  lappend options -parameter $param
}
foreach box $boxes {
  lappend options -blackbox $box
}
read_rtl {*}$options {*}$sources
read_sdc $sdc

# Aim at paths this much longer than the constraints give, as margin for the ideal-clock report
if {$derate > 0} {
  set_layout_estimate -figures [list derate $derate]
}

# Build and report
synthesize {*}$synth_options
if {$proved} {
  write_hints $stages
}
file mkdir $out
write_netlist $out/$top.v
report_results > $out/results.rpt
report_design_area > $out/area.rpt
report_cell_usage > $out/cells.rpt
report_checks -path_count 20 > $out/timing.rpt
report_wns > $out/wns.rpt
report_tns > $out/tns.rpt
puts "synth: netlist and reports in $out"
