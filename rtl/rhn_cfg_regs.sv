`include "rhn_assert.svh"

module rhn_cfg_regs
  import rhn_pkg::*;
#(
    parameter int unsigned NumEntries = 64,
    parameter int unsigned NumSets = 1024,
    parameter int unsigned NumErrSources = 4,
    parameter bit DmtSupported = 1'b1
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // APB
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [11:0] paddr_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    output logic [31:0] prdata_o,
    output logic        pready_o,
    output logic        pslverr_o,
    output logic        irq_o,

    // live configuration
    output requester_mask_t dct_en_o,
    output requester_mask_t dmt_en_o,
    output cluster_mask_t   member_o,
    output way_mask_t       way_enable_o,
    output logic            quiesce_o,

    // changes to the walker
    output cluster_mask_t exit_o,
    output way_mask_t     disable_o,
    output way_mask_t     enable_o,

    // walker status
    input logic                                     walk_busy_i,
    input logic                                     walk_queued_i,
    input logic                                     walk_done_i,
    input cluster_mask_t                            exit_busy_i,
    input way_mask_t                                way_busy_i,
    input logic                                     live_empty_i,
    input logic          [$clog2(MaxEntries+1)-1:0] live_count_i,
    input logic          [    $clog2(SfSetsFull):0] walk_progress_i,
    input logic          [                    15:0] walk_bi_count_i,

    // slice status
    input entry_mask_t live_i,
    input logic        reservations_i,
    input logic        tx_empty_i,
    input logic        units_idle_i,

    // errors
    input logic       [NumErrSources-1:0] err_valid_i,
    input err_event_t [NumErrSources-1:0] err_i
);

  typedef logic [11:0] addr_t;
  typedef logic [31:0] word_t;

  localparam addr_t AddrId = 12'h000;
  localparam addr_t AddrStatus = 12'h004;
  localparam addr_t AddrQuiesce = 12'h008;
  localparam addr_t AddrDctEn = 12'h010;
  localparam addr_t AddrDmtEn = 12'h014;

  // without a subordinate port every DMT enable reads as zero
  localparam requester_mask_t DmtMask = DmtSupported ? '1 : '0;
  localparam addr_t AddrDomainMember = 12'h020;
  localparam addr_t AddrDomainExit = 12'h024;
  localparam addr_t AddrDomainStatus = 12'h028;
  localparam addr_t AddrSfWayDisable = 12'h030;
  localparam addr_t AddrSfWayStatus = 12'h034;
  localparam addr_t AddrWalkStatus = 12'h038;
  localparam addr_t AddrIrqEn = 12'h040;
  localparam addr_t AddrIrqStatus = 12'h044;
  localparam addr_t AddrErrStatus = 12'h050;
  localparam addr_t AddrErrInfo = 12'h054;

  localparam logic [3:0] VersionMajor = 4'd1;
  localparam logic [3:0] VersionMinor = 4'd0;

  localparam int unsigned IrqBits = 3;
  localparam int unsigned IrqErr = 0;
  localparam int unsigned IrqReconfDone = 1;
  localparam int unsigned IrqQuiesced = 2;

  localparam word_t IdValue = {
    VersionMajor, VersionMinor, 8'h00, 4'($clog2(SfWays)), 4'($clog2(NumSets)), 8'(NumEntries)
  };

  // transfer
  logic                          psel_q;
  logic                          penable_q;
  logic                          pwrite_q;
  addr_t                         paddr_q;
  word_t                         pwdata_q;
  logic            [        3:0] pstrb_q;
  logic                          decide;
  logic                          decided_q;
  logic                          write;
  word_t                         write_mask;
  word_t                         write_bits;
  logic                          mapped;
  logic                          reject;
  word_t                         read_value;
  logic                          pready_q;
  word_t                         prdata_q;
  logic                          pslverr_q;

  // registers
  logic                          quiesce_q;
  logic                          quiesce_d;
  requester_mask_t               dct_en_q;
  requester_mask_t               dct_en_d;
  requester_mask_t               dmt_en_q;
  requester_mask_t               dmt_en_d;
  cluster_mask_t                 member_q;
  cluster_mask_t                 member_d;
  way_mask_t                     disable_q;
  way_mask_t                     disable_d;
  way_mask_t                     disable_written;
  logic            [IrqBits-1:0] irq_en_q;
  logic            [IrqBits-1:0] irq_en_d;
  logic            [IrqBits-1:0] irq_status;
  logic                          reconf_done_q;
  logic                          reconf_done_d;
  logic                          idle_q;
  logic                          irq_q;

  // error log
  logic                          err_valid_q;
  logic                          err_valid_d;
  logic                          err_overflow_q;
  logic                          err_overflow_d;
  err_event_t                    err_first_q;
  err_event_t                    err_first_d;
  err_event_t                    err_pick;
  logic                          err_any;
  logic                          err_many;

  // registered APB inputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      psel_q    <= 1'b0;
      penable_q <= 1'b0;
      pwrite_q  <= 1'b0;
      paddr_q   <= '0;
      pwdata_q  <= '0;
      pstrb_q   <= '0;
    end else begin
      psel_q    <= psel_i;
      penable_q <= penable_i;
      pwrite_q  <= pwrite_i;
      paddr_q   <= paddr_i;
      pwdata_q  <= pwdata_i;
      pstrb_q   <= pstrb_i;
    end
  end

  // decode
  // A transfer is decided once, in its first access cycle, and completes in the next, so every
  // access takes one wait state. A write takes effect at the end of the completing cycle, so a
  // request accepted in that cycle still takes the old value. An access seen without its setup
  // phase, which fell in reset, is decided as well.
  assign decide = psel_q && !pready_q && (!penable_q || !decided_q);
  assign write = pready_q && pwrite_q && !pslverr_q;
  assign write_mask = {{8{pstrb_q[3]}}, {8{pstrb_q[2]}}, {8{pstrb_q[1]}}, {8{pstrb_q[0]}}};
  assign write_bits = pwdata_q & write_mask;
  assign disable_written = (disable_q & ~way_mask_t'(write_mask)) | way_mask_t'(write_bits);

  always_comb begin
    mapped = 1'b1;
    read_value = '0;
    unique case (paddr_q)
      AddrId: read_value = IdValue;
      AddrStatus: begin
        read_value[0] = idle_q;
        read_value[1] = walk_busy_i;
        read_value[2] = walk_queued_i;
        read_value[3] = reservations_i;
        read_value[14:8] = live_count_i;
      end
      AddrQuiesce: read_value[0] = quiesce_q;
      AddrDctEn: read_value[NumRequesters-1:0] = dct_en_q;
      AddrDmtEn: read_value[NumRequesters-1:0] = dmt_en_q;
      AddrDomainMember: read_value[NumClusters-1:0] = member_q;
      AddrDomainExit: read_value = '0;
      AddrDomainStatus: read_value[NumClusters-1:0] = exit_busy_i;
      AddrSfWayDisable: read_value[SfWays-1:0] = disable_q;
      AddrSfWayStatus: read_value[SfWays-1:0] = way_busy_i;
      AddrWalkStatus: begin
        read_value[$clog2(SfSetsFull):0] = walk_progress_i;
        read_value[31:16] = walk_bi_count_i;
      end
      AddrIrqEn: read_value[IrqBits-1:0] = irq_en_q;
      AddrIrqStatus: read_value[IrqBits-1:0] = irq_status;
      AddrErrStatus: begin
        read_value[0]   = err_valid_q;
        read_value[1]   = err_overflow_q;
        read_value[7:4] = err_first_q.code;
      end
      AddrErrInfo: begin
        read_value[NodeIdWidth-1:0] = err_first_q.node;
        read_value[15:8] = err_first_q.txn_id;
        read_value[21:16] = err_first_q.entry;
      end
      default: mapped = 1'b0;
    endcase
  end

  // A write that would disable every way is refused, because victim choice needs one way.
  assign reject = !mapped || (pwrite_q && (paddr_q == AddrSfWayDisable) && (disable_written == '1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      decided_q <= 1'b0;
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else begin
      pready_q  <= decide;
      decided_q <= pready_q || (decided_q && psel_q && penable_q);
      if (decide) begin
        prdata_q  <= pwrite_q ? '0 : read_value;
        pslverr_q <= reject;
      end
    end
  end

  assign prdata_o  = prdata_q;
  assign pready_o  = pready_q;
  assign pslverr_o = pslverr_q;

  // register writes
  always_comb begin
    quiesce_d = quiesce_q;
    dct_en_d  = dct_en_q;
    dmt_en_d  = dmt_en_q;
    member_d  = member_q;
    disable_d = disable_q;
    irq_en_d  = irq_en_q;
    exit_o    = '0;
    disable_o = '0;
    enable_o  = '0;

    if (write) begin
      unique case (paddr_q)
        AddrQuiesce: begin
          if (pstrb_q[0]) begin
            quiesce_d = pwdata_q[0];
          end
        end
        AddrDctEn: begin
          dct_en_d = (dct_en_q & ~write_mask[NumRequesters-1:0]) | write_bits[NumRequesters-1:0];
        end
        AddrDmtEn: begin
          dmt_en_d = ((dmt_en_q & ~write_mask[NumRequesters-1:0]) | write_bits[NumRequesters-1:0]) &
              DmtMask;
        end
        AddrDomainMember: begin
          member_d = member_q | (write_bits[NumClusters-1:0] & ~exit_busy_i);
        end
        AddrDomainExit: begin
          exit_o   = write_bits[NumClusters-1:0] & member_q;
          member_d = member_q & ~exit_o;
        end
        AddrSfWayDisable: begin
          disable_d = disable_written;
          disable_o = disable_written & ~disable_q;
          enable_o  = disable_q & ~disable_written;
        end
        AddrIrqEn: begin
          irq_en_d = (irq_en_q & ~write_mask[IrqBits-1:0]) | write_bits[IrqBits-1:0];
        end
        default: begin
        end
      endcase
    end
  end

  // reconfiguration done, write one to clear
  always_comb begin
    reconf_done_d = reconf_done_q;
    if (write && (paddr_q == AddrIrqStatus) && write_bits[IrqReconfDone]) begin
      reconf_done_d = 1'b0;
    end
    if (walk_done_i) begin
      reconf_done_d = 1'b1;
    end
  end

  // first error
  always_comb begin
    err_any  = 1'b0;
    err_many = 1'b0;
    err_pick = '0;
    for (int unsigned source = 0; source < NumErrSources; source++) begin
      if (err_valid_i[source]) begin
        err_many = err_many || err_any;
        if (!err_any) begin
          err_pick = err_i[source];
        end
        err_any = 1'b1;
      end
    end
  end

  always_comb begin
    err_valid_d    = err_valid_q;
    err_overflow_d = err_overflow_q;
    err_first_d    = err_first_q;
    if (write && (paddr_q == AddrErrStatus)) begin
      if (write_bits[0]) begin
        err_valid_d = 1'b0;
        err_first_d = '0;
      end
      if (write_bits[1]) begin
        err_overflow_d = 1'b0;
      end
    end
    if (err_any) begin
      if (err_valid_d) begin
        err_overflow_d = 1'b1;
      end else begin
        err_valid_d    = 1'b1;
        err_first_d    = err_pick;
        err_overflow_d = err_overflow_d || err_many;
      end
    end
  end

  // interrupt
  assign irq_status[IrqErr] = err_valid_q;
  assign irq_status[IrqReconfDone] = reconf_done_q;
  assign irq_status[IrqQuiesced] = quiesce_q && idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiesce_q      <= 1'b0;
      dct_en_q       <= '1;
      dmt_en_q       <= DmtMask;
      member_q       <= '1;
      disable_q      <= '0;
      irq_en_q       <= '0;
      reconf_done_q  <= 1'b0;
      err_valid_q    <= 1'b0;
      err_overflow_q <= 1'b0;
      err_first_q    <= '0;
      idle_q         <= 1'b0;
      irq_q          <= 1'b0;
    end else begin
      quiesce_q <= quiesce_d;
      dct_en_q <= dct_en_d;
      dmt_en_q <= dmt_en_d;
      member_q <= member_d;
      disable_q <= disable_d;
      irq_en_q <= irq_en_d;
      reconf_done_q <= reconf_done_d;
      err_valid_q <= err_valid_d;
      err_overflow_q <= err_overflow_d;
      err_first_q <= err_first_d;
      idle_q         <= (live_i == '0) && live_empty_i && !reservations_i && !walk_busy_i &&
                        tx_empty_i && units_idle_i;
      irq_q <= (irq_status & irq_en_q) != '0;
    end
  end

  assign quiesce_o    = quiesce_q;
  assign dct_en_o     = dct_en_q;
  assign dmt_en_o     = dmt_en_q;
  assign member_o     = member_q;
  assign way_enable_o = ~disable_q;
  assign irq_o        = irq_q;

  // checks
  `RHN_ASSERT_INIT(SourcesValid, NumErrSources >= 1)
  `RHN_ASSERT_KNOWN(SelKnown, psel_i)
  `RHN_ASSERT(AccessAfterSetup, psel_i && penable_i |-> $past(psel_i))
  `RHN_ASSERT(AccessStable, psel_i && penable_i |-> $stable(paddr_i) && $stable(pwrite_i)
                            && $stable(pwdata_i))
  `RHN_ASSERT(OneDecision, pready_q |-> !decide)
  `RHN_ASSERT(ReadyPulse, pready_q |=> !pready_q)
  `RHN_ASSERT(WayLeft, way_enable_o != '0)
  `RHN_ASSERT(ExitedNotMember, (exit_busy_i & member_q) == '0)
  `RHN_ASSERT(ExitOfMember, (exit_o & ~member_q) == '0)
  `RHN_ASSERT(WayChangesDisjoint, (disable_o & enable_o) == '0)
  `RHN_COVER(WayDisableRefused, decide && pwrite_q && paddr_q == AddrSfWayDisable && reject)
  `RHN_COVER(ErrorOverflow, err_any && err_valid_q)

endmodule
