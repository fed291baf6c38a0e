// Controller registers of every function, doorbell decode and the enable
// sequence. We decode one AXI-Lite access at a time: registers answer at once,
// a doorbell becomes one queue context operation, and an MSI-X table access
// waits for tnv_cpl. Setting CC.EN creates the admin queue pair before CSTS.RDY
// rises. Clearing EN and setting SHN start sequences in tnv_rst, whose done
// reports update CSTS.
module tnv_regs
  import tnv_pkg::*;
  import tnv_fn_pkg::*;
#(
    parameter tnv_cfg_t Cfg = TNV_CLIENT,
    parameter type axil_req_t = tnv_axil_req_t,
    parameter type axil_rsp_t = tnv_axil_rsp_t
) (
    input logic clk,
    input logic rst_n,
    input axil_req_t s_axil_req,
    output axil_rsp_t s_axil_rsp,
    output logic qop_valid,
    input logic qop_ready,
    output tnv_qop_t qop,
    input logic qres_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // results carry fields for every unit
    input tnv_qres_t qres,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic mmio_valid,
    input logic mmio_ready,
    output tnv_mmio_req_t mmio_req,
    input logic mmio_rsp_valid,
    input tnv_mmio_rsp_t mmio_rsp,
    output logic event_valid,
    input logic event_ready,
    output tnv_event_t event_out,
    output tnv_fn_ctl_t fn_ctl[Cfg.num_fn],
    output logic seq_req_valid,
    input logic seq_req_ready,
    output tnv_seq_t seq_req,
    input logic seq_done_valid,
    input tnv_seq_t seq_done,
    input logic [Cfg.num_fn-1:0] fn_flr,
    input logic [Cfg.num_fn-1:0] fn_stop,
    /* verilator lint_off UNUSEDSIGNAL */  // vectors and tag quota are for other units
    input tnv_be_fn_t fn_map[Cfg.num_fn],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic cfs_set_all,
    input logic cfs_set_valid,
    input logic [FnW-1:0] cfs_set_fn,
    output logic [Cfg.num_fn-1:0] regs_fn_busy
);

  localparam int unsigned NumFn = Cfg.num_fn;
  localparam int unsigned FnIdxW = (NumFn > 1) ? $clog2(NumFn) : 1;

  localparam int unsigned DbIdxW = 11;
  localparam int unsigned EventDepth = 8;
  localparam int unsigned EventCntW = $clog2(EventDepth + 1);

  // BAR0 offsets
  localparam logic [AxilAddrW-1:0] OffCapLo = 16'h0000;
  localparam logic [AxilAddrW-1:0] OffCapHi = 16'h0004;
  localparam logic [AxilAddrW-1:0] OffVs = 16'h0008;
  localparam logic [AxilAddrW-1:0] OffCc = 16'h0014;
  localparam logic [AxilAddrW-1:0] OffCsts = 16'h001C;
  localparam logic [AxilAddrW-1:0] OffAqa = 16'h0024;
  localparam logic [AxilAddrW-1:0] OffAsqLo = 16'h0028;
  localparam logic [AxilAddrW-1:0] OffAsqHi = 16'h002C;
  localparam logic [AxilAddrW-1:0] OffAcqLo = 16'h0030;
  localparam logic [AxilAddrW-1:0] OffAcqHi = 16'h0034;
  localparam logic [AxilAddrW-1:0] OffDoorbell = 16'h1000;

  // CAP: MQES FFFFh, CQR, AMS WRR with urgent, TO 20, CSS NVM
  localparam logic [31:0] CapLoValue = 32'h1403_FFFF;
  localparam logic [31:0] CapHiValue = 32'h0000_0020;
  localparam logic [31:0] VsValue = 32'h0002_0000;

  localparam logic [2:0] AmsRoundRobin = 3'b000;
  localparam logic [2:0] AmsWrrUrgent = 3'b001;
  localparam logic [1:0] ShstNormal = 2'b00;
  localparam logic [1:0] ShstOccurring = 2'b01;
  localparam logic [1:0] ShstComplete = 2'b10;

  typedef struct packed {
    logic [7:0] rsvd_hi;
    logic [3:0] iocqes;
    logic [3:0] iosqes;
    logic [1:0] shn;
    logic [2:0] ams;
    logic [3:0] mps;
    logic [2:0] css;
    logic [2:0] rsvd_lo;
    logic en;
  } cc_t;

  typedef struct packed {
    logic [3:0]  rsvd_hi;
    logic [11:0] acqs;
    logic [3:0]  rsvd_lo;
    logic [11:0] asqs;
  } aqa_t;

  typedef enum logic [1:0] {
    MmIdle,
    MmRequest,
    MmWait
  } mm_state_e;

  // Register state of every function
  cc_t cc_q[NumFn];
  logic [NumFn-1:0] rdy_q;
  logic [NumFn-1:0] cfs_q;
  logic [1:0] shst_q[NumFn];
  aqa_t aqa_q[NumFn];
  logic [63:12] asq_q[NumFn];
  logic [63:12] acq_q[NumFn];

  // AXI-Lite, one access taken at a time
  logic can_write;
  logic can_read;
  logic take_write;
  logic take_read;
  logic read_first;
  logic running;
  logic acc_valid;
  logic acc_write;
  logic [AxilAddrW-1:0] acc_addr;
  logic [FnW-1:0] acc_fn;
  logic [AxilDataW-1:0] acc_data;
  logic [AxilDataW/8-1:0] acc_strb;
  logic b_valid_q;
  logic [1:0] b_resp_q;
  logic r_valid_q;
  logic [AxilDataW-1:0] r_data_q;
  logic [1:0] r_resp_q;

  // Decode of the access taken
  logic [AxilAddrW-1:0] acc_reg;
  logic acc_fn_bad;
  logic acc_flr;
  logic acc_refused;
  logic [FnIdxW-1:0] fidx;
  tnv_be_fn_t cur_map;
  cc_t cur_cc;
  logic cur_rdy;
  logic cur_cfs;
  logic [1:0] cur_shst;
  aqa_t cur_aqa;
  logic [63:12] cur_asq;
  logic [63:12] cur_acq;
  logic cur_flr;
  logic cur_stop;
  logic [AxilDataW-1:0] wmask;
  logic [AxilDataW-1:0] wval;
  logic acc_mmio;
  logic acc_db;
  logic [DbIdxW-1:0] db_idx;
  logic db_is_cq;
  logic db_live;
  logic db_absent;
  logic [AxilDataW-1:0] rd_value;
  logic go;
  logic go_write;
  logic go_read;
  logic go_local;

  // MMIO forwarding
  mm_state_e mm_state;
  logic mmio_valid_q;
  tnv_mmio_req_t mmio_req_q;
  logic mm_done;

  // Queue context request
  logic qop_valid_q;
  tnv_qop_t qop_q;
  logic qop_free;
  logic db_load;
  logic seq_load;
  tnv_qop_t seq_qop;
  tnv_qop_t db_qop;
  logic regs_res;

  // Events
  logic [EventCntW-1:0] db_inflight;
  logic [EventCntW-1:0] event_count;
  logic event_credit;
  logic direct_ev_valid;
  tnv_event_t direct_ev;
  logic direct_load;
  tnv_event_t direct_new;
  logic res_ev_push;
  tnv_event_t res_ev;
  logic ev_push;
  tnv_event_t ev_in;
  logic ev_in_ready;

  // Enable sequence, and the sequences of tnv_rst
  logic [FnW-1:0] seq_fn;
  logic [FnIdxW-1:0] seq_fidx;
  tnv_be_fn_t seq_map;
  logic seq_busy;
  logic seq_ready_done;
  logic seq_holds_db;
  logic seq_wants_qop;
  logic cc_go_ok;
  logic cc_needs_seq;
  logic cc_seq_dis;
  logic cc_acc;
  logic cc_write;
  logic cc_start_en;
  logic cc_start_shn;
  logic cc_drop_refused;
  logic cc_bad;
  cc_t cc_new;
  logic seq_ready_set;
  logic seq_cfs_set;
  logic [NumFn-1:0] done_dis;
  logic [NumFn-1:0] done_shn;
  logic [NumFn-1:0] done_flr;

  function automatic logic [AxilDataW-1:0] strobe_mask(input logic [AxilDataW/8-1:0] strb);
    logic [AxilDataW-1:0] mask;
    for (int unsigned i = 0; i < AxilDataW / 8; i++) mask[8*i+:8] = {8{strb[i]}};
    return mask;
  endfunction

  // A write is taken with its address and data together. The older of a
  // waiting read and write goes first, and the write when both arrive at once.
  assign can_write = running && !acc_valid && !b_valid_q && s_axil_req.aw_valid
                     && s_axil_req.w_valid;
  assign can_read = running && !acc_valid && !r_valid_q && s_axil_req.ar_valid;
  assign take_write = can_write && !(can_read && read_first);
  assign take_read = can_read && !take_write;

  assign s_axil_rsp.aw_ready = take_write;
  assign s_axil_rsp.w_ready = take_write;
  assign s_axil_rsp.ar_ready = take_read;
  assign s_axil_rsp.b_valid = b_valid_q;
  assign s_axil_rsp.b_resp = b_resp_q;
  assign s_axil_rsp.r_valid = r_valid_q;
  assign s_axil_rsp.r_data = r_data_q;
  assign s_axil_rsp.r_resp = r_resp_q;

  // Readies stay low while rst_n is low
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) running <= 1'b0;
    else running <= 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_first <= 1'b0;
      acc_valid <= 1'b0;
      acc_write <= 1'b0;
      acc_addr <= '0;
      acc_fn <= '0;
      acc_data <= '0;
      acc_strb <= '0;
    end else begin
      read_first <= s_axil_req.ar_valid && !take_read
                    && (read_first || !(s_axil_req.aw_valid && s_axil_req.w_valid));
      if (take_write) begin
        acc_valid <= 1'b1;
        acc_write <= 1'b1;
        acc_addr <= s_axil_req.aw.addr;
        acc_fn <= s_axil_req.aw.user;
        acc_data <= s_axil_req.w_data;
        acc_strb <= s_axil_req.w_strb;
      end else if (take_read) begin
        acc_valid <= 1'b1;
        acc_write <= 1'b0;
        acc_addr <= s_axil_req.ar.addr;
        acc_fn <= s_axil_req.ar.user;
        acc_strb <= '0;
      end else if (go_local || mm_done) begin
        acc_valid <= 1'b0;
      end
    end
  end

  assign acc_reg = {acc_addr[AxilAddrW-1:2], 2'b00};
  // A function that firmware has not made valid is absent like one past num_fn
  assign fidx = (32'(acc_fn) >= NumFn) ? '0 : FnIdxW'(acc_fn);
  assign cur_map = fn_map[fidx];
  assign acc_fn_bad = (32'(acc_fn) >= NumFn) || !cur_map.valid;
  assign acc_flr = !acc_fn_bad && cur_flr;
  assign acc_refused = acc_fn_bad || acc_flr;
  assign wmask = strobe_mask(acc_strb);
  assign wval = acc_data & wmask;

  always_comb begin
    cur_cc   = '0;
    cur_rdy  = 1'b0;
    cur_cfs  = 1'b0;
    cur_shst = '0;
    cur_aqa  = '0;
    cur_asq  = '0;
    cur_acq  = '0;
    cur_flr  = 1'b0;
    cur_stop = 1'b0;
    for (int unsigned f = 0; f < NumFn; f++) begin
      if (fidx == FnIdxW'(f)) begin
        cur_flr  = fn_flr[f];
        cur_stop = fn_stop[f];
        cur_cc   = cc_q[f];
        cur_rdy  = rdy_q[f];
        cur_cfs  = cfs_q[f];
        cur_shst = shst_q[f];
        cur_aqa  = aqa_q[f];
        cur_asq  = asq_q[f];
        cur_acq  = acq_q[f];
      end
    end
  end

  assign acc_mmio = (acc_addr[15:14] == 2'b01);
  assign acc_db = (acc_addr >= OffDoorbell) && (acc_addr[15:14] == 2'b00);
  assign db_idx = DbIdxW'((acc_addr - OffDoorbell) >> 3);
  assign db_is_cq = acc_addr[2];
  assign db_live = cur_cc.en && cur_rdy && !cur_stop;
  assign db_absent = (db_idx != '0) && !fn_io_q_owned(cur_map, 16'(db_idx));

  // Register read
  always_comb begin
    rd_value = '0;
    unique case (acc_reg)
      OffCapLo: rd_value = CapLoValue;
      OffCapHi: rd_value = CapHiValue;
      OffVs: rd_value = VsValue;
      OffCc: rd_value = cur_cc;
      OffCsts: rd_value = {28'h0, cur_shst, cur_cfs, cur_rdy};
      OffAqa: rd_value = cur_aqa;
      OffAsqLo: rd_value = {cur_asq[31:12], 12'h000};
      OffAsqHi: rd_value = cur_asq[63:32];
      OffAcqLo: rd_value = {cur_acq[31:12], 12'h000};
      OffAcqHi: rd_value = cur_acq[63:32];
      default: rd_value = '0;
    endcase
  end

  // When the access can finish. Only a CC write that starts an enable, or one
  // to the function whose enable runs and has not yet set CSTS.RDY, waits for
  // the enable sequence. Every other CC write goes at once, so a stop never
  // waits behind another function's enable. One that starts a sequence waits
  // for tnv_rst to take the last request.
  assign cc_needs_seq = (seq_fn == acc_fn && !seq_ready_done)
                        || (!cur_cc.en && cc_new.en && !cur_rdy);

  // A doorbell of a function that is ready waits while its sequence still
  // checks the admin CQ vector, since the pair may be created again
  assign seq_holds_db = seq_busy && (seq_fn == acc_fn);
  assign cc_go_ok = !seq_busy || !cc_needs_seq;
  always_comb begin
    go_write = 1'b0;
    go_read = 1'b0;
    db_load = 1'b0;
    direct_load = 1'b0;
    if (acc_valid && mm_state == MmIdle) begin
      if (!acc_write) begin
        go_read = 1'b1;
      end else if (acc_refused || acc_mmio) begin
        go_write = 1'b1;
      end else if (acc_db) begin
        if (!db_live) begin
          go_write = 1'b1;
        end else if (seq_holds_db) begin
          go_write = 1'b0;
        end else if (db_absent) begin
          go_write = event_credit && !direct_ev_valid;
          direct_load = go_write;
        end else begin
          go_write = event_credit && qop_free && !seq_wants_qop;
          db_load  = go_write;
        end
      end else if (acc_reg == OffCc) begin
        go_write = cc_go_ok && (!seq_req_valid || seq_req_ready);
      end else begin
        go_write = 1'b1;
      end
    end
  end

  assign go = go_write || go_read;
  assign go_local = go && (acc_refused || !acc_mmio);

  // Responses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_resp_q  <= AxiRespOkay;
      r_valid_q <= 1'b0;
      r_data_q  <= '0;
      r_resp_q  <= AxiRespOkay;
    end else begin
      if (go_write && go_local) begin
        b_valid_q <= 1'b1;
        b_resp_q  <= acc_refused ? AxiRespSlverr : AxiRespOkay;
      end else if (mm_done && acc_write) begin
        b_valid_q <= 1'b1;
        b_resp_q  <= mmio_rsp.err ? AxiRespSlverr : AxiRespOkay;
      end else if (s_axil_req.b_ready) begin
        b_valid_q <= 1'b0;
      end

      if (go_read && go_local) begin
        r_valid_q <= 1'b1;
        r_data_q  <= acc_refused ? '0 : rd_value;
        r_resp_q  <= acc_refused ? AxiRespSlverr : AxiRespOkay;
      end else if (mm_done && !acc_write) begin
        r_valid_q <= 1'b1;
        r_data_q  <= mmio_rsp.rdata;
        r_resp_q  <= mmio_rsp.err ? AxiRespSlverr : AxiRespOkay;
      end else if (s_axil_req.r_ready) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  // MSI-X table and PBA go to tnv_cpl
  assign mmio_valid = mmio_valid_q;
  assign mmio_req = mmio_req_q;
  assign mm_done = mmio_rsp_valid && (mm_state != MmIdle);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mm_state <= MmIdle;
      mmio_valid_q <= 1'b0;
      mmio_req_q <= '0;
    end else begin
      unique case (mm_state)
        MmIdle: begin
          if (go && !go_local) begin
            mm_state <= MmRequest;
            mmio_valid_q <= 1'b1;
            mmio_req_q.fn <= acc_fn;
            mmio_req_q.addr <= acc_reg;
            mmio_req_q.write <= acc_write;
            mmio_req_q.wdata <= acc_data;
            mmio_req_q.wstrb <= acc_strb;
          end
        end
        MmRequest: begin
          if (mmio_ready) begin
            mmio_valid_q <= 1'b0;
            mm_state <= mmio_rsp_valid ? MmIdle : MmWait;
          end
        end
        MmWait: begin
          if (mmio_rsp_valid) mm_state <= MmIdle;
        end
        default: mm_state <= MmIdle;
      endcase
    end
  end

  // Queue context request, shared by doorbells and the enable sequence
  assign qop_valid = qop_valid_q;
  assign qop = qop_q;
  assign qop_free = !qop_valid_q || qop_ready;
  assign regs_res = qres_valid && (qres.src == QsrcRegs);

  // The function rides in the tag so that the result can name it. The value
  // is the raw write data, because a doorbell ignores the strobes.
  always_comb begin
    db_qop = '0;
    db_qop.op = db_is_cq ? QopCqDoorbell : QopSqDoorbell;
    db_qop.sq = fn_global_q(NumFn, cur_map, acc_fn, 16'(db_idx));
    db_qop.cq = fn_global_q(NumFn, cur_map, acc_fn, 16'(db_idx));
    db_qop.fn = acc_fn;
    db_qop.value = acc_data[QptrW-1:0];
    db_qop.tag = TagW'(acc_fn);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qop_valid_q <= 1'b0;
      qop_q <= '0;
    end else if (qop_free) begin
      qop_valid_q <= db_load || seq_load;
      if (seq_load) qop_q <= seq_qop;
      else if (db_load) qop_q <= db_qop;
    end
  end

  // Doorbell events come from results with an error and from absent queues.
  // Every doorbell holds an event credit until its result is back, so the
  // event FIFO never overflows while tnv_cmd is busy.
  assign event_credit = (db_inflight + event_count + EventCntW'(direct_ev_valid))
                        < EventCntW'(EventDepth);

  always_comb begin
    res_ev_push = regs_res && (qres.op inside {QopSqDoorbell, QopCqDoorbell})
                  && (qres.err != QerrNone);
    res_ev = '0;
    res_ev.fn = qres.tag[FnW-1:0];
    res_ev.event_type = AerTypeError;
    res_ev.event_info = (qres.err == QerrInvalidValue) ? AerInfoInvalidDoorbellValue
                                                       : AerInfoInvalidDoorbell;
    res_ev.log_page = LogPageError;

    direct_new = '0;
    direct_new.fn = acc_fn;
    direct_new.event_type = AerTypeError;
    direct_new.event_info = AerInfoInvalidDoorbell;
    direct_new.log_page = LogPageError;

    ev_push = res_ev_push || direct_ev_valid;
    ev_in = res_ev_push ? res_ev : direct_ev;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      db_inflight <= '0;
      direct_ev_valid <= 1'b0;
      direct_ev <= '0;
    end else begin
      if (db_load && !(regs_res && qres.op inside {QopSqDoorbell, QopCqDoorbell})) begin
        db_inflight <= db_inflight + 1'b1;
      end else if (!db_load && regs_res && qres.op inside {QopSqDoorbell, QopCqDoorbell}) begin
        db_inflight <= db_inflight - 1'b1;
      end

      if (direct_load) begin
        direct_ev_valid <= 1'b1;
        direct_ev <= direct_new;
      end else if (direct_ev_valid && !res_ev_push) begin
        direct_ev_valid <= 1'b0;
      end
    end
  end

  tnv_fifo #(
      .data_t(tnv_event_t),
      .Depth (EventDepth)
  ) u_event_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(ev_push),
      .in_ready(ev_in_ready),
      .in_data(ev_in),
      .out_valid(event_valid),
      .out_ready(event_ready),
      .out_data(event_out),
      .count(event_count)
  );

  // CC writes. CSS, MPS and AMS change only while EN is 0, and EN itself
  // is held while a controller reset drains.
  always_comb begin
    cc_new = cur_cc;
    if (acc_strb[0] && !(!cur_cc.en && cur_rdy)) cc_new.en = acc_data[0];
    if (acc_strb[1]) cc_new.shn = acc_data[15:14];
    if (acc_strb[2]) begin
      cc_new.iosqes = acc_data[19:16];
      cc_new.iocqes = acc_data[23:20];
    end
    if (!cur_cc.en) begin
      if (acc_strb[0]) cc_new.css = acc_data[6:4];
      if (acc_strb[0]) cc_new.mps[0] = acc_data[7];
      if (acc_strb[1]) cc_new.mps[3:1] = acc_data[10:8];
      if (acc_strb[1]) cc_new.ams = acc_data[13:11];
    end
    cc_new.rsvd_hi = '0;
    cc_new.rsvd_lo = '0;
  end

  assign cc_acc = acc_valid && acc_write && (mm_state == MmIdle) && !acc_refused
                  && (acc_reg == OffCc) && cc_go_ok;
  assign cc_write = go_write && !acc_refused && (acc_reg == OffCc);
  assign cc_bad = (cc_new.css != 3'b000) || (cc_new.mps != 4'h0)
                  || !(cc_new.ams inside {AmsRoundRobin, AmsWrrUrgent})
                  || (cur_aqa.asqs == '0) || (cur_aqa.acqs == '0);
  assign cc_start_en = cc_write && !cur_cc.en && cc_new.en && !cur_rdy;
  assign cc_drop_refused = cc_write && cur_cc.en && !cc_new.en && !cur_rdy;

  // Controller reset and shutdown run in tnv_rst. A write that does both
  // starts the reset, which takes over the shutdown anyway. The request
  // leaves from a register, the first of the stop's registers.
  assign cc_start_shn = cc_acc && (cc_new.shn != 2'b00) && (cur_cc.shn == 2'b00);
  assign cc_seq_dis = cc_acc && cur_cc.en && !cc_new.en && cur_rdy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_req_valid <= 1'b0;
      seq_req <= '{kind: SeqDisable, fn: '0};
    end else if (!seq_req_valid || seq_req_ready) begin
      seq_req_valid <= cc_seq_dis || cc_start_shn;
      seq_req.kind <= cc_seq_dis ? SeqDisable : SeqShutdown;
      seq_req.fn <= acc_fn;
    end
  end

  // Busy level of each function: its doorbells from the output register to
  // their results, and its admin queue creation
  logic [EventCntW-1:0] fn_db_inflight[NumFn];
  logic db_res;

  assign db_res = regs_res && qres.op inside {QopSqDoorbell, QopCqDoorbell};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned f = 0; f < NumFn; f++) fn_db_inflight[f] <= '0;
    end else begin
      for (int unsigned f = 0; f < NumFn; f++) begin
        fn_db_inflight[f] <= fn_db_inflight[f] + EventCntW'(db_load && acc_fn == FnW'(f))
                             - EventCntW'(db_res && qres.tag[FnW-1:0] == FnW'(f));
      end
    end
  end

  always_comb begin
    for (int unsigned f = 0; f < NumFn; f++) begin
      regs_fn_busy[f] = (fn_db_inflight[f] != '0) || (seq_busy && seq_fn == FnW'(f));
    end
  end

  // Enable sequence, with the live map entry of its function
  assign seq_fidx = (32'(seq_fn) >= NumFn) ? '0 : FnIdxW'(seq_fn);
  assign seq_map  = fn_map[seq_fidx];

  tnv_regs_seq #(
      .Cfg(Cfg)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .start_en(cc_start_en && !cc_bad),
      .start_fn(acc_fn),
      .start_asq(cur_asq),
      .start_acq(cur_acq),
      .start_asqs(cur_aqa.asqs),
      .start_acqs(cur_aqa.acqs),
      .start_map(cur_map),
      .map(seq_map),
      .busy(seq_busy),
      .ready_done(seq_ready_done),
      .qop_want(seq_wants_qop),
      .qop_take(seq_load),
      .qop(seq_qop),
      .res_valid(regs_res),
      .qres(qres),
      .ready_set(seq_ready_set),
      .cfs_set(seq_cfs_set),
      .fn(seq_fn)
  );

  assign seq_load = seq_wants_qop && qop_free;

  // Done reports of tnv_rst
  always_comb begin
    for (int unsigned f = 0; f < NumFn; f++) begin
      done_dis[f] = seq_done_valid && (seq_done.fn == FnW'(f)) && (seq_done.kind == SeqDisable);
      done_shn[f] = seq_done_valid && (seq_done.fn == FnW'(f)) && (seq_done.kind == SeqShutdown);
      done_flr[f] = seq_done_valid && (seq_done.fn == FnW'(f)) && (seq_done.kind == SeqFlr);
    end
  end

  // Register writes and status of every function. No access reaches a
  // function in FLR, so its register reset meets no write.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned f = 0; f < NumFn; f++) begin
        cc_q[f] <= '0;
        rdy_q[f] <= 1'b0;
        cfs_q[f] <= 1'b0;
        shst_q[f] <= ShstNormal;
        aqa_q[f] <= '0;
        asq_q[f] <= '0;
        acq_q[f] <= '0;
      end
    end else begin
      if (go_write && !acc_refused && !acc_mmio && !acc_db) begin
        unique case (acc_reg)
          OffCc: begin
            cc_q[fidx] <= cc_new;
            if (cc_start_en) shst_q[fidx] <= ShstNormal;
            if (cc_new.shn != 2'b00 && cur_cc.shn == 2'b00) shst_q[fidx] <= ShstOccurring;
          end
          OffAqa:   aqa_q[fidx] <= (cur_aqa & ~wmask) | (wval & 32'h0FFF_0FFF);
          OffAsqLo: asq_q[fidx][31:12] <= (cur_asq[31:12] & ~wmask[31:12]) | wval[31:12];
          OffAsqHi: asq_q[fidx][63:32] <= (cur_asq[63:32] & ~wmask) | wval;
          OffAcqLo: acq_q[fidx][31:12] <= (cur_acq[31:12] & ~wmask[31:12]) | wval[31:12];
          OffAcqHi: acq_q[fidx][63:32] <= (cur_acq[63:32] & ~wmask) | wval;
          default:  ;
        endcase
      end

      for (int unsigned f = 0; f < NumFn; f++) begin
        if (seq_ready_set && seq_fn == FnW'(f)) rdy_q[f] <= 1'b1;

        // A refused enable is undone at once, with nothing to clear
        if (cc_drop_refused && fidx == FnIdxW'(f)) cfs_q[f] <= 1'b0;

        if (cfs_set_all || (cfs_set_valid && cfs_set_fn == FnW'(f))
            || (seq_cfs_set && seq_fn == FnW'(f))
            || (cc_start_en && cc_bad && fidx == FnIdxW'(f))) begin
          cfs_q[f] <= 1'b1;
        end

        if (done_shn[f]) shst_q[f] <= ShstComplete;

        if (done_dis[f]) begin
          rdy_q[f]  <= 1'b0;
          cfs_q[f]  <= 1'b0;
          shst_q[f] <= ShstNormal;
        end

        if (done_flr[f]) begin
          cc_q[f] <= '0;
          rdy_q[f] <= 1'b0;
          cfs_q[f] <= 1'b0;
          shst_q[f] <= ShstNormal;
          aqa_q[f] <= '0;
          asq_q[f] <= '0;
          acq_q[f] <= '0;
        end
      end
    end
  end

  // Function control outputs
  always_comb begin
    for (int unsigned f = 0; f < NumFn; f++) begin
      fn_ctl[f].en = cc_q[f].en;
      fn_ctl[f].rdy = rdy_q[f];
      fn_ctl[f].ams = cc_q[f].ams;
      fn_ctl[f].iosqes = cc_q[f].iosqes;
      fn_ctl[f].iocqes = cc_q[f].iocqes;
      fn_ctl[f].shn = cc_q[f].shn;
    end
  end

`ifndef SYNTHESIS
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rsp.b_valid && !s_axil_req.b_ready |=> s_axil_rsp.b_valid
      && $stable(
      s_axil_rsp.b_resp
  ));
  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rsp.r_valid && !s_axil_req.r_ready |=> s_axil_rsp.r_valid
      && $stable(
      s_axil_rsp.r_data
  ) && $stable(
      s_axil_rsp.r_resp
  ));
  a_aw_w_together :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rsp.aw_ready == s_axil_rsp.w_ready);
  a_one_access_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(s_axil_rsp.aw_ready && s_axil_rsp.ar_ready));
  a_qop_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      qop_valid && !qop_ready |=> qop_valid && $stable(
      qop
  ));
  a_mmio_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      mmio_valid && !mmio_ready |=> mmio_valid && $stable(
      mmio_req
  ));
  a_mmio_one_rsp :
  assert property (@(posedge clk) disable iff (!rst_n)
      mmio_rsp_valid |-> (mm_state == MmWait) || (mm_state == MmRequest && mmio_ready));
  a_event_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) ev_push |-> ev_in_ready);
  a_db_result_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_res && qres.op inside {QopSqDoorbell, QopCqDoorbell} |-> db_inflight != '0);
  a_seq_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_req_valid && !seq_req_ready |=> seq_req_valid && $stable(
      seq_req
  ));
  a_seq_req_with_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_req_valid && !$past(seq_req_valid) |-> $past(cc_write));
  a_refused_no_mmio :
  assert property (@(posedge clk) disable iff (!rst_n)
      mmio_valid && !$past(mmio_valid) |-> !$past(acc_refused));
  a_db_fn_result_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      db_res |-> fn_db_inflight[FnIdxW'(qres.tag[FnW-1:0])] != '0);
  a_single_issue :
  assert property (@(posedge clk) disable iff (!rst_n) !(db_load && seq_load));

  // The enable sequence compares the admin CQ vector once the map can no
  // longer move, so the vectors of a ready function stay put after it
  logic [NumFn-1:0] ready_settled;
  logic [NumFn-1:0] ready_settled_q;
  logic [NumFn-1:0] ready_vec_moved;
  logic [VecW-1:0] ready_vec_q[NumFn];

  always_comb begin
    for (int unsigned f = 0; f < NumFn; f++) begin
      ready_settled[f] = rdy_q[f] && !(seq_busy && seq_fn == FnW'(f));
      ready_vec_moved[f] = ready_settled[f] && ready_settled_q[f]
                           && (fn_map[f].vec_base != ready_vec_q[f]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_settled_q <= '0;
      for (int unsigned f = 0; f < NumFn; f++) ready_vec_q[f] <= '0;
    end else begin
      ready_settled_q <= ready_settled;
      for (int unsigned f = 0; f < NumFn; f++) ready_vec_q[f] <= fn_map[f].vec_base;
    end
  end

  a_ready_vec_stable :
  assert property (@(posedge clk) disable iff (!rst_n) ready_vec_moved == '0)
  else $error("vector base moved for ready functions %b", $sampled(ready_vec_moved));
  a_db_value_unmasked :
  assert property (@(posedge clk) disable iff (!rst_n)
      db_load |=> qop.value == $past(acc_data[QptrW-1:0]));
`endif

endmodule
