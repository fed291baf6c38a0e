// Unit testbench of tnv_dma
module tb_dma;
  import tnv_pkg::*;
  import tb_dma_pkg::*;

  localparam tnv_cfg_t Cfg = TNV_ENTERPRISE;
  localparam int unsigned NumSrc = 4;
  localparam logic [63:0] RegionFetch = 64'h0000_0010_0000_0000;
  localparam logic [63:0] RegionDesc = 64'h0000_0020_0000_0000;
  localparam logic [63:0] RegionH2b = 64'h0000_0030_0000_0000;
  localparam logic [63:0] RegionCmp = 64'h0000_0040_0000_0000;
  localparam logic [FnW-1:0] GatedFn = 5'd5;
  localparam int unsigned Watchdog = 20000;

  typedef struct {
    logic [CtxW-1:0] ctx;
    logic [DataW-1:0] data;
    logic [5:0] first_byte;
    logic [6:0] byte_count;
    logic first;
    logic last;
    logic err;
    bit maybe_gated;
  } expect_t;

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  longint unsigned last_progress;
  int unsigned errors;
  int unsigned passed;
  int unsigned failed;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Read engine under test
  tnv_host_req_t rd_host_req;
  tnv_host_rsp_t rd_host_rsp;
  logic [Cfg.num_fn-1:0] fn_gate;
  logic [NumSrc-1:0] req_valid;
  logic [NumSrc-1:0] req_ready;
  tnv_hrd_req_t req[NumSrc];
  logic beat_valid;
  logic [1:0] beat_src;
  logic [NumSrc-1:0] beat_ready;
  tnv_hrd_beat_t beat;
  logic [NumSrc-1:0] rd_idle;
  logic [Cfg.num_fn-1:0] rd_fn_busy;
  bit gate_moving;
  int unsigned gate_rises;
  int unsigned busy_checks;
  int unsigned min_delay;
  int unsigned max_delay;
  logic backpressure;
  int unsigned ready_pct;
  bit steer;
  logic [1:0] steer_bank;
  bit hold_r;
  bit in_order;
  bit steer_to_drain;

  tnv_dma_rd #(
      .Cfg(Cfg)
  ) u_rd (
      .clk(clk),
      .rst_n(rst_n),
      .host_req(rd_host_req),
      .host_rsp(rd_host_rsp),
      .fn_gate(fn_gate),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req(req),
      .beat_valid(beat_valid),
      .beat_src(beat_src),
      .beat_ready(beat_ready),
      .beat(beat),
      .idle(rd_idle),
      .fn_busy(rd_fn_busy)
  );

  tb_dma_host u_rd_host (
      .clk(clk),
      .rst_n(rst_n),
      .req(rd_host_req),
      .rsp(rd_host_rsp),
      .min_delay(min_delay),
      .max_delay(max_delay),
      .backpressure(backpressure),
      .steer(steer),
      .steer_bank(steer_bank),
      .hold_r(hold_r),
      .in_order(in_order)
  );

  // Movers end to end
  logic e2e_go;
  logic e2e_finished;
  int unsigned e2e_passed;
  int unsigned e2e_failed;

  tb_dma_e2e u_e2e (
      .clk(clk),
      .go(e2e_go),
      .finished(e2e_finished),
      .passed(e2e_passed),
      .failed(e2e_failed)
  );

  // Host write engine alone
  logic wr_go;
  logic wr_finished;
  int unsigned wr_passed;
  int unsigned wr_failed;

  tb_dma_wr u_wr_cases (
      .clk(clk),
      .go(wr_go),
      .finished(wr_finished),
      .passed(wr_passed),
      .failed(wr_failed)
  );

  // Stimulus and expected beats per source
  tnv_hrd_req_t req_q[NumSrc][$];
  expect_t expect_q[NumSrc][$];
  int unsigned beats_checked[NumSrc];

  function automatic void check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $error("tb_dma: %s", what);
    end
  endfunction

  function automatic void add_read(input int src, input logic [63:0] addr, input int unsigned len,
                                   input logic [FnW-1:0] fn, input logic [CtxW-1:0] ctx);
    tnv_hrd_req_t r;
    logic [63:0] first_line;
    logic [63:0] last_line;
    bit gated;
    r.addr = addr;
    r.len  = LenW'(len);
    r.fn   = fn;
    r.ctx  = ctx;
    req_q[src].push_back(r);
    gated = (fn == GatedFn) && fn_gate[GatedFn];
    first_line = addr >> 6;
    last_line = (addr + 64'(len) - 1) >> 6;
    for (logic [63:0] line = first_line; line <= last_line; line++) begin
      expect_t e;
      logic [63:0] start;
      logic [63:0] stop;
      start = (line == first_line) ? addr : (line << 6);
      stop  = (line == last_line) ? addr + 64'(len) : ((line + 1) << 6);
      e.ctx = ctx;
      if (src == 0) e.ctx[QptrW-1:0] = ctx[QptrW-1:0] + QptrW'(line - first_line);
      e.data = host_line(line << 6);
      e.first_byte = start[5:0];
      e.byte_count = 7'(stop - start);
      e.first = (line == first_line);
      e.last = (line == last_line);
      e.err = gated || (read_resp(line << 6) != AxiRespOkay);
      e.maybe_gated = gate_moving && (fn == GatedFn);
      expect_q[src].push_back(e);
    end
  endfunction

  // Fetch of count SQEs from slot, in the fetch context layout
  function automatic void add_fetch(input int unsigned slot, input int unsigned count,
                                    input logic [FnW-1:0] fn);
    tnv_fetch_ctx_t c;
    c.fn   = fn;
    c.rsvd = 1'b0;
    c.sq   = QidW'($urandom);
    c.slot = QptrW'(slot);
    add_read(0, RegionFetch + 64'(slot * 64) + 64'({fn, 20'b0}), count * 64, fn, CtxW'(c));
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid <= '0;
    end else begin
      for (int s = 0; s < NumSrc; s++) begin
        if (!req_valid[s] || req_ready[s]) begin
          if (req_q[s].size() != 0 && ($urandom % 4 != 0 || !backpressure)) begin
            req[s] <= req_q[s].pop_front();
            req_valid[s] <= 1'b1;
          end else begin
            req_valid[s] <= 1'b0;
          end
        end
      end
    end
  end

  // Consumers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_ready <= '0;
    end else begin
      for (int s = 0; s < NumSrc; s++) beat_ready[s] <= ($urandom % 100) < ready_pct;
      if (beat_valid && beat_ready[beat_src]) begin
        last_progress <= cycle;
        if (expect_q[beat_src].size() == 0) begin
          check(0, $sformatf("unexpected beat for source %0d", beat_src));
        end else begin
          expect_t e;
          e = expect_q[beat_src].pop_front();
          beats_checked[beat_src]++;
          check(beat.ctx == e.ctx, $sformatf("src %0d ctx %h expected %h", beat_src, beat.ctx, e.ctx
                ));
          check(beat.first_byte == e.first_byte && beat.byte_count == e.byte_count, $sformatf(
                "src %0d bytes %0d+%0d expected %0d+%0d",
                beat_src,
                beat.first_byte,
                beat.byte_count,
                e.first_byte,
                e.byte_count
                ));
          check(beat.first == e.first && beat.last == e.last, $sformatf(
                "src %0d first/last %b%b expected %b%b",
                beat_src,
                beat.first,
                beat.last,
                e.first,
                e.last
                ));
          // A piece split after the gate rose is gated, one split before is not
          if (e.maybe_gated) begin
            if (!beat.err) check(beat.data == e.data, $sformatf("src %0d data mismatch", beat_src));
          end else begin
            check(beat.err == e.err, $sformatf(
                  "src %0d err %b expected %b", beat_src, beat.err, e.err));
            if (!e.err) check(beat.data == e.data, $sformatf("src %0d data mismatch", beat_src));
          end
        end
      end
    end
  end

  // Host-side checks: gated functions never reach the bus, budgets hold
  int unsigned fetch_in_flight;
  int unsigned payload_in_flight;
  int unsigned max_in_flight;
  int unsigned max_fetch;
  int unsigned in_flight;
  logic [3:0] region_of_id[128];
  logic [4:0] fn_of_id[128];
  int unsigned fn_on_bus[32];
  bit ar_held;
  logic [Cfg.num_fn-1:0] gate_before;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_in_flight <= 0;
      payload_in_flight <= 0;
      in_flight <= 0;
      ar_held = 1'b0;
      gate_before = '0;
      foreach (fn_on_bus[i]) fn_on_bus[i] = 0;
    end else begin
      int f;
      int p;
      int n;
      f = fetch_in_flight;
      p = payload_in_flight;
      n = in_flight;
      if (rd_host_req.ar_valid && rd_host_rsp.ar_ready) begin
        logic [63:0] a;
        a = rd_host_req.ar.addr;
        region_of_id[rd_host_req.ar.id] = a[39:36];
        if (a[39:36] == 4'h1) f++;
        if (a[39:36] >= 4'h3) p++;
        n++;
        fn_of_id[rd_host_req.ar.id] = a[24:20];
        fn_on_bus[a[24:20]]++;
      end

      // A read first shown on AR needs its function's gate low the cycle before
      if (rd_host_req.ar_valid && !ar_held) begin
        check(!gate_before[rd_host_req.ar.addr[24:20]], $sformatf(
              "new AR of function %0d a cycle after its gate rose", rd_host_req.ar.addr[24:20]));
      end
      ar_held = rd_host_req.ar_valid && !rd_host_rsp.ar_ready;
      gate_before = fn_gate;

      // Every read on the bus shows as busy for its function
      foreach (fn_on_bus[i]) begin
        if (fn_on_bus[i] != 0) begin
          check(rd_fn_busy[i], $sformatf("function %0d has a read on the bus but is not busy", i));
          busy_checks++;
        end
      end
      if (rd_host_rsp.r_valid && rd_host_req.r_ready && rd_host_rsp.r.last) begin
        fn_on_bus[fn_of_id[rd_host_rsp.r.id]]--;
        if (region_of_id[rd_host_rsp.r.id] == 4'h1) f--;
        if (region_of_id[rd_host_rsp.r.id] >= 4'h3) p--;
        n--;
      end
      fetch_in_flight <= f;
      payload_in_flight <= p;
      in_flight <= n;
      if (n > max_in_flight) max_in_flight <= n;
      if (f > max_fetch) max_fetch <= f;
      check(f <= 32, $sformatf("%0d fetch reads in flight", f));
      check(p <= 88, $sformatf("%0d payload reads in flight", p));
      cycle <= cycle + 1;
    end
  end

  // Bank conflicts, seen inside the read engine: a captured beat whose bank
  // the drain reads in the same cycle. Steering toward the drain aims a beat
  // at the bank the drain will read when the beat is captured, two reads on.
  int unsigned conflicts;
  int unsigned conflict_run;
  int unsigned conflict_run_most;
  logic conflict_now;

  assign conflict_now = u_rd.r_valid_q && u_rd.drain_issue && (u_rd.r_bank_q == u_rd.drain_bank);

  always_comb begin
    if (steer_to_drain) steer_bank = u_rd.drain_bank + (u_rd.drain_issue ? 2'd2 : 2'd0);
    else steer_bank = 2'd0;
  end

  always @(posedge clk) begin
    if (conflict_now) begin
      conflicts++;
      conflict_run++;
      if (conflict_run > conflict_run_most) conflict_run_most = conflict_run;
    end else begin
      conflict_run = 0;
    end
  end

  task automatic wait_done(input string name);
    bit busy;
    longint unsigned start;
    start = cycle;
    last_progress = cycle;
    do begin
      @(posedge clk);
      busy = 0;
      for (int s = 0; s < NumSrc; s++) begin
        if (req_q[s].size() != 0 || expect_q[s].size() != 0 || req_valid[s] || !rd_idle[s])
          busy = 1;
      end
      if (cycle - last_progress > Watchdog) begin
        check(0, $sformatf("%s: watchdog, no beat for %0d cycles", name, Watchdog));
        for (int s = 0; s < NumSrc; s++) begin
          req_q[s].delete();
          expect_q[s].delete();
        end
        busy = 0;
      end
    end while (busy);
    repeat (10) @(posedge clk);
    check(!beat_valid, $sformatf("%s: beat left over", name));
    check(rd_fn_busy == '0, $sformatf("%s: a function still busy when idle", name));
  endtask

  task automatic finish_test(input string name, input int unsigned errors_before);
    errors += u_rd_host.protocol_errors;
    u_rd_host.protocol_errors = 0;
    if (errors == errors_before) begin
      passed++;
      $display("tb_dma: %s passed", name);
    end else begin
      failed++;
      $display("tb_dma: %s FAILED", name);
    end
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);
  endtask

  // Idle path: first R beat to the drain output
  task automatic test_latency();
    int unsigned e0;
    longint unsigned r_cycle;
    e0 = errors;
    min_delay = 0;
    max_delay = 0;
    backpressure = 0;
    ready_pct = 100;
    add_read(1, RegionDesc + 64'h40, 64, 0, 32'h1234);
    r_cycle = 0;
    fork
      begin
        while (!(rd_host_rsp.r_valid && rd_host_req.r_ready)) @(posedge clk);
        r_cycle = cycle;
      end
    join_none
    while (!beat_valid) @(posedge clk);
    check(cycle - r_cycle == 3, $sformatf("idle latency %0d cycles", cycle - r_cycle));
    wait_done("latency");
    finish_test("idle latency", e0);
  endtask

  // Every 64-byte offset in a page, lengths across 512-byte and 4 KiB lines
  task automatic test_sweep();
    int unsigned e0;
    int unsigned lens[] = '{1, 63, 64, 65, 448, 512, 513, 1000, 4096, 4097, 8192};
    e0 = errors;
    min_delay = 1;
    max_delay = 300;
    backpressure = 0;
    ready_pct = 95;
    for (int off = 0; off < 64; off++) begin
      for (int l = 0; l < lens.size(); l++) begin
        logic [63:0] addr;
        addr = RegionH2b + 64'(off * 4096 * 3) + 64'(off * 64);
        add_read(2, addr, lens[l], 0, CtxW'({off[15:0], l[15:0]}));
        add_read(3, addr + 64'(8192 - off * 64) - 64'(lens[l] % 97), lens[l], 1, CtxW'($urandom));
      end
      add_read(2, RegionH2b + 64'(off * 64), 4096 - off * 64, 2, CtxW'(off));
      for (int i = 0; i < 4; i++) begin
        int unsigned slot;
        int unsigned count;
        slot  = $urandom % 4096;
        count = 1 + $urandom % (8 - slot % 8);
        add_fetch(slot, count, 0);
        add_read(1, RegionDesc + 64'({$urandom % 65536, 3'b0}), 16 << ($urandom % 5), 3,
                 CtxW'($urandom));
      end
    end
    // Pair fetches across an 8-entry block
    for (int i = 0; i < 16; i++) add_fetch(8 * i + 7, 2, 0);
    wait_done("sweep");
    finish_test("every offset and split", e0);
  endtask

  // Error responses, gating, backpressure and random sizes
  task automatic test_errors();
    int unsigned e0;
    e0 = errors;
    read_errors_on = 1'b1;
    fn_gate = '0;
    fn_gate[GatedFn] = 1'b1;
    min_delay = 1;
    max_delay = 400;
    backpressure = 1;
    ready_pct = 80;
    for (int i = 0; i < 400; i++) begin
      logic [FnW-1:0] fn;
      fn = ($urandom % 6 == 0) ? GatedFn : FnW'($urandom % 4);
      add_read(2, RegionH2b + 64'({fn, 20'b0}) + 64'($urandom % 1000000), 1 + $urandom % 9000, fn,
               CtxW'($urandom));
      add_read(3, RegionCmp + 64'({fn, 20'b0}) + 64'($urandom % 1000000), 1 + $urandom % 3000, fn,
               CtxW'($urandom));
      add_fetch($urandom % 4096 & ~7, 1 + $urandom % 8, fn);
      add_read(1, RegionDesc + 64'({fn, 20'b0}) + 64'({$urandom % 32768, 4'b0}),
               16 << ($urandom % 5), fn, CtxW'($urandom));
    end
    wait_done("errors");
    read_errors_on = 1'b0;
    fn_gate = '0;
    finish_test("error responses and gating", e0);
  endtask

  // The gate of one function rises and falls in the middle of traffic. Reads
  // of the others never see it.
  task automatic test_gate_moving();
    int unsigned e0;
    e0 = errors;
    gate_moving = 1'b1;
    min_delay = 1;
    max_delay = 200;
    backpressure = 1;
    ready_pct = 80;
    fork
      begin
        for (int i = 0; i < 300; i++) begin
          logic [FnW-1:0] fn;
          fn = ($urandom % 3 == 0) ? GatedFn : FnW'($urandom % 4);
          add_read(2, RegionH2b + 64'({fn, 20'b0}) + 64'($urandom % 1000000), 1 + $urandom % 9000,
                   fn, CtxW'($urandom));
          add_read(3, RegionCmp + 64'({fn, 20'b0}) + 64'($urandom % 1000000), 1 + $urandom % 3000,
                   fn, CtxW'($urandom));
          add_read(1, RegionDesc + 64'({fn, 20'b0}) + 64'({$urandom % 32768, 4'b0}),
                   16 << ($urandom % 5), fn, CtxW'($urandom));
          repeat ($urandom % 30) @(posedge clk);
        end
      end
      begin
        repeat (40) begin
          repeat (20 + $urandom % 300) @(posedge clk);
          #1 fn_gate[GatedFn] = ~fn_gate[GatedFn];
          if (fn_gate[GatedFn]) gate_rises++;
        end
      end
    join
    wait_done("gate moving");
    fn_gate = '0;
    gate_moving = 1'b0;
    check(gate_rises == 20 && busy_checks > 10000, $sformatf(
          "%0d gate rises, %0d busy checks", gate_rises, busy_checks));
    finish_test("gate rising and falling in traffic", e0);
  endtask

  // A beat captured on every cycle for the bank the drain reads in that
  // cycle, so every beat waits in its bank's queue. The buffer is filled
  // first while the consumers are stopped, so that the drain then runs on
  // every cycle beside the new responses, until a gap in the responses ends
  // the run. Error responses are on, so the error bits are checked with the
  // data.
  task automatic test_conflict_every_cycle();
    int unsigned e0;
    e0 = errors;
    read_errors_on = 1'b1;
    min_delay = 4;
    max_delay = 4;
    backpressure = 0;
    ready_pct = 0;
    conflicts = 0;
    conflict_run_most = 0;
    steer = 1'b1;
    steer_to_drain = 1'b1;
    for (int round = 0; round < 3; round++) begin
      ready_pct = 0;
      for (int i = 0; i < 200; i++) begin
        add_read(2, RegionH2b + 64'((i % 255) * 4096), 4096, 0, CtxW'($urandom));
        add_read(3, RegionCmp + 64'(i * 512) + 64'($urandom % 64), 448, 0, CtxW'($urandom));
      end
      repeat (2000) @(posedge clk);
      ready_pct = 100;
      wait_done("conflict every cycle");
    end
    steer = 1'b0;
    steer_to_drain = 1'b0;
    read_errors_on = 1'b0;
    $display("tb_dma: %0d bank conflicts, at most %0d cycles in a row", conflicts,
             conflict_run_most);
    check(conflict_run_most >= 150 && conflicts >= 600, $sformatf(
          "%0d bank conflicts, at most %0d in a row", conflicts, conflict_run_most));
    finish_test("bank conflict on every cycle", e0);
  endtask

  // Responses wait until every read ID is taken by an eight-beat piece, all
  // of which start in bank 0. A quarter of them then return in order while
  // the consumers are stopped. Then the rest send their first beats, all in
  // bank 0, back to back while the drain works through the complete ones.
  // Bank 0's queue fills, so R is held.
  task automatic test_r_held();
    int unsigned e0;
    int unsigned held0;
    e0 = errors;
    held0 = u_rd_host.r_held;
    read_errors_on = 1'b1;
    min_delay = 1;
    max_delay = 1;
    backpressure = 0;
    ready_pct = 100;
    for (int round = 0; round < 4; round++) begin
      hold_r = 1'b1;
      for (int i = 0; i < 40; i++) begin
        add_read(2, RegionH2b + 64'(i * 4096), 4096, 0, CtxW'($urandom));
        add_fetch(8 * ($urandom % 512), 8, 0);
      end
      repeat (400) @(posedge clk);
      in_order = 1'b1;
      hold_r = 1'b0;
      ready_pct = 0;
      repeat (240) @(posedge clk);
      in_order = 1'b0;
      ready_pct = 100;
      steer = 1'b1;
      wait_done("R held");
      steer = 1'b0;
    end
    read_errors_on = 1'b0;
    $display("tb_dma: R held %0d cycles, at most %0d in a row", u_rd_host.r_held - held0,
             u_rd_host.r_held_most);
    check(u_rd_host.r_held - held0 >= 20, $sformatf(
          "R held only %0d cycles", u_rd_host.r_held - held0));
    check(u_rd_host.r_held_most <= 2, $sformatf("R held %0d cycles in a row", u_rd_host.r_held_most
          ));
    finish_test("R held by a full bank queue", e0);
  endtask

  // A beat that waits in its bank's queue while the drain comes to it.
  // One-beat pieces P0 to P119 lie in bank i mod 4. All but those of bank 0
  // return first, then P0, three later bank-0 pieces that meet the drain's
  // read of P0 and queue up behind it, and P4, which lands in the queue just
  // before the drain wants it, and so on down the list.
  task automatic test_queued_beat();
    int unsigned e0;
    int unsigned head;
    int unsigned tail;
    e0 = errors;
    read_errors_on = 1'b1;
    min_delay = 1;
    max_delay = 1;
    backpressure = 0;
    ready_pct = 100;
    hold_r = 1'b1;
    for (int i = 0; i < 120; i++) add_read(1, RegionDesc + 64'(i * 64), 64, 0, CtxW'($urandom));
    repeat (300) @(posedge clk);
    for (int i = 0; i < 120; i++) begin
      if (i % 4 != 0) u_rd_host.script.push_back(RegionDesc + 64'(i * 64));
    end
    head = 0;
    tail = 116;
    u_rd_host.script.push_back(RegionDesc);
    while (head + 4 <= tail) begin
      for (int a = 0; a < 3 && tail > head + 4; a++) begin
        u_rd_host.script.push_back(RegionDesc + 64'(tail * 64));
        tail -= 4;
      end
      head += 4;
      u_rd_host.script.push_back(RegionDesc + 64'(head * 64));
    end
    hold_r = 1'b0;
    wait_done("queued beat");
    check(u_rd_host.script.size() == 0, $sformatf(
          "%0d lines of the script not sent", u_rd_host.script.size()));
    read_errors_on = 1'b0;
    finish_test("beat drained only once out of its bank queue", e0);
  endtask

  // One-beat pieces back to back from two sources drain at one beat a cycle
  task automatic test_single_beats();
    int unsigned e0;
    longint unsigned first_cycle;
    longint unsigned last_cycle;
    int unsigned beats;
    int unsigned total;
    e0 = errors;
    min_delay = 20;
    max_delay = 20;
    backpressure = 0;
    ready_pct = 100;
    total = 0;
    for (int i = 0; i < 1000; i++) begin
      add_fetch(i % 4096, 1, 0);
      add_read(1, RegionDesc + 64'(i * 64), 64, 0, CtxW'($urandom));
      total += 2;
    end
    beats = 0;
    first_cycle = 0;
    last_cycle = 0;
    fork
      begin
        while (beats < total) begin
          @(posedge clk);
          if (beat_valid && beat_ready[beat_src]) begin
            if (beats == 0) first_cycle = cycle;
            last_cycle = cycle;
            beats++;
          end
        end
      end
      wait_done("one-beat pieces");
    join
    $display("tb_dma: %0d one-beat pieces drained in %0d cycles", total,
             last_cycle - first_cycle + 1);
    check(10 * (last_cycle - first_cycle + 1) <= 11 * longint'(total), $sformatf(
          "%0d one-beat pieces took %0d cycles", total, last_cycle - first_cycle + 1));
    finish_test("one-beat pieces back to back", e0);
  endtask

  initial begin
    errors = 0;
    steer = 1'b0;
    steer_to_drain = 1'b0;
    hold_r = 1'b0;
    in_order = 1'b0;
    gate_moving = 1'b0;
    gate_rises = 0;
    busy_checks = 0;
    e2e_go = 1'b0;
    wr_go = 1'b0;
    passed = 0;
    failed = 0;
    cycle = 0;
    fn_gate = '0;
    min_delay = 0;
    max_delay = 0;
    backpressure = 0;
    ready_pct = 100;
    reset_dut();
    test_latency();
    test_sweep();
    test_errors();
    test_gate_moving();
    test_conflict_every_cycle();
    // The host counts banks from the reads it sees, so start again from
    // reset after the gated reads, which it never sees
    reset_dut();
    test_r_held();
    reset_dut();
    test_queued_beat();
    test_single_beats();
    check(max_in_flight >= 100, $sformatf("only %0d reads in flight at once", max_in_flight));
    begin
      int unsigned seen;
      seen = 0;
      for (int i = 0; i < 128; i++) seen += u_rd_host.id_seen[i];
      check(seen == 128, $sformatf("only %0d read IDs used", seen));
    end
    $display("tb_dma: read beats checked %0d %0d %0d %0d, most reads in flight %0d, fetch %0d",
             beats_checked[0], beats_checked[1], beats_checked[2], beats_checked[3], max_in_flight,
             max_fetch);
    e2e_go = 1'b1;
    wait (e2e_finished);
    passed += e2e_passed;
    failed += e2e_failed;
    wr_go = 1'b1;
    wait (wr_finished);
    passed += wr_passed;
    failed += wr_failed;
    $display("tb_dma: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_dma: failures");
    $finish;
  end

endmodule
