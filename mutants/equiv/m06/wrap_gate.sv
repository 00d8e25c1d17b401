// the same bank twice, each seeing its own reserve input; payloads are masked by their valids
module bank_gate
  import rhn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_valid_i,
    input logic [1:0] clear_index_i,
    input logic lookup_valid_i,
    input sf_req_t lookup_i,
    input logic update_valid_i,
    input sf_req_t update_i,
    input logic walk_valid_i,
    input logic [1:0] walk_index_i,
    input cluster_mask_t walk_exit_i,
    input way_mask_t walk_disabled_i,
    input logic lookup_grant_i,
    input logic walk_grant_i,
    input logic probe_grant_i,
    input logic probe_hit_i,
    input logic avail_a_i,
    input logic avail_b_i,
    output logic lookup_ready_o,
    output logic update_ready_o,
    output logic walk_ready_o,
    output logic lookup_want_o,
    output logic walk_want_o,
    output logic res_valid_o,
    output sf_result_t res_o,
    output logic walk_valid_o,
    output way_mask_t walk_match_o,
    output line_t [SfWays-1:0] walk_line_o,
    output logic probe_want_o,
    output line_t probe_line_o,
    output logic victim_valid_o,
    output sf_victim_t victim_o,
    output logic done_valid_o,
    output sf_done_t done_o,
    output logic idle_o
);
  logic avail;
  assign avail = avail_b_i;
  sf_victim_t victim;
  sf_done_t done;
  rhn_sf_bank #(
      .NumSets(16),
      .BankId (1)
  ) u_bank (
      .clk_i(clk_i),
      .rst_ni(1'b1),
      .clear_valid_i(clear_valid_i),
      .clear_index_i(clear_index_i),
      .lookup_valid_i(lookup_valid_i),
      .lookup_i(lookup_i),
      .lookup_ready_o(lookup_ready_o),
      .update_valid_i(update_valid_i),
      .update_i(update_i),
      .update_ready_o(update_ready_o),
      .walk_valid_i(walk_valid_i),
      .walk_index_i(walk_index_i),
      .walk_exit_i(walk_exit_i),
      .walk_disabled_i(walk_disabled_i),
      .walk_ready_o(walk_ready_o),
      .lookup_want_o(lookup_want_o),
      .lookup_grant_i(lookup_grant_i),
      .walk_want_o(walk_want_o),
      .walk_grant_i(walk_grant_i),
      .res_valid_o(res_valid_o),
      .res_o(res_o),
      .walk_valid_o(walk_valid_o),
      .walk_match_o(walk_match_o),
      .walk_line_o(walk_line_o),
      .probe_want_o(probe_want_o),
      .probe_line_o(probe_line_o),
      .probe_grant_i(probe_grant_i),
      .probe_hit_i(probe_hit_i),
      .victim_avail_i(avail),
      .victim_valid_o(victim_valid_o),
      .victim_o(victim),
      .done_valid_o(done_valid_o),
      .done_o(done),
      .idle_o(idle_o)
  );
  assign victim_o = victim_valid_o ? victim : '0;
  assign done_o = done_valid_o ? done : '0;
endmodule
