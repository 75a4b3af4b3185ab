# Slack at each corner

# Record the worst and total negative slack of every corner as metrics
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    set worst [worst_slack -corner $corner -$min_max]
    set total [total_negative_slack -corner $corner -$min_max]
    utl::metric_float "timing__${check}__ws__corner:$corner" $worst
    utl::metric_float "timing__${check}__tns__corner:$corner" $total
    puts [format "Corner %s %s worst slack %.2f total negative slack %.2f" \
      $corner $check $worst $total]
  }
}
