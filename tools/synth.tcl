# gatesyn script: gatesyn tools/synth.tcl TOP OUT_DIR SDC "LIBS" "FILE_LISTS" "DEFINES" "DONT_USE" THREADS
lassign $argv top out_dir sdc libs file_lists defines dont_use threads

# FILE LISTS
proc read_file_list {list_file} {
  set fh [open $list_file r]
  set text [read $fh]
  close $fh
  set files {}
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    foreach word [regexp -all -inline {\S+} $line] {
      if {![file exists $word]} {
        error "$list_file names $word, which does not exist"
      }
      lappend files $word
    }
  }
  return $files
}

set sources {}
foreach list_file $file_lists {
  set sources [concat $sources [read_file_list $list_file]]
}

# LIBRARIES
# The first library sets the time unit, so the cells come before the macros.
foreach lib $libs {
  read_liberty $lib
}
foreach pattern $dont_use {
  set_dont_use $pattern
}

# DESIGN
set rtl_options [list -top $top]
foreach define $defines {
  lappend rtl_options -define $define
}
# Every module is kept as a group of cells, with logic optimised across its borders,
# so that the report can give the area and flops of each unit.
set_keep_hierarchy -all -across
read_rtl {*}$rtl_options {*}$sources
set_reset_inputs i_rst_n
set_design_rules -same_polarity -no_loops
read_sdc $sdc
set_thread_count $threads

# BUILD
# gatesyn spends every picosecond of slack on area. It aims here at 90% of the period, so
# that the netlist keeps the 10% margin that the requirements ask of every path. The reports
# still time against the full period of the constraints.
set_layout_estimate -figures {aim 0.9}
synthesize -stages $out_dir/stages

# REPORTS
report_results
report_results > $out_dir/summary.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -path_count 20 > $out_dir/paths.txt
report_checks -as_given -path_count 500 > $out_dir/worst_paths.txt
report_checks -as_given -path_count 100000 -format end > $out_dir/endpoints.txt
report_memories > $out_dir/memories.txt
write_register_record -declared $out_dir/registers.tsv
report_checks -from [all_inputs] -to [all_outputs] -path_count 100 -format end > $out_dir/feedthrough.txt
report_cell_usage > $out_dir/cells.txt
write_netlist -flat -paths $out_dir/$top.v
