// Shared models of host memory contents and error placement
package tb_dma_pkg;
  import tnv_pkg::*;

  // Model records, kept here because some simulators duplicate types of repeated instances
  typedef struct {
    logic [HostIdW-1:0] id;
    logic [63:0] addr;
    int unsigned beats;
    int unsigned sent;
    longint unsigned due;
    int unsigned bank;
  } read_t;

  typedef struct {
    logic [63:0] addr;
    logic [5:0] lane;
    int unsigned beats;
    int unsigned taken;
  } write_t;

  typedef struct {
    logic [1:0] resp;
    longint unsigned due;
    logic [63:0] addr;
  } bresp_t;

  typedef struct {
    logic [39:0] addr;
    int unsigned beats;
    int unsigned sent;
    longint unsigned due;
  } buffer_burst_t;

  // Read errors are placed by address so the checker needs no record of them
  bit read_errors_on = 1'b0;
  bit write_errors_on = 1'b0;

  function automatic logic [31:0] mix(input logic [63:0] value);
    logic [31:0] h;
    h = value[31:0] ^ value[63:32];
    h = h ^ (h >> 16);
    h = h * 32'h7feb352d;
    h = h ^ (h >> 15);
    h = h * 32'h846ca68b;
    h = h ^ (h >> 16);
    return h;
  endfunction

  // Bytes a test placed in host memory over the pattern
  logic [7:0] host_placed[logic [63:0]];

  function automatic logic [7:0] host_byte(input logic [63:0] addr);
    logic [31:0] h;
    if (host_placed.exists(addr)) return host_placed[addr];
    h = mix({addr[63:2], 2'b0});
    return h[8*addr[1:0]+:8];
  endfunction

  function automatic logic [DataW-1:0] host_line(input logic [63:0] line_addr);
    logic [DataW-1:0] d;
    for (int i = 0; i < 64; i++) d[8*i+:8] = host_byte({line_addr[63:6], 6'b0} + 64'(i));
    return d;
  endfunction

  function automatic logic [1:0] read_resp(input logic [63:0] line_addr);
    logic [31:0] h;
    h = mix({line_addr[63:6], 6'h2a});
    if (!read_errors_on || (h[9:0] > 10'd24)) return AxiRespOkay;
    return h[10] ? AxiRespSlverr : AxiRespDecerr;
  endfunction

  function automatic logic [1:0] write_resp(input logic [63:0] addr);
    logic [31:0] h;
    h = mix({addr[63:6], 6'h15});
    if (!write_errors_on || (h[9:0] > 10'd12)) return AxiRespOkay;
    return AxiRespSlverr;
  endfunction

  bit buffer_read_errors_on = 1'b0;
  bit buffer_write_errors_on = 1'b0;

  function automatic logic [7:0] buffer_byte(input logic [39:0] addr);
    logic [31:0] h;
    h = mix({24'h5a5a5a, addr[39:2], 2'b0});
    return h[8*addr[1:0]+:8];
  endfunction

  function automatic logic [1:0] buffer_read_resp(input logic [39:0] line_addr);
    logic [31:0] h;
    h = mix({24'h0, line_addr[39:6], 6'h33});
    if (!buffer_read_errors_on || (h[9:0] > 10'd6)) return AxiRespOkay;
    return AxiRespSlverr;
  endfunction

  // Lines a test marked to answer SLVERR, whatever buffer_write_errors_on says
  bit buffer_write_bad[logic [39:0]];

  function automatic logic [1:0] buffer_write_resp(input logic [39:0] line_addr);
    logic [31:0] h;
    if (buffer_write_bad.exists(line_addr)) return AxiRespSlverr;
    h = mix({24'h0, line_addr[39:6], 6'h0c});
    if (!buffer_write_errors_on || (h[9:0] > 10'd6)) return AxiRespOkay;
    return AxiRespDecerr;
  endfunction

endpackage
