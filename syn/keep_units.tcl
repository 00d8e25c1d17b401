# Units stay as modules, so that the cell count of each can be read from the hierarchical
# statistics. Under the slice these are the units under rhn_core, the memory port and the reset
# synchronizer.
if {$::env(DESIGN_NAME) eq "rhn_l2_top"} {
  foreach unit {l2_req l2_pipe l2_data l2_mshr l2_wb l2_snoop l2_link l2_cfg reset_sync} {
    setattr -mod -set keep_hierarchy 1 "rhn_${unit}\$*"
  }
} else {
  foreach unit {core ingress hazard sf flow snoop dbuf cfg mem_dmt mem_axi reset_sync} {
    setattr -mod -set keep_hierarchy 1 "rhn_${unit}\$*"
  }
}
