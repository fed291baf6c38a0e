// SQE checks of tnv_cmd. Two register stages turn an SQE beat into a decoded
// command with its class, transfer length and direction, and the status of its
// first failing check. Fused partners are not looked at here, so a missing
// partner is left to the pairing stage. The namespace table lives here too.
module tnv_cmd_decode
  import tnv_pkg::*;
  import tnv_cmd_pkg::*;
#(
    parameter tnv_cfg_t Cfg = TNV_CLIENT,
    localparam int unsigned SqGroups = (Cfg.num_q + SqGroupSize - 1) / SqGroupSize
) (
    input logic clk,
    input logic rst_n,

    // Beat and its fetch classification
    input logic a_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // byte range fields mean nothing for an SQE
    input tnv_hrd_beat_t a_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic a_normal,
    input logic [EntW-1:0] a_entry,
    input logic [SlotOffW-1:0] a_off,
    input logic a_first,
    input logic a_last,
    input logic a_retry,
    input logic a_at_tail,
    input logic a_small_cq,
    input logic advance,

    // Namespace table
    input logic ns_wr_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // reserved bits
    input tnv_be_ns_t ns_wr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [31:0] lookup_nsid,
    output tnv_lbaf_t lookup_lbaf,

    // Decoded command, and the SQ of the one behind it
    output logic c_valid,
    output tnv_cmd_dec_t c,
    output logic [Cfg.num_fn-1:0] c_fn_hot,
    output logic [SqGroups-1:0] c_sq_group,
    output logic [SqGroupSize-1:0] c_sq_member,
    output logic [QidW-1:0] b_sq,
    output logic b_busy,
    output logic [FnW-1:0] b_fn
);

  localparam int unsigned NsIdxW = (Cfg.num_ns > 1) ? $clog2(Cfg.num_ns) : 1;

  // Namespace table
  logic [Cfg.num_ns-1:0] ns_valid;
  logic [63:0] ns_nsze[Cfg.num_ns];
  tnv_lbaf_t ns_lbaf[Cfg.num_ns];
  logic [31:0] ns_attach[Cfg.num_ns];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ns_valid <= '0;
      for (int unsigned n = 0; n < Cfg.num_ns; n++) begin
        ns_nsze[n]   <= '0;
        ns_lbaf[n]   <= '0;
        ns_attach[n] <= '0;
      end
    end else if (ns_wr_valid && 32'(ns_wr.ns_index) < Cfg.num_ns) begin
      ns_valid[NsIdxW'(ns_wr.ns_index)]  <= ns_wr.valid;
      ns_nsze[NsIdxW'(ns_wr.ns_index)]   <= ns_wr.nsze;
      ns_lbaf[NsIdxW'(ns_wr.ns_index)]   <= ns_wr.lbaf;
      ns_attach[NsIdxW'(ns_wr.ns_index)] <= ns_wr.attach;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */  // only the table index bits
  logic [31:0] lookup_index;
  logic [31:0] ns_index;
  /* verilator lint_on UNUSEDSIGNAL */
  assign lookup_index = lookup_nsid - 1'b1;
  assign lookup_lbaf = (lookup_nsid != '0 && lookup_nsid <= Cfg.num_ns)
      ? ns_lbaf[NsIdxW'(lookup_index)] : '0;

  // Stage A: opcode, fields, namespace, length
  tnv_sqe_t sqe;
  /* verilator lint_off UNUSEDSIGNAL */  // the slot is carried by the fetch table
  tnv_fetch_ctx_t ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic admin;
  logic opc_flush;
  logic opc_write;
  logic opc_read;
  logic opc_compare;
  logic opc_wzeroes;
  logic opc_dsm;
  logic io_opc_valid;
  logic fuse_bad;
  logic ns_in_range;
  logic ns_all;
  logic ns_bad;
  logic [63:0] ns_size;
  /* verilator lint_off UNUSEDSIGNAL */  // PI placement plays no part in the checks
  tnv_lbaf_t lbaf;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [16:0] blocks;
  logic [LenW-1:0] io_len;
  logic [LenW-1:0] meta_len;
  logic meta_hidden;
  logic has_data;
  logic psdt_bad;
  logic range_used;
  logic [64:0] lba_end;
  tnv_cmd_kind_e admin_kind;
  tnv_cmd_kind_e a_kind;
  tnv_dir_e a_dir;
  logic [7:0] fid;

  assign sqe = tnv_sqe_t'(a_beat.data);
  assign ctx = tnv_fetch_ctx_t'(a_beat.ctx);
  assign admin = 32'(ctx.sq) < Cfg.num_fn;

  assign opc_flush = sqe.opc == OpcFlush;
  assign opc_write = sqe.opc == OpcWrite;
  assign opc_read = sqe.opc == OpcRead;
  assign opc_compare = sqe.opc == OpcCompare;
  assign opc_wzeroes = sqe.opc == OpcWriteZeroes;
  assign opc_dsm = sqe.opc == OpcDsm;
  assign io_opc_valid = opc_flush || opc_write || opc_read || opc_compare || opc_wzeroes || opc_dsm;

  assign fuse_bad = (sqe.fuse == 2'b11) || (sqe.fuse == FuseFirst && !opc_compare)
      || (sqe.fuse == FuseSecond && !opc_write);

  assign ns_index = sqe.nsid - 1'b1;
  assign ns_in_range = sqe.nsid != '0 && sqe.nsid <= Cfg.num_ns;
  assign ns_all = sqe.nsid == 32'hFFFF_FFFF;
  assign lbaf = ns_in_range ? ns_lbaf[NsIdxW'(ns_index)] : '0;
  assign ns_size = ns_in_range ? ns_nsze[NsIdxW'(ns_index)] : '0;
  assign ns_bad = ns_all ? !opc_flush
      : !(ns_in_range && ns_valid[NsIdxW'(ns_index)]
          && ns_attach[NsIdxW'(ns_index)][ctx.fn]);

  assign blocks = {1'b0, sqe.cdw12[15:0]} + 17'd1;
  assign has_data = opc_write || opc_read || opc_compare || opc_dsm;
  assign range_used = (opc_write || opc_read || opc_compare || opc_wzeroes) && !ns_all;
  always_comb begin
    io_len = '0;
    if (opc_write || opc_read || opc_compare) io_len = LenW'(blocks) << lbaf.lbads;
    else if (opc_dsm) io_len = LenW'({sqe.cdw10[7:0], 4'h0}) + LenW'(16);
  end
  // Interleaved metadata counts only where the host moves it, which it does
  // not with PRACT and MS 8 on a format with PI
  assign meta_hidden = pract_hides_pi(lbaf, sqe.cdw12[29]);
  assign meta_len = (lbaf.extended && !meta_hidden && (opc_write || opc_read || opc_compare))
      ? LenW'(blocks) * LenW'(lbaf.ms) : '0;
  assign psdt_bad = sqe.psdt == 2'b11;

  // Last LBA plus one. The block count reaches only the low 17 bits, so the
  // upper bits are formed with and without the carry and picked by it.
  logic [17:0] lba_end_low;
  logic [47:0] lba_end_high;
  logic [47:0] lba_end_high_up;

  assign lba_end_low = {1'b0, sqe.cdw10[16:0]} + {1'b0, blocks};
  assign lba_end_high = {1'b0, sqe.cdw11, sqe.cdw10[31:17]};
  assign lba_end_high_up = lba_end_high + 1'b1;
  assign lba_end = {lba_end_low[17] ? lba_end_high_up : lba_end_high, lba_end_low[16:0]};

  // Admin opcodes handled in hardware
  assign fid = sqe.cdw10[7:0];
  always_comb begin
    unique case (sqe.opc)
      OpcDeleteIoSq, OpcCreateIoSq, OpcDeleteIoCq, OpcCreateIoCq, OpcAbort: begin
        admin_kind = KindAdminHw;
      end
      OpcSetFeatures, OpcGetFeatures: begin
        admin_kind = (fid == FidArbitration || fid == FidNumQueues || fid == FidIntCoalescing
            || fid == FidIntVectorConfig || fid == FidAsyncEventConfig) ? KindAdminHw : KindAdminFw;
      end
      OpcAsyncEventReq: admin_kind = KindAer;
      default: admin_kind = KindAdminFw;
    endcase
  end

  always_comb begin
    if (a_beat.err) a_kind = a_retry ? KindRetry : KindFetchError;
    else if (admin) a_kind = admin_kind;
    else a_kind = KindIo;
  end

  always_comb begin
    a_dir = DirNone;
    if (admin) begin
      if (sqe.opc[1:0] == 2'b01) a_dir = DirH2B;
      else if (sqe.opc[1:0] == 2'b10) a_dir = DirB2H;
    end else if (opc_write || opc_dsm) begin
      a_dir = DirH2B;
    end else if (opc_read) begin
      a_dir = DirB2H;
    end else if (opc_compare) begin
      a_dir = DirCompare;
    end
  end

  // Stage B registers
  logic b_valid;
  tnv_cmd_dec_t b;
  logic b_ns_bad;
  logic b_psdt_bad;
  logic b_has_data;
  logic [LenW-1:0] b_io_len;
  logic [LenW-1:0] b_meta_len;
  logic [LenW-1:0] b_host_len;
  logic b_range_used;
  logic [64:0] b_lba_end;
  logic [63:0] b_ns_size;
  logic b_io_opc_valid;
  logic b_fuse_bad;
  logic b_admin;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
    end else if (advance) begin
      b_valid <= a_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      b.sqe <= sqe;
      b.fn <= ctx.fn;
      b.sq <= ctx.sq;
      b.entry <= a_entry;
      b.off <= a_off;
      b.normal <= a_normal;
      b.first <= a_first;
      b.last <= a_last;
      b.at_tail <= a_at_tail;
      b.small_cq <= a_small_cq;
      b.kind <= a_kind;
      b.fuse_first <= !admin && sqe.fuse == FuseFirst;
      b.fuse_second <= !admin && sqe.fuse == FuseSecond;
      b.early_fail <= 1'b0;
      b.fail <= 1'b0;
      b.status <= '0;
      b.dir <= a_dir;
      b.len <= admin ? '0 : io_len;
      b_ns_bad <= ns_bad;
      b_psdt_bad <= psdt_bad;
      b_has_data <= has_data;
      b_io_len <= io_len;
      b_meta_len <= meta_len;
      b_range_used <= range_used;
      b_lba_end <= lba_end;
      b_ns_size <= ns_size;
      b_io_opc_valid <= io_opc_valid;
      b_fuse_bad <= fuse_bad;
      b_admin <= admin;
    end
  end

  // Stage B: length, PRP and range checks, then precedence
  logic b_mdts_bad;
  logic b_prp_bad;
  logic [LenW:0] b_prp_end;
  logic b_range_bad;
  logic b_early_fail;
  logic b_fail;
  tnv_status_t b_status;

  // The metadata product leaves stage A alone, and the host length is summed
  // here for both the MDTS and the PRP span checks
  assign b_host_len = b_io_len + b_meta_len;
  assign b_mdts_bad = b_host_len > LenW'(Cfg.mdts_bytes);
  assign b_prp_end = (LenW + 1)'(b.sqe.dptr1[11:0]) + (LenW + 1)'(b_host_len);
  assign b_prp_bad = b_has_data && b.sqe.psdt == 2'b00 && (b.sqe.dptr1[1:0] != 2'b00
      || (b_prp_end > (LenW + 1)'(4096) && b_prp_end <= (LenW + 1)'(8192)
          && b.sqe.dptr2[11:0] != '0)
      || (b_prp_end > (LenW + 1)'(8192) && b.sqe.dptr2[2:0] != '0));
  assign b_range_bad = b_range_used && (b_lba_end > {1'b0, b_ns_size});

  always_comb begin
    b_early_fail = 1'b0;
    b_fail = 1'b1;
    b_status = '0;
    if (b_admin) begin
      b_fail = b.sqe.fuse != FuseNone;
      if (b_fail) b_status = status_of(SctGeneric, ScInvalidField);
    end else if (!b_io_opc_valid) begin
      b_early_fail = 1'b1;
      b_status = status_of(SctGeneric, ScInvalidOpcode);
    end else if (b_fuse_bad) begin
      b_early_fail = 1'b1;
      b_status = status_of(SctGeneric, ScInvalidField);
    end else if (b_ns_bad) begin
      b_status = status_of(SctGeneric, ScInvalidNamespace);
    end else if (b_psdt_bad || b_mdts_bad) begin
      b_status = status_of(SctGeneric, ScInvalidField);
    end else if (b_prp_bad) begin
      b_status = status_of(SctGeneric, ScInvalidPrpOffset);
    end else if (b_range_bad) begin
      b_status = status_of(SctGeneric, ScLbaOutOfRange);
    end else begin
      b_fail = 1'b0;
    end
  end

  // Stage C registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid <= 1'b0;
    end else if (advance) begin
      c_valid <= b_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      c <= b;
      c.early_fail <= b_early_fail;
      c.fail <= b_fail;
      c.status <= b_status;
    end
  end

  // Function and SQ of stage C decoded, for the lookups of the last stage.
  // Its decision gates the tag and command table writes and is the longest
  // path of the block, so it starts from these flops of small fan-out
  // instead of c.fn and c.sq, which the data paths load heavily.
  (* keep *) logic [Cfg.num_fn-1:0] fn_hot_q;
  (* keep *) logic [SqGroups-1:0] sq_group_q;
  (* keep *) logic [SqGroupSize-1:0] sq_member_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int unsigned f = 0; f < Cfg.num_fn; f++) fn_hot_q[f] <= b.fn == FnW'(f);
      for (int unsigned g = 0; g < SqGroups; g++) begin
        sq_group_q[g] <= b.sq[QidW-1:SqGroupW] == (QidW - SqGroupW)'(g);
      end
      for (int unsigned m = 0; m < SqGroupSize; m++) begin
        sq_member_q[m] <= b.sq[SqGroupW-1:0] == SqGroupW'(m);
      end
    end
  end

  assign c_fn_hot = fn_hot_q;
  assign c_sq_group = sq_group_q;
  assign c_sq_member = sq_member_q;

  assign b_sq = b.sq;
  assign b_busy = b_valid;
  assign b_fn = b.fn;

`ifndef SYNTHESIS
  a_status_with_fail :
  assert property (@(posedge clk) disable iff (!rst_n) c_valid && !c.fail |-> c.status == '0);
  a_early_is_fail :
  assert property (@(posedge clk) disable iff (!rst_n) c_valid && c.early_fail |-> c.fail);
  a_hidden_meta_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      a_valid && lbaf.pi_type != '0 && lbaf.ms == 5'd8 && sqe.cdw12[29] |-> meta_len == '0);
  a_lba_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_valid |-> b_lba_end == {1'b0, b.sqe.cdw11, b.sqe.cdw10} + 65'({1'b0, b.sqe.cdw12[15:0]} + 17'd1));
`endif

endmodule
