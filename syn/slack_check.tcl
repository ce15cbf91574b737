# Worst data and asynchronous slack at each corner

# OpenSTA lists the asynchronous group (recovery and removal) ahead of the
# clock groups, so the first path of an unsorted search is usually a reset
# check. We take the worst path of every group, sorted by slack, and keep the
# first of each kind. Every check other than recovery and removal is a data
# check (register, output port, the clock crossing bound). Extra arguments
# narrow the path search, and the reasons of any failure are returned.
proc check_slack {corners args} {
  set failures {}
  foreach corner $corners {
    foreach {data async delay} {setup recovery max hold removal min} {
      set worst [dict create]
      foreach path [find_timing_paths -path_delay $delay -scenes $corner {*}$args \
          -sort_by_slack -group_path_count 1 -endpoint_path_count 1] {
        set check [$path check_role]
        if {$check ne $async} {
          set check $data
        }
        if {![dict exists $worst $check]} {
          dict set worst $check [list [get_property $path slack] \
            [get_full_name [get_property $path endpoint]]]
        }
      }
      if {![dict exists $worst $data]} {
        lappend failures "$corner $data: no constrained paths"
      }
      set negative 0
      foreach check [list $data $async] {
        if {![dict exists $worst $check]} {
          puts "$corner $check no checks"
          continue
        }
        lassign [dict get $worst $check] slack endpoint
        puts [format "%s %s slack %.1f ps at %s" $corner $check $slack $endpoint]
        if {$slack < 0} {
          lappend failures [format "%s %s slack %.1f ps" $corner $check $slack]
          set negative 1
        }
      }
      if {$negative} {
        report_checks -path_delay $delay -scenes $corner {*}$args -group_path_count 5 \
          -format summary -slack_max 0
      }
    }
  }
  return $failures
}
