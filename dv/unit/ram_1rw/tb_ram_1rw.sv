// Testbench of the RAM wrappers' macro branch on the ASAP7 macro models
`timescale 1ns / 1ps

module tb_ram_1rw;

  localparam int Cycles = 20000;

  logic clk = 1'b0;
  always #1 clk = !clk;

  int errors = 0;
  int checks = 0;

  task automatic fail(input string msg);
    errors++;
    if (errors <= 10) $display("tb_ram_1rw: FAIL at %0t: %s", $time, msg);
  endtask

  // One-port wrapper of a given shape, driven at random and checked every cycle
  // against its own array: a read shows the word one cycle later, and the word
  // read last stays on rdata through writes and idle cycles
  for (genvar k = 0; k < 3; k++) begin : g_one_port
    localparam int Depth = (k == 0) ? 544 : ((k == 1) ? 300 : 65);
    localparam int Width = (k == 0) ? 64 : ((k == 1) ? 260 : 100);
    localparam int AddrW = $clog2(Depth);

    logic req;
    logic we;
    logic [AddrW-1:0] addr;
    logic [Width-1:0] wdata;
    logic [Width-1:0] rdata;
    logic [Width-1:0] model[Depth];
    logic [Width-1:0] expect_word;
    bit expect_known = 0;
    int reads = 0;
    int holds = 0;

    tnv_ram_1rw #(
        .Depth(Depth),
        .Width(Width)
    ) u_ram (
        .clk(clk),
        .req(req),
        .we(we),
        .addr(addr),
        .wdata(wdata),
        .rdata(rdata)
    );

    initial begin
      req = 1'b0;
      we = 1'b0;
      addr = '0;
      wdata = '0;
      // Fill, so that every read has a known word
      for (int a = 0; a < Depth; a++) begin
        @(negedge clk);
        req = 1'b1;
        we = 1'b1;
        addr = AddrW'(a);
        for (int b = 0; b < Width; b += 32) wdata[b+:32] = $urandom;
        model[a] = wdata;
      end
      @(negedge clk);
      req = 1'b0;
      we = 1'b0;
      for (int i = 0; i < Cycles; i++) begin
        @(posedge clk);
        if (expect_known) begin
          checks++;
          if (rdata !== expect_word)
            fail($sformatf("one-port %0dx%0d: rdata %h, want %h", Depth, Width, rdata, expect_word));
        end
        @(negedge clk);
        if (req && !we) begin
          expect_word = model[addr];
          expect_known = 1;
        end
        req = ($urandom_range(3) != 0);
        we = ($urandom_range(1) == 0);
        addr = AddrW'($urandom_range(Depth - 1));
        for (int b = 0; b < Width; b += 32) wdata[b+:32] = $urandom;
        if (req && we) model[addr] = wdata;
        if (req && !we) reads++;
        else holds++;
      end
      @(negedge clk);
      req = 1'b0;
      if (reads < Cycles / 4 || holds < Cycles / 4)
        fail($sformatf("one-port %0dx%0d: %0d reads and %0d other cycles", Depth, Width, reads,
                       holds));
    end
  end

  // Two-port wrapper: a read of the word written in the same cycle returns the
  // old word, and the word read last stays on rdata until the next read
  for (genvar k = 0; k < 2; k++) begin : g_two_port
    localparam int Depth = (k == 0) ? 544 : 65;
    localparam int Width = (k == 0) ? 70 : 100;
    localparam int AddrW = $clog2(Depth);

    logic re;
    logic [AddrW-1:0] raddr;
    logic [Width-1:0] rdata;
    logic we;
    logic [AddrW-1:0] waddr;
    logic [Width-1:0] wdata;
    logic [Width-1:0] model[Depth];
    logic [Width-1:0] expect_word;
    logic [Width-1:0] issued_word;
    bit expect_known = 0;
    int same_address = 0;

    tnv_ram_1r1w #(
        .Depth(Depth),
        .Width(Width)
    ) u_ram (
        .clk(clk),
        .re(re),
        .raddr(raddr),
        .rdata(rdata),
        .we(we),
        .waddr(waddr),
        .wdata(wdata)
    );

    initial begin
      re = 1'b0;
      raddr = '0;
      we = 1'b0;
      waddr = '0;
      wdata = '0;
      for (int a = 0; a < Depth; a++) begin
        @(negedge clk);
        we = 1'b1;
        waddr = AddrW'(a);
        for (int b = 0; b < Width; b += 32) wdata[b+:32] = $urandom;
        model[a] = wdata;
      end
      @(negedge clk);
      we = 1'b0;
      for (int i = 0; i < Cycles; i++) begin
        @(posedge clk);
        if (expect_known) begin
          checks++;
          if (rdata !== expect_word)
            fail($sformatf("two-port %0dx%0d: rdata %h, want %h", Depth, Width, rdata, expect_word));
        end
        @(negedge clk);
        if (re) begin
          expect_word = issued_word;
          expect_known = 1;
        end
        re = ($urandom_range(2) == 0);
        we = ($urandom_range(1) == 0);
        raddr = AddrW'($urandom_range(Depth - 1));
        waddr = ($urandom_range(3) == 0) ? raddr : AddrW'($urandom_range(Depth - 1));
        for (int b = 0; b < Width; b += 32) wdata[b+:32] = $urandom;
        if (re) issued_word = model[raddr];
        if (re && we && waddr == raddr) same_address++;
        if (we) model[waddr] = wdata;
      end
      @(negedge clk);
      re = 1'b0;
      we = 1'b0;
      if (same_address < 100)
        fail($sformatf("two-port %0dx%0d: %0d reads of the word being written", Depth, Width,
                       same_address));
    end
  end

  initial begin
    repeat (Cycles + 1200) @(posedge clk);
    $display("tb_ram_1rw: %0d checks", checks);
    if (checks < Cycles) fail("too few checks");
    $display("tb_ram_1rw: %0d passed, %0d failed", (errors == 0) ? 1 : 0, (errors == 0) ? 0 : 1);
    if (errors != 0) $fatal(1, "tb_ram_1rw: %0d mismatches", errors);
    $finish;
  end

endmodule
