// FLR window and Abort timing tests

  // FLR_DONE held in the block while be_req is low: the function stays in FLR
  // until the back end takes FLR_DONE, and an access meanwhile gets SLVERR
  task t_flr_done_window();
    tb_axil_op op;
    longint unsigned t0, t_release;
    bit [31:0] aqa;
    start();
    io_queues(1, 16, 16);
    traffic(8, 1, 8192);

    be.send_fn_message(tnv_pkg::BeFlrRequest, 0);
    t0 = now();
    while (!be.t_flush_done.exists(0) && now() - t0 < 20000) @(posedge vif.clk);
    check(be.t_flush_done.exists(0), "no FLUSH_DONE in the FLR");
    be_req_hold = 1;
    // FLR_DONE follows FLUSH_DONE by some tens of cycles, and then waits
    wait_cycles(2000);
    check(!be.t_flr_done.exists(0), "FLR_DONE taken while be_req was held");
    access(0, 0, RegCsts, 0, op);
    check(op.resp == tnv_pkg::AxiRespSlverr && op.data == 0,
          $sformatf("read of CSTS while FLR_DONE waits on be_req answered %0d data %08h, expected SLVERR", op.resp,
                    op.data));
    access(0, 1, RegAqa, 32'h0007_0007, op);
    check(op.resp == tnv_pkg::AxiRespSlverr, $sformatf(
          "write of AQA while FLR_DONE waits on be_req answered %0d, expected SLVERR", op.resp));

    t_release = now();
    be_req_hold = 0;
    while (!be.t_flr_done.exists(0) && now() - t_release < 1000) @(posedge vif.clk);
    check(be.t_flr_done.exists(0) && be.t_flr_done[0] - t_release < 20,
          "FLR_DONE was not waiting on be_req when it was released");
    access(0, 0, RegCsts, 0, op);
    check(op.resp == tnv_pkg::AxiRespOkay && op.data == 0,
          $sformatf("read of CSTS after FLR_DONE answered %0d data %08h, expected OKAY and 0", op.resp, op.data));
    aqa = 0;
    check_reset_values(host, "after FLR", aqa);
    disarm_reset(0);
    host.forget_all();
    host.msix_masked.delete();

    host.msix_off = 1;
    host.enable(32, 32);
    host.setup_msix(17);
    msix_control(1, 0);
    host.msix_off = 0;
    io_queues(1, 16, 16);
    traffic(20, 1, 8192);
    finish_checks();
  endtask

  // An Abort of a command that the block executes itself, here the Abort
  // naming its own CID, answers not aborted about as fast as an Abort that
  // names no command
  task t_abort_local();
    tb_cmd ab;
    longint unsigned t_none, t_self;
    start();
    io_queues(1, 16, 16);
    ab = abort_cmd(1, 16'hAB00, 0);
    admin(ab);
    t_none = ab.t_done - ab.t_doorbell;
    ab = abort_cmd(0, 16'hAB01, 0);
    ab.fixed_cid = 1;
    ab.sqe.cid = 16'hAB01;
    admin(ab);
    t_self = ab.t_done - ab.t_doorbell;
    note($sformatf("Abort of no command completed %0d cycles after its doorbell, of itself %0d", t_none, t_self));
    check(t_self <= t_none + 50, $sformatf("Abort of itself took %0d cycles, %0d more than one of no command", t_self,
                                           t_self - t_none));
    traffic(8, 1, 8192);
    finish_checks();
  endtask
