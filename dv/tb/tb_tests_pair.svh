  // Fused pair on a busy shared CQ

  task run_pair(string name, output bit found);
    found = 1;
    case (name)
      "fused_busy_cq": t_fused_busy_cq();
      default: found = 0;
    endcase
  endtask

  // SQs 2 to 4 share a CQ of four entries with SQ 1, and each holds 96 single Reads, so every
  // credit that comes back is taken at once. A fused pair is rung on SQ 1 once they run. While
  // SQ 1 waits for two credits the other SQs are not fetched, so only the SQEs they were already
  // taking may be read between the pair's doorbell and the read that takes its Write. Without
  // that hold the single credits taken by the other SQs could keep the pair waiting until they
  // run dry, about 260 SQEs later. The last of five rounds uses a Compare that does not match.
  localparam int unsigned PairHoldSqes = 32;

  function int unsigned done_count(tb_cmd cmds[$]);
    int unsigned n = 0;
    foreach (cmds[i]) if (cmds[i].done) n++;
    return n;
  endfunction

  task t_fused_busy_cq();
    tb_cmd cmp, wr, c;
    tb_cmd others[$];
    start();
    create_cq(1, 4, 1, 1, c);
    for (int q = 1; q <= 4; q++) create_sq(q, 128, 1, c);
    host.record_fetches = 1;
    for (int round = 0; round < 5; round++) begin
      longint unsigned t_ring, t0;
      int pair_read = -1;
      int unsigned passed_by = 0;
      if (!knobs.kept(round)) continue;
      others.delete();
      host.fetches.delete();

      // single Reads on SQs 2 to 4, rung eight at a time
      for (int q = 2; q <= 4; q++) begin
        for (int i = 0; i < 96; i++) begin
          c = tb_build::read(1, 9000 + 400 * round + 100 * (q - 2) + i, 1);
          others.push_back(c);
          host.submit(c, q, i % 8 == 7);
        end
      end
      t0 = now();
      while (done_count(others) < 24 && now() - t0 < 20000) @(posedge vif.clk);
      check(done_count(others) >= 24, $sformatf("round %0d: the Reads of SQs 2 to 4 did not start", round));

      // the pair, rung while they run
      fused_pair(1, 10000 + 4 * round, 1, round != 4, cmp, wr);
      submit_pair(cmp, wr, 1, 0);
      host.ring(1, t_ring);
      host.wait_idle();
      check(cmp.done && wr.done, $sformatf("round %0d: fused pair not completed", round));

      // SQEs of the other SQs read after the pair's doorbell and before the read of its Write
      foreach (host.fetches[i]) begin
        tb_fetch_rec f = host.fetches[i];
        if (f.sqid == 1 && f.slot <= wr.slot && wr.slot < f.slot + f.count) begin
          pair_read = i;
          break;
        end
      end
      check(pair_read >= 0, $sformatf("round %0d: no read of the Write's slot %0d", round, wr.slot));
      if (pair_read >= 0) begin
        for (int i = 0; i < pair_read; i++)
          if (host.fetches[i].sqid != 1 && host.fetches[i].t >= t_ring) passed_by += host.fetches[i].count;
        note($sformatf("round %0d: %0d SQEs of SQs 2 to 4 read between the pair's doorbell and its read %0d cycles later",
                       round, passed_by, host.fetches[pair_read].t - t_ring));
        check(passed_by <= PairHoldSqes,
              $sformatf("round %0d: %0d SQEs of other SQs on the CQ read ahead of the waiting pair, bound %0d", round,
                        passed_by, PairHoldSqes));
      end
    end
    host.record_fetches = 0;
    finish_checks();
  endtask
