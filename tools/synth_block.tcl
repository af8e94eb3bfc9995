# =============================================================================
# synth_block.tcl : gatesyn run of one build, with the timing estimate
# =============================================================================
# gatesyn tools/synth_block.tcl TOP STEM SDC FILELIST KEEPS PARAMS LIB...
#   writes STEM.v, STEM_stat.txt, STEM_estimate.txt (paths of each module) and
#   STEM_paths.txt (the whole timed with the estimate's wires)

lassign $argv top stem sdc filelist keeps params
set libs [lrange $argv 6 end]

read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $libs

# sources of the file list, one a line
set files {}
set handle [open $filelist]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line]} {
    continue
  }
  lappend files $line
}
close $handle

set parameter_options {}
foreach parameter $params {
  lappend parameter_options -parameter $parameter
}
read_rtl -top $top {*}$parameter_options {*}$files
if {[llength $keeps]} {
  set_keep_hierarchy {*}$keeps
}
set_reset_inputs i_rst_n
set_design_rules -same_polarity
read_sdc $sdc
set_thread_count $::env(SYNTH_THREADS)

# Each stage is built for 80% of the period. At the full period the tool
# sizes every stage down until its own estimate has almost no time left,
# which the wires of the whole die then exceed; the fifth left free is for
# layout, and the clock itself is unchanged.
set_layout_estimate -figures {aim 0.8}
synthesize
report_estimate -path_count 4 > ${stem}_estimate.txt
report_checks -path_count 2000 -group_path_count 2000 -format end > ${stem}_paths.txt
report_checks -path_count 10 >> ${stem}_paths.txt
report_cell_usage > ${stem}_stat.txt
write_netlist ${stem}.v
