// Reorder buffer of the host read engine, in four single-port banks.
// Beat b of a piece lies in bank (start + b) mod 4 at word {id, b / 4}, and
// the drain reads one bank a cycle, visiting them in turn. A response beat
// whose bank is being read waits in that bank's queue, and a queue writes its
// head in every cycle its bank is not read. A beat counts as written, and may
// be drained, only once it is in its bank.
module tnv_dma_rob
  import tnv_pkg::*;
#(
    parameter int unsigned NumId = 128,
    parameter int unsigned SlotBeats = 8,
    localparam int unsigned NumBanks = 4,
    localparam int unsigned BankW = 2,
    localparam int unsigned IdW = $clog2(NumId),
    localparam int unsigned BeatW = (SlotBeats > 1) ? $clog2(SlotBeats) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic [IdW-1:0] in_id,
    /* verilator lint_off UNUSEDSIGNAL */  // the low bits pick the bank
    input logic [BeatW-1:0] in_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [BankW-1:0] in_bank,
    input logic in_err,
    input logic [DataW-1:0] in_data,
    input logic taken,
    output logic room,
    input logic [IdW-1:0] rd_id,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [BeatW-1:0] rd_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [BankW-1:0] rd_bank,
    output logic rd_written,
    input logic rd_en,
    output logic [DataW-1:0] rd_data,
    output logic rd_err,
    input logic free,
    input logic [IdW-1:0] free_id
);

  localparam int unsigned WordW = (BeatW > BankW) ? BeatW - BankW : 0;
  localparam int unsigned BankDepth = NumId << WordW;
  localparam int unsigned AddrW = IdW + WordW;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned CountW = $clog2(QueueDepth + 1);

  typedef struct packed {
    logic [AddrW-1:0] addr;
    logic err;
    logic [DataW-1:0] data;
  } entry_t;

  // Word of a beat in its bank: the ID, then the beat's round of the banks
  function automatic logic [AddrW-1:0] word_addr(input logic [IdW-1:0] id,
                                                 input logic [BeatW-1:0] beat);
    return (AddrW'(id) << WordW) | AddrW'(beat >> BankW);
  endfunction

  entry_t in_entry;
  logic [AddrW-1:0] rd_addr;

  assign in_entry = '{addr: word_addr(in_id, in_beat), err: in_err, data: in_data};
  assign rd_addr  = word_addr(rd_id, rd_beat);

  logic [NumBanks-1:0] bank_read;
  logic [NumBanks-1:0] bank_write;
  logic [NumBanks-1:0] bank_room;
  logic [NumBanks-1:0] bank_written;
  logic [DataW-1:0] bank_rdata[NumBanks];
  logic [NumBanks-1:0] bank_err;

  for (genvar k = 0; k < NumBanks; k++) begin : g_bank
    logic incoming;
    logic push;
    logic pop;
    logic queue_ready;
    logic queued;
    entry_t head;
    entry_t write_entry;
    logic [CountW-1:0] count;
    logic [CountW:0] count_next;
    logic [BankDepth-1:0] written_q;

    assign bank_read[k] = rd_en && (rd_bank == BankW'(k));
    assign incoming = in_valid && (in_bank == BankW'(k));

    // Queue first, a new beat goes straight in when the queue is empty
    assign push = incoming && (bank_read[k] || queued);
    assign pop = queued && !bank_read[k];
    assign bank_write[k] = !bank_read[k] && (queued || incoming);
    assign write_entry = queued ? head : in_entry;

    tnv_fifo #(
        .data_t(entry_t),
        .Depth (QueueDepth)
    ) u_queue (
        .clk(clk),
        .rst_n(rst_n),
        .clear(1'b0),
        .in_valid(push),
        .in_ready(queue_ready),
        .in_data(in_entry),
        .out_valid(queued),
        .out_ready(pop),
        .out_data(head),
        .count(count)
    );

    // R stays low next cycle unless the queue can take the beat being
    // captured now and one more
    assign count_next   = (CountW + 1)'(count) + (CountW + 1)'(push) - (CountW + 1)'(pop);
    assign bank_room[k] = (count_next + (CountW + 1)'(taken)) < (CountW + 1)'(QueueDepth);

    tnv_ram_1rw #(
        .Depth(BankDepth),
        .Width(DataW)
    ) u_data (
        .clk(clk),
        .req(bank_read[k] || bank_write[k]),
        .we(bank_write[k]),
        .addr(bank_read[k] ? rd_addr : write_entry.addr),
        .wdata(write_entry.data),
        .rdata(bank_rdata[k])
    );

    tnv_ram_1r1w #(
        .Depth(BankDepth),
        .Width(1)
    ) u_err (
        .clk(clk),
        .re(bank_read[k]),
        .raddr(rd_addr),
        .rdata(bank_err[k]),
        .we(bank_write[k]),
        .waddr(write_entry.addr),
        .wdata(write_entry.err)
    );

    // Written words, cleared when their ID is freed
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        written_q <= '0;
      end else begin
        if (bank_write[k]) written_q[write_entry.addr] <= 1'b1;
        if (free) begin
          for (int unsigned w = 0; w < (1 << WordW); w++) begin
            written_q[(AddrW'(free_id)<<WordW)|AddrW'(w)] <= 1'b0;
          end
        end
      end
    end

    assign bank_written[k] = written_q[rd_addr];

`ifndef SYNTHESIS
    a_queue_room :
    assert property (@(posedge clk) disable iff (!rst_n) push |-> queue_ready);
    a_write_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_write[k] |-> !written_q[write_entry.addr]);
    a_not_freed_while_queued :
    assert property (@(posedge clk) disable iff (!rst_n)
        free && queued |-> (head.addr >> WordW) != AddrW'(free_id));
`endif
  end

  assign room = &bank_room;
  assign rd_written = bank_written[rd_bank];

  // Read data of the bank read last
  logic [BankW-1:0] rd_bank_q;

  always_ff @(posedge clk) begin
    if (rd_en) rd_bank_q <= rd_bank;
  end

  assign rd_data = bank_rdata[rd_bank_q];
  assign rd_err  = bank_err[rd_bank_q];

`ifndef SYNTHESIS
  // The drain reads the banks in turn, so a bank is read at most once in four cycles
  logic [BankW-1:0] next_read_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) next_read_bank_q <= '0;
    else if (rd_en) next_read_bank_q <= rd_bank + 1'b1;
  end

  a_banks_in_turn :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> rd_bank == next_read_bank_q);
  a_queued_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(g_bank[0].count) + 32'(g_bank[1].count) + 32'(g_bank[2].count) + 32'(g_bank[3].count) <=
      QueueDepth);
`endif

endmodule
