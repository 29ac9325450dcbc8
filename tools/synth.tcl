# Chilwa-SPS synthesis with gatesyn

if {[llength $argv] < 3} {
  puts "usage: gatesyn tools/synth.tcl TOP FILE_LIST OUT_DIR \[NAME=VALUE ..\]"
  exit 1
}
lassign $argv top file_list out_dir
set parameters [lrange $argv 3 end]
set kit $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set corner slow_1p08V_125C
set threads [expr {[info exists ::env(SYNTH_THREADS)] ? $::env(SYNTH_THREADS) : 2}]
set equivalence_dir $out_dir/eq/in
file mkdir $equivalence_dir

# Expand a file list: sources, nested lists and defines
proc read_list {path defines_var} {
  upvar $defines_var defines
  set sources {}
  set handle [open $path]
  foreach line [split [read $handle] "\n"] {
    set line [string trim [regsub {//.*$} $line ""]]
    if {$line eq ""} continue
    if {[regexp {^-f\s+(\S+)} $line -> nested]} {
      lappend sources {*}[read_list $nested defines]
    } elseif {[regexp {^\+define\+(.+)$} $line -> names]} {
      foreach name [split [string trimright $names +] +] { lappend defines $name }
    } elseif {[string match +* $line] || [string match -* $line]} {
      puts "synth: ignoring option $line in $path"
    } else {
      lappend sources $line
    }
  }
  close $handle
  return $sources
}

set defines {CHL_SRAM_MACROS}
set sources [read_list $file_list defines]
puts "synth: $top from [llength $sources] files, parameters {$parameters}, $corner corner"

# Read the standard cells first, for their units, then the SRAM macros
read_liberty -dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2} \
  $kit/sg13g2_stdcell/lib/sg13g2_stdcell_$corner.lib
foreach lib [lsort [glob $kit/sg13g2_sram/lib/RM_IHPSG13_*_$corner.lib]] {
  read_liberty $lib
}
read_lef -tech $kit/sg13g2_stdcell/lef/sg13g2_tech.lef
read_lef -library $kit/sg13g2_stdcell/lef/sg13g2_stdcell.lef
foreach lef [lsort [glob $kit/sg13g2_sram/lef/RM_IHPSG13_*.lef]] {
  read_lef -library $lef
}

# Read the design
set read_options [list -top $top]
foreach name [lsort -unique $defines] { lappend read_options -define $name }
foreach parameter $parameters { lappend read_options -parameter $parameter }
read_rtl {*}$read_options {*}$sources

# Keep register polarity for the equivalence check
set_design_rules -same_polarity
set_reset_inputs rst_n
set_thread_count $threads
link_design $top
read_sdc syn/chl_top.sdc

puts "synth: synthesizing"
synthesize -stages $equivalence_dir/stages

# Write the netlist, a copy and the reference for the equivalence check, and the reports
write_netlist $out_dir/$top.v
write_netlist $equivalence_dir/$top.v
write_reference -findings $out_dir/ref_findings.txt $equivalence_dir/$top.ref.v
report_design_area > $out_dir/area.rpt
report_cell_usage > $out_dir/cells.rpt
report_memories > $out_dir/memories.rpt
report_estimate > $out_dir/estimate.rpt
report_wns > $out_dir/wns.rpt
report_tns >> $out_dir/wns.rpt
report_wns -min >> $out_dir/wns.rpt
report_checks -path_delay max -group_path_count 20 -format end > $out_dir/timing_end.rpt
report_checks -path_delay max -path_count 5 > $out_dir/timing.rpt

# Report port-to-port paths from each input port on its own, because report_checks keeps one path
# per endpoint and a path from a second input to the same output would stay hidden. The bits of a
# bus are reported together, since one query takes seconds on the whole top.
set port_report $out_dir/port_paths.rpt
set port_groups [dict create]
foreach port [all_inputs -no_clocks] {
  dict lappend port_groups [regsub {\[[0-9]+\]$} [get_full_name $port] ""] $port
}
close [open $port_report w]
dict for {name ports} $port_groups {
  set handle [open $port_report a]
  puts $handle "# from $name"
  close $handle
  report_checks -from $ports -to [all_outputs] -path_delay max -group_path_count 100000 -format end \
      >> $port_report
}
report_checks -path_delay min -path_count 5 > $out_dir/timing_hold.rpt
report_check_types -max_slew -max_capacitance -violators > $out_dir/drv.rpt
puts "synth: reports in $out_dir"
