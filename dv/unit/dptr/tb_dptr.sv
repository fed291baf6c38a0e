// Unit testbench of tnv_dptr with a host memory model and a reference PRP walker
module tb_dptr;
  import tnv_pkg::*;

  localparam tnv_cfg_t Cfg = TNV_ENTERPRISE;
  localparam int unsigned Watchdog = 2000000;
  localparam int unsigned PhaseLimit = 400000;
  localparam longint unsigned PageBytes = 4096;

  typedef struct {
    longint unsigned addr;
    longint unsigned len;
    bit err;
    logic [7:0] sc;
  } exp_seg_t;

  typedef struct {
    longint unsigned addr;
    longint unsigned len;
    logic [CtxW-1:0] ctx;
    int due;
  } read_t;

  // Faults planted in a transfer
  typedef enum int {
    FaultNone,
    FaultPrp1Offset,
    FaultPrp2Offset,
    FaultListPointer,
    FaultEntryOffset,
    FaultChainPointer,
    FaultReadError,
    FaultSgl
  } fault_e;

  logic clk;
  logic rst_n;
  logic xfer_valid;
  logic xfer_ready;
  tnv_xfer_t xfer;
  logic drd_req_valid;
  logic drd_req_ready;
  tnv_hrd_req_t drd_req;
  logic drd_beat_valid;
  logic drd_beat_ready;
  tnv_hrd_beat_t drd_beat;
  logic h2b_seg_valid;
  logic h2b_seg_ready;
  tnv_seg_t h2b_seg;
  tnv_xfer_t h2b_xfer;
  logic b2h_seg_valid;
  logic b2h_seg_ready;
  tnv_seg_t b2h_seg;
  tnv_xfer_t b2h_xfer;

  tnv_dptr #(
      .Cfg(Cfg)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .xfer_valid(xfer_valid),
      .xfer_ready(xfer_ready),
      .xfer(xfer),
      .drd_req_valid(drd_req_valid),
      .drd_req_ready(drd_req_ready),
      .drd_req(drd_req),
      .drd_beat_valid(drd_beat_valid),
      .drd_beat_ready(drd_beat_ready),
      .drd_beat(drd_beat),
      .h2b_seg_valid(h2b_seg_valid),
      .h2b_seg_ready(h2b_seg_ready),
      .h2b_seg(h2b_seg),
      .h2b_xfer(h2b_xfer),
      .b2h_seg_valid(b2h_seg_valid),
      .b2h_seg_ready(b2h_seg_ready),
      .b2h_seg(b2h_seg),
      .b2h_xfer(b2h_xfer)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Host memory: PRP list entries by qword address, failing lines by line
  // address, and the entries of every list laid out, which a walk may read
  logic [63:0] mem[longint unsigned];
  bit bad_line[longint unsigned];
  bit allowed[longint unsigned];
  longint unsigned next_list_page;
  longint unsigned data_entries[$];
  longint unsigned chain_entries[$];

  // Expected segments by tag
  exp_seg_t exp_all[$];
  int exp_base[1024];
  int exp_count[1024];
  int exp_cursor[1024];
  tnv_xfer_t record[1024];
  bit in_flight[1024];
  int walk_of[1024];
  int fn_in_flight[32];
  int max_fn_in_flight[32];
  int in_flight_total;
  int max_in_flight;
  int next_tag;

  int cycle;
  int passed;
  int failed;
  int accepted;
  int finished;
  int aborted;
  int segments;
  int error_segments;
  int chain_hops;
  int exact_page_ends;
  int stall_cycles;
  int faults_planted;
  int offset_bit;
  bit lock_valid[2];
  int lock_tag[2];

  // Test knobs
  int latency_min;
  int latency_max;
  int seg_ready_pct;
  int xfer_gap_pct;
  bit pace_h2b;
  int pace_next;
  int pace_tag;

  int long_lists[9] = '{100, 255, 256, 257, 511, 512, 513, 600, 1030};
  int paced_pages[2] = '{32, 256};

  tnv_xfer_t send_q[$];
  read_t read_q[$];
  int beat_index;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("tb_dptr: %s at cycle %0d", what, cycle);
    end
  endtask

  function automatic longint unsigned min64(input longint unsigned a, input longint unsigned b);
    return (a < b) ? a : b;
  endfunction

  function automatic longint unsigned data_page();
    longint unsigned a;
    a = {$urandom, $urandom};
    return (a & 64'h0000_0FFF_FFFF_F000) | 64'h0000_8000_0000_0000;
  endfunction

  function automatic longint unsigned new_list_page();
    longint unsigned p;
    p = next_list_page;
    next_list_page += PageBytes;
    return p;
  endfunction

  // Lays out a valid PRP list of n data entries; chain_offset < 0 picks one at random
  function automatic longint unsigned build_list(input int n, input int first_offset,
                                                 input int chain_offset);
    longint unsigned pointer;
    longint unsigned head;
    int left;
    head = new_list_page() + longint'(first_offset);
    pointer = head;
    left = n;
    while (left > 0) begin
      int room;
      room = int'((PageBytes - (pointer & 64'hFFF)) / 8);
      for (int i = 0; i < room && left > 0; i++) begin
        longint unsigned at;
        at = pointer + longint'(8 * i);
        if (i == room - 1 && left > 1) begin
          longint unsigned next;
          int offset;
          offset = (chain_offset < 0) ? 8 * $urandom_range(0, 511) : chain_offset;
          next = new_list_page() + longint'(offset);
          mem[at>>3] = next;
          allowed[at>>3] = 1'b1;
          chain_entries.push_back(at);
          pointer = next;
          break;
        end
        mem[at>>3] = data_page();
        allowed[at>>3] = 1'b1;
        data_entries.push_back(at);
        left--;
      end
    end
    return head;
  endfunction

  // Reference walk from the NVMe PRP rules
  function automatic void reference(input tnv_xfer_t x);
    longint unsigned left;
    longint unsigned offset;
    longint unsigned first;
    longint unsigned pointer;
    exp_seg_t s;
    int tag;
    tag = int'(x.tag);
    exp_base[tag] = exp_all.size();
    left = x.len;
    s.addr = 0;
    s.len = 0;
    s.err = 1'b1;
    if (x.psdt != 2'b00) begin
      s.sc = ScInvalidField;
      exp_all.push_back(s);
    end else if (x.dptr1[1:0] != 2'b00) begin
      s.sc = ScInvalidPrpOffset;
      exp_all.push_back(s);
    end else begin
      offset = x.dptr1 & 64'hFFF;
      first  = min64(PageBytes - offset, left);
      exp_all.push_back(exp_seg_t'{x.dptr1, first, 1'b0, 8'h00});
      left -= first;
      if (left == 0) begin
      end else if (left <= PageBytes) begin
        if ((x.dptr2 & 64'hFFF) != 0) begin
          s.sc = ScInvalidPrpOffset;
          exp_all.push_back(s);
        end else begin
          exp_all.push_back(exp_seg_t'{x.dptr2, left, 1'b0, 8'h00});
        end
      end else if ((x.dptr2 & 64'h7) != 0) begin
        s.sc = ScInvalidPrpOffset;
        exp_all.push_back(s);
      end else begin
        bit done;
        pointer = x.dptr2;
        done = 1'b0;
        while (!done) begin
          int room;
          room = int'((PageBytes - (pointer & 64'hFFF)) / 8);
          for (int i = 0; i < room; i++) begin
            longint unsigned at;
            longint unsigned entry;
            at = pointer + longint'(8 * i);
            if (bad_line.exists(at >> 6)) begin
              s.sc = ScDataXferError;
              exp_all.push_back(s);
              done = 1'b1;
              break;
            end
            if (!mem.exists(at >> 3)) $fatal(1, "tb_dptr: list entry %h never written", at);
            entry = mem[at>>3];
            if (i == room - 1 && left > PageBytes) begin
              if ((entry & 64'h7) != 0) begin
                s.sc = ScInvalidPrpOffset;
                exp_all.push_back(s);
                done = 1'b1;
              end else begin
                pointer = entry;
              end
              break;
            end
            if ((entry & 64'hFFF) != 0) begin
              s.sc = ScInvalidPrpOffset;
              exp_all.push_back(s);
              done = 1'b1;
              break;
            end
            if (i == room - 1 && left == PageBytes) exact_page_ends++;
            exp_all.push_back(exp_seg_t'{entry, min64(PageBytes, left), 1'b0, 8'h00});
            left -= min64(PageBytes, left);
            if (left == 0) begin
              done = 1'b1;
              break;
            end
          end
        end
      end
    end
    exp_count[tag]  = exp_all.size() - exp_base[tag];
    exp_cursor[tag] = 0;
  endfunction

  // A nonzero offset in the low bits: the given bit when one is forced, else random
  function automatic int bad_offset(input int bits);
    if (offset_bit >= 0) return 1 << (offset_bit % bits);
    return $urandom_range(1, (1 << bits) - 1);
  endfunction

  // Builds one PRP transfer, plants a fault and queues it
  function automatic void add_xfer(input int offset, input longint unsigned len,
                                   input int list_offset, input int chain_offset,
                                   input fault_e fault_in, input int fn);
    fault_e fault;
    tnv_xfer_t x;
    longint unsigned first;
    longint unsigned rest;
    fault = fault_in;
    x = '0;
    x.tag = TagW'(next_tag);
    next_tag = (next_tag + 1) % 1024;
    x.fn = FnW'(fn);
    case ($urandom_range(
        0, 2
    ))
      0: x.dir = DirH2B;
      1: x.dir = DirB2H;
      default: x.dir = DirCompare;
    endcase
    x.dptr1 = data_page() + longint'(offset);
    x.dptr2 = {$urandom, $urandom};
    x.mptr = {$urandom, $urandom};
    x.len = LenW'(len);
    x.meta_len = $urandom;
    x.buf_addr = BaddrW'({$urandom, $urandom});
    x.pi.ref_tag = $urandom;
    data_entries.delete();
    chain_entries.delete();
    first = min64(PageBytes - longint'(offset), len);
    rest  = len - first;
    if (rest > PageBytes) begin
      x.dptr2 = build_list(int'((rest + PageBytes - 1) / PageBytes), list_offset, chain_offset);
    end else if (rest > 0) begin
      x.dptr2 = data_page();
    end

    if ((fault == FaultEntryOffset || fault == FaultReadError) && data_entries.size() == 0) begin
      fault = FaultNone;
    end
    if (fault == FaultChainPointer && chain_entries.size() == 0) fault = FaultNone;
    case (fault)
      FaultPrp1Offset: x.dptr1[1:0] = 2'($urandom_range(1, 3));
      FaultPrp2Offset: x.dptr2[11:0] = 12'(bad_offset(12));
      FaultListPointer: x.dptr2[2:0] = 3'(bad_offset(3));
      FaultEntryOffset: begin
        longint unsigned at;
        at = data_entries[$urandom_range(0, data_entries.size()-1)];
        mem[at>>3] = mem[at>>3] | 64'(bad_offset(12));
      end
      FaultChainPointer: begin
        longint unsigned at;
        at = chain_entries[$urandom_range(0, chain_entries.size()-1)];
        mem[at>>3] = mem[at>>3] | 64'(bad_offset(3));
      end
      FaultReadError: begin
        longint unsigned at;
        if (chain_entries.size() != 0 && $urandom_range(0, 1) != 0) begin
          at = chain_entries[$urandom_range(0, chain_entries.size()-1)];
        end else begin
          at = data_entries[$urandom_range(0, data_entries.size()-1)];
        end
        bad_line[at>>6] = 1'b1;
      end
      FaultSgl: x.psdt = 2'($urandom_range(1, 3));
      default: ;
    endcase

    if (fault != FaultNone) faults_planted++;
    reference(x);
    record[int'(x.tag)] = x;
    send_q.push_back(x);
  endfunction

  function automatic longint unsigned pages(input int n);
    return longint'(n) * PageBytes;
  endfunction

  // Transfers into the unit
  always @(posedge clk) begin
    if (!rst_n) begin
      xfer_valid <= 1'b0;
    end else begin
      if (xfer_valid && xfer_ready) begin
        int tag;
        int fn;
        tag = int'(xfer.tag);
        fn  = int'(xfer.fn);
        check(!in_flight[tag], "tag reused while in flight");
        in_flight[tag] = 1'b1;
        walk_of[tag]   = -1;
        fn_in_flight[fn]++;
        in_flight_total++;
        accepted++;
        if (fn_in_flight[fn] > max_fn_in_flight[fn]) max_fn_in_flight[fn] = fn_in_flight[fn];
        if (in_flight_total > max_in_flight) max_in_flight = in_flight_total;
        check(fn_in_flight[fn] <= 8, "more than 8 walks for one function");
        void'(send_q.pop_front());
      end
      if (!(xfer_valid && !xfer_ready)) begin
        xfer_valid <= (send_q.size() != 0) && ($urandom_range(0, 99) >= xfer_gap_pct);
        if (send_q.size() != 0) xfer <= send_q[0];
      end
    end
  end

  // Host memory answering descriptor reads in issue order
  always @(posedge clk) begin
    if (!rst_n) begin
      drd_req_ready  <= 1'b0;
      drd_beat_valid <= 1'b0;
      beat_index = 0;
    end else begin
      if (drd_req_valid && drd_req_ready) begin
        read_t r;
        longint unsigned a;
        a = drd_req.addr;
        check(drd_req.len != 0 && drd_req.len[2:0] == 3'b000 && a[2:0] == 3'b000,
              "descriptor read not in whole entries");
        check((a >> 12) == ((a + drd_req.len - 1) >> 12), "descriptor read crosses a page");
        for (longint unsigned q = a; q < a + drd_req.len; q += 8) begin
          if (!allowed.exists(q >> 3)) begin
            check(1'b0, $sformatf("descriptor read outside the list at %h", q));
            break;
          end
        end
        r.addr = a;
        r.len  = drd_req.len;
        r.ctx  = drd_req.ctx;
        r.due  = cycle + $urandom_range(latency_min, latency_max);
        read_q.push_back(r);
      end
      drd_req_ready <= ($urandom_range(0, 9) != 0);

      if (drd_beat_valid) begin
        check(drd_beat_ready, "descriptor beat not taken");
        if (drd_beat.last) begin
          void'(read_q.pop_front());
          beat_index = 0;
        end else begin
          beat_index++;
        end
      end
      drd_beat_valid <= 1'b0;
      if (read_q.size() != 0 && read_q[0].due <= cycle && $urandom_range(0, 3) != 0) begin
        longint unsigned line;
        longint unsigned lo;
        longint unsigned hi;
        longint unsigned stop;
        read_t r;
        tnv_hrd_beat_t b;
        r = read_q[0];
        line = (r.addr & ~64'h3F) + 64 * longint'(beat_index);
        stop = r.addr + r.len;
        lo = (line > r.addr) ? line : r.addr;
        hi = (line + 64 < stop) ? line + 64 : stop;
        b = '0;
        b.ctx = r.ctx;
        for (int q = 0; q < 8; q++) begin
          longint unsigned key;
          key = (line >> 3) + longint'(q);
          b.data[q*64+:64] = mem.exists(key) ? mem[key] : {$urandom, $urandom};
        end
        b.first_byte = 6'(lo - line);
        b.byte_count = 7'(hi - lo);
        b.first = (beat_index == 0);
        b.last = (hi == stop);
        b.err = bad_line.exists(line >> 6);
        drd_beat <= b;
        drd_beat_valid <= 1'b1;
      end
    end
  end

  // Movers: check each segment against the reference walk
  task automatic take_segment(input int chan, input tnv_seg_t s, input tnv_xfer_t x);
    int tag;
    exp_seg_t e;
    tag = int'(s.tag);
    segments++;
    if (!in_flight[tag]) begin
      check(1'b0, $sformatf("segment for tag %0d not in flight", tag));
      return;
    end
    check((chan == 0) == (record[tag].dir == DirH2B), "segment on the wrong channel");
    check(x == record[tag], "transfer record shown with the segment");
    if (walk_of[tag] < 0) walk_of[tag] = int'(s.walk);
    check(walk_of[tag] == int'(s.walk), "walk changed inside a transfer");
    if (lock_valid[chan]) check(tag == lock_tag[chan], "walks interleaved on a channel");
    check(!s.meta && !s.bucket, "meta or bucket set on a PRP segment");
    if (exp_cursor[tag] >= exp_count[tag]) begin
      check(1'b0, $sformatf("tag %0d has more segments than expected", tag));
      return;
    end
    e = exp_all[exp_base[tag]+exp_cursor[tag]];
    check(s.first == (exp_cursor[tag] == 0), "first flag");
    check(s.last == (exp_cursor[tag] == exp_count[tag] - 1), $sformatf(
          "last flag of tag %0d segment %0d", tag, exp_cursor[tag]));
    check(s.err == e.err, $sformatf("err flag of tag %0d segment %0d", tag, exp_cursor[tag]));
    check(longint'(s.len) == e.len, $sformatf(
          "length of tag %0d segment %0d: %0d, expected %0d", tag, exp_cursor[tag], s.len, e.len));
    if (e.err) begin
      check(
          s.status.sct == SctGeneric && s.status.sc == e.sc &&
                s.status.dnr == (e.sc != ScDataXferError) && !s.status.more && s.status.crd == '0,
          $sformatf("status %h of tag %0d, expected %h", s.status.sc, tag, e.sc));
      error_segments++;
    end else begin
      check(s.addr == e.addr, $sformatf(
            "address of tag %0d segment %0d: %h, expected %h", tag, exp_cursor[tag], s.addr, e.addr
            ));
    end
    exp_cursor[tag]++;
    lock_valid[chan] = !s.last;
    lock_tag[chan]   = tag;
    if (s.last) begin
      in_flight[tag] = 1'b0;
      fn_in_flight[int'(record[tag].fn)]--;
      in_flight_total--;
      finished++;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      h2b_seg_ready <= 1'b0;
      b2h_seg_ready <= 1'b0;
    end else begin
      cycle++;
      if (h2b_seg_valid && h2b_seg_ready) begin
        take_segment(0, h2b_seg, h2b_xfer);
        if (pace_h2b) pace_next = cycle + 64;
      end
      if (b2h_seg_valid && b2h_seg_ready) take_segment(1, b2h_seg, b2h_xfer);

      // A paced mover takes one 4 KiB segment every 64 cycles and counts the
      // cycles it waits once the list is flowing.
      if (pace_h2b) begin
        if (cycle >= pace_next && !h2b_seg_valid && exp_cursor[pace_tag] >= 2 &&
            in_flight[pace_tag]) begin
          stall_cycles++;
        end
        h2b_seg_ready <= (cycle + 1 >= pace_next);
      end else begin
        h2b_seg_ready <= ($urandom_range(0, 99) < seg_ready_pct);
      end
      b2h_seg_ready <= ($urandom_range(0, 99) < seg_ready_pct);
    end
  end

  task automatic drain(input string phase);
    int start;
    start = cycle;
    while (send_q.size() != 0 || in_flight_total != 0 || read_q.size() != 0) begin
      @(posedge clk);
      if (cycle - start > PhaseLimit || cycle > Watchdog) begin
        check(1'b0, $sformatf("watchdog in %s", phase));
        $display("tb_dptr: %0d passed, %0d failed", passed, failed);
        $fatal(1, "tb_dptr hung");
      end
    end
    repeat (20) @(posedge clk);
    $display("tb_dptr: %s done at cycle %0d, %0d transfers", phase, cycle, finished);
  endtask

  function automatic fault_e random_fault(input longint unsigned len, input int offset);
    longint unsigned rest;
    rest = len - min64(PageBytes - longint'(offset), len);
    case ($urandom_range(
        0, 6
    ))
      0: return FaultPrp1Offset;
      1: return (rest > 0 && rest <= PageBytes) ? FaultPrp2Offset : FaultNone;
      2: return (rest > PageBytes) ? FaultListPointer : FaultNone;
      3: return (rest > PageBytes) ? FaultEntryOffset : FaultNone;
      4: return (rest > PageBytes) ? FaultReadError : FaultNone;
      5: return FaultSgl;
      default: return FaultNone;
    endcase
  endfunction

  initial begin
    rst_n = 1'b0;
    next_list_page = 64'h0000_0010_0000_0000;
    latency_min = 1;
    latency_max = 40;
    seg_ready_pct = 70;
    xfer_gap_pct = 20;
    pace_h2b = 1'b0;
    offset_bit = -1;
    for (int i = 0; i < 1024; i++) in_flight[i] = 1'b0;
    for (int f = 0; f < 32; f++) begin
      fn_in_flight[f] = 0;
      max_fn_in_flight[f] = 0;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // PRP1 at every dword offset, one page, two pages and short lists
    for (int offset = 0; offset < 4096; offset += 4) begin
      longint unsigned len;
      case (offset % 12)
        0: len = longint'($urandom_range(1, 4096 - offset));
        4: len = longint'(4096 - offset) + longint'($urandom_range(1, 4096));
        default:
        len = longint'(4096 - offset) + pages($urandom_range(1, 12)) +
            longint'($urandom_range(0, 4095));
      endcase
      add_xfer(offset, len, 8 * $urandom_range(0, 511), -1, FaultNone, $urandom_range(0, 3));
    end
    drain("PRP1 offsets");

    // List lengths from 2 to 70 entries, then long lists across pages
    for (int n = 2; n <= 70; n++) begin
      add_xfer(0, pages(n + 1), 0, 0, FaultNone, n % 4);
      add_xfer(4 * $urandom_range(0, 1023), pages(n) + longint'($urandom_range(1, 4096)),
               8 * $urandom_range(0, 511), -1, FaultNone, n % 4);
    end
    foreach (long_lists[i]) begin
      int n;
      n = long_lists[i];
      add_xfer(0, pages(n + 1), 0, 0, FaultNone, i % 4);
      add_xfer(0, pages(n + 1) - 512, 8 * $urandom_range(0, 511), -1, FaultNone, i % 4);
    end
    drain("list lengths");

    // Entries ending exactly on a list page's last entry, and one more than that
    for (int k = 0; k < 24; k++) begin
      int list_offset;
      int room;
      list_offset = (k < 4) ? 8 * (511 - k) : ((k < 8) ? 8 * (k - 4) : 8 * $urandom_range(0, 511));
      room = (4096 - list_offset) / 8;
      add_xfer(0, pages(room + 1), list_offset, 0, FaultNone, k % 4);
      add_xfer(0, pages(room + 2), list_offset, 0, FaultNone, k % 4);
      add_xfer(0, pages(room + 1) - 4, list_offset, 0, FaultNone, k % 4);
      add_xfer(0, pages(room + 512), list_offset, 0, FaultNone, k % 4);
      add_xfer(0, pages(room + 513), list_offset, 0, FaultNone, k % 4);
      add_xfer(2048, pages(room + 1) + 2048, list_offset, -1, FaultNone, k % 4);
    end
    drain("list page ends");
    check(exact_page_ends >= 24, "cases ending exactly on a page's last entry");

    // Chains with random offsets and one-entry pages
    for (int k = 0; k < 60; k++) begin
      add_xfer(4 * $urandom_range(0, 1023), pages($urandom_range(2, 1200)), 8 * $urandom_range(
               500, 511), -1, FaultNone, k % 4);
    end
    drain("chained lists");

    // Offset errors, read errors and SGL
    for (int k = 0; k < 400; k++) begin
      int offset;
      longint unsigned len;
      offset = 4 * $urandom_range(0, 1023);
      case (k % 3)
        0: len = longint'($urandom_range(1, 8192));
        1: len = pages($urandom_range(2, 40)) + longint'($urandom_range(0, 4095));
        default: len = pages($urandom_range(500, 700));
      endcase
      add_xfer(offset, len, 8 * $urandom_range(0, 511), -1, random_fault(len, offset),
               $urandom_range(0, 3));
    end
    for (int k = 0; k < 40; k++) begin
      add_xfer(0, pages($urandom_range(520, 1500)), 8 * $urandom_range(400, 511), -1,
               FaultChainPointer, k % 4);
    end

    // Each offset bit alone
    for (offset_bit = 0; offset_bit < 12; offset_bit++) begin
      add_xfer(0, pages(2), 0, 0, FaultPrp2Offset, 0);
      add_xfer(0, pages($urandom_range(3, 30)), 0, 0, FaultEntryOffset, 1);
      add_xfer(0, pages($urandom_range(3, 30)), 0, 0, FaultListPointer, 2);
      add_xfer(0, pages($urandom_range(600, 700)), 0, 0, FaultChainPointer, 3);
    end
    offset_bit = -1;
    drain("errors");
    check(error_segments == faults_planted && faults_planted > 200, $sformatf(
          "%0d error segments for %0d planted faults", error_segments, faults_planted));

    // Sixteen walks at once with slow movers
    seg_ready_pct = 10;
    xfer_gap_pct  = 0;
    for (int k = 0; k < 200; k++) begin
      add_xfer(4 * $urandom_range(0, 1023), pages($urandom_range(1, 80)), 8 * $urandom_range(0, 511
               ), -1, ($urandom_range(0, 9) == 0) ? FaultEntryOffset : FaultNone, k % 4);
    end
    drain("sixteen walks");
    check(error_segments == faults_planted, "error segments for planted faults");
    check(max_in_flight == 16, $sformatf("peak of %0d walks", max_in_flight));

    // One function alone is held to eight walks
    for (int k = 0; k < 60; k++) begin
      add_xfer(0, pages($urandom_range(4, 40)), 0, 0, FaultNone, 9);
    end
    drain("one function");
    check(max_fn_in_flight[9] == 8, $sformatf(
          "peak of %0d walks for one function", max_fn_in_flight[9]));

    // A 128 KiB and a 1 MiB transfer behind 400 cycles of host latency never
    // wait on descriptors once the list has started.
    seg_ready_pct = 100;
    latency_min   = 400;
    latency_max   = 400;
    foreach (paced_pages[i]) begin
      pace_h2b = 1'b1;
      pace_next = 0;
      pace_tag = next_tag;
      stall_cycles = 0;
      add_xfer(0, pages(paced_pages[i]), 0, 0, FaultNone, 1);
      record[pace_tag].dir = DirH2B;
      send_q[0].dir = DirH2B;
      drain("paced transfer");
      check(stall_cycles == 0, $sformatf(
            "%0d pages: mover waited %0d cycles", paced_pages[i], stall_cycles));
      pace_h2b = 1'b0;
    end

    // Reset in mid-traffic, then a transfer offered in the first cycle after it
    seg_ready_pct = 50;
    latency_min   = 1;
    latency_max   = 60;
    for (int round = 0; round < 3; round++) begin
      for (int k = 0; k < 60; k++) begin
        add_xfer(4 * $urandom_range(0, 1023), pages($urandom_range(1, 300)), 8 * $urandom_range(
                 0, 511), -1, FaultNone, k % 4);
      end
      repeat ($urandom_range(50, 400)) @(posedge clk);
      for (int wait_cycles = 0; wait_cycles < 2000; wait_cycles++) begin
        if (in_flight_total != 0 && read_q.size() != 0) break;
        @(posedge clk);
      end
      check(in_flight_total != 0 && read_q.size() != 0, "traffic in flight at the reset");
      @(negedge clk);
      rst_n = 1'b0;
      send_q.delete();
      read_q.delete();
      for (int t = 0; t < 1024; t++) begin
        if (in_flight[t]) begin
          in_flight[t] = 1'b0;
          aborted++;
        end
      end
      for (int f = 0; f < 32; f++) fn_in_flight[f] = 0;
      in_flight_total = 0;
      lock_valid[0]   = 1'b0;
      lock_valid[1]   = 1'b0;
      repeat (4) begin
        @(posedge clk);
        check(!xfer_ready && !drd_req_valid && !drd_beat_ready && !h2b_seg_valid && !b2h_seg_valid,
              "valid or ready high in reset");
      end
      for (int k = 0; k < 40; k++) begin
        add_xfer(4 * $urandom_range(0, 1023), pages($urandom_range(1, 60)), 8 * $urandom_range(
                 0, 511), -1, FaultNone, k % 4);
      end
      @(negedge clk);
      rst_n = 1'b1;
      drain("reset in traffic");
    end

    check(accepted == finished + aborted, "every transfer finished");
    check(in_flight_total == 0, "nothing left in flight");
    $display("tb_dptr: %0d transfers, %0d segments, %0d error segments, %0d cycles", finished,
             segments, error_segments, cycle);
    $display("tb_dptr: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_dptr failed");
    $finish;
  end

endmodule
