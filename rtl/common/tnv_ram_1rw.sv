// One-port RAM wrapper; read data one cycle after the request, write without mask
module tnv_ram_1rw #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk,
    input logic req,
    input logic we,
    input logic [AddrW-1:0] addr,
    input logic [Width-1:0] wdata,
    output logic [Width-1:0] rdata
);

`ifdef TNV_ASAP7_MACROS
  localparam bit UseMacro = (Depth * Width > 4096);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
    // Tiles of 256-word macros, 256 bits wide for wide words and 32 bits otherwise
    localparam bit Wide = (Width >= 256);
    localparam int unsigned TileDepth = 256;
    localparam int unsigned TileWidth = Wide ? 256 : 32;
    localparam int unsigned TileAddrW = 8;
    localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned Cols = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadW = Cols * TileWidth;
    localparam int unsigned WideAddrW = RowW + TileAddrW;

    logic [WideAddrW-1:0] addr_wide;
    logic [RowW-1:0] row;
    logic [RowW-1:0] row_q;
    // One copy of the read flag per 32 bits of the word, since it selects them all
    localparam int unsigned Copies = (Width + 31) / 32;
    (* keep *) logic [Copies-1:0] read_q;
    logic [PadW-1:0] wdata_pad;
    logic [PadW-1:0] row_rdata[Rows];
    logic [Width-1:0] fresh;
    logic [Width-1:0] held;

    assign addr_wide = WideAddrW'(addr);
    assign row = addr_wide[WideAddrW-1:TileAddrW];
    assign wdata_pad = PadW'(wdata);

    // No reset: before the first read both words are undefined anyway
    always_ff @(posedge clk) begin
      read_q <= {Copies{req && !we}};
      if (req && !we) row_q <= row;
    end

    // The macro drives the old word of a written address and unknown data while
    // not enabled, so the word read last is kept here for the cycles after it
    assign fresh = (32'(row_q) < Rows) ? row_rdata[row_q][Width-1:0] : '0;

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
        if (Wide) begin : g_wide
          fakeram7_256x256 u_tile (
              .clk(clk),
              .ce_in(req && (row == RowW'(r))),
              .we_in(we),
              .addr_in(addr_wide[TileAddrW-1:0]),
              .wd_in(wdata_pad[c*TileWidth+:TileWidth]),
              .rd_out(row_rdata[r][c*TileWidth+:TileWidth])
          );
        end else begin : g_narrow
          fakeram7_256x32 u_tile (
              .clk(clk),
              .ce_in(req && (row == RowW'(r))),
              .we_in(we),
              .addr_in(addr_wide[TileAddrW-1:0]),
              .wd_in(wdata_pad[c*TileWidth+:TileWidth]),
              .rd_out(row_rdata[r][c*TileWidth+:TileWidth])
          );
        end
      end
    end
  end else begin : g_flops
    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk) begin
      if (req) begin
        if (we) mem[addr] <= wdata;
        else rdata <= (32'(addr) < Depth) ? mem[addr] : '0;
      end
    end
  end

endmodule
