interface rhn_sf_tb_if (
    input logic clk
);

  import rhn_pkg::*;

  logic                                   rst_n;
  logic                                   ready;
  logic                                   lookup_valid;
  sf_req_t                                lookup;
  logic                                   lookup_ready;
  logic                                   update_valid;
  sf_req_t                                update;
  logic                                   update_ready;
  logic                                   res_valid;
  sf_result_t                             res;
  logic          [           SfBanks-1:0] done_valid;
  sf_done_t      [           SfBanks-1:0] done;
  logic                                   victim_valid;
  sf_victim_t                             victim;
  logic                                   victim_avail;
  logic                                   probe_valid;
  line_t                                  probe_line;
  logic                                   probe_hit;
  logic                                   walk_valid;
  logic          [$clog2(SfSetsFull)-1:0] walk_set;
  cluster_mask_t                          walk_exit;
  way_mask_t                              walk_disabled;
  logic                                   walk_ready;
  logic                                   walk_result_valid;
  way_mask_t                              walk_match;
  line_t         [            SfWays-1:0] walk_line;
  logic                                   idle;

  // tracker stand-in: free victim-reserve entries, and a switch that hides them
  int                                     reserve;
  bit                                     reserve_block;

endinterface
