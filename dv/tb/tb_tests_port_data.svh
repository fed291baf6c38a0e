  // Data ports under protection information: buffer write errors, MDTS under PRACT and host write bursts

  task run_port_data(string name, output bit found);
    found = 1;
    case (name)
      "pi_buf_write_errors", "pi_buf_write_errors_fn", "pi_pract_mdts", "pi_read_fail_strobes",
      "pi_write_park_strobes": begin
        if (!TbEnterprise) begin
          fail($sformatf("%s needs protection information, which only the enterprise build has", name));
          return;
        end
        case (name)
          "pi_buf_write_errors": t_pi_buf_write_errors();
          "pi_buf_write_errors_fn": t_pi_buf_write_errors_fn();
          "pi_pract_mdts": t_pi_pract_mdts();
          "pi_write_park_strobes": t_pi_write_park_strobes();
          default: t_pi_read_fail_strobes();
        endcase
      end
      default: found = 0;
    endcase
  endtask

  // Random buffer write errors

  function void buf_error_knobs(int err_fn, int unsigned pct);
    knobs.host_latency = 50;
    knobs.host_jitter = 250;
    knobs.buf_write_err_pct = pct;
    knobs.buf_write_err_fn = err_fn;
  endfunction

  // Writes sent by function 0 and by function 1, members because forked tasks fill them
  tb_cmd data_sent0[$];
  tb_cmd data_sent1[$];

  // Writes of 1 to 16 blocks with valid PI on LBAs of their own, taking turns on SQs 1 and 2 of h
  task buf_error_writes(tb_host h, int nsid, longint unsigned base_lba, int count);
    for (int i = 0; i < count; i++) begin
      int unsigned nlb = $urandom_range(1, 16);
      tb_cmd c = pi_cmd(tnv_pkg::OpcWrite, nsid, base_lba + 16 * i, nlb, 0, 3'b111, $urandom_range(0, 2),
                        4 * $urandom_range(0, 1023));
      c.name = $sformatf("pi_write/fn%0d/ns%0d", h.fn, nsid);
      foreach (c.region_ids[k]) regions.by_id[c.region_ids[k]].fn = h.fn;
      void'(expect_sc(c, tnv_pkg::SctGeneric, tnv_pkg::ScSuccess, "write with valid PI"));
      if (h.fn == 0) data_sent0.push_back(c);
      else data_sent1.push_back(c);
      h.submit(c, 1 + i % 2);
    end
  endtask

  // Each Write with a buffer write error completes with Internal Error, each without one with
  // success, and the media (checked at completion) holds exactly the successful Writes
  function void buf_error_tally(string what, const ref tb_cmd sent[$], input bit errors_expected);
    int unsigned hit = 0, hit_internal = 0, clean = 0, clean_ok = 0;
    foreach (sent[i]) begin
      tb_cmd c = sent[i];
      bit internal = c.status.sct == tnv_pkg::SctGeneric && c.status.sc == tnv_pkg::ScInternalError;
      check(c.done, $sformatf("%s: %s did not complete", what, c.describe()));
      if (buf_write_error_hit.exists(c.serial)) begin
        hit++;
        if (c.done && internal) hit_internal++;
      end else begin
        clean++;
        if (c.done && c.succeeded()) clean_ok++;
      end
    end
    note($sformatf("%s: %0d Writes, %0d with buffer write errors (%0d of them Internal Error), %0d without (%0d of them success)",
                   what, sent.size(), hit, hit_internal, clean, clean_ok));
    check(hit_internal == hit, $sformatf("%s: %0d of %0d Writes with buffer write errors did not complete with Internal Error",
                                         what, hit - hit_internal, hit));
    check(clean_ok == clean, $sformatf("%s: %0d of %0d Writes without buffer write errors did not succeed", what,
                                       clean - clean_ok, clean));
    if (errors_expected) check(hit != 0, $sformatf("%s: no Write drew a buffer write error", what));
  endfunction

  // 8 % of the buffer write bursts of Writes answered SLVERR, on 512 + 8 and 512 + 16 extended
  // blocks and 512 + 16 separate metadata, with PRPs and SGLs on two SQs
  task t_pi_buf_write_errors();
    int nsids[3] = '{19, 15, 13};
    tb_pi::cross_every = 32;
    buf_error_knobs(-1, 8);
    start();
    io_queues(2, 32, 32);
    pi_namespaces();
    foreach (nsids[n]) begin
      data_sent0.delete();
      buf_error_writes(host, nsids[n], 70000 + 2000 * n, 70);
      host.wait_idle();
      buf_error_tally($sformatf("namespace %0d", nsids[n]), data_sent0, 1);
    end
    note($sformatf("buffer write bursts answered SLVERR: %0d on data, %0d on metadata", buf_err_data_bursts,
                   buf_err_meta_bursts));
    check(buf_err_data_bursts != 0 && buf_err_meta_bursts != 0,
          "buffer write errors fell on data or on metadata only");
    finish_checks();
  endtask

  // Functions 0 and 1 write the same namespace, 512 + 16 and then 512 + 8 extended, and only
  // function 1's buffer writes draw errors
  task t_pi_buf_write_errors_fn();
    int nsids[2] = '{15, 19};
    tb_host h1;
    tb_pi::cross_every = 32;
    buf_error_knobs(1, 20);
    start();
    io_queues(2, 32, 32);
    pi_namespaces();
    start_fn(1, 64, 8, 65, 9, h1);
    fn_pair(h1, 1, 32, 1);
    fn_pair(h1, 2, 32, 2);
    foreach (nsids[n]) begin
      data_sent0.delete();
      data_sent1.delete();
      fork
        buf_error_writes(host, nsids[n], 90000 + 4000 * n, 60);
        buf_error_writes(h1, nsids[n], 92000 + 4000 * n, 60);
      join
      host.wait_idle();
      h1.wait_idle();
      buf_error_tally($sformatf("namespace %0d function 0", nsids[n]), data_sent0, 0);
      buf_error_tally($sformatf("namespace %0d function 1", nsids[n]), data_sent1, 1);
      foreach (data_sent0[i])
        check(!buf_write_error_hit.exists(data_sent0[i].serial),
              $sformatf("%s: drew a buffer write error meant for function 1 alone", data_sent0[i].describe()));
    end
    finish_checks();
  endtask

  // MDTS under PRACT

  // With PRACT and MS 8 the host moves no metadata, so 64 blocks of 4096 + 8 and 512 blocks of
  // 512 + 8 are exactly 262,144 host bytes, while without PRACT, or with MS 16, they pass MDTS
  task t_pi_pract_mdts();
    tb_cmd c;
    tb_pi::cross_every = 32;
    pi_buckets = 0;
    start();
    io_queues(2, 16, 16);
    pi_namespaces();
    for (int psdt = 0; psdt < 2; psdt++) begin
      longint unsigned lba = 100000 + 1000 * psdt;
      c = pi_cmd(tnv_pkg::OpcRead, 10, lba, 64, 1, 3'b111, psdt);
      check(model.host_bytes(c) == MdtsBytes,
            $sformatf("model: PRACT Read of 64 blocks of 4096 + 8 moves %0d host bytes", model.host_bytes(c)));
      void'(expect_sc(c, tnv_pkg::SctGeneric, tnv_pkg::ScSuccess, "PRACT Read of MDTS"));
      pi_run(c, 1, "PRACT Read of 64 blocks of 4096 + 8");
      c = pi_cmd(tnv_pkg::OpcWrite, 10, lba + 100, 64, 1, 3'b111, psdt);
      void'(expect_sc(c, tnv_pkg::SctGeneric, tnv_pkg::ScSuccess, "PRACT Write of MDTS"));
      pi_run(c, 2, "PRACT Write of 64 blocks of 4096 + 8");
      // the PI made under PRACT is read back through the host, with PRACT off on a smaller Read
      c = pi_cmd(tnv_pkg::OpcRead, 10, lba + 100, 64, 1, 3'b111, 1 - psdt);
      pi_run(c, 1, "PRACT Read back of 64 blocks");
      c = pi_cmd(tnv_pkg::OpcRead, 10, lba + 100 + 56, 8, 0, 3'b111, psdt);
      pi_run(c, 2, "Read back of the last 8 blocks with their PI");
      // the same size moving its metadata is past MDTS
      c = pi_cmd(tnv_pkg::OpcRead, 10, lba + 200, 64, 0, 3'b111, psdt);
      void'(expect_sc(c, tnv_pkg::SctGeneric, tnv_pkg::ScInvalidField, "Read of 64 blocks of 4096 + 8 without PRACT"));
      // refused at decode, so the command was built without host buffers
      c.check_data = 0;
      pi_run(c, 1);
      c = pi_cmd(tnv_pkg::OpcWrite, 14, lba + 200, 64, 1, 3'b111, psdt);
      void'(expect_sc(c, tnv_pkg::SctGeneric, tnv_pkg::ScInvalidField, "PRACT Write of 64 blocks of 4096 + 16"));
      pi_run(c, 2);
    end
    c = pi_cmd(tnv_pkg::OpcWrite, 19, 120000, 512, 1, 3'b111, 0);
    void'(expect_sc(c, tnv_pkg::SctGeneric, tnv_pkg::ScSuccess, "PRACT Write of 512 blocks of 512 + 8"));
    pi_run(c, 1, "PRACT Write of 512 blocks of 512 + 8");
    c = pi_cmd(tnv_pkg::OpcRead, 19, 120000, 512, 1, 3'b111, 1);
    void'(expect_sc(c, tnv_pkg::SctGeneric, tnv_pkg::ScSuccess, "PRACT Read of 512 blocks of 512 + 8"));
    pi_run(c, 2, "PRACT Read of 512 blocks of 512 + 8");
    finish_checks();
  endtask

  // Host write bursts of a Read that stops at a failing block

  // A Read of 16 blocks of 512 + 8 with PI type 1 whose media fails its guard in block 1, 3 or
  // 6, on PRP1 at page offset 45Ch and on an SGL. Every host write burst is checked to start at
  // its first written byte and to write a byte in every beat.
  task t_pi_read_fail_strobes();
    int blocks[3] = '{1, 3, 6};
    tb_cmd c;
    pi_buckets = 0;
    knobs.host_write_exact = 1;
    start();
    io_queues(2, 16, 16);
    pi_namespaces();
    for (int psdt = 0; psdt < 2; psdt++) begin
      foreach (blocks[b]) begin
        longint unsigned lba = 130000 + 100 * (3 * psdt + b);
        pi_damage_media(19, lba + blocks[b], 0);
        c = pi_cmd(tnv_pkg::OpcRead, 19, lba, 16, 0, 3'b111, psdt, 'h45C);
        check(c.pi.fail_block == blocks[b], $sformatf("model: failing block %0d, the case needs %0d", c.pi.fail_block,
                                                      blocks[b]));
        void'(expect_sc(c, tnv_pkg::SctMediaIntegrity, tnv_pkg::ScGuardCheck, $sformatf("guard of block %0d",
                                                                                         blocks[b])));
        pi_run(c, 1 + b % 2);
        pi_repair(19, lba + blocks[b], 1);
        c = pi_cmd(tnv_pkg::OpcRead, 19, lba, 16, 0, 3'b111, psdt, 'h45C);
        pi_run(c, 2 - b % 2, "the same Read on repaired media");
      end
    end
    note($sformatf("host write beats checked for their strobes: %0d", host_w_beats));
    finish_checks();
  endtask

  // Buffer write bursts of protected Writes whose walks park

  // A Write with valid PI whose host stream is cut into SGL data blocks of seg_len bytes, one per
  // segment, so the walk waits for a descriptor read between blocks
  function tb_cmd pi_chained_write(int nsid, longint unsigned lba, int unsigned nlb, longint unsigned seg_len);
    tb_cmd c = new("pi_write_chained");
    byte unsigned hs[], hm[];
    tb_sgl_desc_t items[$];
    int unsigned per_seg[$];
    longint unsigned left;
    c.sqe.opc = tnv_pkg::OpcWrite;
    c.sqe.nsid = nsid;
    c.sqe.cdw10 = lba[31:0];
    c.sqe.cdw11 = lba[63:32];
    c.sqe.cdw12 = nlb - 1;
    tb_pi::good_fields(c, 0, 3'b111);
    c.pi = tb_pi::info(c);
    tb_pi::make_write_stream(c, hs, hm);
    left = c.pi.host_len();
    while (left != 0) begin
      longint unsigned len = left < seg_len ? left : seg_len;
      items.push_back(tb_sgl::data_block(len));
      per_seg.push_back(1);
      left -= len;
    end
    tb_sgl::attach(c, tb_sgl::lay_out(items, per_seg), 0);
    c.wdata = hs;
    if (c.pi.sep_meta_len() != 0) begin
      tb_sgl::attach_meta(c, tb_sgl::meta_buffer(c.pi.sep_meta_len()));
      c.meta_wdata = hm;
    end
    pi_write_host(c);
    tb_pi::predict(c);
    return c;
  endfunction

  // Protected Writes on SGLs of one 132-byte data block per segment beside Writes on PRPs, on 512 + 8
  // and 512 + 16 extended and 512 + 16 separate blocks, with a slow host, so that walks park between
  // segments. Every buffer write burst must write a byte in every beat.
  task t_pi_write_park_strobes();
    int nsids[3] = '{19, 15, 13};
    tb_cmd sent[$];
    int unsigned done_ok = 0;
    tb_pi::cross_every = 32;
    knobs.buf_write_exact = 1;
    knobs.host_latency = 250;
    knobs.host_jitter = 100;
    start();
    io_queues(4, 32, 32);
    pi_namespaces();
    foreach (nsids[n]) begin
      for (int i = 0; i < 8; i++) begin
        longint unsigned lba = 150000 + 2000 * n + 16 * i;
        tb_cmd c;
        if (i % 4 == 3) c = pi_cmd(tnv_pkg::OpcWrite, nsids[n], lba, $urandom_range(4, 16), 0, 3'b111, 0,
                                   4 * $urandom_range(0, 1023));
        else c = pi_chained_write(nsids[n], lba, $urandom_range(4, 8), 132);
        void'(expect_sc(c, tnv_pkg::SctGeneric, tnv_pkg::ScSuccess, "write with valid PI"));
        sent.push_back(c);
        host.submit(c, 1 + i % 4);
      end
    end
    host.wait_idle();
    foreach (sent[i]) if (sent[i].done && sent[i].succeeded()) done_ok++;
    note($sformatf("%0d of %0d protected Writes succeeded, %0d buffer write beats checked for their strobes", done_ok,
                   sent.size(), buf_w_beats));
    finish_checks();
  endtask
