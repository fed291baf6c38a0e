// Directed test of the tnv_cmd checks, fused pairing and CONSUME
module tb_cmd;
  import tnv_pkg::*;

  localparam tnv_cfg_t Cfg = TNV_CLIENT;
  localparam int unsigned Watchdog = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  tnv_fn_ctl_t fn_ctl[Cfg.num_fn];
  logic [Cfg.num_fn-1:0] ctrl_reset;
  tnv_arb_weights_t arb_weights[Cfg.num_fn];
  logic sqe_valid;
  logic sqe_ready;
  tnv_hrd_beat_t sqe_beat;
  logic qop_valid;
  logic qop_ready;
  tnv_qop_t qop;
  logic qres_valid;
  tnv_qres_t qres;
  logic [1:0] tag_return;
  logic refetch_valid;
  logic refetch_ready;
  tnv_fetch_req_t refetch_req;
  logic be_cmd_valid;
  logic be_cmd_ready;
  tnv_be_cmd_t be_cmd;
  logic grant_valid;
  logic grant_ready;
  tnv_grant_t grant;
  logic xfer_valid;
  logic xfer_ready;
  tnv_xfer_t xfer;
  logic cpl_valid;
  logic cpl_ready;
  tnv_cpl_req_t cpl_req;
  logic tagtab_valid;
  tnv_tagtab_t tagtab;
  logic tag_free_valid;
  logic [TagW-1:0] tag_free;
  logic reg_event_valid;
  logic reg_event_ready;
  tnv_event_t reg_event;
  logic fw_event_valid;
  logic fw_event_ready;
  tnv_event_t fw_event;
  logic ns_wr_valid;
  tnv_be_ns_t ns_wr;

  tnv_cmd #(
      .Cfg(Cfg)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .fn_ctl(fn_ctl),
      .ctrl_reset(ctrl_reset),
      .arb_weights(arb_weights),
      .sqe_valid(sqe_valid),
      .sqe_ready(sqe_ready),
      .sqe_beat(sqe_beat),
      .qop_valid(qop_valid),
      .qop_ready(qop_ready),
      .qop(qop),
      .qres_valid(qres_valid),
      .qres(qres),
      .tag_return(tag_return),
      .refetch_valid(refetch_valid),
      .refetch_ready(refetch_ready),
      .refetch_req(refetch_req),
      .be_cmd_valid(be_cmd_valid),
      .be_cmd_ready(be_cmd_ready),
      .be_cmd(be_cmd),
      .grant_valid(grant_valid),
      .grant_ready(grant_ready),
      .grant(grant),
      .xfer_valid(xfer_valid),
      .xfer_ready(xfer_ready),
      .xfer(xfer),
      .cpl_valid(cpl_valid),
      .cpl_ready(cpl_ready),
      .cpl_req(cpl_req),
      .tagtab_valid(tagtab_valid),
      .tagtab(tagtab),
      .tag_free_valid(tag_free_valid),
      .tag_free(tag_free),
      .reg_event_valid(reg_event_valid),
      .reg_event_ready(reg_event_ready),
      .reg_event(reg_event),
      .fw_event_valid(fw_event_valid),
      .fw_event_ready(fw_event_ready),
      .fw_event(fw_event),
      .ns_wr_valid(ns_wr_valid),
      .ns_wr(ns_wr)
  );

  int passed = 0;
  int failed = 0;

  // Output monitors
  tnv_be_cmd_t be_seen[$];
  tnv_cpl_req_t cpl_seen[$];
  tnv_qop_t qop_seen[$];
  tnv_tagtab_t tagtab_seen[$];
  int credits = 0;
  int fetched = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (be_cmd_valid && be_cmd_ready) be_seen.push_back(be_cmd);
      if (cpl_valid && cpl_ready) cpl_seen.push_back(cpl_req);
      if (qop_valid && qop_ready) qop_seen.push_back(qop);
      if (tagtab_valid) tagtab_seen.push_back(tagtab);
      credits += int'(tag_return);
    end
  end

  initial begin
    int cycles;
    cycles = 0;
    while (cycles < Watchdog) begin
      @(posedge clk);
      cycles++;
    end
    $fatal(1, "tb_cmd: watchdog expired after %0d cycles", Watchdog);
  end

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("tb_cmd: %s", what);
    end
  endtask

  task automatic idle(input int n);
    repeat (n) @(posedge clk);
  endtask

  // A FETCH result of count SQEs of SQ sq from slot, as tnv_qctx reports it
  task automatic fetch_result(input int sq, input int slot, input int count, input int avail);
    @(negedge clk);
    qres_valid = 1'b1;
    qres = '0;
    qres.src = QsrcArb;
    qres.op = QopFetch;
    qres.sq = QidW'(sq);
    qres.cq = QidW'(sq);
    qres.count = QcntW'(count);
    qres.slot = QptrW'(slot);
    qres.addr = 64'h1_0000 + 64'(slot * 64);
    qres.sq_avail = QcntW'(avail);
    fetched += count;
    @(negedge clk);
    qres_valid = 1'b0;
  endtask

  task automatic send_sqe(input int sq, input int slot, input tnv_sqe_t sqe);
    tnv_fetch_ctx_t ctx;
    ctx = '0;
    ctx.sq = QidW'(sq);
    ctx.slot = QptrW'(slot);
    @(negedge clk);
    sqe_valid = 1'b1;
    sqe_beat = '0;
    sqe_beat.ctx = CtxW'(ctx);
    sqe_beat.data = DataW'(sqe);
    sqe_beat.byte_count = 7'd64;
    do @(posedge clk); while (!sqe_ready);
    @(negedge clk);
    sqe_valid = 1'b0;
  endtask

  function automatic tnv_sqe_t io_sqe(input logic [7:0] opc, input logic [15:0] cid,
                                      input logic [31:0] nsid, input logic [63:0] slba,
                                      input logic [15:0] nlb);
    tnv_sqe_t sqe;
    sqe = '0;
    sqe.opc = opc;
    sqe.cid = cid;
    sqe.nsid = nsid;
    sqe.cdw10 = slba[31:0];
    sqe.cdw11 = slba[63:32];
    sqe.cdw12 = {16'h0, nlb};
    sqe.dptr1 = 64'h2000_0000;
    return sqe;
  endfunction

  // One SQE alone in a fetch; returns once every output has settled
  task automatic run_one(input tnv_sqe_t sqe, input int slot);
    fetch_result(1, slot, 1, 5);
    send_sqe(1, slot, sqe);
    idle(12);
  endtask

  task automatic expect_cpl(input string name, input logic [2:0] sct, input logic [7:0] sc);
    check(cpl_seen.size() == 1, $sformatf("%s: %0d completions", name, cpl_seen.size()));
    if (cpl_seen.size() == 1) begin
      check(cpl_seen[0].status.sct == sct && cpl_seen[0].status.sc == sc, $sformatf(
            "%s: status %0h/%02h", name, cpl_seen[0].status.sct, cpl_seen[0].status.sc));
      check(cpl_seen[0].has_tag, $sformatf("%s: completion without tag", name));
    end
    check(be_seen.size() == 0, $sformatf("%s: back-end command sent", name));
    be_seen.delete();
    cpl_seen.delete();
  endtask

  task automatic free_all_tags();
    foreach (tagtab_seen[i]) begin
      @(negedge clk);
      tag_free_valid = 1'b1;
      tag_free = tagtab_seen[i].tag;
      @(negedge clk);
      tag_free_valid = 1'b0;
    end
    tagtab_seen.delete();
  endtask

  initial begin
    tnv_sqe_t sqe;
    tnv_sqe_t second;
    int slot;
    slot = 0;

    fn_ctl[0] = '0;
    fn_ctl[0].en = 1'b1;
    fn_ctl[0].rdy = 1'b1;
    fn_ctl[0].iosqes = 4'd6;
    fn_ctl[0].iocqes = 4'd4;
    ctrl_reset = '0;
    sqe_valid = 1'b0;
    sqe_beat = '0;
    qop_ready = 1'b1;
    qres_valid = 1'b0;
    qres = '0;
    refetch_ready = 1'b1;
    be_cmd_ready = 1'b1;
    grant_valid = 1'b0;
    grant = '0;
    xfer_ready = 1'b1;
    cpl_ready = 1'b1;
    tag_free_valid = 1'b0;
    tag_free = '0;
    reg_event_valid = 1'b0;
    reg_event = '0;
    fw_event_valid = 1'b0;
    fw_event = '0;
    ns_wr_valid = 1'b0;
    ns_wr = '0;

    idle(3);
    rst_n = 1'b1;
    idle(3);

    // Namespace 1: 1,000 blocks of 512 bytes, attached to function 0
    @(negedge clk);
    ns_wr_valid = 1'b1;
    ns_wr.ns_index = '0;
    ns_wr.valid = 1'b1;
    ns_wr.nsze = 64'd1000;
    ns_wr.lbaf.lbads = 4'd9;
    ns_wr.attach = 32'h1;
    @(negedge clk);
    ns_wr_valid = 1'b0;

    // Good Read of 8 blocks
    run_one(io_sqe(OpcRead, 16'h11, 32'd1, 64'd0, 16'd7), slot++);
    check(be_seen.size() == 1, "read: no back-end command");
    if (be_seen.size() == 1) begin
      check(
          be_seen[0].xfer && be_seen[0].xfer_len == 32'd4096 && !be_seen[0].admin
            && !be_seen[0].linked,
          "read: command fields");
      check(
          tagtab_seen.size() == 1 && tagtab_seen[0].tag == be_seen[0].tag
            && tagtab_seen[0].cid == 16'h11 && tagtab_seen[0].sq == QidW'(1),
          "read: tag table");
    end
    check(cpl_seen.size() == 0, "read: completed at decode");
    check(
        qop_seen.size() == 1 && qop_seen[0].op == QopConsume && qop_seen[0].value == 16'd1
          && qop_seen[0].sq == QidW'(1),
        "read: CONSUME");
    be_seen.delete();
    qop_seen.delete();

    // Check failures, one at a time
    run_one(io_sqe(8'h7F, 16'h12, 32'd1, 64'd0, 16'd0), slot++);
    expect_cpl("opcode", SctGeneric, ScInvalidOpcode);
    sqe = io_sqe(OpcRead, 16'h13, 32'd1, 64'd0, 16'd0);
    sqe.fuse = 2'b11;
    run_one(sqe, slot++);
    expect_cpl("fuse 11b", SctGeneric, ScInvalidField);
    run_one(io_sqe(OpcRead, 16'h14, 32'd0, 64'd0, 16'd0), slot++);
    expect_cpl("nsid 0", SctGeneric, ScInvalidNamespace);
    run_one(io_sqe(OpcRead, 16'h15, 32'hFFFF_FFFF, 64'd0, 16'd0), slot++);
    expect_cpl("nsid all on read", SctGeneric, ScInvalidNamespace);
    run_one(io_sqe(OpcRead, 16'h16, 32'd2, 64'd0, 16'd0), slot++);
    expect_cpl("inactive namespace", SctGeneric, ScInvalidNamespace);
    run_one(io_sqe(OpcRead, 16'h17, 32'd1, 64'd0, 16'd512), slot++);
    expect_cpl("mdts", SctGeneric, ScInvalidField);
    sqe = io_sqe(OpcWrite, 16'h18, 32'd1, 64'd0, 16'd0);
    sqe.dptr1 = 64'h2000_0002;
    run_one(sqe, slot++);
    expect_cpl("prp offset", SctGeneric, ScInvalidPrpOffset);
    run_one(io_sqe(OpcRead, 16'h19, 32'd1, 64'd996, 16'd3), slot++);
    check(be_seen.size() == 1 && cpl_seen.size() == 0, "last blocks in range");
    be_seen.delete();
    run_one(io_sqe(OpcRead, 16'h1A, 32'd1, 64'd997, 16'd3), slot++);
    expect_cpl("lba range", SctGeneric, ScLbaOutOfRange);
    sqe = io_sqe(8'h7F, 16'h1B, 32'd0, 64'd0, 16'd0);
    sqe.fuse = 2'b11;
    run_one(sqe, slot++);
    expect_cpl("opcode before fuse", SctGeneric, ScInvalidOpcode);

    // Flush to every namespace and Write Zeroes past MDTS are accepted
    run_one(io_sqe(OpcFlush, 16'h1C, 32'hFFFF_FFFF, 64'd0, 16'd0), slot++);
    check(be_seen.size() == 1 && cpl_seen.size() == 0 && !be_seen[0].xfer, "flush all");
    be_seen.delete();
    run_one(io_sqe(OpcWriteZeroes, 16'h1D, 32'd1, 64'd0, 16'd900), slot++);
    check(be_seen.size() == 1 && cpl_seen.size() == 0 && be_seen[0].xfer_len == '0, "write zeroes");
    be_seen.delete();
    qop_seen.delete();
    free_all_tags();

    // Fused pair inside one fetch
    sqe = io_sqe(OpcCompare, 16'h21, 32'd1, 64'd10, 16'd0);
    sqe.fuse = FuseFirst;
    second = io_sqe(OpcWrite, 16'h22, 32'd1, 64'd10, 16'd0);
    second.fuse = FuseSecond;
    fetch_result(1, slot, 2, 3);
    send_sqe(1, slot, sqe);
    send_sqe(1, slot + 1, second);
    slot += 2;
    idle(15);
    check(be_seen.size() == 2 && cpl_seen.size() == 0, "pair: two commands");
    if (be_seen.size() == 2) begin
      check(be_seen[0].sqe.opc == OpcCompare && be_seen[1].sqe.opc == OpcWrite,
            "pair: Compare first");
      check(
          be_seen[0].linked && be_seen[1].linked && be_seen[0].link_tag == be_seen[1].tag
            && be_seen[1].link_tag == be_seen[0].tag,
          "pair: links");
    end
    check(qop_seen.size() == 1 && qop_seen[0].value == 16'd2, "pair: CONSUME of two");
    be_seen.delete();
    qop_seen.delete();

    // Fused first as the last entry below the tail
    sqe.cid = 16'h23;
    fetch_result(1, slot, 1, 0);
    send_sqe(1, slot++, sqe);
    idle(12);
    expect_cpl("first at tail", SctGeneric, ScAbortMissingFused);

    // Second without its first
    second.cid = 16'h24;
    run_one(second, slot++);
    expect_cpl("second alone", SctGeneric, ScAbortMissingFused);

    // Pair whose Write fails a check: Compare gets Failed Fused
    sqe.cid = 16'h25;
    second = io_sqe(OpcWrite, 16'h26, 32'd1, 64'd999, 16'd3);
    second.fuse = FuseSecond;
    fetch_result(1, slot, 2, 3);
    send_sqe(1, slot, sqe);
    send_sqe(1, slot + 1, second);
    slot += 2;
    idle(15);
    check(cpl_seen.size() == 2 && be_seen.size() == 0, "failed pair: two completions");
    if (cpl_seen.size() == 2) begin
      check(
          (cpl_seen[0].status.sc == ScAbortFailedFused && cpl_seen[1].status.sc == ScLbaOutOfRange)
            || (cpl_seen[1].status.sc == ScAbortFailedFused
                && cpl_seen[0].status.sc == ScLbaOutOfRange),
          "failed pair: statuses");
    end
    cpl_seen.delete();
    be_seen.delete();

    // Fused first at a fetch end with entries left: REWIND, then drop
    sqe.cid = 16'h27;
    qop_seen.delete();
    fetch_result(1, slot, 1, 4);
    send_sqe(1, slot, sqe);
    idle(8);
    check(qop_seen.size() == 1 && qop_seen[0].op == QopRewind && qop_seen[0].value == QptrW'(slot),
          "rewind requested");
    if (qop_seen.size() >= 1) begin
      @(negedge clk);
      qres_valid = 1'b1;
      qres = '0;
      qres.src = QsrcCmd;
      qres.op = QopRewind;
      qres.err = QerrNone;
      qres.sq = QidW'(1);
      qres.tag = qop_seen[0].tag;
      @(negedge clk);
      qres_valid = 1'b0;
    end
    idle(10);
    check(cpl_seen.size() == 0 && be_seen.size() == 0, "rewound Compare left quietly");
    // The unit frees the dropped Compare's tag itself
    if (tagtab_seen.size() > 0) void'(tagtab_seen.pop_back());
    check(qop_seen.size() == 1, "no CONSUME for a rewound slot");
    qop_seen.delete();

    // Credits: every fetched SQE that took no tag or whose tag came back
    free_all_tags();
    idle(10);
    check(credits == fetched, $sformatf("credits %0d for %0d SQEs", credits, fetched));

    $display("tb_cmd: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_cmd: failures");
    $finish;
  end

endmodule
