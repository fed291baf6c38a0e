// Transaction-level reference model of the block, from the specification

localparam int unsigned ClientIoQueues = 64;
localparam int unsigned ClientVectors = 65;
localparam int unsigned MaxQueueEntries = 65536;
localparam int unsigned MdtsBytes = 262144;

// BAR0 register offsets
localparam int unsigned RegCap = 'h00;
localparam int unsigned RegVs = 'h08;
localparam int unsigned RegIntms = 'h0C;
localparam int unsigned RegIntmc = 'h10;
localparam int unsigned RegCc = 'h14;
localparam int unsigned RegCsts = 'h1C;
localparam int unsigned RegNssr = 'h20;
localparam int unsigned RegAqa = 'h24;
localparam int unsigned RegAsq = 'h28;
localparam int unsigned RegAcq = 'h30;
localparam int unsigned RegDoorbell = 'h1000;
localparam int unsigned RegMsixTable = 'h4000;
localparam int unsigned RegMsixPba = 'h6000;

typedef struct {
  int unsigned offset;
  bit [31:0] value;
  bit [31:0] mask;
  string name;
} tb_reg_reset_t;

class tb_model;
  tb_ns_data ns[int];
  bit ns_attached[int];

  // queue state as the host created it
  bit sq_valid[int];
  int unsigned sq_size[int];
  int sq_cq[int];
  bit cq_valid[int];
  int unsigned cq_size[int];
  int cq_vec[int];
  int cq_nsq[int];
  // queue and vector ranges of the function, those of function 0 by default
  int unsigned io_q_count = ClientIoQueues;
  int unsigned vec_count = ClientVectors;
  int unsigned nsq_alloc = ClientIoQueues;
  int unsigned ncq_alloc = ClientIoQueues;

  // events
  bit error_event_masked;
  bit io_created;

  function void add_namespace(int nsid, longint unsigned nsze, int unsigned block);
    ns[nsid] = new(nsid, nsze, block);
    ns_attached[nsid] = 1;
  endfunction

  // Register reset values, with the bits the specification fixes
  function void reset_table(ref tb_reg_reset_t t[$]);
    t.delete();
    t.push_back('{RegCap, 32'h1403_FFFF, 32'hFFFF_FFFF, "CAP low"});
    t.push_back('{RegCap + 4, 32'h0000_0020, 32'hFFFF_FFFF, "CAP high"});
    t.push_back('{RegVs, 32'h0002_0000, 32'hFFFF_FFFF, "VS"});
    t.push_back('{RegIntms, 32'h0, 32'hFFFF_FFFF, "INTMS"});
    t.push_back('{RegIntmc, 32'h0, 32'hFFFF_FFFF, "INTMC"});
    t.push_back('{RegNssr, 32'h0, 32'hFFFF_FFFF, "NSSR"});
    t.push_back('{RegCc, 32'h0, 32'hFFFF_FFFF, "CC"});
    t.push_back('{RegCsts, 32'h0, 32'h0000_000F, "CSTS"});
    t.push_back('{RegAqa, 32'h0, 32'hFFFF_FFFF, "AQA"});
    t.push_back('{RegAsq, 32'h0, 32'hFFFF_FFFF, "ASQ low"});
    t.push_back('{RegAsq + 4, 32'h0, 32'hFFFF_FFFF, "ASQ high"});
    t.push_back('{RegAcq, 32'h0, 32'hFFFF_FFFF, "ACQ low"});
    t.push_back('{RegAcq + 4, 32'h0, 32'hFFFF_FFFF, "ACQ high"});
    for (int v = 0; v < int'(ClientVectors); v += 16) begin
      t.push_back('{RegMsixTable + 16 * v, 32'h0, 32'hFFFF_FFFF, $sformatf("MSI-X %0d address", v)});
      t.push_back('{RegMsixTable + 16 * v + 4, 32'h0, 32'hFFFF_FFFF, $sformatf("MSI-X %0d upper address", v)});
      t.push_back('{RegMsixTable + 16 * v + 8, 32'h0, 32'hFFFF_FFFF, $sformatf("MSI-X %0d data", v)});
      t.push_back('{RegMsixTable + 16 * v + 12, 32'h1, 32'hFFFF_FFFF, $sformatf("MSI-X %0d control", v)});
    end
    t.push_back('{RegMsixPba, 32'h0, 32'hFFFF_FFFF, "PBA low"});
    t.push_back('{RegMsixPba + 4, 32'h0, 32'hFFFF_FFFF, "PBA high"});
    t.push_back('{RegMsixPba + 8, 32'h0, 32'hFFFF_FFFF, "PBA 1 low"});
    t.push_back('{RegDoorbell, 32'h0, 32'hFFFF_FFFF, "SQ0TDBL"});
    t.push_back('{RegDoorbell + 4, 32'h0, 32'hFFFF_FFFF, "CQ0HDBL"});
    t.push_back('{'h7000, 32'h0, 32'hFFFF_FFFF, "unmapped 7000h"});
    t.push_back('{'h0040, 32'h0, 32'hFFFF_FFFF, "unmapped 0040h"});
  endfunction

  function void reset_queues();
    sq_valid.delete();
    sq_size.delete();
    sq_cq.delete();
    cq_valid.delete();
    cq_size.delete();
    cq_vec.delete();
    cq_nsq.delete();
    error_event_masked = 0;
    io_created = 0;
  endfunction

  function void set_admin(int unsigned sq_entries, int unsigned cq_entries);
    reset_queues();
    sq_valid[0] = 1;
    sq_size[0] = sq_entries;
    sq_cq[0] = 0;
    cq_valid[0] = 1;
    cq_size[0] = cq_entries;
    cq_vec[0] = 0;
    cq_nsq[0] = 1;
  endfunction

  // I/O command checks in the order of the specification, one fault per command
  function void predict_io(tb_cmd c);
    bit [7:0] opc = c.sqe.opc;
    longint unsigned bytes;
    c.expect_status(tnv_pkg::SctGeneric, tnv_pkg::ScSuccess);
    if (!(opc inside {tnv_pkg::OpcFlush, tnv_pkg::OpcWrite, tnv_pkg::OpcRead, tnv_pkg::OpcCompare,
                      tnv_pkg::OpcWriteZeroes, tnv_pkg::OpcDsm})) begin
      c.expect_status(tnv_pkg::SctGeneric, tnv_pkg::ScInvalidOpcode);
      return;
    end
    if (c.sqe.fuse == 2'b11 || (c.sqe.fuse == 2'b01 && opc != tnv_pkg::OpcCompare) ||
        (c.sqe.fuse == 2'b10 && opc != tnv_pkg::OpcWrite)) begin
      c.expect_status(tnv_pkg::SctGeneric, tnv_pkg::ScInvalidField);
      return;
    end
    if (!(opc == tnv_pkg::OpcFlush && c.sqe.nsid == 32'hFFFF_FFFF) &&
        (!ns.exists(c.sqe.nsid) || !ns_attached[c.sqe.nsid])) begin
      c.expect_status(tnv_pkg::SctGeneric, tnv_pkg::ScInvalidNamespace);
      return;
    end
    bytes = host_bytes(c);
    if (c.sqe.psdt == 2'b11 || (opc != tnv_pkg::OpcWriteZeroes && bytes > MdtsBytes)) begin
      c.expect_status(tnv_pkg::SctGeneric, tnv_pkg::ScInvalidField);
      return;
    end
    // SGL faults are found by the walk after the GRANT
    if (bytes != 0 && c.sqe.psdt == 2'b00) begin
      int unsigned pages = (c.sqe.dptr1[11:0] + bytes + 4095) / 4096;
      if (c.sqe.dptr1[1:0] != 0 || (pages == 2 && c.sqe.dptr2[11:0] != 0) ||
          (pages > 2 && c.sqe.dptr2[2:0] != 0)) begin
        c.expect_status(tnv_pkg::SctGeneric, tnv_pkg::ScInvalidPrpOffset);
        return;
      end
    end
    if (opc inside {tnv_pkg::OpcRead, tnv_pkg::OpcWrite, tnv_pkg::OpcCompare,
                    tnv_pkg::OpcWriteZeroes}) begin
      if (c.slba() + c.nlb() > ns[c.sqe.nsid].nsze || c.slba() + c.nlb() < c.slba()) begin
        c.expect_status(tnv_pkg::SctGeneric, tnv_pkg::ScLbaOutOfRange);
        return;
      end
    end
  endfunction

  // DNR of the statuses the block makes
  static function bit status_dnr(bit [2:0] sct, bit [7:0] sc);
    if (sct == tnv_pkg::SctGeneric)
      return !(sc inside {tnv_pkg::ScSuccess, tnv_pkg::ScDataXferError, tnv_pkg::ScInternalError,
                          tnv_pkg::ScAbortRequested, tnv_pkg::ScAbortSqDeleted, tnv_pkg::ScAbortFailedFused});
    return 1;
  endfunction

  function longint unsigned io_bytes(tb_cmd c);
    if (!ns.exists(c.sqe.nsid)) return 0;
    case (c.sqe.opc)
      tnv_pkg::OpcRead, tnv_pkg::OpcWrite, tnv_pkg::OpcCompare:
        return longint'(c.nlb()) * ns[c.sqe.nsid].block;
      tnv_pkg::OpcDsm: return (c.sqe.cdw10[7:0] + 1) * 16;
      default: return 0;
    endcase
  endfunction

  // Bytes of the host data stream: with extended metadata each block carries its metadata,
  // except that with PRACT and MS 8 on a namespace with PI the host moves no metadata
  function longint unsigned host_bytes(tb_cmd c);
    tb_ns_data n;
    longint unsigned bytes = io_bytes(c);
    if (!ns.exists(c.sqe.nsid) || !(c.sqe.opc inside {tnv_pkg::OpcRead, tnv_pkg::OpcWrite, tnv_pkg::OpcCompare}))
      return bytes;
    n = ns[c.sqe.nsid];
    if (!n.extended || n.ms == 0 || (c.sqe.cdw12[29] && n.ms == 8 && n.pi_type != 0)) return bytes;
    return bytes + longint'(c.nlb()) * n.ms;
  endfunction

  // Expected bytes of a range of a namespace
  function void ns_read(int nsid, longint unsigned offset, longint unsigned n,
                        ref byte unsigned out[]);
    tb_ns_data d = ns[nsid];
    out = new[n];
    for (longint unsigned i = 0; i < n; i += 64) begin
      bit [511:0] v = d.get_line(offset + i);
      for (int b = 0; b < 64 && i + b < n; b++) out[i+b] = v[8*b+:8];
    end
  endfunction

  function void ns_write(int nsid, longint unsigned offset, const ref byte unsigned data[]);
    tb_ns_data d = ns[nsid];
    for (longint unsigned i = 0; i < data.size(); i += 64) begin
      bit [511:0] v;
      for (int b = 0; b < 64; b++) v[8*b+:8] = data[i+b];
      d.put_line(offset + i, v);
    end
  endfunction

  function void ns_zero(int nsid, longint unsigned offset, longint unsigned n);
    for (longint unsigned i = 0; i < n; i += 64) ns[nsid].put_line(offset + i, '0);
  endfunction

  // Admin commands done in hardware
  static function bit hw_admin(bit [7:0] opc);
    return opc inside {tnv_pkg::OpcDeleteIoSq, tnv_pkg::OpcCreateIoSq, tnv_pkg::OpcDeleteIoCq,
                       tnv_pkg::OpcCreateIoCq, tnv_pkg::OpcAbort, tnv_pkg::OpcSetFeatures,
                       tnv_pkg::OpcGetFeatures, tnv_pkg::OpcAsyncEventReq};
  endfunction

  function void predict_admin(tb_cmd c);
    bit [7:0] opc = c.sqe.opc;
    int qid = c.sqe.cdw10[15:0];
    int unsigned qsize = c.sqe.cdw10[31:16] + 1;
    c.expect_status(tnv_pkg::SctGeneric, tnv_pkg::ScSuccess);
    c.check_dw0 = 0;
    if (c.sqe.fuse != 0) begin
      c.expect_status(tnv_pkg::SctGeneric, tnv_pkg::ScInvalidField);
      return;
    end
    case (opc)
      tnv_pkg::OpcCreateIoCq: begin
        int vec = c.sqe.cdw11[31:16];
        if (qid == 0 || qid > io_q_count || (cq_valid.exists(qid) && cq_valid[qid]))
          c.expect_status(tnv_pkg::SctCmdSpecific, tnv_pkg::ScInvalidQueueId);
        else if (c.sqe.cdw10[31:16] == 0)
          c.expect_status(tnv_pkg::SctCmdSpecific, tnv_pkg::ScInvalidQueueSize);
        else if (!c.sqe.cdw11[0])
          c.expect_status(tnv_pkg::SctGeneric, tnv_pkg::ScInvalidField);
        else if (c.sqe.cdw11[1] && vec >= vec_count)
          c.expect_status(tnv_pkg::SctCmdSpecific, tnv_pkg::ScInvalidInterruptVector);
        else if (c.sqe.dptr1[11:0] != 0)
          c.expect_status(tnv_pkg::SctGeneric, tnv_pkg::ScInvalidPrpOffset);
      end
      tnv_pkg::OpcCreateIoSq: begin
        int cqid = c.sqe.cdw11[31:16];
        if (qid == 0 || qid > io_q_count || (sq_valid.exists(qid) && sq_valid[qid]))
          c.expect_status(tnv_pkg::SctCmdSpecific, tnv_pkg::ScInvalidQueueId);
        else if (c.sqe.cdw10[31:16] == 0)
          c.expect_status(tnv_pkg::SctCmdSpecific, tnv_pkg::ScInvalidQueueSize);
        else if (!c.sqe.cdw11[0])
          c.expect_status(tnv_pkg::SctGeneric, tnv_pkg::ScInvalidField);
        else if (cqid == 0 || cqid > io_q_count || !(cq_valid.exists(cqid) && cq_valid[cqid]))
          c.expect_status(tnv_pkg::SctCmdSpecific, tnv_pkg::ScCompletionQueueInvalid);
        else if (c.sqe.dptr1[11:0] != 0)
          c.expect_status(tnv_pkg::SctGeneric, tnv_pkg::ScInvalidPrpOffset);
      end
      tnv_pkg::OpcDeleteIoSq: begin
        if (qid == 0 || qid > io_q_count || !(sq_valid.exists(qid) && sq_valid[qid]))
          c.expect_status(tnv_pkg::SctCmdSpecific, tnv_pkg::ScInvalidQueueId);
      end
      tnv_pkg::OpcDeleteIoCq: begin
        if (qid == 0 || qid > io_q_count || !(cq_valid.exists(qid) && cq_valid[qid]))
          c.expect_status(tnv_pkg::SctCmdSpecific, tnv_pkg::ScInvalidQueueId);
        else if (cq_nsq[qid] != 0)
          c.expect_status(tnv_pkg::SctCmdSpecific, tnv_pkg::ScInvalidQueueDeletion);
      end
      tnv_pkg::OpcAbort: begin
        c.check_dw0 = 1;
        c.exp_dw0 = 1;
      end
      tnv_pkg::OpcSetFeatures, tnv_pkg::OpcGetFeatures: begin
        bit [7:0] fid = c.sqe.cdw10[7:0];
        if (!(fid inside {tnv_pkg::FidArbitration, tnv_pkg::FidNumQueues, tnv_pkg::FidIntCoalescing,
                          tnv_pkg::FidIntVectorConfig, tnv_pkg::FidAsyncEventConfig})) predict_firmware(c);
        else if (opc == tnv_pkg::OpcSetFeatures && c.sqe.cdw10[31])
          c.expect_status(tnv_pkg::SctCmdSpecific, tnv_pkg::ScFeatureNotSaveable);
        // a vector the function does not own
        else if (fid == tnv_pkg::FidIntVectorConfig && c.sqe.cdw11[15:0] >= vec_count)
          c.expect_status(tnv_pkg::SctGeneric, tnv_pkg::ScInvalidField);
        else if (fid == tnv_pkg::FidNumQueues) begin
          c.check_dw0 = 1;
          c.exp_dw0 = {16'(ncq_alloc - 1), 16'(nsq_alloc - 1)};
          if (opc == tnv_pkg::OpcSetFeatures && (c.sqe.cdw11[15:0] == 16'hFFFF || c.sqe.cdw11[31:16] == 16'hFFFF)) begin
            c.expect_status(tnv_pkg::SctGeneric, tnv_pkg::ScInvalidField);
            c.check_dw0 = 0;
          end else if (opc == tnv_pkg::OpcSetFeatures && io_created) begin
            c.expect_status(tnv_pkg::SctGeneric, tnv_pkg::ScCmdSeqError);
            c.check_dw0 = 0;
          end
        end else if (opc == tnv_pkg::OpcSetFeatures) begin
          c.check_dw0 = 1;
          c.exp_dw0 = 0;
        end
      end
      tnv_pkg::OpcAsyncEventReq: ;
      default: predict_firmware(c);
    endcase
  endfunction

  // Effect of a successful admin command on the queue state
  function void apply_admin(tb_cmd c);
    int qid = c.sqe.cdw10[15:0];
    if (!c.succeeded()) return;
    case (c.sqe.opc)
      tnv_pkg::OpcCreateIoCq: begin
        cq_valid[qid] = 1;
        cq_size[qid] = c.sqe.cdw10[31:16] + 1;
        cq_vec[qid] = c.sqe.cdw11[31:16];
        cq_nsq[qid] = 0;
        io_created = 1;
      end
      tnv_pkg::OpcCreateIoSq: begin
        sq_valid[qid] = 1;
        sq_size[qid] = c.sqe.cdw10[31:16] + 1;
        sq_cq[qid] = c.sqe.cdw11[31:16];
        cq_nsq[sq_cq[qid]]++;
        io_created = 1;
      end
      tnv_pkg::OpcDeleteIoSq: begin
        sq_valid[qid] = 0;
        cq_nsq[sq_cq[qid]]--;
      end
      tnv_pkg::OpcDeleteIoCq: cq_valid[qid] = 0;
      default: ;
    endcase
  endfunction

  // Admin opcodes the firmware model serves through the mailbox
  localparam bit [7:0] OpcGetLogPage = 8'h02;
  localparam bit [7:0] OpcIdentify = 8'h06;
  localparam bit [7:0] OpcVendorOut = 8'hC1;
  localparam bit [7:0] OpcVendorIn = 8'hC2;

  static function longint unsigned firmware_bytes(tnv_pkg::tnv_sqe_t s);
    case (s.opc)
      OpcIdentify: return 4096;
      OpcGetLogPage: return (longint'(s.cdw10[27:16]) + 1) * 4;
      OpcVendorOut, OpcVendorIn: return (longint'(s.cdw10) + 1) * 4;
      default: return 0;
    endcase
  endfunction

  static function bit firmware_to_host(bit [7:0] opc);
    return opc[1:0] == 2'b10;
  endfunction

  static function byte unsigned firmware_byte(tnv_pkg::tnv_sqe_t s, longint unsigned i);
    bit [31:0] w = mix32({s.opc, s.cdw10[23:0], i[31:2]});
    return w[8*i[1:0]+:8];
  endfunction

  function void predict_firmware(tb_cmd c);
    if (!(c.sqe.opc inside {OpcGetLogPage, OpcIdentify, OpcVendorOut, OpcVendorIn}))
      c.expect_status(tnv_pkg::SctGeneric, tnv_pkg::ScInvalidOpcode);
  endfunction

  // Doorbell checks: 0 for a good write, else the event info code plus one
  function int doorbell_event(bit is_sq, int qid, int unsigned value, int unsigned old_value,
                              int unsigned other_end);
    int unsigned size;
    if (is_sq) begin
      if (!(sq_valid.exists(qid) && sq_valid[qid])) return 1 + tnv_pkg::AerInfoInvalidDoorbell;
      size = sq_size[qid];
      if (value >= size) return 1 + tnv_pkg::AerInfoInvalidDoorbellValue;
      // the tail may not move back over entries not yet fetched (other_end is the fetch head)
      if (((value - other_end + size) % size) < ((old_value - other_end + size) % size))
        return 1 + tnv_pkg::AerInfoInvalidDoorbellValue;
    end else begin
      if (!(cq_valid.exists(qid) && cq_valid[qid])) return 1 + tnv_pkg::AerInfoInvalidDoorbell;
      size = cq_size[qid];
      if (value >= size) return 1 + tnv_pkg::AerInfoInvalidDoorbellValue;
      // the new head must lie between the old head and the tail (other_end)
      if (((value - old_value + size) % size) > ((other_end - old_value + size) % size))
        return 1 + tnv_pkg::AerInfoInvalidDoorbellValue;
    end
    return 0;
  endfunction

  // DW0 the back-end model returns in every DONE
  static function bit [31:0] done_dw0(bit [15:0] cid);
    return {16'hD0E0, cid};
  endfunction

  // Statuses of checks made before any back-end message
  static function bit decode_status(bit [2:0] sct, bit [7:0] sc);
    return sct == tnv_pkg::SctGeneric && sc inside {tnv_pkg::ScInvalidOpcode, tnv_pkg::ScInvalidField,
                                                    tnv_pkg::ScAbortMissingFused, tnv_pkg::ScInvalidNamespace,
                                                    tnv_pkg::ScInvalidPrpOffset, tnv_pkg::ScLbaOutOfRange};
  endfunction

  static function bit [31:0] event_dw0(bit [2:0] event_type, bit [7:0] info, bit [7:0] log_page);
    return {8'h0, log_page, info, 5'h0, event_type};
  endfunction
endclass
