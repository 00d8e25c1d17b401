# Units stay as modules, so that the cell count of each can be read from the hierarchical
# statistics. Under the slice these are the units under rhn_core, the memory port and the reset
# synchronizer. A cache unit without parameters keeps its plain name.
if {$::env(DESIGN_NAME) eq "rhn_l2_top"} {
  foreach unit {req pipe data mshr wb snoop link cfg} {
    setattr -mod -set keep_hierarchy 1 "rhn_l2_${unit}" "rhn_l2_${unit}\$*"
  }
  setattr -mod -set keep_hierarchy 1 "rhn_reset_sync" "rhn_reset_sync\$*"
} else {
  foreach unit {core ingress hazard sf flow snoop dbuf cfg mem_dmt mem_axi reset_sync} {
    setattr -mod -set keep_hierarchy 1 "rhn_${unit}\$*"
  }
}
