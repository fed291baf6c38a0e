// Data buffer model: in-order reads after a latency, writes checked against open regions
module tb_dma_buffer
  import tnv_pkg::*;
  import tb_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input tnv_buf_req_t req,
    output tnv_buf_rsp_t rsp,
    input int unsigned read_latency,
    input logic backpressure
);

  buffer_burst_t reads[$];
  buffer_burst_t writes[$];
  longint unsigned bdue[$];
  logic [1:0] bresp[$];
  logic [39:0] baddr[$];
  logic [7:0] bmem[logic [39:0]];
  bit open_region[logic [39:0]];
  longint unsigned cycle;
  int unsigned protocol_errors;

  function automatic void fail(input string what);
    protocol_errors++;
    $error("%s", what);
  endfunction
  int unsigned stray_writes;
  logic [1:0] burst_status;
  // Line after each write burst, for tests that look for cut bursts
  logic [39:0] write_ends[$];

  function automatic logic [7:0] peek(input logic [39:0] addr);
    return bmem.exists(addr) ? bmem[addr] : buffer_byte(addr);
  endfunction

  function automatic void poke(input logic [39:0] addr, input logic [7:0] value);
    bmem[addr] = value;
  endfunction

  // Any read or write of [low, high) without its last beat or B response yet
  function automatic bit pending_in(input logic [39:0] low, input logic [39:0] high);
    foreach (reads[i])
    if (reads[i].addr < high && reads[i].addr + 40'(64 * reads[i].beats) > low) return 1;
    foreach (writes[i])
    if (writes[i].addr < high && writes[i].addr + 40'(64 * writes[i].beats) > low) return 1;
    foreach (baddr[i]) if (baddr[i] < high && baddr[i] + 40'h1000 > low) return 1;
    return 0;
  endfunction

  function automatic void open_bytes(input logic [39:0] addr, input int unsigned len);
    for (int unsigned i = 0; i < len; i++) open_region[addr+40'(i)] = 1'b1;
  endfunction

  function automatic void close_bytes(input logic [39:0] addr, input int unsigned len);
    for (int unsigned i = 0; i < len; i++) open_region.delete(addr + 40'(i));
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp <= '0;
      reads.delete();
      writes.delete();
      bdue.delete();
      bresp.delete();
      baddr.delete();
      cycle <= 0;
      burst_status = AxiRespOkay;
    end else begin
      cycle <= cycle + 1;

      if (req.ar_valid && rsp.ar_ready) begin
        buffer_burst_t b;
        if (req.ar.addr[5:0] != 0 || req.ar.size != 3'd6 || req.ar.burst != AxiBurstIncr)
          fail("buffer: bad AR");
        if (int'(req.ar.addr[11:6]) + int'(req.ar.len) > 63) fail("buffer: AR crosses 4 KiB");
        b.addr  = req.ar.addr;
        b.beats = int'(req.ar.len) + 1;
        b.sent  = 0;
        b.due   = cycle + longint'(read_latency);
        reads.push_back(b);
      end
      rsp.ar_ready <= backpressure ? ($urandom % 3 != 0) : 1'b1;

      if (!rsp.r_valid || req.r_ready) begin
        rsp.r_valid <= 1'b0;
        if (reads.size() != 0 && reads[0].due <= cycle && (!backpressure || $urandom % 6 != 0)) begin
          logic [39:0] line;
          logic [DataW-1:0] d;
          line = reads[0].addr + 40'(64 * reads[0].sent);
          for (int i = 0; i < 64; i++) d[8*i+:8] = peek(line + 40'(i));
          rsp.r_valid <= 1'b1;
          rsp.r.id <= '0;
          rsp.r.data <= d;
          rsp.r.resp <= buffer_read_resp(line);
          rsp.r.last <= (reads[0].sent + 1 == reads[0].beats);
          reads[0].sent++;
          if (reads[0].sent == reads[0].beats) void'(reads.pop_front());
        end
      end

      if (req.aw_valid && rsp.aw_ready) begin
        buffer_burst_t b;
        if (req.aw.addr[5:0] != 0 || req.aw.size != 3'd6 || req.aw.burst != AxiBurstIncr)
          fail("buffer: bad AW");
        if (int'(req.aw.addr[11:6]) + int'(req.aw.len) > 63) fail("buffer: AW crosses 4 KiB");
        b.addr  = req.aw.addr;
        b.beats = int'(req.aw.len) + 1;
        b.sent  = 0;
        writes.push_back(b);
      end
      rsp.aw_ready <= backpressure ? ($urandom % 3 != 0) : 1'b1;

      if (req.w_valid && rsp.w_ready) begin
        if (writes.size() == 0) begin
          fail("buffer: W without AW");
        end else begin
          logic [39:0] line;
          line = writes[0].addr + 40'(64 * writes[0].sent);
          for (int i = 0; i < 64; i++) begin
            if (req.w.strb[i]) begin
              if (!open_region.exists(line + 40'(i))) stray_writes++;
              bmem[line+40'(i)] = req.w.data[8*i+:8];
            end
          end
          if (req.w.strb == 0) fail($sformatf("buffer: write beat at %h without a strobe", line));
          if (req.w.strb != 0 && buffer_write_resp(line) != AxiRespOkay)
            burst_status = buffer_write_resp(line);
          writes[0].sent++;
          if (req.w.last != (writes[0].sent == writes[0].beats)) fail("buffer: WLAST mismatch");
          if (writes[0].sent == writes[0].beats) begin
            bdue.push_back(cycle + 4 + $urandom % 10);
            bresp.push_back(burst_status);
            baddr.push_back(writes[0].addr);
            write_ends.push_back(line + 40'(64));
            burst_status = AxiRespOkay;
            void'(writes.pop_front());
          end
        end
      end
      rsp.w_ready <= backpressure ? ($urandom % 4 != 0) : 1'b1;

      if (rsp.b_valid && req.b_ready) rsp.b_valid <= 1'b0;
      if ((!rsp.b_valid || req.b_ready) && bdue.size() != 0 && bdue[0] <= cycle) begin
        rsp.b_valid <= 1'b1;
        rsp.b.id <= '0;
        rsp.b.resp <= bresp.pop_front();
        void'(baddr.pop_front());
        void'(bdue.pop_front());
      end
    end
  end

endmodule
