// Host write engine alone: slow mover bursts, entries and held transfer ends
module tb_dma_wr
  import tnv_pkg::*;
  import tnv_dma_pkg::*;
(
    input logic clk,
    input logic go,
    output logic finished,
    output int unsigned passed,
    output int unsigned failed
);

  localparam tnv_cfg_t Cfg = TNV_ENTERPRISE;
  localparam logic [63:0] BurstBase = 64'h0000_0070_0000_0000;
  localparam logic [63:0] EntryBase = 64'h0000_0071_0000_0000;
  localparam int unsigned Watchdog = 20000;

  typedef struct {
    logic [63:0] addr;
    int unsigned beats;
  } aw_t;

  logic rst_n;
  longint unsigned cycle;
  int unsigned errors;
  int unsigned beats_given;

  // Unit under test
  tnv_host_req_t host_req;
  tnv_host_rsp_t host_rsp;
  logic [Cfg.num_fn-1:0] fn_gate;
  logic mv_aw_valid;
  logic mv_aw_ready;
  dma_hwr_burst_t mv_aw;
  logic mv_w_valid;
  logic mv_w_ready;
  dma_wbeat_t mv_w;
  logic mv_done_valid;
  logic mv_done_ready;
  tnv_xdone_t mv_done;
  logic hwr_valid;
  logic hwr_ready;
  tnv_hwr_req_t hwr_req;
  logic hwr_rsp_valid;
  tnv_hwr_rsp_t hwr_rsp;
  logic idle;
  logic [Cfg.num_fn-1:0] fn_busy;

  tnv_dma_wr #(
      .Cfg(Cfg)
  ) u_wr (
      .clk(clk),
      .rst_n(rst_n),
      .host_req(host_req),
      .host_rsp(host_rsp),
      .fn_gate(fn_gate),
      .mv_aw_valid(mv_aw_valid),
      .mv_aw_ready(mv_aw_ready),
      .mv_aw(mv_aw),
      .mv_w_valid(mv_w_valid),
      .mv_w_ready(mv_w_ready),
      .mv_w(mv_w),
      .mv_done_valid(mv_done_valid),
      .mv_done_ready(mv_done_ready),
      .mv_done(mv_done),
      .hwr_valid(hwr_valid),
      .hwr_ready(hwr_ready),
      .hwr_req(hwr_req),
      .hwr_rsp_valid(hwr_rsp_valid),
      .hwr_rsp(hwr_rsp),
      .idle(idle),
      .fn_busy(fn_busy)
  );

  function automatic void check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $error("tb_dma_wr: %s", what);
    end
  endfunction

  // Byte of a mover burst at a host address
  function automatic logic [7:0] burst_byte(input logic [63:0] addr);
    return addr[7:0] ^ addr[15:8] ^ 8'h5a;
  endfunction

  // Host: AW and W always taken, one B per burst b_delay cycles after its last
  // beat, in order
  aw_t aws[$];
  longint unsigned b_due[$];
  logic [7:0] mem[logic [63:0]];
  int unsigned b_delay;
  int unsigned w_beat;
  int unsigned bus_aws;
  logic [63:0] aw_addr_seen[$];
  int unsigned aw_beats_given[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_rsp <= '0;
      aws.delete();
      b_due.delete();
      w_beat = 0;
    end else begin
      host_rsp.aw_ready <= 1'b1;
      host_rsp.w_ready  <= 1'b1;
      if (host_req.aw_valid && host_rsp.aw_ready) begin
        aw_t a;
        a.addr = host_req.aw.addr;
        a.beats = int'(host_req.aw.len) + 1;
        aws.push_back(a);
        aw_addr_seen.push_back(a.addr);
        aw_beats_given.push_back(beats_given);
        bus_aws++;
      end
      if (host_req.w_valid && host_rsp.w_ready) begin
        if (aws.size() == 0) begin
          check(0, "W beat without an AW");
        end else begin
          logic [63:0] line;
          line = {aws[0].addr[63:6], 6'd0} + 64'(64 * w_beat);
          for (int i = 0; i < StrbW; i++) begin
            if (host_req.w.strb[i]) mem[line+64'(i)] = host_req.w.data[8*i+:8];
          end
          check(host_req.w.last == (w_beat + 1 == aws[0].beats), "W last out of place");
          check(host_req.w.strb != '0, "W beat without a strobe");
          if (w_beat + 1 == aws[0].beats) begin
            void'(aws.pop_front());
            b_due.push_back(cycle + longint'(b_delay));
            w_beat = 0;
          end else begin
            w_beat++;
          end
        end
      end
      host_rsp.b_valid <= 1'b0;
      if (b_due.size() != 0 && b_due[0] <= cycle) begin
        void'(b_due.pop_front());
        host_rsp.b_valid <= 1'b1;
        host_rsp.b.id <= '0;
        host_rsp.b.resp <= AxiRespOkay;
      end
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Responses towards the completion unit and the back end
  int unsigned entry_rsps;
  int unsigned entry_rsp_errors;
  longint unsigned last_entry_rsp;
  tnv_xdone_t dones[$];

  always @(posedge clk) begin
    if (rst_n && hwr_rsp_valid) begin
      entry_rsps++;
      last_entry_rsp = cycle;
      if (hwr_rsp.err) entry_rsp_errors++;
    end
    if (rst_n && mv_done_valid && mv_done_ready) dones.push_back(mv_done);
  end

  // Mover burst of beats from addr, gap idle cycles between its beats. The
  // AW goes first, as the mover sends it. Beats from keep on carry no strobe,
  // as those of a walk that failed a block.

  task automatic send_burst(input logic [63:0] addr, input int unsigned beats,
                            input int unsigned gap, input int unsigned keep = 64);
    @(posedge clk);
    #1;
    mv_aw = '0;
    mv_aw.addr = addr;
    mv_aw.last_beat = BurstLenW'(beats - 1);
    mv_aw.walk = 4'd3;
    mv_aw.tag = TagW'(9);
    mv_aw_valid = 1'b1;
    do @(posedge clk); while (!mv_aw_ready);
    #1 mv_aw_valid = 1'b0;
    for (int unsigned b = 0; b < beats; b++) begin
      repeat (gap) @(posedge clk);
      #1;
      for (int i = 0; i < StrbW; i++) begin
        mv_w.data[8*i+:8] = burst_byte({addr[63:6], 6'd0} + 64'(64 * b + i));
      end
      mv_w.strb = (b == 0) ? ({StrbW{1'b1}} << addr[5:0]) : '1;
      if (b >= keep) mv_w.strb = '0;
      mv_w_valid = 1'b1;
      do @(posedge clk); while (!mv_w_ready);
      beats_given++;
      #1 mv_w_valid = 1'b0;
    end
  endtask

  task automatic send_token(input logic [TagW-1:0] tag);
    @(posedge clk);
    #1;
    mv_aw = '0;
    mv_aw.token = 1'b1;
    mv_aw.walk = 4'd3;
    mv_aw.tag = tag;
    mv_aw_valid = 1'b1;
    do @(posedge clk); while (!mv_aw_ready);
    #1 mv_aw_valid = 1'b0;
  endtask

  // Completion entry i: 16 bytes of its own
  function automatic logic [127:0] entry_data(input int unsigned i);
    return {32'hce000000 | 32'(i), 32'(i * 7), 64'h0123_4567_89ab_cdef ^ 64'(i)};
  endfunction

  task automatic send_entry(input int unsigned i);
    @(posedge clk);
    #1;
    hwr_req = '0;
    hwr_req.addr = EntryBase + 64'(16 * i);
    hwr_req.data = entry_data(i);
    hwr_valid = 1'b1;
    do @(posedge clk); while (!hwr_ready);
    #1 hwr_valid = 1'b0;
  endtask

  function automatic int unsigned bad_entries(input int unsigned count);
    int unsigned bad;
    bad = 0;
    for (int unsigned i = 0; i < count; i++) begin
      logic [127:0] d;
      d = entry_data(i);
      for (int b = 0; b < 16; b++) begin
        logic [63:0] a;
        a = EntryBase + 64'(16 * i + b);
        if (!mem.exists(a) || mem[a] != d[8*b+:8]) begin
          bad++;
          break;
        end
      end
    end
    return bad;
  endfunction

  task automatic reset_env();
    rst_n = 1'b0;
    mv_aw_valid = 1'b0;
    mv_w_valid = 1'b0;
    hwr_valid = 1'b0;
    mv_done_ready = 1'b1;
    fn_gate = '0;
    b_delay = 10;
    mem.delete();
    dones.delete();
    entry_rsps = 0;
    entry_rsp_errors = 0;
    beats_given = 0;
    bus_aws = 0;
    aw_addr_seen.delete();
    aw_beats_given.delete();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);
  endtask

  task automatic wait_idle(input string name);
    longint unsigned start;
    start = cycle;
    while (!idle && cycle - start < Watchdog) @(posedge clk);
    check(idle, $sformatf("%s: engine not idle after %0d cycles", name, Watchdog));
    check(fn_busy == '0, $sformatf("%s: a function busy at the end", name));
  endtask

  task automatic finish_test(input string name, input int unsigned errors_before);
    if (errors == errors_before) begin
      passed++;
      $display("tb_dma: %s passed", name);
    end else begin
      failed++;
      $display("tb_dma: %s FAILED", name);
    end
  endtask

  // A 64-beat burst whose beats come one in 33 cycles, as from a busy data
  // buffer, and a completion entry sent after its first beat. The entry's
  // response must come long before the burst's last beat, and the burst's
  // AW may reach the bus only once that beat is in.
  task automatic test_entry_passes_slow_burst();
    int unsigned e0;
    longint unsigned entry_sent;
    longint unsigned entry_done;
    int unsigned bad;
    e0 = errors;
    reset_env();
    fork
      send_burst(BurstBase, 64, 32);
      begin
        wait (beats_given == 1);
        send_entry(0);
        entry_sent = cycle;
        wait (entry_rsps == 1);
        entry_done = cycle;
      end
    join
    send_token(TagW'(9));
    wait_idle("slow burst");
    check(bus_aws == 2 && aw_addr_seen[0] == EntryBase && aw_addr_seen[1] == BurstBase,
          "the entry's AW was not the first on the bus");
    check(bus_aws == 2 && aw_beats_given[1] == 64, $sformatf(
          "the burst's AW reached the bus with %0d of 64 beats in", aw_beats_given[1]));
    $display("tb_dma: entry beside a slow burst answered %0d cycles after it was sent",
             entry_done - entry_sent);
    check(entry_done - entry_sent <= 100, $sformatf(
          "entry answered %0d cycles after it was sent, bound 100", entry_done - entry_sent));
    check(bad_entries(1) == 0, "entry bytes wrong at the host");
    bad = 0;
    for (int unsigned i = 0; i < 64 * 64; i++) begin
      logic [63:0] a;
      a = BurstBase + 64'(i);
      if (!mem.exists(a) || mem[a] != burst_byte(a)) bad++;
    end
    check(bad == 0, $sformatf("%0d burst bytes wrong at the host", bad));
    check(dones.size() == 1 && dones[0].tag == TagW'(9) && status_ok(dones[0].status),
          "transfer end missing or failed");
    finish_test("entry passes a slow burst", e0);
  endtask

  // A transfer end held by the back end while 30 entries behind it get their
  // B responses. Every response must be kept until the transfer end retires.
  task automatic test_b_behind_held_token();
    int unsigned e0;
    int unsigned entries;
    e0 = errors;
    reset_env();
    entries = 30;
    mv_done_ready = 1'b0;
    send_burst(BurstBase, 1, 0);
    send_token(TagW'(4));
    fork
      for (int unsigned i = 0; i < entries; i++) send_entry(i);
    join_none
    repeat (200) @(posedge clk);
    check(entry_rsps == 0, "an entry retired ahead of the transfer end before it");
    #1 mv_done_ready = 1'b1;
    repeat (200) @(posedge clk);
    disable fork;
    hwr_valid = 1'b0;
    check(dones.size() == 1 && dones[0].tag == TagW'(4) && status_ok(dones[0].status),
          "transfer end missing or failed");
    check(entry_rsps == entries && entry_rsp_errors == 0, $sformatf(
          "%0d of %0d entries answered, %0d with errors", entry_rsps, entries, entry_rsp_errors));
    check(bad_entries(entries) == 0, "entry bytes wrong at the host");
    wait_idle("held transfer end");
    finish_test("B responses behind a held transfer end", e0);
  endtask

  // A burst taken while its function's gate is high, whose gate falls before
  // its last beat. It must still be dropped, and its transfer end carry the
  // error.
  task automatic test_gate_at_intake();
    int unsigned e0;
    e0 = errors;
    reset_env();
    fn_gate[0] = 1'b1;
    fork
      send_burst(BurstBase, 8, 4);
      begin
        wait (beats_given == 1);
        #1 fn_gate[0] = 1'b0;
      end
    join
    send_token(TagW'(2));
    wait_idle("gate at intake");
    check(bus_aws == 0, "a burst taken under its gate reached the bus");
    check(mem.size() == 0, "host bytes written by a gated burst");
    check(dones.size() == 1 && dones[0].tag == TagW'(2) &&
          dones[0].status.sc == ScDataXferError, "transfer end missing or without its error");
    finish_test("burst taken under its gate", e0);
  endtask

  // Bursts whose last beats carry no strobe. The first goes out cut to its
  // four kept beats, the second kept none and never reaches the bus, and
  // the third is whole. The transfer end and the function count must not
  // wait on the burst that was left out.
  task automatic test_burst_cut();
    int unsigned e0;
    int unsigned bad;
    int unsigned stray;
    logic [63:0] first;
    logic [63:0] third;
    e0 = errors;
    reset_env();
    first = BurstBase + 64'h20;
    third = BurstBase + 64'h2000;
    send_burst(first, 10, 2, 4);
    send_burst(BurstBase + 64'h1000, 6, 0, 0);
    send_burst(third, 3, 1);
    send_token(TagW'(5));
    wait_idle("cut bursts");
    check(bus_aws == 2, $sformatf("%0d AWs on the bus, 2 expected", bus_aws));
    check(bus_aws == 2 && aw_addr_seen[0] == first && aw_addr_seen[1] == third,
          "AW addresses are not the first bytes of the kept bursts");
    bad   = 0;
    stray = 0;
    foreach (mem[a]) begin
      if (a >= first && a < BurstBase + 64'(64 * 4)) begin
        if (mem[a] != burst_byte(a)) bad++;
      end else if (a >= third && a < third + 64'(64 * 3)) begin
        if (mem[a] != burst_byte(a)) bad++;
      end else begin
        stray++;
      end
    end
    check(bad == 0 && mem.size() == 64 * 4 - 32 + 64 * 3, $sformatf(
          "%0d host bytes written, %0d wrong", mem.size(), bad));
    check(stray == 0, $sformatf("%0d host bytes written outside the kept beats", stray));
    check(dones.size() == 1 && dones[0].tag == TagW'(5) && status_ok(dones[0].status),
          "transfer end missing or failed");
    finish_test("bursts cut to their kept beats", e0);
  endtask

  initial begin
    finished = 1'b0;
    passed = 0;
    failed = 0;
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    mv_aw_valid = 1'b0;
    mv_w_valid = 1'b0;
    hwr_valid = 1'b0;
    mv_done_ready = 1'b0;
    fn_gate = '0;
    mv_aw = '0;
    mv_w = '0;
    hwr_req = '0;
    wait (go);
    test_entry_passes_slow_burst();
    test_b_behind_held_token();
    test_gate_at_intake();
    test_burst_cut();
    finished = 1'b1;
  end

endmodule
