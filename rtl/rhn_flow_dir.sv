`include "rhn_assert.svh"

module rhn_flow_dir
  import rhn_pkg::*;
(
    input alloc_kind_e kind_i,
    input req_op_e opcode_i,
    input node_id_t src_id_i,
    input logic present_i,
    input dir_state_t state_i,
    input snp_op_e snp_op_i,
    input cluster_mask_t snooped_i,
    input cluster_mask_t kept_i,
    input cluster_mask_t kept_dirty_i,
    input cluster_mask_t kept_unique_i,
    output logic write_o,
    output logic invalidate_o,
    output dir_state_t state_o
);

  cluster_mask_t requester;
  cluster_mask_t owner_bit;
  cluster_mask_t listed;
  cluster_mask_t untouched;
  cluster_mask_t snoop_keep;
  cluster_mask_t snoop_unique;
  cluster_mask_t snoop_dirty;
  cluster_mask_t listed_new;
  logic          old_unique;
  logic          gets_shared;
  logic          gets_unique;
  logic          removed;
  logic          changes_requester;
  logic          invalidating;
  logic          owner_kept;
  dir_state_t    old_state;

  function automatic cluster_id_t first_cluster(cluster_mask_t mask);
    cluster_id_t index = '0;
    for (int cluster = NumClusters - 1; cluster >= 0; cluster--) begin
      if (mask[cluster]) begin
        index = cluster_id_t'(cluster);
      end
    end
    return index;
  endfunction

  // old state, owner folded into the sharer vector
  always_comb begin
    owner_bit = '0;
    if (present_i && state_i.owner_valid) begin
      owner_bit[state_i.owner] = 1'b1;
    end
  end

  assign listed = present_i ? (state_i.sharers | owner_bit) : '0;
  assign old_unique = present_i && state_i.owner_valid && state_i.unique_owner;

  always_comb begin
    old_state = '0;
    if (present_i) begin
      old_state.sharers = listed;
      if (state_i.owner_valid) begin
        old_state.owner_valid  = 1'b1;
        old_state.owner        = state_i.owner;
        old_state.unique_owner = state_i.unique_owner;
      end
    end
  end

  // requester effect
  always_comb begin
    requester = '0;
    if (kind_i == AllocRequest && is_cluster(src_id_i)) begin
      requester[src_id_i[ClusterIdWidth-1:0]] = 1'b1;
    end
  end

  assign gets_shared = (kind_i == AllocRequest) &&
                       (opcode_i inside {ReqReadClean, ReqReadNotSharedDirty, ReqReadShared});
  assign gets_unique = (kind_i == AllocRequest) &&
                       (opcode_i inside {ReqReadUnique, ReqReadPreferUnique, ReqMakeReadUnique});
  assign removed = (kind_i == AllocRequest) &&
                   (opcode_i inside {ReqWriteBackFull, ReqWriteBackPtl, ReqEvict, ReqWriteUniqueFull,
                                     ReqWriteUniquePtl, ReqCleanInvalid, ReqMakeInvalid});
  assign changes_requester = gets_shared || gets_unique || removed;

  // snooped clusters
  assign invalidating = snp_op_i inside {SnpUnique, SnpUniqueFwd, SnpCleanInvalid, SnpMakeInvalid};

  // Only the holder of a unique line can answer UC. A kept-dirty response is otherwise SD, and a
  // kept clean one is SC.
  always_comb begin
    snoop_keep   = '0;
    snoop_unique = '0;
    snoop_dirty  = '0;
    if (!invalidating) begin
      snoop_keep = snooped_i & kept_i;
      if (old_unique) begin
        snoop_unique = snoop_keep & owner_bit & kept_unique_i;
      end
      snoop_dirty = snooped_i & kept_dirty_i & ~snoop_unique;
    end
  end

  // new state
  assign untouched  = listed & ~snooped_i & ~(changes_requester ? requester : '0);
  assign listed_new = untouched | snoop_keep | ((gets_shared || gets_unique) ? requester : '0);
  assign owner_kept = present_i && state_i.owner_valid && untouched[state_i.owner];

  always_comb begin
    state_o = '0;
    state_o.sharers = listed_new;
    if (gets_unique && requester != '0) begin
      state_o.sharers      = requester;
      state_o.owner_valid  = 1'b1;
      state_o.owner        = src_id_i[ClusterIdWidth-1:0];
      state_o.unique_owner = 1'b1;
    end else if (snoop_unique != '0) begin
      state_o.owner_valid  = 1'b1;
      state_o.owner        = first_cluster(snoop_unique);
      state_o.unique_owner = 1'b1;
    end else if (snoop_dirty != '0) begin
      state_o.owner_valid = 1'b1;
      state_o.owner       = first_cluster(snoop_dirty);
    end else if (owner_kept) begin
      state_o.owner_valid  = 1'b1;
      state_o.owner        = state_i.owner;
      state_o.unique_owner = state_i.unique_owner;
    end
  end

  assign invalidate_o = state_o.sharers == '0;
  assign write_o = present_i && (state_o != old_state);

  `RHN_ASSERT_INIT(ClusterWidth, NumClusters == (1 << ClusterIdWidth))

endmodule
