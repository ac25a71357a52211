# Synthesis of one top with gatesyn
#
# gatesyn tools/synth.tcl TOP FILE_LIST SDC PLATFORM_DIR OUT_DIR THREADS [PARAMETERS]

lassign $argv top file_list sdc_file platform_dir out_dir threads parameters
if {$threads eq ""} {
  set threads 4
}

# Read the slow-corner cells, then the register-file macro
# The standard-cell files come first because the first library sets the time unit
# (ps). The macro library is in ns and is scaled on reading.
set lib_dir $platform_dir/lib/NLDM
set cell_libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]
puts "synth: $top: reading libraries"
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $cell_libs
read_liberty $lib_dir/fakeregfile_64x64.lib

# Give the wire estimate the process layers
read_lef -tech $platform_dir/lef/asap7_tech_1x_201209.lef
read_lef -library [list \
  $platform_dir/lef/asap7sc7p5t_28_R_1x_220121a.lef \
  $platform_dir/lef/fakeregfile_64x64.lef]

# Collect the sources of the file list
set sources {}
set list_handle [open $file_list r]
foreach line [split [read $list_handle] "\n"] {
  set word [string trim $line]
  if {$word eq "" || [string match "#*" $word] || [string match "//*" $word]} {
    continue
  }
  lappend sources $word
}
close $list_handle
puts "synth: $top: [llength $sources] source files"

# Keep register polarity so that equivalence checks can pair registers
set parameter_options {}
foreach assignment $parameters {
  lappend parameter_options -parameter $assignment
}
read_rtl -top $top {*}$parameter_options -ignore_assertions $sources
set_design_rules -same_polarity -no_loops
set_thread_count $threads

puts "synth: $top: constraints $sdc_file"
read_sdc $sdc_file
set clk_period [get_property [get_clocks clk] period]

# Keep the stages for the equivalence check when an eighth argument names a folder
set stages_dir [lindex $argv 7]
if {$stages_dir eq ""} {
  puts "synth: $top: synthesizing"
  synthesize
} else {
  puts "synth: $top: synthesizing, stages in $stages_dir"
  file mkdir $stages_dir
  synthesize -stages $stages_dir
}

# Write reports and netlist
puts "synth: $top: writing reports to $out_dir"
report_results > $out_dir/results.txt
report_design_area > $out_dir/area.txt
report_cell_usage -flat > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -path_count 10 -digits 1 > $out_dir/paths.txt
report_checks -path_count 100000 -slack_max [expr {0.1 * $clk_period}] -format end -digits 1 \
  > $out_dir/endpoints.txt
write_netlist $out_dir/$top.v

# Split the worst paths by where they start and end, as a unit alone is judged
report_checks -from [all_registers -clock_pins] -to [all_registers -data_pins] -digits 1 \
  > $out_dir/register_paths.txt
report_checks -from [all_inputs] -digits 1 > $out_dir/input_paths.txt
report_checks -to [all_outputs] -digits 1 > $out_dir/output_paths.txt

# Read the slack of the one path in a report
proc path_slack {file} {
  set handle [open $file r]
  set text [read $handle]
  close $handle
  if {![regexp {^Endpoint \S+, slack (-?[0-9.]+)} $text -> slack]} {
    return none
  }
  return $slack
}

# Name the unit of an endpoint, one level below the subchannel and port wrappers
proc unit_of {name} {
  set parts [split [lindex [split $name /] 0] .]
  if {[llength $parts] < 2} {
    return ports
  }
  set kept {}
  foreach part $parts {
    regsub {\[.*$} $part {} base
    if {[string match g_* $base] || $base eq "u_top"} {
      continue
    }
    if {[llength $kept] > 0 && ![string match u_* $base]} {
      break
    }
    lappend kept $base
    if {$base ni {u_subch u_port}} {
      break
    }
  }
  return [join $kept .]
}

# Group the endpoints by unit, worst first
set worst [dict create]
set worst_pin [dict create]
set failing [dict create]
set endpoint_handle [open $out_dir/endpoints.txt r]
foreach line [split [read $endpoint_handle] "\n"] {
  if {![regexp {^Endpoint (\S+), slack (-?[0-9.]+)} $line -> pin slack]} {
    continue
  }
  set unit [unit_of $pin]
  if {![dict exists $worst $unit] || $slack < [dict get $worst $unit]} {
    dict set worst $unit $slack
    dict set worst_pin $unit $pin
  }
  if {![dict exists $failing $unit]} {
    dict set failing $unit 0
  }
  if {$slack < 0} {
    dict incr failing $unit
  }
}
close $endpoint_handle

set ranking {}
dict for {unit slack} $worst {
  lappend ranking [list $slack $unit]
}
set units_handle [open $out_dir/units.txt w]
puts $units_handle [format "%-24s %12s %10s  %s" unit worst_ps failing worst_endpoint]
foreach pair [lsort -real -index 0 $ranking] {
  lassign $pair slack unit
  puts $units_handle [format "%-24s %12.1f %10d  %s" $unit $slack [dict get $failing $unit] \
    [dict get $worst_pin $unit]]
}
close $units_handle

# Report the worst path of each unit in full
set unit_paths $out_dir/unit_paths.txt
set unit_paths_handle [open $unit_paths w]
close $unit_paths_handle
foreach pair [lsort -real -index 0 $ranking] {
  set pin [dict get $worst_pin [lindex $pair 1]]
  if {[catch {report_checks -to [get_pins $pin] -digits 1 >> $unit_paths} message]} {
    puts "synth: $top: no path report for $pin: $message"
  }
}

# Check the macro pins against their Liberty timing
set macros [get_cells -filter "ref_name == fakeregfile_64x64" *]
report_checks -from $macros -digits 1 > $out_dir/macro_paths.txt
report_checks -to [get_pins -of_objects $macros -filter "direction == input"] -digits 1 \
  >> $out_dir/macro_paths.txt

puts "synth: $top: [llength $macros] register-file macros"
puts "synth: $top: worst setup slack [format %.1f [worst_slack -max]] ps, units in units.txt"
puts "synth: $top: worst register-to-register slack\
  [path_slack $out_dir/register_paths.txt] ps, from inputs [path_slack $out_dir/input_paths.txt]\
  ps, to outputs [path_slack $out_dir/output_paths.txt] ps"
