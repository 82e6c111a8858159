if {[llength $argv] < 5} {
  puts stderr "usage: gatesyn synth.tcl TOP OUTDIR LIBERTY SOURCES SDC..."
  exit 2
}
set sdc_files [lassign $argv top out_dir liberty_files sources]
file mkdir $out_dir

# SOURCE LISTS
# A word ending in .f is a file list, and "-v FILE" names a library file that
# gives only the modules still missing.
proc expand_sources {words} {
  set files {}
  set library_files {}
  set library_next 0
  foreach word $words {
    if {$library_next} {
      lappend library_files $word
      set library_next 0
    } elseif {$word eq "-v"} {
      set library_next 1
    } elseif {[string match *.f $word]} {
      set list_file [open $word]
      set text [regsub -all -line {(//|#).*$} [read $list_file] {}]
      close $list_file
      lassign [expand_sources $text] more_files more_libraries
      lappend files {*}$more_files
      lappend library_files {*}$more_libraries
    } else {
      lappend files $word
    }
  }
  return [list $files $library_files]
}

proc read_text {name} {
  set channel [open $name]
  set text [read $channel]
  close $channel
  return $text
}

# LIBRARIES
# The standard cells come first and set the units, and the macros follow.
read_liberty $liberty_files
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L} -per_port
set_port_buffer BUFx2_ASAP7_75t_R

# WIRES
set platform $env(PLATFORM_DIR)
read_lef -tech $platform/lef/asap7_tech_1x_201209.lef
read_lef -library $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
flow_source $platform/setRC.tcl

# DESIGN
# Registers keep their polarity so that the equivalence checker can pair them.
set_thread_count [expr {[info exists env(SYNTH_THREADS)] ? $env(SYNTH_THREADS) : 4}]
set_design_rules -same_polarity
set_reset_inputs rst_ni
lassign [expand_sources $sources] files library_files
set read_options [list -top $top -ignore_assertions]
foreach library_file $library_files {
  lappend read_options -library_file $library_file
}
read_rtl {*}$read_options $files
link_design $top

# CONSTRAINTS
# The reset tree is built in layout, so the constraints leave the reset pins untimed here
set reset_unbuffered 1
foreach sdc_file $sdc_files {
  read_sdc $sdc_file
}

# BUILD
# SYNTH_STAGES names a folder for the inner stages, which guide the equivalence check
if {[info exists env(SYNTH_STAGES)] && $env(SYNTH_STAGES) ne ""} {
  synthesize -stages $env(SYNTH_STAGES)
} else {
  synthesize
}
write_netlist $out_dir/$top.v

# REPORTS
report_results > $out_dir/results.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -path_count 3 > $out_dir/paths.txt
report_checks -path_count 3 -from [all_registers] -to [all_registers] > $out_dir/paths_internal.txt
report_checks -path_count 100 -format end > $out_dir/endpoints.txt
report_cell_usage > $out_dir/cells.txt

# SUMMARY
# The estimate counts wires, the clock tree and port buffers, so its paths lead
# the summary, the worst of each kind. A name with a slash is a cell pin, and
# any other is a port.
set results [read_text $out_dir/results.txt]
regexp -line {^cells (\S+)} $results -> cell_count
regexp -line {^area (\S+)} $results -> area
regexp -line {^worst slack (\S+)} $results -> ideal_slack

set kinds {worst in_to_reg reg_to_reg reg_to_out in_to_out}
foreach kind $kinds {
  set worst_slack($kind) 1e30
  set worst_path($kind) none
}
foreach {line start end slack} [regexp -all -inline -line \
    {^Path from (\S+) to (\S+): .* slack (\S+)$} [read_text $out_dir/estimate.txt]] {
  set kind [expr {[string match */* $start] ? "reg" : "in"}]_to_[expr {
    [string match */* $end] ? "reg" : "out"}]
  set path [regsub -all {\$_[^/ ]*|/(CLK|QN?|D)\M} "$start -> $end" {}]
  foreach key [list worst $kind] {
    if {$slack < $worst_slack($key)} {
      set worst_slack($key) $slack
      set worst_path($key) $path
    }
  }
}

# The estimate does not always list a path between registers, so the latest
# one also comes from the ideal-clock report.
set internal [read_text $out_dir/paths_internal.txt]
if {[regexp -line {^Endpoint (\S+), slack (\S+)} $internal -> end slack]
    && [regexp -line {^Startpoint (\S+),} $internal -> start]} {
  set worst_slack(ideal_reg) $slack
  set worst_path(ideal_reg) [regsub -all {\$_[^/ ]*|/(CLK|QN?|D)\M} "$start -> $end" {}]
  lappend kinds ideal_reg
}

set summary [open $out_dir/summary.txt w]
puts $summary [format "%-12s %s" top $top]
puts $summary [format "%-12s %s" cells $cell_count]
puts $summary [format "%-12s %s" area $area]
puts $summary [format "%-12s %s" ideal $ideal_slack]
foreach kind $kinds {
  if {$worst_path($kind) ne "none"} {
    puts $summary [format "%-12s %10s  %s" $kind $worst_slack($kind) $worst_path($kind)]
  }
}
close $summary
