set top $::env(TIC_TOP)
set report $::env(TIC_STA_REPORT)

# SLOW CORNER
foreach lib $::env(TIC_LIBS) {
  read_liberty $lib
}
read_verilog $::env(TIC_NETLIST)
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

# Groups are set after the overall report, so that it lists the ten worst of every kind.
set data_inputs [all_inputs -no_clocks]
group_path -name in2reg -from $data_inputs -to [all_registers]
group_path -name reg2out -from [all_registers] -to [all_outputs]
group_path -name reg2reg -from [all_registers] -to [all_registers]
group_path -name in2out -from $data_inputs -to [all_outputs]
puts "== Worst endpoints"
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -format end -digits 1
sta::redirect_file_end
