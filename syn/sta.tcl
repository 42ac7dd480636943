set top $::env(TIC_TOP)
set report $::env(TIC_STA_REPORT)

# SLOW CORNER
foreach lib $::env(TIC_LIBS) {
  read_liberty $lib
}
# An assembled top lists its own netlist and those of its units.
foreach netlist $::env(TIC_NETLIST) {
  read_verilog $netlist
}
link_design $top
read_sdc $::env(TIC_ROOT)/syn/constraints.sdc

# The reset tree is built at placement, so before it only data pins are timed.
sta::set_recovery_removal_checks_enabled 0

# REPORTS
sta::redirect_file_begin $report
puts "== Setup summary"
report_worst_slack -max -digits 1
report_tns -max -digits 1
puts ""
puts "== Unconstrained endpoints"
check_setup -verbose -unconstrained_endpoints -no_clock
puts ""
puts "== Worst paths"
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -fields {fanout} \
  -digits 1
puts ""

# FAILING ENDPOINTS BY UNIT
# A unit is the first level of an instance name, in the hierarchical netlist and in the flat one.
# Ports and the top module's own cells are listed apart. Every failing endpoint is counted once, under the units that
# start and end its worst path, so the totals add up to the total negative slack above.
proc pin_unit { pin } {
  set name [get_full_name $pin]
  set last [string last "/" $name]
  if { $last < 0 } {
    return "(port)"
  }
  set instance [string range $name 0 [expr {$last - 1}]]
  if { ![regexp {^\\?([^/.\[]+)[/.]} $instance -> unit] } {
    return "(top)"
  }
  return $unit
}

array set endpoints {}
foreach path_end [find_timing_paths -path_delay max -group_path_count 1000000 \
  -endpoint_path_count 1 -slack_max 0 -sort_by_slack] {
  set slack [$path_end slack]
  if { $slack >= 0 } {
    continue
  }
  set start [get_property $path_end startpoint]
  set end [$path_end pin]
  set key "[pin_unit $end] [pin_unit $start]"
  if { ![info exists endpoints($key)] } {
    set endpoints($key) [list 0 0.0 $slack [get_full_name $start] [get_full_name $end]]
  }
  lassign $endpoints($key) count total worst start_name end_name
  set endpoints($key) [list [incr count] [expr {$total + $slack}] $worst $start_name $end_name]
}

puts "== Failing endpoints by unit"
puts [format "%-14s %-14s %9s %10s %12s  %s" "end unit" "start unit" endpoints "worst" "total" \
  "worst path"]
set rows {}
foreach key [array names endpoints] {
  lappend rows [concat $key $endpoints($key)]
}
set failing 0
set total_slack 0.0
foreach row [lsort -real -index 4 $rows] {
  lassign $row end_unit start_unit count total worst start_name end_name
  puts [format "%-14s %-14s %9d %10s %12s  %s -> %s" $end_unit $start_unit $count \
    [sta::format_time $worst 1] [sta::format_time $total 1] $start_name $end_name]
  incr failing $count
  set total_slack [expr {$total_slack + $total}]
}
puts "failing endpoints $failing, total [sta::format_time $total_slack 1]"
puts ""

# Groups are set after the overall report, so that it lists the ten worst of every kind.
set data_inputs [all_inputs -no_clocks]
group_path -name in2reg -from $data_inputs -to [all_registers]
group_path -name reg2out -from [all_registers] -to [all_outputs]
group_path -name reg2reg -from [all_registers] -to [all_registers]
group_path -name in2out -from $data_inputs -to [all_outputs]
puts "== Worst endpoints"
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -format end -digits 1
sta::redirect_file_end
