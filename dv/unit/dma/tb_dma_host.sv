// Host memory model: reordered, delayed and failing reads, in-order writes
module tb_dma_host
  import tnv_pkg::*;
  import tb_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input tnv_host_req_t req,
    output tnv_host_rsp_t rsp,
    input int unsigned min_delay,
    input int unsigned max_delay,
    input logic backpressure,
    input bit steer,
    input logic [1:0] steer_bank,
    input bit hold_r,
    input bit in_order
);

  read_t reads[$];
  write_t writes[$];
  bresp_t bresps[$];
  logic [7:0] wmem[logic [63:0]];
  bit busy_id[128];
  longint unsigned cycle;
  int unsigned protocol_errors;

  function automatic void fail(input string what);
    protocol_errors++;
    $error("%s", what);
  endfunction
  int unsigned ar_count;
  int unsigned aw_count;
  int unsigned empty_beats;
  int unsigned r_beats;
  // Reorder buffer bank of the next read's first beat, counted as the read
  // engine counts it from the beats of every read before it. Steering sends
  // a beat of steer_bank first when one is due, else the oldest read's.
  int unsigned issued_beats;
  int unsigned r_held;
  int unsigned r_held_run;
  int unsigned r_held_most;
  bit r_was_ready;
  // Line addresses whose next beats go first, in this order, once due
  logic [63:0] script[$];
  logic [1:0] write_status;
  bit id_seen[128];

  // Host memory bytes written by the design
  function automatic logic [7:0] read_written(input logic [63:0] addr, output bit found);
    found = wmem.exists(addr);
    return found ? wmem[addr] : 8'h00;
  endfunction

  // Any read or write of [low, high) without its last beat or B response yet
  function automatic bit pending_in(input logic [63:0] low, input logic [63:0] high);
    foreach (reads[i])
    if (reads[i].addr < high && reads[i].addr + 64'(64 * reads[i].beats) > low) return 1;
    foreach (writes[i])
    if (writes[i].addr < high && writes[i].addr + 64'(64 * writes[i].beats) > low) return 1;
    foreach (bresps[i]) if (bresps[i].addr < high && bresps[i].addr + 64'h1000 > low) return 1;
    return 0;
  endfunction

  function automatic void clear_written();
    wmem.delete();
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp <= '0;
      reads.delete();
      writes.delete();
      bresps.delete();
      for (int i = 0; i < 128; i++) busy_id[i] = 1'b0;
      cycle <= 0;
      ar_count <= 0;
      aw_count <= 0;
      empty_beats = 0;
      r_beats <= 0;
      issued_beats = 0;
      r_held = 0;
      r_held_run = 0;
      r_held_most = 0;
      r_was_ready = 0;
      script.delete();
      write_status = AxiRespOkay;
    end else begin
      cycle <= cycle + 1;

      // AR accept
      if (req.ar_valid && rsp.ar_ready) begin
        read_t r;
        if (busy_id[req.ar.id])
          fail($sformatf("host: read ID %0d reused while in flight", req.ar.id));
        if (req.ar.size != 3'd6 || req.ar.burst != AxiBurstIncr) fail("host: bad AR size or burst");
        if (req.ar.cache != 4'b0011 || req.ar.prot != 3'b010) fail("host: bad AR cache or prot");
        if ((req.ar.addr[8:6] + req.ar.len) > 7) fail("host: AR crosses 512 bytes");
        busy_id[req.ar.id] = 1'b1;
        id_seen[req.ar.id] = 1'b1;
        r.id = req.ar.id;
        r.addr = {req.ar.addr[63:6], 6'b0};
        r.beats = int'(req.ar.len) + 1;
        r.sent = 0;
        r.due = cycle + longint'(min_delay + ($urandom % (max_delay - min_delay + 1)));
        r.bank = issued_beats % 4;
        issued_beats += r.beats;
        reads.push_back(r);
        ar_count <= ar_count + 1;
      end
      rsp.ar_ready <= backpressure ? ($urandom % 4 != 0) : 1'b1;

      // R, random order across IDs
      if (!rsp.r_valid || req.r_ready) begin
        int ready_list [$];
        int steer_list [$];
        int script_list[$];
        rsp.r_valid <= 1'b0;
        ready_list.delete();
        steer_list.delete();
        script_list.delete();
        for (int i = 0; i < reads.size(); i++) begin
          if (reads[i].due <= cycle) begin
            ready_list.push_back(i);
            if ((reads[i].bank + reads[i].sent) % 4 == steer_bank) steer_list.push_back(i);
            if (script.size() != 0 && reads[i].addr + 64'(64 * reads[i].sent) == script[0]) begin
              script_list.push_back(i);
            end
          end
        end
        if (ready_list.size() != 0 && !hold_r && (!backpressure || $urandom % 8 != 0)) begin
          int k;
          logic [63:0] line;
          // Steered beats go oldest read first, and a script waits for its
          // next line
          if (script.size() != 0) k = (script_list.size() != 0) ? script_list[0] : -1;
          else if (steer && steer_list.size() != 0) k = steer_list[0];
          else if (steer || in_order) k = ready_list[0];
          else k = ready_list[$urandom%ready_list.size()];
          if (k >= 0) begin
            if (script.size() != 0) void'(script.pop_front());
            line = reads[k].addr + 64'(64 * reads[k].sent);
            rsp.r_valid <= 1'b1;
            rsp.r.id <= reads[k].id;
            rsp.r.data <= host_line(line);
            rsp.r.resp <= read_resp(line);
            rsp.r.last <= (reads[k].sent + 1 == reads[k].beats);
            reads[k].sent++;
            r_beats <= r_beats + 1;
            if (reads[k].sent == reads[k].beats) begin
              busy_id[reads[k].id] = 1'b0;
              reads.delete(k);
            end
          end
        end
      end
      // R may be held, for at most two cycles in a row
      if (req.r_ready) begin
        r_was_ready = 1;
        r_held_run  = 0;
      end else if (r_was_ready) begin
        r_held++;
        r_held_run++;
        if (r_held_run > r_held_most) r_held_most = r_held_run;
        if (r_held_run > 2) fail($sformatf("host: rready low for %0d cycles", r_held_run));
      end

      // AW and W in order on one ID
      if (req.aw_valid && rsp.aw_ready) begin
        write_t w;
        if (req.aw.id != 0) fail($sformatf("host: write ID %0d", req.aw.id));
        if (req.aw.size != 3'd6 || req.aw.burst != AxiBurstIncr) fail("host: bad AW size or burst");
        if (int'(req.aw.addr[11:6]) + int'(req.aw.len) > 63) fail("host: AW crosses 4 KiB");
        w.addr  = {req.aw.addr[63:6], 6'b0};
        w.lane  = req.aw.addr[5:0];
        w.beats = int'(req.aw.len) + 1;
        w.taken = 0;
        writes.push_back(w);
        aw_count <= aw_count + 1;
      end
      rsp.aw_ready <= backpressure ? ($urandom % 4 != 0) : 1'b1;

      if (req.w_valid && rsp.w_ready) begin
        if (writes.size() == 0) begin
          fail("host: W ahead of its AW");
        end else begin
          logic [63:0] line;
          line = writes[0].addr + 64'(64 * writes[0].taken);
          // Every beat writes a byte, and the first byte is the AW's address
          if (req.w.strb == '0) begin
            empty_beats++;
            fail($sformatf(
                 "host: beat %0d of the burst at %h has no strobe",
                 writes[0].taken,
                 writes[0].addr + 64'(writes[0].lane)
                 ));
          end
          if (writes[0].taken == 0 && (!req.w.strb[writes[0].lane] ||
                                       (req.w.strb & ((64'd1 << writes[0].lane) - 1)) != '0)) begin
            fail($sformatf(
                 "host: first byte of the burst at %h is not its AW address",
                 writes[0].addr + 64'(writes[0].lane)
                 ));
          end
          for (int i = 0; i < 64; i++) if (req.w.strb[i]) wmem[line+64'(i)] = req.w.data[8*i+:8];
          if (req.w.strb != 0 && write_resp(line) != AxiRespOkay) write_status = write_resp(line);
          writes[0].taken++;
          if (req.w.last != (writes[0].taken == writes[0].beats)) fail("host: WLAST mismatch");
          if (writes[0].taken == writes[0].beats) begin
            bresp_t b;
            b.resp = write_status;
            b.addr = writes[0].addr;
            b.due  = cycle + longint'(min_delay / 4 + $urandom % 8);
            bresps.push_back(b);
            write_status = AxiRespOkay;
            void'(writes.pop_front());
          end
        end
      end
      rsp.w_ready <= backpressure ? ($urandom % 5 != 0) : 1'b1;

      if (rsp.b_valid && req.b_ready) rsp.b_valid <= 1'b0;
      if ((!rsp.b_valid || req.b_ready) && bresps.size() != 0 && bresps[0].due <= cycle) begin
        rsp.b_valid <= 1'b1;
        rsp.b.id <= '0;
        rsp.b.resp <= bresps[0].resp;
        void'(bresps.pop_front());
      end
    end
  end

endmodule
