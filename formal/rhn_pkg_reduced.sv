// The package keeps the full package's name, so that the unit compiles against it unchanged.
// verilog_lint: waive package-filename
package rhn_pkg;

  // The retry and entry proofs compile the retry unit against this reduced package, with fewer clusters and
  // I/O requesters (4 and 2 unless the proof defines otherwise), so that the class queues, whose
  // depths follow these counts, fill and wrap within a few cycles. Only the names the unit uses
  // are given, with the same meaning as in the full package.
`ifndef RHN_FORMAL_CLUSTERS
  `define RHN_FORMAL_CLUSTERS 4
`endif
`ifndef RHN_FORMAL_IO
  `define RHN_FORMAL_IO 2
`endif

  localparam int unsigned NumClusters = `RHN_FORMAL_CLUSTERS;
  localparam int unsigned NumIo = `RHN_FORMAL_IO;
  localparam int unsigned NumRequesters = NumClusters + NumIo;
  localparam int unsigned RequesterIdWidth = $clog2(NumRequesters + 1);
  localparam int unsigned NodeIdWidth = 7;
  localparam int unsigned MaxEntries = 64;
  localparam int unsigned EntryIdWidth = 6;
  localparam int unsigned NumClasses = 2;
  localparam int unsigned PCrdTypeWidth = 2;

  typedef logic [NodeIdWidth-1:0] node_id_t;
  typedef logic [EntryIdWidth-1:0] entry_id_t;
  typedef logic [MaxEntries-1:0] entry_mask_t;
  typedef logic [NumRequesters-1:0] requester_mask_t;
  typedef logic [RequesterIdWidth-1:0] requester_id_t;

  typedef enum logic [PCrdTypeWidth-1:0] {
    PCrdCluster = 2'd0,
    PCrdIo = 2'd1
  } p_crd_type_e;

  function automatic logic is_cluster(node_id_t node);
    return node < node_id_t'(NumClusters);
  endfunction

endpackage
