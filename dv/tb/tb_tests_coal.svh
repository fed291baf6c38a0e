// Interrupt coalescing tests

  localparam int unsigned CoalTick = 33300;

  task run_coal(string name, output bit found);
    found = 1;
    case (name)
      "coal_basic": t_coal_basic();
      "coal_reset": t_coal_reset();
      default: found = 0;
    endcase
  endtask

  function int unsigned msix_sent(int vec);
    return host.msix_count.exists(vec) ? host.msix_count[vec] : 0;
  endfunction

  // A coalesced message answers for every entry before it, where the host
  // model expects one message per entry
  function void coal_settle(int vec);
    host.vec_pending[vec] = 0;
    foreach (host.cqs[q]) if (host.cqs[q].vec == vec) host.cqs[q].entries_since_msi = 0;
  endfunction

  task set_feature(bit [7:0] fid, bit [31:0] cdw11);
    tb_cmd c = tb_build::features(1, fid, cdw11);
    admin(c);
    check(c.succeeded(), $sformatf("Set Features %02h with %08h failed", fid, cdw11));
  endtask

  task expect_sent(int vec, int unsigned sent_before, int unsigned n, string what);
    check(msix_sent(vec) - sent_before == n,
          $sformatf("%s: vector %0d sent %0d messages, expected %0d", what, vec, msix_sent(vec) - sent_before, n));
  endtask

  // Waits for the next message of vec, at most the given number of cycles
  task wait_message(int vec, int unsigned sent_before, longint unsigned limit, output longint unsigned waited);
    longint unsigned t0 = now();
    while (msix_sent(vec) == sent_before && now() - t0 < limit) @(posedge vif.clk);
    waited = now() - t0;
  endtask

  task t_coal_basic();
    tb_cmd c;
    int unsigned sent;
    longint unsigned t0, waited;
    int vec = 5;
    int cd_vec = 6;
    start();
    create_cq(1, 32, vec, 1, c);
    create_sq(1, 32, 1, c);
    create_cq(2, 16, cd_vec, 1, c);
    create_sq(2, 16, 2, c);
    create_cq(3, 16, 0, 1, c);
    create_sq(3, 16, 3, c);

    // THR 3, TIME 255: a message for every fourth entry
    set_feature(8'h08, 32'h0000_FF03);
    set_feature(8'h09, 32'h0001_0000 | cd_vec);
    c = tb_build::features(0, 8'h08);
    admin(c);
    c = tb_build::features(0, 8'h09, cd_vec);
    admin(c);
    wait_cycles(100);
    sent = msix_sent(vec);
    run_reads(1, 8, 100);
    wait_cycles(300);
    expect_sent(vec, sent, 2, "8 entries with THR 3");
    coal_settle(vec);
    run_reads(1, 2, 200);
    wait_cycles(300);
    expect_sent(vec, sent, 2, "2 more entries with THR 3");

    // CD set, and an I/O CQ on the admin vector: a message per entry
    run_reads(2, 5, 300);
    run_reads(3, 5, 400);

    // TIME 2 sends the two gathered entries within two ticks
    set_feature(8'h08, 32'h0000_0203);
    wait_message(vec, sent + 2, 2 * CoalTick + 2000, waited);
    expect_sent(vec, sent, 3, "TIME 2 with 2 entries gathered");
    coal_settle(vec);

    // Three entries, below the threshold, wait for the time
    sent = msix_sent(vec);
    t0 = now();
    run_reads(1, 3, 500);
    wait_cycles(300);
    expect_sent(vec, sent, 0, "3 entries before the time");
    wait_message(vec, sent, 2 * CoalTick + 2000, waited);
    expect_sent(vec, sent, 1, "3 entries after the time");
    check(now() - t0 >= CoalTick, $sformatf("TIME 2 message after %0d cycles, sooner than one tick", now() - t0));
    coal_settle(vec);

    // THR and TIME back to 0: a message per entry again
    set_feature(8'h08, 32'h0000_0000);
    sent = msix_sent(vec);
    run_reads(1, 3, 600);
    wait_cycles(300);
    expect_sent(vec, sent, 3, "THR and TIME 0");
    finish_checks();
  endtask

  // A controller reset clears what was gathered along with the settings
  task t_coal_reset();
    tb_cmd c;
    bit [31:0] v;
    int unsigned sent;
    int vec = 5;
    start();
    create_cq(1, 32, vec, 1, c);
    create_sq(1, 32, 1, c);
    set_feature(8'h08, 32'h0000_FF03);
    sent = msix_sent(vec);
    run_reads(1, 2, 100);
    wait_cycles(300);
    expect_sent(vec, sent, 0, "2 entries with THR 3");

    host.disable_controller(v);
    host.forget_all();
    wait_cycles(2000);
    host.enable(32, 32);
    host.setup_msix(17);
    create_cq(1, 32, vec, 1, c);
    create_sq(1, 32, 1, c);

    // the defaults send a message per entry
    sent = msix_sent(vec);
    run_reads(1, 2, 200);
    wait_cycles(300);
    expect_sent(vec, sent, 2, "after the reset");

    // counting starts again from 0
    set_feature(8'h08, 32'h0000_FF03);
    sent = msix_sent(vec);
    run_reads(1, 3, 300);
    wait_cycles(300);
    expect_sent(vec, sent, 0, "3 entries after the reset");
    run_reads(1, 1, 400);
    wait_cycles(300);
    expect_sent(vec, sent, 1, "4 entries after the reset");
    coal_settle(vec);
    set_feature(8'h08, 32'h0000_0000);
    finish_checks();
  endtask
