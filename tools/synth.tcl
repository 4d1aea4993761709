# Slow-corner synthesis of one top: words are top, file list, constraints,
# result folder and any number of defines
lassign $argv top file_list sdc_file out_dir
set defines [lrange $argv 4 end]
file mkdir $out_dir

# Libraries: standard cells first, since the first sets the time unit
set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM
set macros {fakeram7_64x256 fakeram7_256x256 fakeram7_2048x39 fakeregfile_64x64 fakeregfile_128x64}
foreach group {AO INVBUF OA SIMPLE} {
  read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} \
    [glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib.gz]
}
# The clock gates of the design are ICGx1 cells, so the SEQ library keeps them
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF*} \
  [glob $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib]
foreach macro $macros {
  read_liberty $lib_dir/$macro.lib
}
read_lef $platform/lef/asap7_tech_1x_201209.lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $macros {
  read_lef $platform/lef/$macro.lef
}

# Design; the simulation models of the macros give way to their Liberty cells,
# and DMN_ASAP7_ICG puts the kit's clock-gate cell into dmn_clock_gate
set rtl_options [list -top $top -define DMN_ASAP7_ICG]
foreach define $defines {
  lappend rtl_options -define $define
}
set sources {}
set list_channel [open $file_list]
foreach line [split [read $list_channel] \n] {
  set line [string trim [regsub {//.*$} $line {}]]
  if {$line eq {}} {
    continue
  }
  if {[regexp {^\+define\+(.+)$} $line -> define]} {
    lappend rtl_options -define $define
  } elseif {[regexp {^\+incdir\+(.+)$} $line -> folder]} {
    lappend rtl_options -include $folder
  } elseif {[file rootname [file tail $line]] ni $macros} {
    lappend sources $line
  }
}
close $list_channel
# The layout's builds keep the large units as modules with the ports of the
# source, so that each can be proved against its RTL alone
if {[info exists ::env(DMN_KEEP_UNITS)] && $::env(DMN_KEEP_UNITS) ne {}} {
  set_keep_hierarchy -ports {*}$::env(DMN_KEEP_UNITS)
}
read_rtl {*}$rtl_options {*}$sources
set_reset_inputs rst_n
# Registers keep the polarity of the source, for the equivalence check
set_design_rules -same_polarity

# The constraints time only data pins before placement
set dmn_before_placement 1
read_sdc $sdc_file

set_thread_count 2
# The balanced goal rebuilds the carry-save and carry-select adders of the
# datapath as ripple chains and misses the clock on them; the speed goal keeps
# them, for about 17% more cell area
# The layout's builds also write the inner stages as hints for the
# equivalence check (at full size they fill gigabytes) and leave out the
# rewrites of the multipliers that the checker cannot pair
# A build that gives DMN_SYNTH_BORDERS takes the times at the kept modules'
# ports from the borders of an earlier build, so that a unit built again in
# its places comes out as it did there
if {[info exists ::env(DMN_SYNTH_STAGES)]} {
  set borders {}
  if {[info exists ::env(DMN_SYNTH_BORDERS)]} {
    set borders [list -borders $::env(DMN_SYNTH_BORDERS)]
  }
  synthesize -goal speed -provable -stages $out_dir/stages {*}$borders
} else {
  synthesize -goal speed
}

# Reports
report_results > $out_dir/results.txt
report_design_area > $out_dir/area.txt
report_cell_usage > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
report_worst_slack -max > $out_dir/worst_slack.txt
report_tns > $out_dir/tns.txt
report_checks -path_count 50 -format end > $out_dir/endpoints.txt
report_checks -path_count 5 > $out_dir/paths.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_borders > $out_dir/borders.txt
write_netlist $out_dir/$top.v
