+incdir+rtl
rtl/rhn_pkg.sv
rtl/rhn_ingress_alloc.sv
rtl/rhn_ingress_retry_queue.sv
rtl/rhn_ingress_retry.sv
formal/rhn_ingress_entries_fv.sv
formal/rhn_ingress_entries_fv_tb.sv
