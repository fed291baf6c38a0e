// Performance at the size the targets are stated for

  task run_perf(string name, output bit found);
    found = 1;
    case (name)
      "perf_read_4k_q32": t_perf_read_4k_q32();
      default: found = 0;
    endcase
  endtask

  // 4 KiB reads at random LBAs, 32 queues with 32 commands each rung at once.
  // The rate is taken between the first and the last completion.
  task t_perf_read_4k_q32();
    localparam int unsigned Queues = 32;
    localparam int unsigned Depth = 32;
    int unsigned w0, w1;
    longint unsigned first = 0, last = 0;
    tb_cmd cmds[$];
    knobs.quiet();
    start();
    io_queues(Queues, 64, 64);
    for (int d = 0; d < Depth; d++) begin
      for (int q = 1; q <= Queues; q++) begin
        tb_cmd c = tb_build::read(1, longint'($urandom_range(0, 32'h000F_FFFF)), 1);
        cmds.push_back(c);
        host.place(c, q);
      end
    end
    w0 = host_w_beats;
    for (int q = 1; q <= Queues; q++) begin
      longint unsigned t;
      host.ring(q, t);
    end
    host.wait_idle();
    w1 = host_w_beats;
    foreach (cmds[i]) begin
      check(cmds[i].done, $sformatf("read %0d never completed", i));
      if (!cmds[i].done) continue;
      if (first == 0 || cmds[i].t_done < first) first = cmds[i].t_done;
      if (cmds[i].t_done > last) last = cmds[i].t_done;
    end
    if (last > first) begin
      real rate = real'(last - first) / real'(cmds.size() - 1);
      $display("MEASURE read_4k_q32_cycles_per_command%s %0.1f 72", build_suffix, rate);
      check(rate <= 72.0, $sformatf("4 KiB reads over 32 queues: %0.1f cycles per command, target 72", rate));
    end else begin
      check(0, "4 KiB reads over 32 queues: fewer than two completions");
    end
    $display("MEASURE read_4k_q32_write_beats_per_command%s %0.1f 66", build_suffix,
             real'(w1 - w0) / real'(cmds.size()));
    finish_checks();
  endtask
