[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL rhn_pkg_reduced.sv rhn_ingress_alloc.sv rhn_ingress_retry_queue.sv rhn_ingress_retry.sv rhn_ingress_entries_fv.sv --top rhn_ingress_entries_fv
prep -top rhn_ingress_entries_fv
memory_map
opt -fast

[files]
rtl/rhn_assert.svh
formal/rhn_pkg_reduced.sv
rtl/rhn_ingress_alloc.sv
rtl/rhn_ingress_retry_queue.sv
rtl/rhn_ingress_retry.sv
formal/rhn_ingress_entries_fv.sv
