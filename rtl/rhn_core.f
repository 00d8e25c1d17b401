-f rtl/rhn_lib.f
rtl/rhn_ingress.sv
rtl/rhn_ingress_alloc.sv
rtl/rhn_ingress_retry.sv
rtl/rhn_ingress_retry_queue.sv
rtl/rhn_ingress_txdat.sv
rtl/rhn_hazard.sv
rtl/rhn_sf.sv
rtl/rhn_sf_bank.sv
rtl/rhn_sf_clear.sv
rtl/rhn_sf_victim.sv
rtl/rhn_flow.sv
rtl/rhn_flow_decide.sv
rtl/rhn_flow_dir.sv
rtl/rhn_flow_engine.sv
rtl/rhn_flow_events.sv
rtl/rhn_flow_jobs.sv
rtl/rhn_flow_outcome.sv
rtl/rhn_flow_queue.sv
rtl/rhn_flow_retire.sv
rtl/rhn_snoop.sv
rtl/rhn_dbuf.sv
rtl/rhn_cfg.sv
rtl/rhn_cfg_regs.sv
rtl/rhn_cfg_walker.sv
rtl/rhn_core.sv
