-f rtl/rhn_lib.f
rtl/rhn_l2_pkg.sv
rtl/rhn_l2_req.sv
rtl/rhn_l2_pipe_tags.sv
rtl/rhn_l2_pipe_victim.sv
rtl/rhn_l2_pipe_arb.sv
rtl/rhn_l2_pipe_lookup.sv
rtl/rhn_l2_pipe_decide.sv
rtl/rhn_l2_pipe.sv
rtl/rhn_l2_data_array.sv
rtl/rhn_l2_data.sv
rtl/rhn_l2_mshr_rx.sv
rtl/rhn_l2_mshr_retry.sv
rtl/rhn_l2_mshr.sv
rtl/rhn_l2_wb_data.sv
rtl/rhn_l2_wb.sv
rtl/rhn_l2_snoop.sv
rtl/rhn_l2_link_arb.sv
rtl/rhn_l2_link_route.sv
rtl/rhn_l2_link.sv
rtl/rhn_l2_cfg_walk.sv
rtl/rhn_l2_cfg.sv
rtl/rhn_l2_top.sv
