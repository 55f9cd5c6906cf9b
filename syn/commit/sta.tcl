# slow-corner setup timing of the synthesized netlist
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach lib {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
} {
  read_liberty $lib_dir/$lib
}
read_verilog $::env(COMMIT_NETLIST)
link_design bv_commit
read_sdc $::env(COMMIT_SDC)
report_checks -path_delay max -group_path_count 5 -format end
report_checks -path_delay max -fields {fanout}
# clock-gate enables, which must settle before the edge reaches the gate
report_checks -path_delay max -to [get_pins -hierarchical */ENA]
report_wns
report_tns
