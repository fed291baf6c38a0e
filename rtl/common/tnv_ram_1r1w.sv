// Two-port RAM wrapper, one read and one write port; a read of the address
// being written returns the old word, so callers bypass the new one themselves.
module tnv_ram_1r1w #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk,
    input logic re,
    input logic [AddrW-1:0] raddr,
    output logic [Width-1:0] rdata,
    input logic we,
    input logic [AddrW-1:0] waddr,
    input logic [Width-1:0] wdata
);

`ifdef TNV_ASAP7_MACROS
  localparam bit UseMacro = (Depth * Width > 4096);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
    // Tiles of fakeregfile_128x64, rows by address and columns by bit
    localparam int unsigned TileDepth = 128;
    localparam int unsigned TileWidth = 64;
    localparam int unsigned TileAddrW = 7;
    localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned Cols = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadW = Cols * TileWidth;
    localparam int unsigned WideAddrW = RowW + TileAddrW;

    logic [WideAddrW-1:0] raddr_wide;
    logic [WideAddrW-1:0] waddr_wide;
    logic [RowW-1:0] rrow;
    logic [RowW-1:0] wrow;
    logic [RowW-1:0] rrow_q;
    // One copy of the read flag per 32 bits of the word, since it selects them all
    localparam int unsigned Copies = (Width + 31) / 32;
    (* keep *) logic [Copies-1:0] read_q;
    logic [PadW-1:0] wdata_pad;
    logic [PadW-1:0] row_rdata[Rows];
    logic [Width-1:0] fresh;
    logic [Width-1:0] held;

    assign raddr_wide = WideAddrW'(raddr);
    assign waddr_wide = WideAddrW'(waddr);
    assign rrow = raddr_wide[WideAddrW-1:TileAddrW];
    assign wrow = waddr_wide[WideAddrW-1:TileAddrW];
    assign wdata_pad = PadW'(wdata);

    // No reset: before the first read both words are undefined anyway
    always_ff @(posedge clk) begin
      read_q <= {Copies{re}};
      if (re) rrow_q <= rrow;
    end

    // The macro drives unknown data while not read, so the word read last is
    // kept here for the cycles after it
    assign fresh = (32'(rrow_q) < Rows) ? row_rdata[rrow_q][Width-1:0] : '0;

    always_ff @(posedge clk) begin
      for (int unsigned b = 0; b < Width; b++) begin
        if (read_q[b/32]) held[b] <= fresh[b];
      end
    end

    always_comb begin
      for (int unsigned b = 0; b < Width; b++) rdata[b] = read_q[b/32] ? fresh[b] : held[b];
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Cols; c++) begin : g_col
        fakeregfile_128x64 u_tile (
            .rclk(clk),
            .ren_in(re && (rrow == RowW'(r))),
            .raddr_in(raddr_wide[TileAddrW-1:0]),
            .rdata_out(row_rdata[r][c*TileWidth+:TileWidth]),
            .wclk(clk),
            .wen_in(we && (wrow == RowW'(r))),
            .waddr_in(waddr_wide[TileAddrW-1:0]),
            .wdata_in(wdata_pad[c*TileWidth+:TileWidth]),
            .wmask_in({TileWidth{1'b1}})
        );
      end
    end
  end else begin : g_flops
    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk) begin
      if (re) rdata <= (32'(raddr) < Depth) ? mem[raddr] : '0;
      if (we) mem[waddr] <= wdata;
    end
  end

endmodule
