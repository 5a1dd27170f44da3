# PER-CORNER SLACK
set out [open $::env(REPORTS_DIR)/6_corner_slack.rpt w]
foreach corner $::env(CORNERS) {
  puts $out "setup_ws $corner [format %.2f [worst_slack -corner $corner -max]]"
  puts $out "setup_tns $corner [format %.2f [total_negative_slack -corner $corner -max]]"
  puts $out "hold_ws $corner [format %.2f [worst_slack -corner $corner -min]]"
  puts $out "hold_tns $corner [format %.2f [total_negative_slack -corner $corner -min]]"
}
close $out
