# Routed timing of each corner

# Report the worst setup and hold path of the slow and fast corners apart, because the flow's
# final report gives only the worst path over both, and the sign-off check needs all four.
set corner_report [file join $::env(REPORTS_DIR) 6_corners.rpt]
file delete -force $corner_report
foreach corner {slow fast} {
  foreach path_delay {max min} {
    report_checks -path_delay $path_delay -corner $corner -digits 4 >> $corner_report
  }
}
