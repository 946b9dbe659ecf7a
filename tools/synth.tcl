lassign $argv top file_list sdc_file out_dir threads seed
if {$threads eq ""} {
  set threads 4
}
file mkdir $out_dir

# LIBRARIES
# Standard cells come first because the first library sets the time unit (ps).
set platform $env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM
set macros {
  fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 fakeregfile_64x64 fakeregfile_128x64
}
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
               SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  read_liberty $lib_dir/asap7sc7p5t_$group
}
foreach macro $macros {
  read_liberty $lib_dir/$macro.lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

read_lef -tech $platform/lef/asap7_tech_1x_201209.lef
read_lef -library $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $macros {
  read_lef -library $platform/lef/$macro.lef
}

# SOURCES
set sources {}
set list_handle [open $file_list r]
foreach line [split [read $list_handle] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "#*" $line] && ![string match "//*" $line]} {
    lappend sources $line
  }
}
close $list_handle
read_rtl -top $top -define HPS_RAM_MACROS -ignore_assertions {*}$sources

set_thread_count $threads
set_reset_inputs rst_n
set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}
read_sdc $sdc_file

# SYNTHESIS
# The inner stages guide the equivalence check of the routed netlist. A seed
# draws the order of the gates anew; only the whole-design tries give one.
set seed_option {}
if {$seed ne ""} {
  set seed_option [list -seed $seed]
}
synthesize -effort high -stages $out_dir/stages {*}$seed_option

report_results > $out_dir/results.txt
report_checks -path_count 20 -digits 1 > $out_dir/paths.txt
report_checks -path_count 200 -format end -digits 1 > $out_dir/endpoints.txt
report_estimate > $out_dir/estimate.txt
report_cell_usage > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
report_check_types -violators > $out_dir/checks.txt
write_netlist $out_dir/$top.v

# SUMMARY
# The estimate of the layout (wires, clock tree, port buffers) sets the figure
# we report; the unrepaired slack by ideal clocks is kept beside it.
set worst_estimate 1e30
set worst_path "none"
set estimate_handle [open $out_dir/estimate.txt r]
foreach line [split [read $estimate_handle] "\n"] {
  if {[regexp {^Path from (\S+) to (\S+): .* slack (-?[0-9.]+)} $line -> from to slack]} {
    if {$slack < $worst_estimate} {
      set worst_estimate $slack
      set worst_path "$from -> $to"
    }
  }
}
close $estimate_handle
if {$worst_path eq "none"} {
  error "$top: no path in $out_dir/estimate.txt"
}
set cell_count [llength [get_cells *]]
set summary [open $out_dir/summary.txt w]
puts $summary [format "%-12s cells %7d  estimate slack %8.1f ps  unrepaired slack %8.1f ps  %s" \
  $top $cell_count $worst_estimate [worst_slack -max] $worst_path]
close $summary
if {$worst_estimate < 0} {
  error "$top misses the clock by [expr {-$worst_estimate}] ps on $worst_path"
}
