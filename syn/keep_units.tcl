# units under rhn_core, the memory port and the reset synchronizer stay as modules, so that the
# cell count of each can be read from the hierarchical statistics
foreach unit {core ingress hazard sf flow snoop dbuf cfg mem_dmt mem_axi reset_sync} {
  setattr -mod -set keep_hierarchy 1 "rhn_${unit}\$*"
}
