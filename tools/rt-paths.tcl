# worst register and output paths of a synthesized ep_rt netlist, for the
# whole block and for each of its own units; argv: netlist sdc
lassign $argv netlist sdc
set stdcell $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell
set sram $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

read_liberty $stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
read_liberty $sram/lib/RM_IHPSG13_1P_2048x64_c2_bm_bist_slow_1p08V_125C.lib
read_lef -tech $stdcell/lef/sg13g2_tech.lef
read_lef $stdcell/lef/sg13g2_stdcell.lef
read_verilog $netlist
link_design -as_written ep_rt
read_sdc $sdc

# data pins only: the reset net is unbuffered until the clock tree step
puts "worst paths of ep_rt"
report_checks -path_count 5 -format end -to [concat [get_pins {*/D}] [all_outputs]]
foreach unit {u_cmd u_msg u_buf u_host} {
  puts "worst paths of $unit"
  report_checks -path_count 5 -format end -to [get_pins "$unit.*/D"]
}
