// Tests of tb_rst

  // Controller reset with traffic in flight: steps 1 to 6 in order
  task automatic t_disable_steps(input int f);
    longint taken;
    longint dropped;
    int fails_at_start;
    fails_at_start = checks_failed;
    clear_records();
    set_busy(f, 1, 1, 1, 0, 1);
    request(SeqDisable, f);
    taken = req_taken_at;
    repeat (3) @(posedge clk);
    check(stop_rose_at[f] == taken + 1, $sformatf("fn_stop rose %0d cycles after the request",
                                                   stop_rose_at[f] - taken));
    check(gate_rose_at[f] == taken + 1, $sformatf("fn_gate rose %0d cycles after the request",
                                                   gate_rose_at[f] - taken));
    check(fn_quiesce[f] && !fn_flr[f], "quiesce without FLR");
    check(ctrl_resets[f] == 1, $sformatf("%0d ctrl_reset pulses", ctrl_resets[f]));
    repeat (200) @(posedge clk);
    check(count_msgs(BeFlush, f) == 0, "no FLUSH while a granted tag waits for TRANSFER_DONE");

    // A short dip of the levels is not the end of the transfers
    set_busy(f, 1, 0, 1, 0, 0);
    repeat (QuietCycles / 2) @(posedge clk);
    set_busy(f, 1, 1, 1, 0, 1);
    repeat (100) @(posedge clk);
    check(count_msgs(BeFlush, f) == 0, "no FLUSH after a dip shorter than the quiet window");

    // Every TRANSFER_DONE sent, but a host transaction still has no response
    set_busy(f, 1, 0, 1, 0, 1);
    repeat (100) @(posedge clk);
    check(count_msgs(BeFlush, f) == 0, "no FLUSH while a host transaction is outstanding");

    set_busy(f, 1, 0, 1, 0, 0);
    dropped = cycle;
    wait_msg(BeFlush, f, 200);
    if (msgs.size() > 0) begin
      check(msgs[0].at - dropped >= QuietCycles, $sformatf("FLUSH %0d cycles after the drain",
                                                           msgs[0].at - dropped));
    end
    repeat (200) @(posedge clk);
    check(clears.num() == 0, "no queue cleared while tags are held");
    check(dones.size() == 0, "no done report while tags are held");
    set_busy(f, 0, 0, 0, 0, 0);
    wait_done(f, 2000);
    check(dones.size() == 1 && dones[0].kind == SeqDisable && dones[0].fn == f,
          "one disable done report");
    check_clears(f, "disable");
    if (dones.size() > 0) check(last_clear_at < dones[0].at, "queues cleared before RDY falls");
    repeat (3) @(posedge clk);
    check(!fn_stop[f] && !fn_quiesce[f] && !fn_gate[f], "levels fall at the end");
    check(count_msgs(BeFlush, f) == 1, "one FLUSH");
    finish_test($sformatf("disable_steps_fn%0d", f), fails_at_start);
  endtask

  // Shutdown waits for the function to empty, and SHST completes only at
  // SHUTDOWN_DONE
  task automatic t_shutdown(input int f);
    longint sent;
    int fails_at_start;
    fails_at_start = checks_failed;
    clear_records();
    set_busy(f, 1, 0, 1, 1, 0);
    request(SeqShutdown, f);
    repeat (3) @(posedge clk);
    check(fn_quiesce[f] && !fn_stop[f] && !fn_gate[f] && !fn_flr[f], "shutdown only quiesces");
    check(ctrl_resets[f] == 0, "no ctrl_reset for a shutdown");
    repeat (200) @(posedge clk);
    check(count_msgs(BeShutdown, f) == 0, "no SHUTDOWN while commands are in flight");
    set_busy(f, 0, 0, 0, 0, 0);
    wait_msg(BeShutdown, f, 200);
    check(dones.size() == 0, "no done report before SHUTDOWN_DONE");
    sent = msgs.size() > 0 ? msgs[0].at : 0;
    wait_done(f, 500);
    check(dones.size() == 1 && dones[0].kind == SeqShutdown, "one shutdown done report");
    if (dones.size() > 0) begin
      check(dones[0].at >= sent + shutdown_delay, "done report follows SHUTDOWN_DONE");
    end
    check(count_msgs(BeFlush, f) == 0 && clears.num() == 0, "a shutdown clears nothing");
    repeat (50) @(posedge clk);
    check(fn_quiesce[f], "fetch stays stopped after the shutdown");
    fn_ctl[f].en = 1'b0;
    repeat (5) @(posedge clk);
    check(fn_quiesce[f], "still stopped while EN is 0");
    fn_ctl[f].en = 1'b1;
    repeat (3) @(posedge clk);
    check(!fn_quiesce[f], "the next enable lets fetch run again");

    // With nothing in flight, SHUTDOWN follows within the quiet window
    clear_records();
    request(SeqShutdown, f);
    wait_msg(BeShutdown, f, QuietCycles + 10);
    wait_done(f, 500);
    request(SeqDisable, f);
    wait_done(f, 2000);
    check(dones.size() == 2 && dones[1].kind == SeqDisable, "disable after a shutdown");
    repeat (3) @(posedge clk);
    check(!fn_quiesce[f], "a reset ends the stop after a shutdown");

    // An enable while the shutdown still waits for SHUTDOWN_DONE lets fetch
    // run at once, and the late SHUTDOWN_DONE reports nothing
    clear_records();
    hold_shutdown_done = 1'b1;
    fn_ctl[f].en = 1'b0;
    request(SeqShutdown, f);
    wait_msg(BeShutdown, f, QuietCycles + 10);
    fn_ctl[f].en = 1'b1;
    repeat (3) @(posedge clk);
    check(!fn_quiesce[f], "an enable during the shutdown lets fetch run");
    hold_shutdown_done = 1'b0;
    repeat (100) @(posedge clk);
    check(dones.size() == 0, "no shutdown report after the enable");
    check(!fn_quiesce[f] && !fn_stop[f], "fetch still runs after SHUTDOWN_DONE");
    request(SeqShutdown, f);
    wait_done(f, 500);
    check(dones.size() == 1 && dones[0].kind == SeqShutdown, "the next shutdown runs as usual");
    request(SeqDisable, f);
    wait_done(f, 2000);
    finish_test($sformatf("shutdown_fn%0d", f), fails_at_start);
  endtask

  // A reset that starts while SHUTDOWN is out takes over, and reports only
  // once SHUTDOWN_DONE has come back
  task automatic t_reset_during_shutdown(input int f);
    int fails_at_start;
    fails_at_start = checks_failed;
    clear_records();
    hold_shutdown_done = 1'b1;
    request(SeqShutdown, f);
    wait_msg(BeShutdown, f, 100);
    request(SeqDisable, f);
    repeat (3) @(posedge clk);
    check(fn_stop[f] && ctrl_resets[f] == 1, "reset starts during the shutdown");
    wait_msg(BeFlush, f, 200);
    repeat (400) @(posedge clk);
    check_clears(f, "reset during shutdown");
    check(dones.size() == 0, "the reset waits for SHUTDOWN_DONE");
    check(fn_stop[f], "still stopped while SHUTDOWN_DONE is out");
    hold_shutdown_done = 1'b0;
    wait_done(f, 200);
    repeat (5) @(posedge clk);
    check(dones.size() == 1 && dones[0].kind == SeqDisable, "one disable report, no shutdown report");
    check(!fn_quiesce[f], "quiesce ends with the reset");

    // A reset before SHUTDOWN went out sends none
    clear_records();
    set_busy(f, 1, 0, 0, 0, 0);
    request(SeqShutdown, f);
    repeat (20) @(posedge clk);
    request(SeqDisable, f);
    set_busy(f, 0, 0, 0, 0, 0);
    wait_done(f, 2000);
    repeat (50) @(posedge clk);
    check(count_msgs(BeShutdown, f) == 0, "no SHUTDOWN once the reset took over");
    check(dones.size() == 1 && dones[0].kind == SeqDisable, "disable report only");

    // A shutdown asked for during a reset changes nothing
    clear_records();
    set_busy(f, 0, 1, 0, 0, 0);
    request(SeqDisable, f);
    request(SeqShutdown, f);
    set_busy(f, 0, 0, 0, 0, 0);
    wait_done(f, 2000);
    repeat (50) @(posedge clk);
    check(count_msgs(BeShutdown, f) == 0 && dones.size() == 1, "shutdown during a reset ignored");
    finish_test($sformatf("reset_during_shutdown_fn%0d", f), fails_at_start);
  endtask

  // FLR: the controller reset steps, the register reset, tnv_cpl's clear,
  // then FLR_DONE; a second FLR_REQUEST meanwhile is ignored
  task automatic t_flr(input int f);
    int fails_at_start;
    int k;
    fails_at_start = checks_failed;
    clear_records();
    flr_clear_cycles = 40;
    set_busy(f, 0, 1, 1, 0, 1);
    send_flr(f);
    repeat (2) @(posedge clk);
    check(flr_rose_at[f] == flr_evt_at[f] + 1, $sformatf("fn_flr rose %0d cycles after FLR_REQUEST",
                                                         flr_rose_at[f] - flr_evt_at[f]));
    check(fn_stop[f] && ctrl_resets[f] == 1, "FLR stops the function");
    send_flr(f);
    repeat (3) @(posedge clk);
    check(ctrl_resets[f] == 1, "a second FLR_REQUEST is ignored");
    set_busy(f, 0, 0, 0, 0, 0);
    wait_done(f, 2000);
    check(dones.size() == 1 && dones[0].kind == SeqFlr, "one FLR done report");
    check_clears(f, "FLR");
    check(fn_flr[f], "FLR continues after the register reset");
    wait_msg(BeFlrDone, f, 500);
    k = -1;
    foreach (msgs[i]) if (msgs[i].kind == BeFlrDone) k = i;
    if (k >= 0 && dones.size() > 0) begin
      check(msgs[k].at >= dones[0].at + longint'(flr_clear_cycles),
            "FLR_DONE waits for the MSI-X clear");
      while (flr_done_at <= msgs[k].at) @(posedge clk);
      repeat (2) @(posedge clk);
      check(flr_fell_at[f] == flr_done_at + 1, $sformatf(
            "fn_flr fell %0d cycles after FLR_DONE left on be_req", flr_fell_at[f] - flr_done_at));
    end
    repeat (100) @(posedge clk);
    check(count_msgs(BeFlush, f) == 1 && count_msgs(BeFlrDone, f) == 1, "one FLUSH, one FLR_DONE");
    check(!fn_stop[f] && !fn_flr[f] && !fn_quiesce[f], "levels fall after FLR_DONE");

    // FLR of a function that was never enabled runs every step too
    clear_records();
    fn_ctl[f] = '0;
    send_flr(f);
    wait_msg(BeFlrDone, f, 2000);
    wait_flr_end(f);
    check(count_msgs(BeFlush, f) == 1 && dones.size() == 1, "FLR of a disabled function");
    check_clears(f, "FLR when disabled");
    fn_ctl[f] = '{en: 1'b1, rdy: 1'b1, ams: '0, iosqes: 4'd6, iocqes: 4'd4, shn: '0};
    finish_test($sformatf("flr_fn%0d", f), fails_at_start);
  endtask

  // An FLR during a controller reset turns it into the FLR
  task automatic t_flr_during_disable(input int f);
    int fails_at_start;
    fails_at_start = checks_failed;
    clear_records();
    set_busy(f, 1, 1, 1, 0, 1);
    request(SeqDisable, f);
    repeat (30) @(posedge clk);
    send_flr(f);
    repeat (2) @(posedge clk);
    check(fn_flr[f] && ctrl_resets[f] == 2, "FLR taken during the reset");
    set_busy(f, 0, 0, 0, 0, 0);
    wait_msg(BeFlrDone, f, 3000);
    wait_flr_end(f);
    repeat (20) @(posedge clk);
    check(dones.size() == 1 && dones[0].kind == SeqFlr, "one FLR report, no disable report");
    check(count_msgs(BeFlush, f) == 1, "one FLUSH");
    check_clears(f, "FLR during disable");
    finish_test($sformatf("flr_during_disable_fn%0d", f), fails_at_start);
  endtask

  // FLR_REQUEST swept over the end of a controller reset. One that reaches
  // tnv_rst in the cycle the reset's done report is granted turns the reset
  // into the FLR: no Disable report, one FLR report, FLR_DONE.
  task automatic t_flr_at_done(input int f);
    int fails_at_start;
    int span;
    int hits;
    longint t_req;
    fails_at_start = checks_failed;
    msg_ready_pct = 100;
    qop_ready_pct = 100;
    flr_clear_cycles = 0;
    set_busy(f, 0, 0, 0, 0, 0);

    // Calibration: request to done report of an idle function
    clear_records();
    request(SeqDisable, f);
    t_req = req_taken_at;
    wait_done(f, 3000);
    span = (dones.size() > 0) ? int'(dones[$].at - t_req) : 0;
    check(span > 10, $sformatf("calibration reset took %0d cycles", span));

    hits = 0;
    for (int k = span - 6; k <= span + 1; k++) begin
      clear_records();
      request(SeqDisable, f);
      t_req = req_taken_at;
      while (cycle < t_req + k - 1) @(posedge clk);
      send_flr(f);
      if (flr_evt_at[f] == done_entered_at[f]) hits++;
      wait_msg(BeFlrDone, f, 3000);
      wait_flr_end(f);
      repeat (10) @(posedge clk);
      check(dones.size() > 0 && dones[$].kind == SeqFlr && dones[$].fn == f, $sformatf(
            "offset %0d: the sequence did not end with an FLR report", k));
    end
    check(hits > 0, "no round put FLR_REQUEST on the done report's grant");
    msg_ready_pct = 70;
    qop_ready_pct = 70;
    finish_test($sformatf("flr_at_done_fn%0d", f), fails_at_start);
  endtask

  // Two functions reset at once keep to their own queues and messages
  task automatic t_two_functions();
    int fails_at_start;
    int total;
    fails_at_start = checks_failed;
    clear_records();
    set_busy(0, 0, 1, 0, 0, 0);
    set_busy(OtherFn, 0, 1, 0, 0, 0);
    request(SeqDisable, 0);
    request(SeqDisable, OtherFn);
    set_busy(OtherFn, 0, 0, 0, 0, 0);
    wait_done(OtherFn, 2000);
    check(dones.size() == 1 && dones[0].fn == OtherFn, "the idle function finishes first");
    check(fn_stop[0] && !fn_stop[OtherFn], "the other function still drains");
    set_busy(0, 0, 0, 0, 0, 0);
    wait_done(0, 2000);
    total = 0;
    for (int i = 0; i <= io_count(0); i++) begin
      check(clears.exists(global_q(0, i)), $sformatf("queue %0d of function 0 cleared", i));
    end
    for (int i = 0; i <= io_count(OtherFn); i++) begin
      check(clears.exists(global_q(OtherFn, i)),
            $sformatf("queue %0d of function %0d cleared", i, OtherFn));
    end
    foreach (clears[q]) total += clears[q];
    check(total == 2 * (io_count(0) + 1) + 2 * (io_count(OtherFn) + 1),
          $sformatf("%0d clears for two functions", total));
    check(count_msgs(BeFlush, 0) == 1 && count_msgs(BeFlush, OtherFn) == 1, "one FLUSH each");
    finish_test("two_functions", fails_at_start);
  endtask

  // Abort: candidates come from the hash and are confirmed in the tag table
  task automatic t_abort();
    tnv_kill_rsp_t rsp;
    int fails_at_start;
    int f;
    int sq;
    int sq2;
    f = OtherFn;
    sq = global_q(f, 2);
    sq2 = global_q(f, 7);
    fails_at_start = checks_failed;
    kill_tags_seen.delete();
    // Same hash: CID bytes swapped, and another SQ with the low byte moved
    tag_alloc(10, f, sq, 16'h1234);
    tag_alloc(11, f, sq, 16'h3412);
    tag_alloc(12, f, sq2, 16'h1234 ^ 16'(sq ^ sq2));
    tag_alloc(NumTags - 1, f, global_q(f, 3), 16'h0042);
    kill_res[10] = KillMarked;
    kill(KillAbort, f, sq, 16'h1234, rsp);
    check(rsp.kind == KillAbort && rsp.hit, "Abort of a marked target hits");
    check(kill_tags_seen.num() == 1 && kill_tags_seen.exists(10) && kill_tags_seen[10] == 1,
          "only the target is killed");
    if (kill_status_seen.exists(10)) begin
      check(kill_status_seen[10].sct == SctGeneric && kill_status_seen[10].sc == ScAbortRequested
            && !kill_status_seen[10].dnr, "Command Abort Requested");
    end
    finish_test("abort_hit", fails_at_start);

    fails_at_start = checks_failed;
    kill_tags_seen.delete();
    kill_res[11] = KillLate;
    kill(KillAbort, f, sq, 16'h3412, rsp);
    check(rsp.kind == KillAbort && !rsp.hit, "Abort of a late target misses");
    check(kill_tags_seen.num() == 1 && kill_tags_seen.exists(11), "the late target was asked");
    kill_tags_seen.delete();
    kill_res[NumTags-1] = KillMarked;
    kill(KillAbort, f, global_q(f, 3), 16'h0042, rsp);
    check(rsp.hit && kill_tags_seen.exists(NumTags - 1), "the last tag is found");
    finish_test("abort_late", fails_at_start);

    // The back end does not know the command yet: asked again until it does
    fails_at_start = checks_failed;
    kill_tags_seen.delete();
    tag_alloc(20, f, sq, 16'h0777);
    kill_unknown[20] = 3;
    kill_res[20] = KillMarked;
    kill(KillAbort, f, sq, 16'h0777, rsp);
    check(rsp.hit, "Abort hits after the retries");
    check(kill_tags_seen.exists(20) && kill_tags_seen[20] == 4,
          $sformatf("tag asked %0d times", kill_tags_seen.exists(20) ? kill_tags_seen[20] : 0));
    finish_test("abort_unknown_retry", fails_at_start);

    // A tag freed while its retry waits ends the search
    fails_at_start = checks_failed;
    kill_tags_seen.delete();
    tag_alloc(21, f, sq, 16'h0888);
    kill_unknown[21] = 1000000;
    fork
      kill(KillAbort, f, sq, 16'h0888, rsp);
      begin
        repeat (100) @(posedge clk);
        tag_release(21);
      end
    join
    check(!rsp.hit, "Abort of a command that completed misses");
    check(kill_tags_seen.exists(21) && kill_tags_seen[21] >= 2, "retried before the free");
    finish_test("abort_unknown_freed", fails_at_start);

    // A command the back end never sees is given up after the retry limit
    fails_at_start = checks_failed;
    kill_tags_seen.delete();
    tag_alloc(22, f, sq, 16'h0999);
    kill_unknown[22] = 1000000;
    kill(KillAbort, f, sq, 16'h0999, rsp);
    check(!rsp.hit, "Abort of a command executed in the block misses");
    check(kill_tags_seen.exists(22) && kill_tags_seen[22] == 64,
          $sformatf("tag asked %0d times", kill_tags_seen.exists(22) ? kill_tags_seen[22] : 0));
    tag_release(22);
    finish_test("abort_retry_limit", fails_at_start);

    // No such command, and a freed one
    fails_at_start = checks_failed;
    kill_tags_seen.delete();
    kill(KillAbort, f, sq, 16'h5555, rsp);
    check(!rsp.hit && kill_tags_seen.num() == 0, "Abort of an absent command asks nothing");
    tag_release(11);
    kill(KillAbort, f, sq, 16'h3412, rsp);
    check(!rsp.hit && kill_tags_seen.num() == 0, "Abort of a freed command asks nothing");
    kill(KillAbort, f, sq2, 16'h1234, rsp);
    check(!rsp.hit && kill_tags_seen.num() == 0, "same CID on another SQ is not the target");
    finish_test("abort_miss", fails_at_start);

    // A command that tnv_cmd completes itself, the Abort among them, is
    // answered at once without asking tnv_be
    fails_at_start = checks_failed;
    kill_tags_seen.delete();
    alloc_route = RouteLocal;
    tag_alloc(23, f, global_q(f, 0), 16'h0abc);
    alloc_route = RouteFused;
    kill_unknown[23] = 1000000;
    kill(KillAbort, f, global_q(f, 0), 16'h0abc, rsp);
    check(!rsp.hit && kill_tags_seen.num() == 0, "Abort of a local command asks nothing and misses");
    $display("tb_rst: Abort of a local command answered %0d cycles after it was taken",
             kill_answered_at - kill_taken_at);
    check(kill_answered_at - kill_taken_at <= 40, $sformatf("Abort of a local command answered in %0d cycles",
                                                           kill_answered_at - kill_taken_at));
    tag_release(23);
    finish_test("abort_local", fails_at_start);

    // A direct command not yet at tnv_be: the kill is kept there, and the
    // Abort answers a hit once the target is freed
    fails_at_start = checks_failed;
    kill_tags_seen.delete();
    kill_direct_seen.delete();
    alloc_route = RouteBackEnd;
    tag_alloc(24, f, sq, 16'h0bcd);
    alloc_route = RouteFused;
    kill_res[24] = KillPending;
    fork
      kill(KillAbort, f, sq, 16'h0bcd, rsp);
      begin
        repeat (150) @(posedge clk);
        check(!kill_rsp_valid && !kill_req_ready, "Abort of a pending target waits for its free");
        tag_release(24);
      end
    join
    check(rsp.hit, "Abort of a pending target hits");
    check(kill_tags_seen.exists(24) && kill_tags_seen[24] == 1, "pending target asked once");
    check(kill_direct_seen.exists(24) && kill_direct_seen[24], "kill of a direct tag says so");
    check(kill_answered_at - kill_taken_at >= 150, "Abort answered before its target was freed");
    finish_test("abort_pending", fails_at_start);
  endtask

  // SQ deletion: every live tag of the SQ, and no other, is killed once
  task automatic t_delete();
    tnv_kill_rsp_t rsp;
    int fails_at_start;
    int f;
    int sqd;
    int other;
    f = OtherFn;
    sqd = global_q(f, 5);
    other = global_q(f, 6);
    fails_at_start = checks_failed;
    kill_tags_seen.delete();
    kill_status_seen.delete();
    for (int t = 30; t < 38; t++) tag_alloc(t, f, sqd, 16'h0100 + t);
    for (int t = 40; t < 44; t++) tag_alloc(t, f, other, 16'h0100 + t);
    tag_alloc(50, f, sqd, 16'h0150);
    tag_release(50);
    tag_alloc(NumTags - 2, f, sqd, 16'h0200);
    for (int t = 30; t < 34; t++) kill_res[t] = KillMarked;
    kill_res[34] = KillLate;
    kill_res[35] = KillLate;
    kill_res[36] = KillMarked;
    kill_unknown[36] = 2;
    kill_res[37] = KillLate;
    kill_unknown[37] = 2;
    kill_res[NumTags-2] = KillMarked;
    kill(KillSqDelete, f, sqd, 0, rsp);
    check(rsp.kind == KillSqDelete && rsp.hit, "deletion marked targets");
    for (int t = 30; t < 38; t++) begin
      int want;
      want = (t >= 36) ? 3 : 1;
      check(kill_tags_seen.exists(t) && kill_tags_seen[t] == want,
            $sformatf("tag %0d asked %0d times, expected %0d", t,
                      kill_tags_seen.exists(t) ? kill_tags_seen[t] : 0, want));
      if (kill_status_seen.exists(t)) begin
        check(kill_status_seen[t].sc == ScAbortSqDeleted && kill_status_seen[t].sct == SctGeneric,
              "Command Aborted due to SQ Deletion");
      end
    end
    check(kill_tags_seen.exists(NumTags - 2), "a tag in the last group is found");
    for (int t = 40; t < 44; t++) check(!kill_tags_seen.exists(t), "tags of another SQ untouched");
    check(!kill_tags_seen.exists(50), "a freed tag is untouched");
    finish_test("delete_scan", fails_at_start);

    // Only late commands: nothing marked
    fails_at_start = checks_failed;
    kill_tags_seen.delete();
    for (int t = 40; t < 44; t++) kill_res[t] = KillLate;
    kill(KillSqDelete, f, other, 0, rsp);
    check(!rsp.hit && kill_tags_seen.num() == 4, "deletion with every command late");
    kill_tags_seen.delete();
    kill(KillSqDelete, f, global_q(f, 9), 0, rsp);
    check(!rsp.hit && kill_tags_seen.num() == 0, "deletion of an SQ with nothing in flight");
    finish_test("delete_late_and_empty", fails_at_start);

    // Local commands are skipped at once, and a pending one counts as a hit
    // without waiting for its free
    fails_at_start = checks_failed;
    kill_tags_seen.delete();
    kill_direct_seen.delete();
    sqd = global_q(f, 8);
    alloc_route = RouteLocal;
    tag_alloc(60, f, sqd, 16'h0160);
    alloc_route = RouteBackEnd;
    tag_alloc(61, f, sqd, 16'h0161);
    alloc_route = RouteFused;
    kill_unknown[60] = 1000000;
    kill_res[61] = KillPending;
    kill(KillSqDelete, f, sqd, 0, rsp);
    check(rsp.hit, "deletion with a pending command hits");
    $display("tb_rst: deletion with a local and a pending command answered in %0d cycles",
             kill_answered_at - kill_taken_at);
    check(!kill_tags_seen.exists(60), "local command of the deleted SQ not asked");
    check(kill_tags_seen.exists(61) && kill_direct_seen[61], "direct command asked as direct");
    // one cycle a group of 32 tags, and a few for each tag asked
    check(kill_answered_at - kill_taken_at <= NumTags / 32 + 60,
          $sformatf("deletion answered in %0d cycles", kill_answered_at - kill_taken_at));
    tag_release(60);
    tag_release(61);
    finish_test("delete_local_pending", fails_at_start);
  endtask

  initial begin
    cycle = 0;
    rst_n = 1'b0;
    for (int f = 0; f < NumFn; f++) begin
      fn_ctl[f] = '{en: 1'b1, rdy: 1'b1, ams: '0, iosqes: 4'd6, iocqes: 4'd4, shn: '0};
      ctrl_resets[f] = 0;
      stop_rose_at[f] = 0;
      gate_rose_at[f] = 0;
      flr_rose_at[f] = 0;
      flr_fell_at[f] = 0;
      flr_evt_at[f] = 0;
    end
    seq_req_valid = 1'b0;
    seq_req = '{kind: SeqDisable, fn: '0};
    cmd_fn_busy = '0;
    be_fn_xfer = '0;
    be_fn_tags = '0;
    cpl_busy_tb = '0;
    dma_fn_busy = '0;
    tagtab_valid = 1'b0;
    tagtab = '0;
    tag_free_valid = 1'b0;
    tag_free = '0;
    kill_req_valid = 1'b0;
    kill_req = '0;
    qop_ready_pct = 70;
    msg_ready_pct = 70;
    flush_delay = 40;
    shutdown_delay = 30;
    hold_shutdown_done = 1'b0;
    flr_clear_cycles = 0;
    kill_tag_count = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    t_disable_steps(0);
    t_shutdown(0);
    t_reset_during_shutdown(0);
    t_flr(0);
    t_flr_during_disable(0);
    t_flr_at_done(0);
    if (NumFn > 1) begin
      t_disable_steps(OtherFn);
      t_flr(OtherFn);
      t_two_functions();
    end
    t_abort();
    t_delete();

    $display("tb_rst: %0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0 || checks_failed != 0) $fatal(1, "tb_rst: failures");
    $finish;
  end
