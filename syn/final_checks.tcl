# Worst slack per corner and routing completeness of the final layout.
set path $::env(REPORTS_DIR)/6_signoff.txt
set out [open $path w]

# SLACK PER CORNER
foreach {corner mode} $::env(CORNER_MODES) {
  puts $out [format "setup %s %.1f" $corner [worst_slack -max -corner $corner]]
  puts $out [format "hold %s %.1f" $corner [worst_slack -min -corner $corner]]
}

# ROUTED NETS
# A net with fewer than two pins needs no wire, so it is left out of both counts.
set nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial]} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "nets $nets"
puts $out "unrouted $unrouted"
close $out
puts "wrote $path"
