// Cover points of the verification plan, sampled by the port monitors and the models

typedef enum int {
  ResetPin,
  ResetController,
  ResetShutdown,
  ResetFlr
} tb_reset_kind_e;

typedef enum int {
  StageIdle,
  StageQueued,
  StageCommand,
  StageGranted,
  StageTransferDone
} tb_reset_stage_e;

typedef enum int {
  AbortInBlock,
  AbortWaitGrant,
  AbortStarted,
  AbortNoCommand,
  AbortNoQueue,
  AbortAdminTarget
} tb_abort_stage_e;

typedef enum int {
  DoorbellSqAbsent,
  DoorbellCqAbsent,
  DoorbellSqPastSize,
  DoorbellCqPastSize,
  DoorbellSqBack,
  DoorbellCqPastTail
} tb_doorbell_error_e;

typedef enum int {
  ChannelHostR,
  ChannelHostB,
  ChannelBufferR,
  ChannelBufferB
} tb_axi_channel_e;

typedef enum int {
  CqFullAdmin,
  CqFullOwn,
  CqFullShared
} tb_cq_full_e;

typedef enum int {
  CoalThreshold,
  CoalTime,
  CoalDisabledVector,
  CoalAdminVector
} tb_coal_reason_e;

class tb_cover;
  // CC of each function as last written, to tell which write starts a reset or shutdown
  bit [31:0] cc_written[int];
  // cycle each kind of sequence last ended, by function
  longint unsigned shutdown_end[int];
  longint unsigned flr_end[int];
  longint unsigned pin_end;
  // Interrupt Coalescing and Interrupt Vector Configuration as last set, function 0
  int unsigned coal_thr;
  int unsigned coal_time;
  bit coal_off[int];

  // Each kind alone and in traffic, and each stage of the commands met by some reset
  covergroup cg_reset with function sample (int kind, int stage);
    option.per_instance = 1;
    cp_kind: coverpoint kind {
      bins pin = {ResetPin};
      bins controller = {ResetController};
      bins shutdown = {ResetShutdown};
      bins flr = {ResetFlr};
    }
    cp_traffic: coverpoint stage != StageIdle {
      bins alone = {0};
      bins in_traffic = {1};
    }
    cp_stage: coverpoint stage {
      bins queued = {StageQueued};
      bins command = {StageCommand};
      bins granted = {StageGranted};
      bins transfer_done = {StageTransferDone};
    }
    x_kind_traffic: cross cp_kind, cp_traffic;
  endgroup

  covergroup cg_reset_first_access with function sample (int kind);
    option.per_instance = 1;
    cp_kind: coverpoint kind {
      bins pin = {ResetPin};
      bins controller = {ResetController};
      bins shutdown = {ResetShutdown};
      bins flr = {ResetFlr};
    }
  endgroup

  covergroup cg_abort with function sample (int stage, bit aborted);
    option.per_instance = 1;
    cp_stage: coverpoint stage {
      bins in_block = {AbortInBlock};
      bins wait_grant = {AbortWaitGrant};
      bins started = {AbortStarted};
      bins no_command = {AbortNoCommand};
      bins no_queue = {AbortNoQueue};
      bins admin_target = {AbortAdminTarget};
    }
    cp_outcome: coverpoint aborted {
      bins aborted = {1};
      bins not_aborted = {0};
    }
  endgroup

  covergroup cg_sgl_descriptor with function sample (int kind, bit in_segment);
    option.per_instance = 1;
    cp_kind: coverpoint kind {
      bins data_block = {SglDataBlock};
      bins bit_bucket = {SglBitBucket};
      bins segment = {SglSegment};
      bins last_segment = {SglLastSegment};
    }
    cp_place: coverpoint in_segment {
      bins sgl1 = {0};
      bins segment = {1};
    }
    x_kind_place: cross cp_kind, cp_place;
  endgroup

  covergroup cg_sgl_error with function sample (int code);
    option.per_instance = 1;
    cp_status: coverpoint code {
      bins last_segment = {tnv_pkg::ScInvalidSglLastSeg};
      bins count = {tnv_pkg::ScInvalidSglCount};
      bins data_length = {tnv_pkg::ScInvalidSglDataLen};
      bins meta_length = {tnv_pkg::ScInvalidSglMetaLen};
      bins descriptor_type = {tnv_pkg::ScInvalidSglType};
      bins offset = {tnv_pkg::ScSglOffsetInvalid};
      bins granularity = {ScSglGranularity};
    }
  endgroup

  covergroup cg_pi with function sample (int pi_type, int size, bit extended, int position, int pract_case,
                                         int check, int opcode);
    option.per_instance = 1;
    cp_type: coverpoint pi_type {
      bins none = {0};
      bins type1 = {1};
      bins type2 = {2};
      bins type3 = {3};
    }
    cp_size: coverpoint size {
      bins b512_m8 = {512 + 8};
      bins b512_m16 = {512 + 16};
      bins b4096_m8 = {4096 + 8};
      bins b4096_m16 = {4096 + 16};
    }
    cp_layout: coverpoint extended {
      bins separate = {0};
      bins extended = {1};
    }
    cp_position: coverpoint position {
      bins whole = {0};
      bins first = {1};
      bins last = {2};
    }
    cp_pract: coverpoint pract_case {
      bins off = {0};
      bins on_moved = {1};
      bins on_hidden = {2};
    }
    cp_check: coverpoint check {
      bins pass = {0};
      bins guard = {tnv_pkg::ScGuardCheck};
      bins application_tag = {tnv_pkg::ScAppTagCheck};
      bins reference_tag = {tnv_pkg::ScRefTagCheck};
    }
    cp_opcode: coverpoint opcode {
      bins read = {tnv_pkg::OpcRead};
      bins write = {tnv_pkg::OpcWrite};
      bins compare = {tnv_pkg::OpcCompare};
    }
    x_opcode_check: cross cp_opcode, cp_check;
  endgroup

  covergroup cg_pi_fault_block with function sample (int where);
    option.per_instance = 1;
    cp_block: coverpoint where {
      bins first = {0};
      bins middle = {1};
      bins last = {2};
    }
  endgroup

  covergroup cg_cq_full with function sample (int kind);
    option.per_instance = 1;
    cp_cq: coverpoint kind {
      bins admin = {CqFullAdmin};
      bins own = {CqFullOwn};
      bins shared = {CqFullShared};
    }
  endgroup

  covergroup cg_doorbell_error with function sample (int kind);
    option.per_instance = 1;
    cp_error: coverpoint kind {
      bins sq_absent = {DoorbellSqAbsent};
      bins cq_absent = {DoorbellCqAbsent};
      bins sq_past_size = {DoorbellSqPastSize};
      bins cq_past_size = {DoorbellCqPastSize};
      bins sq_tail_back = {DoorbellSqBack};
      bins cq_head_past_tail = {DoorbellCqPastTail};
    }
  endgroup

  covergroup cg_axi_error with function sample (int channel, int resp);
    option.per_instance = 1;
    cp_channel: coverpoint channel {
      bins host_r = {ChannelHostR};
      bins host_b = {ChannelHostB};
      bins buffer_r = {ChannelBufferR};
      bins buffer_b = {ChannelBufferB};
    }
    cp_resp: coverpoint resp {
      bins slverr = {tnv_pkg::AxiRespSlverr};
      bins decerr = {tnv_pkg::AxiRespDecerr};
    }
    x_channel_resp: cross cp_channel, cp_resp;
  endgroup

  covergroup cg_axil_error with function sample (bit write);
    option.per_instance = 1;
    cp_channel: coverpoint write {
      bins r_slverr = {0};
      bins b_slverr = {1};
    }
  endgroup

  covergroup cg_coalescing with function sample (int reason);
    option.per_instance = 1;
    cp_reason: coverpoint reason {
      bins threshold = {CoalThreshold};
      bins timer = {CoalTime};
      bins disabled_vector = {CoalDisabledVector};
      bins admin_vector = {CoalAdminVector};
    }
  endgroup

  function new();
    cg_reset = new();
    cg_reset_first_access = new();
    cg_abort = new();
    cg_sgl_descriptor = new();
    cg_sgl_error = new();
    cg_pi = new();
    cg_pi_fault_block = new();
    cg_cq_full = new();
    cg_doorbell_error = new();
    cg_axi_error = new();
    cg_axil_error = new();
    cg_coalescing = new();
  endfunction

  // Resets

  // What the function has in flight when its reset starts, from the host and back-end models
  function void reset_start(tb_reset_kind_e kind, int fn);
    int unsigned open = 0;
    int unsigned at_be = 0;
    bit [4:0] stages = '0;
    foreach (be.tags[i]) begin
      if (be.tags[i].msg.fn != fn) continue;
      at_be++;
      case (be.tags[i].state)
        TagCommand: stages[StageCommand] = 1;
        TagGranted: stages[StageGranted] = 1;
        TagTransferDone: stages[StageTransferDone] = 1;
        default: ;
      endcase
    end
    if (fn == 0 && host != null) begin
      foreach (host.outstanding[k]) begin
        tb_cmd c = host.outstanding[k];
        if (!(c.admin && c.sqe.opc == tnv_pkg::OpcAsyncEventReq)) open++;
      end
    end
    if (open > at_be) stages[StageQueued] = 1;
    if (stages == 0) stages[StageIdle] = 1;
    for (int s = StageIdle; s <= StageTransferDone; s++) if (stages[s]) cg_reset.sample(kind, s);
    if (kind != ResetShutdown && fn == 0) begin
      coal_thr = 0;
      coal_time = 0;
      coal_off.delete();
    end
  endfunction

  function void pin_reset();
    reset_start(ResetPin, 0);
    cc_written.delete();
  endfunction

  // A CC write taken on s_axil: EN falling starts a controller reset, SHN leaving 00b a shutdown
  function void cc_write(int fn, bit [31:0] data);
    bit [31:0] old = cc_written.exists(fn) ? cc_written[fn] : 32'h0;
    if (old[0] && !data[0]) reset_start(ResetController, fn);
    else if (old[15:14] == 2'b00 && data[15:14] != 2'b00 && data[0]) reset_start(ResetShutdown, fn);
    cc_written[fn] = data;
  endfunction

  function void flr_request(int fn);
    reset_start(ResetFlr, fn);
    cc_written.delete(fn);
  endfunction

  // An access of the function taken on s_axil, against the ends of its sequences. Only the
  // one-cycle windows of the interface specification count.
  function void axil_access(int fn, bit pending_in_reset);
    longint unsigned t = now();
    if (pending_in_reset) cg_reset_first_access.sample(ResetPin);
    if (shutdown_end.exists(fn) && t > shutdown_end[fn] && t - shutdown_end[fn] <= 3) begin
      cg_reset_first_access.sample(ResetShutdown);
      shutdown_end.delete(fn);
    end
    if (flr_end.exists(fn) && t - flr_end[fn] == 1) begin
      cg_reset_first_access.sample(ResetFlr);
      flr_end.delete(fn);
    end
  endfunction

  // Abort

  // Stage of an Abort's target when the Abort is placed in its SQ. A target whose transfer has
  // started, or that moves no data and was sent, is past the point where it can be killed.
  function int abort_stage(tb_host h, tb_cmd command);
    int sqid = command.sqe.cdw10[15:0];
    bit [15:0] cid = command.sqe.cdw10[31:16];
    bit [31:0] key = {16'(sqid), cid};
    tb_cmd target;
    tb_be_hist record;
    if (sqid == 0) return AbortAdminTarget;
    if (!h.sqs.exists(sqid)) return AbortNoQueue;
    if (!h.outstanding.exists(key)) return AbortNoCommand;
    target = h.outstanding[key];
    if (!be.hist.exists(cid) || be.hist[cid].t_command < target.t_submit) return AbortInBlock;
    record = be.hist[cid];
    if (target.nbytes == 0 && target.meta_len == 0) return AbortStarted;
    if (record.t_grant == 0 || record.t_grant < record.t_command) return AbortWaitGrant;
    return AbortStarted;
  endfunction

  // Completions

  // A completed command whose status matched the model
  function void completion(tb_cmd c, int fn);
    if (!c.status_ok()) return;
    if (c.admin) begin
      if (c.sqe.opc == tnv_pkg::OpcAbort && c.abort_stage >= 0) cg_abort.sample(c.abort_stage, !c.dw0[0]);
      if (fn != 0 || c.sqe.opc != tnv_pkg::OpcSetFeatures || !c.succeeded()) return;
      if (c.sqe.cdw10[7:0] == tnv_pkg::FidIntCoalescing) begin
        coal_thr = c.sqe.cdw11[7:0];
        coal_time = c.sqe.cdw11[15:8];
      end
      if (c.sqe.cdw10[7:0] == tnv_pkg::FidIntVectorConfig) coal_off[int'(c.sqe.cdw11[15:0])] = c.sqe.cdw11[16];
      return;
    end
    if (c.sqe.psdt != 0) begin
      for (int k = 0; k < 4; k++) begin
        if (c.sgl_kinds[0][k]) cg_sgl_descriptor.sample(k, 0);
        if (c.sgl_kinds[1][k]) cg_sgl_descriptor.sample(k, 1);
      end
      if (c.status.sct == tnv_pkg::SctGeneric && c.status.sc != 0) cg_sgl_error.sample(c.status.sc);
    end
    if (c.pi != null && c.sqe.opc inside {tnv_pkg::OpcRead, tnv_pkg::OpcWrite, tnv_pkg::OpcCompare}) begin
      tb_pi_info p = c.pi;
      int position = p.ms == PiBytes ? 0 : (p.pi_first ? 1 : 2);
      int pract_case = !p.pract ? 0 : (p.ms == PiBytes && p.pi_type != 0 ? 2 : 1);
      int check = c.status.sct == tnv_pkg::SctMediaIntegrity ? int'(c.status.sc) : 0;
      if (!(c.status.sct == 0 && c.status.sc == 0) && check == 0) check = -1;
      if (p.ms != 0) cg_pi.sample(p.pi_type, p.block + p.ms, p.extended, position, pract_case, check, c.sqe.opc);
      if (check > 0 && p.fail_block >= 0)
        cg_pi_fault_block.sample(p.fail_block == 0 ? 0 : (p.fail_block == int'(p.nlb) - 1 ? 2 : 1));
    end
  endfunction

  // Ports

  function void cq_full(tb_host h, int qid);
    int unsigned feeding = 0;
    if (qid == 0) begin
      cg_cq_full.sample(CqFullAdmin);
      return;
    end
    foreach (h.sqs[s]) if (s != 0 && h.sqs[s].cqid == qid) feeding++;
    cg_cq_full.sample(feeding > 1 ? CqFullShared : CqFullOwn);
  endfunction

  // A doorbell write as the host means it, judged by the host's own view of its queues
  function void doorbell(tb_host h, int unsigned addr, bit [31:0] data);
    int unsigned offset = addr - 'h1000;
    int qid = offset / 8;
    int unsigned value = data[15:0];
    if (addr < 'h1000 || addr >= 'h4000 || addr % 4 != 0) return;
    if (offset % 8 == 0) begin
      tb_sq_state s;
      if (!h.sqs.exists(qid)) begin
        cg_doorbell_error.sample(DoorbellSqAbsent);
        return;
      end
      s = h.sqs[qid];
      if (value >= s.size) cg_doorbell_error.sample(DoorbellSqPastSize);
      else if (value != s.tail && (value - s.sqhd + s.size) % s.size < (s.tail - s.sqhd + s.size) % s.size)
        cg_doorbell_error.sample(DoorbellSqBack);
    end else begin
      tb_cq_state q;
      if (!h.cqs.exists(qid)) begin
        cg_doorbell_error.sample(DoorbellCqAbsent);
        return;
      end
      q = h.cqs[qid];
      if (value >= q.size) cg_doorbell_error.sample(DoorbellCqPastSize);
      else if ((value - q.released_head + q.size) % q.size > (q.head - q.released_head + q.size) % q.size)
        cg_doorbell_error.sample(DoorbellCqPastTail);
    end
  endfunction

  // An MSI-X message of function 0 with the entries it answers for
  function void msix(int vec, int unsigned entries);
    if (coal_thr == 0 && coal_time == 0) return;
    if (vec == 0) cg_coalescing.sample(CoalAdminVector);
    else if (coal_off.exists(vec) && coal_off[vec]) cg_coalescing.sample(CoalDisabledVector);
    else if (entries >= coal_thr + 1) cg_coalescing.sample(CoalThreshold);
    else if (coal_time != 0) cg_coalescing.sample(CoalTime);
  endfunction
endclass

