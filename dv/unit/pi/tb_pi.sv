// Unit testbench of tnv_pi with its own bitwise CRC and tag reference
module tb_pi;
  import tnv_pkg::*;
  import tnv_pi_pkg::*;

  localparam int unsigned Watchdog = 4000000;
  localparam int unsigned PhaseLimit = 1000000;

  // Damage planted in one block
  typedef enum int {
    DamageNone,
    DamageGuard,
    DamageData,
    DamageApp,
    DamageRef,
    DamageEscape,
    DamageEscapeType3
  } damage_e;

  typedef struct {
    logic [7:0] sc;
    int block;
  } fail_t;

  class pi_xfer;
    int id;
    tnv_pi_cmd_t cmd;
    int blocks;
    int block_bytes;
    int ms;
    byte unsigned data[$];
    byte unsigned md[$];
    byte unsigned in_data[$];
    byte unsigned in_md[$];
    byte unsigned exp_data[$];
    byte unsigned exp_md[$];
    byte unsigned got_data[$];
    byte unsigned got_md[$];
    logic [7:0] exp_sc;
    int exp_block;
  endclass

  logic clk;
  logic rst_n;
  logic start_valid;
  logic start_ready;
  tnv_pi_cmd_t start;
  logic in_valid;
  logic in_ready;
  tnv_pi_beat_t in_beat;
  logic in_md_valid;
  logic in_md_ready;
  tnv_pi_beat_t in_md_beat;
  logic out_valid;
  logic out_ready;
  tnv_pi_beat_t out_beat;
  logic out_md_valid;
  logic out_md_ready;
  tnv_pi_beat_t out_md_beat;
  logic done_valid;
  logic done_ready;
  tnv_pi_done_t done;
  logic fail_valid;
  tnv_pi_done_t fail;
  logic park;
  logic quiet;
  tnv_pi_state_t state;
  logic restore_valid;
  logic restore_ready;
  tnv_pi_state_t restore;

  tnv_pi dut (
      .clk(clk),
      .rst_n(rst_n),
      .start_valid(start_valid),
      .start_ready(start_ready),
      .start(start),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_beat(in_beat),
      .in_md_valid(in_md_valid),
      .in_md_ready(in_md_ready),
      .in_md_beat(in_md_beat),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_beat(out_beat),
      .out_md_valid(out_md_valid),
      .out_md_ready(out_md_ready),
      .out_md_beat(out_md_beat),
      .done_valid(done_valid),
      .done_ready(done_ready),
      .done(done),
      .fail_valid(fail_valid),
      .fail(fail),
      .park(park),
      .quiet(quiet),
      .state(state),
      .restore_valid(restore_valid),
      .restore_ready(restore_ready),
      .restore(restore)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  int cycle;
  int passed;
  int failed;
  int next_id;
  int transfers;
  int failing;
  int escapes;
  int parks;
  int drops;

  // Traffic knobs, in percent
  int in_gap_pct;
  int md_gap_pct;
  int out_ready_pct;
  int md_ready_pct;
  int done_ready_pct;

  tnv_pi_cmd_t start_q[$];
  tnv_pi_beat_t in_q[$];
  tnv_pi_beat_t md_q[$];
  pi_xfer data_order[$];
  pi_xfer md_order[$];
  pi_xfer done_order[$];
  fail_t fail_q[$];
  int in_taken;
  int park_at;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("tb_pi: %s at cycle %0d", what, cycle);
    end
  endtask

  // Reference CRC-16 T10-DIF, one bit at a time, most significant bit first
  function automatic logic [15:0] crc_step(input logic [15:0] crc, input byte unsigned value);
    logic [15:0] next;
    next = crc ^ {value, 8'h00};
    for (int k = 0; k < 8; k++) next = next[15] ? ((next << 1) ^ 16'h8BB7) : (next << 1);
    return next;
  endfunction

  function automatic int pi_offset(input pi_xfer x);
    return (x.ms == 16 && !x.cmd.ctl.lbaf.pi_first) ? 8 : 0;
  endfunction

  function automatic bit has_pi(input pi_xfer x);
    return x.cmd.ctl.lbaf.pi_type != 3'd0 && x.ms != 0;
  endfunction

  function automatic bit pi_hidden(input pi_xfer x);
    return has_pi(x) && x.cmd.ctl.pract && x.ms == 8;
  endfunction

  function automatic bit is_extended(input pi_xfer x);
    return x.cmd.ctl.lbaf.extended && x.ms != 0;
  endfunction

  // Guard over the block data and the metadata bytes ahead of the PI
  function automatic logic [15:0] guard_of(input pi_xfer x, input int block);
    logic [15:0] crc;
    crc = '0;
    for (int i = 0; i < x.block_bytes; i++) crc = crc_step(crc, x.data[block*x.block_bytes+i]);
    for (int i = 0; i < pi_offset(x); i++) crc = crc_step(crc, x.md[block*x.ms+i]);
    return crc;
  endfunction

  function automatic logic [31:0] expected_ref(input pi_xfer x, input int block);
    case (x.cmd.ctl.lbaf.pi_type)
      3'd1: return x.cmd.lba + 32'(block);
      3'd2: return x.cmd.ctl.ref_tag + 32'(block);
      default: return x.cmd.ctl.ref_tag;
    endcase
  endfunction

  // The eight PI bytes, big-endian
  function automatic void put_pi(input pi_xfer x, input int block, input logic [15:0] guard,
                                 input logic [15:0] app, input logic [31:0] ref_tag);
    int at;
    at = block * x.ms + pi_offset(x);
    x.md[at+0] = guard[15:8];
    x.md[at+1] = guard[7:0];
    x.md[at+2] = app[15:8];
    x.md[at+3] = app[7:0];
    x.md[at+4] = ref_tag[31:24];
    x.md[at+5] = ref_tag[23:16];
    x.md[at+6] = ref_tag[15:8];
    x.md[at+7] = ref_tag[7:0];
  endfunction

  function automatic logic [15:0] pi_app_of(input pi_xfer x, input int block);
    int at;
    at = block * x.ms + pi_offset(x);
    return {x.md[at+2], x.md[at+3]};
  endfunction

  function automatic logic [31:0] pi_ref_of(input pi_xfer x, input int block);
    int at;
    at = block * x.ms + pi_offset(x);
    return {x.md[at+4], x.md[at+5], x.md[at+6], x.md[at+7]};
  endfunction

  // Status code of one block's checks, zero when it passes
  function automatic logic [7:0] block_status(input pi_xfer x, input int block);
    int at;
    logic [15:0] guard;
    logic [15:0] app;
    logic [31:0] ref_tag;
    logic [2:0] prchk;
    at = block * x.ms + pi_offset(x);
    guard = {x.md[at+0], x.md[at+1]};
    app = pi_app_of(x, block);
    ref_tag = pi_ref_of(x, block);
    prchk = x.cmd.ctl.prchk;
    if (x.cmd.ctl.lbaf.pi_type != 3'd3 && app == 16'hFFFF) return 8'h00;
    if (x.cmd.ctl.lbaf.pi_type == 3'd3 && app == 16'hFFFF && ref_tag == 32'hFFFF_FFFF) return 8'h00;
    if (prchk[2] && guard != guard_of(x, block)) return ScGuardCheck;
    if (prchk[1] && ((app ^ x.cmd.ctl.app_tag) & x.cmd.ctl.app_mask) != 16'h0000) begin
      return ScAppTagCheck;
    end
    if (prchk[0] && x.cmd.ctl.lbaf.pi_type != 3'd3 && ref_tag != expected_ref(x, block)) begin
      return ScRefTagCheck;
    end
    return 8'h00;
  endfunction

  // Transfer contents: blocks with correct PI, then the planted damage
  function automatic pi_xfer make_xfer(input tnv_pi_cmd_t cmd, input int blocks,
                                       input damage_e damage[$], input int damage_at[$]);
    pi_xfer x;
    x = new();
    x.id = next_id++;
    x.cmd = cmd;
    x.blocks = blocks;
    x.block_bytes = (cmd.ctl.lbaf.lbads == 4'd12) ? 4096 : 512;
    x.ms = int'(cmd.ctl.lbaf.ms);
    for (int b = 0; b < blocks; b++) begin
      for (int i = 0; i < x.block_bytes; i++) x.data.push_back(8'($urandom));
      for (int i = 0; i < x.ms; i++) x.md.push_back(8'($urandom));
      if (has_pi(x)) begin
        logic [15:0] app;
        logic [31:0] ref_tag;
        app = cmd.ctl.app_tag;
        if ($urandom_range(0, 1) == 0) app ^= 16'($urandom) & ~cmd.ctl.app_mask;
        ref_tag = (cmd.ctl.lbaf.pi_type == 3'd3) ? $urandom : expected_ref(x, b);
        put_pi(x, b, guard_of(x, b), app, ref_tag);
      end
    end
    for (int d = 0; d < damage.size(); d++) begin
      // The index is drawn once, because a simulator may evaluate the index of
      // a compound assignment twice
      int b;
      int at;
      int pick;
      b  = damage_at[d];
      at = b * x.ms + pi_offset(x);
      case (damage[d])
        DamageGuard: begin
          pick = at + $urandom_range(0, 1);
          x.md[pick] ^= 8'(1 << $urandom_range(0, 7));
        end
        DamageData: begin
          if (pi_offset(x) != 0 && $urandom_range(0, 3) == 0) begin
            pick = b * x.ms + $urandom_range(0, 7);
            x.md[pick] ^= 8'(1 << $urandom_range(0, 7));
          end else begin
            pick = b * x.block_bytes + $urandom_range(0, x.block_bytes - 1);
            x.data[pick] ^= 8'(1 << $urandom_range(0, 7));
          end
        end
        DamageApp: begin
          pick = at + 2 + $urandom_range(0, 1);
          x.md[pick] ^= 8'(1 << $urandom_range(0, 7));
        end
        DamageRef: begin
          pick = at + 4 + $urandom_range(0, 3);
          x.md[pick] ^= 8'(1 << $urandom_range(0, 7));
        end
        DamageEscape: begin
          x.md[at+2] = 8'hFF;
          x.md[at+3] = 8'hFF;
          x.md[at+0] ^= 8'h01;
        end
        DamageEscapeType3: begin
          for (int i = 2; i < 8; i++) x.md[at+i] = 8'hFF;
          x.md[at+1] ^= 8'h80;
        end
        default: ;
      endcase
    end
    build(x);
    return x;
  endfunction

  // Streams in and out, and the expected result
  function automatic void build(input pi_xfer x);
    bit to_buffer;
    bit host_md;
    bit checked;
    to_buffer = x.cmd.to_buffer;
    host_md   = (x.ms != 0) && !pi_hidden(x);
    for (int b = 0; b < x.blocks; b++) begin
      byte unsigned block_md[$];
      for (int i = 0; i < x.ms; i++) block_md.push_back(x.md[b*x.ms+i]);
      if (to_buffer && pi_hidden(x)) begin
        logic [15:0] guard;
        logic [31:0] ref_tag;
        guard = guard_of(x, b);
        ref_tag = expected_ref(x, b);
        block_md = {
          guard[15:8],
          guard[7:0],
          x.cmd.ctl.app_tag[15:8],
          x.cmd.ctl.app_tag[7:0],
          ref_tag[31:24],
          ref_tag[23:16],
          ref_tag[15:8],
          ref_tag[7:0]
        };
      end
      for (int i = 0; i < x.block_bytes; i++) begin
        if (to_buffer) x.exp_data.push_back(x.data[b*x.block_bytes+i]);
        else x.in_data.push_back(x.data[b*x.block_bytes+i]);
      end
      if (to_buffer) begin
        for (int i = 0; i < x.block_bytes; i++) x.in_data.push_back(x.data[b*x.block_bytes+i]);
        for (int i = 0; i < x.ms; i++) begin
          if (host_md && is_extended(x)) x.in_data.push_back(x.md[b*x.ms+i]);
          else if (host_md) x.in_md.push_back(x.md[b*x.ms+i]);
        end
        foreach (block_md[i]) x.exp_md.push_back(block_md[i]);
      end else begin
        for (int i = 0; i < x.block_bytes; i++) x.exp_data.push_back(x.data[b*x.block_bytes+i]);
        for (int i = 0; i < x.ms; i++) begin
          x.in_md.push_back(x.md[b*x.ms+i]);
          if (host_md && is_extended(x)) x.exp_data.push_back(x.md[b*x.ms+i]);
          else if (host_md) x.exp_md.push_back(x.md[b*x.ms+i]);
        end
      end
    end
    x.exp_sc = 8'h00;
    x.exp_block = 0;
    checked = has_pi(x) && !(to_buffer && pi_hidden(x));
    if (checked) begin
      for (int b = 0; b < x.blocks; b++) begin
        logic [7:0] sc;
        sc = block_status(x, b);
        if (sc != 8'h00) begin
          x.exp_sc = sc;
          x.exp_block = b;
          break;
        end
      end
    end
  endfunction

  // A transfer without metadata and of any length passes unchanged
  function automatic pi_xfer make_raw(input bit to_buffer, input int bytes);
    pi_xfer x;
    x = new();
    x.id = next_id++;
    x.cmd = '0;
    x.cmd.to_buffer = to_buffer;
    x.cmd.ctl.lbaf.lbads = 4'd9;
    x.cmd.ctl.pract = 1'($urandom);
    x.cmd.ctl.prchk = 3'($urandom);
    x.blocks = 0;
    x.block_bytes = 512;
    x.ms = 0;
    for (int i = 0; i < bytes; i++) x.data.push_back(8'($urandom));
    x.in_data = x.data;
    x.exp_data = x.data;
    x.exp_sc = 8'h00;
    x.exp_block = 0;
    return x;
  endfunction

  function automatic void push_beats(input byte unsigned bytes[$], ref tnv_pi_beat_t q[$]);
    int beats;
    beats = (bytes.size() + 63) / 64;
    for (int n = 0; n < beats; n++) begin
      tnv_pi_beat_t beat;
      beat = '0;
      for (int i = 0; i < 64; i++) begin
        if (n * 64 + i < bytes.size()) begin
          beat.data[i*8+:8] = bytes[n*64+i];
          beat.strb[i] = 1'b1;
        end else begin
          beat.data[i*8+:8] = 8'($urandom);
        end
      end
      beat.last = (n == beats - 1);
      q.push_back(beat);
    end
  endfunction

  function automatic void enqueue(input pi_xfer x);
    start_q.push_back(x.cmd);
    push_beats(x.in_data, in_q);
    push_beats(x.in_md, md_q);
    data_order.push_back(x);
    if (x.exp_md.size() != 0) md_order.push_back(x);
    done_order.push_back(x);
    if (x.exp_sc != 8'h00) begin
      fail_q.push_back('{sc: x.exp_sc, block: x.exp_block});
      failing++;
    end
    transfers++;
  endfunction

  function automatic tnv_pi_cmd_t make_cmd(
      input bit to_buffer, input bit big, input int ms, input bit extended, input int pi_type,
      input bit pi_first, input bit pract, input logic [2:0] prchk);
    tnv_pi_cmd_t cmd;
    cmd = '0;
    cmd.to_buffer = to_buffer;
    cmd.ctl.lbaf.lbads = big ? 4'd12 : 4'd9;
    cmd.ctl.lbaf.ms = 5'(ms);
    cmd.ctl.lbaf.extended = extended;
    cmd.ctl.lbaf.pi_type = 3'(pi_type);
    cmd.ctl.lbaf.pi_first = pi_first;
    cmd.ctl.pract = pract;
    cmd.ctl.prchk = prchk;
    cmd.ctl.ref_tag = $urandom;
    cmd.ctl.app_tag = 16'($urandom);
    case ($urandom_range(
        0, 3
    ))
      0: cmd.ctl.app_mask = 16'hFFFF;
      1: cmd.ctl.app_mask = 16'h0000;
      default: cmd.ctl.app_mask = 16'($urandom);
    endcase
    cmd.lba = ($urandom_range(0, 3) == 0) ? 32'hFFFF_FFFF - 32'($urandom_range(0, 3)) : $urandom;
    return cmd;
  endfunction

  // Damage for a random transfer, in none, one or more blocks from a chosen first
  function automatic void random_damage(input tnv_pi_cmd_t cmd, input int blocks,
                                        output damage_e damage[$], output int damage_at[$]);
    damage = {};
    damage_at = {};
    if ($urandom_range(0, 1) == 0) return;
    case ($urandom_range(
        0, 2
    ))
      0: damage_at.push_back(0);
      1: damage_at.push_back($urandom_range(0, blocks - 1));
      default: damage_at.push_back(blocks - 1);
    endcase
    if (blocks > 2 && $urandom_range(0, 3) == 0) damage_at.push_back(blocks - 1);
    foreach (damage_at[d]) begin
      case ($urandom_range(
          0, 5
      ))
        0: damage.push_back(DamageGuard);
        1: damage.push_back(DamageData);
        2: damage.push_back(DamageApp);
        3: damage.push_back(DamageRef);
        default:
        damage.push_back((cmd.ctl.lbaf.pi_type == 3'd3) ? DamageEscapeType3 : DamageEscape);
      endcase
    end
  endfunction

  // Drivers
  always @(posedge clk) begin
    if (!rst_n) begin
      start_valid <= 1'b0;
    end else begin
      if (start_valid && start_ready) void'(start_q.pop_front());
      if (!(start_valid && !start_ready)) begin
        if (start_q.size() != 0) begin
          start_valid <= 1'b1;
          start <= start_q[0];
        end else begin
          start_valid <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      park <= 1'b0;
    end else begin
      if (in_valid && in_ready) begin
        void'(in_q.pop_front());
        in_taken++;
      end
      if (in_taken == park_at) park <= 1'b1;
      if (park || (in_taken == park_at)) begin
        in_valid <= 1'b0;
      end else if (!(in_valid && !in_ready)) begin
        if (in_q.size() != 0 && $urandom_range(0, 99) >= in_gap_pct) begin
          in_valid <= 1'b1;
          in_beat  <= in_q[0];
        end else begin
          in_valid <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      in_md_valid <= 1'b0;
    end else begin
      if (in_md_valid && in_md_ready) void'(md_q.pop_front());
      if (park || (in_taken == park_at)) begin
        in_md_valid <= 1'b0;
      end else if (!(in_md_valid && !in_md_ready)) begin
        if (md_q.size() != 0 && $urandom_range(0, 99) >= md_gap_pct) begin
          in_md_valid <= 1'b1;
          in_md_beat  <= md_q[0];
        end else begin
          in_md_valid <= 1'b0;
        end
      end
    end
  end

  // Monitors
  task automatic compare_bytes(input int id, input string what, input byte unsigned got[$],
                               input byte unsigned exp[$]);
    int first_bad;
    first_bad = -1;
    for (int i = 0; i < got.size() && i < exp.size(); i++) begin
      if (got[i] != exp[i]) begin
        first_bad = i;
        break;
      end
    end
    check(got.size() == exp.size() && first_bad < 0, $sformatf(
          "transfer %0d %s: %0d bytes, expected %0d, first difference at byte %0d",
          id,
          what,
          got.size(),
          exp.size(),
          first_bad
          ));
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      out_ready <= 1'b0;
    end else begin
      if (out_valid && out_ready) begin
        if (data_order.size() == 0) begin
          check(1'b0, "data beat with no transfer");
        end else begin
          pi_xfer x;
          x = data_order[0];
          if (!out_beat.last)
            check(&out_beat.strb, $sformatf("transfer %0d partial data beat", x.id));
          for (int i = 0; i < 64; i++) begin
            if (out_beat.strb[i]) x.got_data.push_back(out_beat.data[i*8+:8]);
          end
          if (x.got_data.size() > x.exp_data.size()) begin
            check(1'b0, $sformatf("transfer %0d data runs past its end", x.id));
          end
          if (out_beat.last) begin
            compare_bytes(x.id, "data", x.got_data, x.exp_data);
            void'(data_order.pop_front());
          end
        end
      end
      out_ready <= ($urandom_range(0, 99) < out_ready_pct);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_md_ready <= 1'b0;
    end else begin
      if (out_md_valid && out_md_ready) begin
        if (md_order.size() == 0) begin
          check(1'b0, "metadata beat with no transfer");
        end else begin
          pi_xfer x;
          x = md_order[0];
          if (!out_md_beat.last) begin
            check(&out_md_beat.strb, $sformatf("transfer %0d partial metadata beat", x.id));
          end
          for (int i = 0; i < 64; i++) begin
            if (out_md_beat.strb[i]) x.got_md.push_back(out_md_beat.data[i*8+:8]);
          end
          if (out_md_beat.last) begin
            compare_bytes(x.id, "metadata", x.got_md, x.exp_md);
            void'(md_order.pop_front());
          end
        end
      end
      out_md_ready <= ($urandom_range(0, 99) < md_ready_pct);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      done_ready <= 1'b0;
    end else begin
      if (done_valid && done_ready) begin
        if (done_order.size() == 0) begin
          check(1'b0, "result with no transfer");
        end else begin
          pi_xfer x;
          x = done_order.pop_front();
          if (x.exp_sc == 8'h00) begin
            check(done.status == '0, $sformatf(
                  "transfer %0d status %h, expected success", x.id, done.status));
          end else begin
            check(
                done.status.sct == SctMediaIntegrity && done.status.sc == x.exp_sc &&
                      done.status.dnr && !done.status.more && done.status.crd == 2'd0 &&
                      int'(done.block) == x.exp_block,
                $sformatf(
                "transfer %0d status %h block %0d, expected code %h block %0d",
                x.id,
                done.status,
                done.block,
                x.exp_sc,
                x.exp_block
                ));
          end
        end
      end
      done_ready <= ($urandom_range(0, 99) < done_ready_pct);
    end
  end

  always @(posedge clk) begin
    if (rst_n && fail_valid) begin
      if (fail_q.size() == 0) begin
        check(1'b0, $sformatf("unexpected failure %h at block %0d", fail.status.sc, fail.block));
      end else begin
        fail_t f;
        f = fail_q.pop_front();
        check(
            fail.status.sct == SctMediaIntegrity && fail.status.sc == f.sc &&
                  int'(fail.block) == f.block,
            $sformatf(
            "failure %h at block %0d, expected %h at block %0d",
            fail.status.sc,
            fail.block,
            f.sc,
            f.block
            ));
      end
    end
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > Watchdog) $fatal(1, "tb_pi: watchdog");
  end

  task automatic wait_idle(input string phase);
    int start_cycle;
    start_cycle = cycle;
    while (start_q.size() != 0 || in_q.size() != 0 || md_q.size() != 0 || data_order.size() != 0 ||
           md_order.size() != 0 || done_order.size() != 0) begin
      @(posedge clk);
      if (cycle - start_cycle > PhaseLimit) begin
        $display(
            "tb_pi: %s hung: starts %0d, beats %0d, metadata beats %0d, data %0d, md %0d, done %0d",
            phase, start_q.size(), in_q.size(), md_q.size(), data_order.size(), md_order.size(),
            done_order.size());
        $fatal(1, "tb_pi: %s hung", phase);
      end
    end
    repeat (4) @(posedge clk);
    check(fail_q.size() == 0, $sformatf(
          "%s: %0d expected failures never reported", phase, fail_q.size()));
    $display("tb_pi: %s done at cycle %0d, %0d transfers", phase, cycle, transfers);
  endtask

  task automatic set_traffic(input int in_gap, input int md_gap, input int ready,
                             input int md_ready, input int done_pct);
    in_gap_pct = in_gap;
    md_gap_pct = md_gap;
    out_ready_pct = ready;
    md_ready_pct = md_ready;
    done_ready_pct = done_pct;
  endtask

  task automatic random_traffic();
    set_traffic($urandom_range(0, 40), $urandom_range(0, 60), $urandom_range(40, 100),
                $urandom_range(20, 100), $urandom_range(20, 100));
  endtask

  function automatic int random_blocks(input bit big);
    if ($urandom_range(0, 7) == 0) return big ? $urandom_range(4, 16) : $urandom_range(16, 64);
    return big ? $urandom_range(1, 3) : $urandom_range(1, 12);
  endfunction

  // Every direction, size, layout, type, position, PRACT and PRCHK
  task automatic sweep();
    for (int to_buffer = 0; to_buffer < 2; to_buffer++) begin
      random_traffic();
      for (int big = 0; big < 2; big++) begin
        for (int ms = 8; ms <= 16; ms += 8) begin
          for (int extended = 0; extended < 2; extended++) begin
            for (int pi_type = 1; pi_type <= 3; pi_type++) begin
              for (int pi_first = 0; pi_first < 2; pi_first++) begin
                for (int pract = 0; pract < 2; pract++) begin
                  for (int prchk = 0; prchk < 8; prchk++) begin
                    tnv_pi_cmd_t cmd;
                    damage_e damage[$];
                    int damage_at[$];
                    int blocks;
                    cmd = make_cmd(
                        1'(to_buffer),
                        1'(big),
                        ms,
                        1'(extended),
                        pi_type,
                        1'(pi_first),
                        1'(pract),
                        3'(prchk)
                    );
                    blocks = big ? $urandom_range(1, 2) : $urandom_range(1, 9);
                    random_damage(cmd, blocks, damage, damage_at);
                    enqueue(make_xfer(cmd, blocks, damage, damage_at));
                  end
                end
              end
            end
          end
        end
        wait_idle(
            $sformatf(
            "sweep, %s, %0d-byte blocks", to_buffer ? "to buffer" : "to host", big ? 4096 : 512));
      end
    end
  endtask

  // Errors planted on the first, a middle and the last block, one kind at a time
  task automatic error_positions();
    damage_e kinds[4] = '{DamageGuard, DamageData, DamageApp, DamageRef};
    random_traffic();
    for (int to_buffer = 0; to_buffer < 2; to_buffer++) begin
      for (int pi_type = 1; pi_type <= 3; pi_type++) begin
        for (int k = 0; k < 4; k++) begin
          for (int where = 0; where < 3; where++) begin
            tnv_pi_cmd_t cmd;
            damage_e damage[$];
            int damage_at[$];
            int blocks;
            pi_xfer x;
            blocks = 8;
            cmd = make_cmd(
                1'(to_buffer),
                1'b0,
                ($urandom_range(
                    0, 1
                ) != 0) ? 16 : 8,
                1'($urandom),
                pi_type,
                1'($urandom),
                1'b0,
                3'b111
            );
            cmd.ctl.app_mask = 16'hFFFF;
            damage = {kinds[k]};
            damage_at = {(where == 0) ? 0 : (where == 1) ? 4 : blocks - 1};
            x = make_xfer(cmd, blocks, damage, damage_at);
            if (kinds[k] == DamageRef && pi_type == 3) begin
              check(x.exp_sc == 8'h00, "reference model: type 3 checks no reference tag");
            end else if (pi_app_of(x, damage_at[0]) != 16'hFFFF) begin
              check(x.exp_sc != 8'h00 && x.exp_block == damage_at[0],
                    "reference model: planted error found");
            end
            enqueue(x);
          end
        end
      end
    end
    wait_idle("error positions");
  endtask

  // Escapes turn the checks off for one block only
  task automatic escape_blocks();
    random_traffic();
    for (int pi_type = 1; pi_type <= 3; pi_type++) begin
      for (int to_buffer = 0; to_buffer < 2; to_buffer++) begin
        for (int variant = 0; variant < 3; variant++) begin
          tnv_pi_cmd_t cmd;
          damage_e damage[$];
          int damage_at[$];
          pi_xfer x;
          cmd = make_cmd(1'(to_buffer), 1'b0, 8, 1'($urandom), pi_type, 1'b0, 1'b0, 3'b111);
          case (variant)
            0: begin
              damage = {(pi_type == 3) ? DamageEscapeType3 : DamageEscape};
              damage_at = {1};
            end
            1: begin
              damage = {(pi_type == 3) ? DamageEscapeType3 : DamageEscape, DamageGuard};
              damage_at = {0, 2};
            end
            default: begin
              damage = {DamageEscape};
              damage_at = {1};
            end
          endcase
          x = make_xfer(cmd, 4, damage, damage_at);
          if (variant == 0) check(x.exp_sc == 8'h00, "reference model: escape passes");
          if (variant == 1) check(x.exp_block == 2, "reference model: escape is per block");
          if (variant == 2 && pi_type == 3) begin
            check(x.exp_sc == ScGuardCheck, "reference model: type 3 needs both escape tags");
          end
          escapes++;
          enqueue(x);
        end
      end
    end
    wait_idle("escapes");
  endtask

  // Type 0 metadata and transfers without metadata pass unchanged
  task automatic no_pi();
    random_traffic();
    for (int n = 0; n < 40; n++) begin
      if ($urandom_range(0, 1) == 0) begin
        enqueue(make_raw(1'($urandom), $urandom_range(1, 3000)));
      end else begin
        tnv_pi_cmd_t cmd;
        damage_e damage[$];
        int damage_at[$];
        bit big;
        big = 1'($urandom);
        cmd = make_cmd(
            1'($urandom),
            big,
            ($urandom_range(
                0, 1
            ) != 0) ? 16 : 8,
            1'($urandom),
            0,
            1'($urandom),
            1'($urandom),
            3'($urandom)
        );
        enqueue(make_xfer(cmd, random_blocks(big), damage, damage_at));
      end
    end
    wait_idle("no protection information");
  endtask

  // Random mix with long transfers
  task automatic random_mix(input int count);
    for (int n = 0; n < count; n++) begin
      tnv_pi_cmd_t cmd;
      damage_e damage[$];
      int damage_at[$];
      bit big;
      int blocks;
      if (n % 50 == 0) random_traffic();
      big = 1'($urandom);
      cmd = make_cmd(
          1'($urandom),
          big,
          ($urandom_range(
              0, 1
          ) != 0) ? 16 : 8,
          1'($urandom),
          $urandom_range(
              1, 3
          ),
          1'($urandom),
          1'($urandom),
          3'($urandom)
      );
      blocks = random_blocks(big);
      random_damage(cmd, blocks, damage, damage_at);
      enqueue(make_xfer(cmd, blocks, damage, damage_at));
    end
    wait_idle("random mix");
  endtask

  // At full rate the host side moves a beat every cycle over block boundaries
  task automatic full_rate();
    int formats[4][2] = '{'{1, 8}, '{1, 16}, '{0, 8}, '{0, 16}};
    set_traffic(0, 0, 100, 100, 100);
    for (int f = 0; f < 4; f++) begin
      for (int to_buffer = 0; to_buffer < 2; to_buffer++) begin
        for (int pract = 0; pract < 2; pract++) begin
          tnv_pi_cmd_t cmd;
          damage_e damage[$];
          int damage_at[$];
          pi_xfer x;
          int beats;
          int first_cycle;
          int last_cycle;
          int moved;
          bit big;
          big = 1'(formats[f][0]);
          cmd = make_cmd(1'(to_buffer), big, formats[f][1], 1'b1, 1, 1'b0, 1'(pract), 3'b111);
          x   = make_xfer(cmd, big ? 16 : 64, damage, damage_at);
          enqueue(x);
          beats = to_buffer ? (x.in_data.size() + 63) / 64 : (x.exp_data.size() + 63) / 64;
          first_cycle = -1;
          last_cycle = -1;
          moved = 0;
          while (moved < beats) begin
            @(posedge clk);
            if (to_buffer ? (in_valid && in_ready) : (out_valid && out_ready)) begin
              if (first_cycle < 0) first_cycle = cycle;
              last_cycle = cycle;
              moved++;
            end
          end
          check(last_cycle - first_cycle + 1 == beats, $sformatf(
                "%s %0d+%0d PRACT %0d: %0d host beats took %0d cycles",
                to_buffer ? "to buffer" : "to host",
                big ? 4096 : 512,
                formats[f][1],
                pract,
                beats,
                last_cycle - first_cycle + 1
                ));
          $display("tb_pi: MEASURE pi %s %0d+%0d PRACT %0d: %0d host beats in %0d cycles",
                   to_buffer ? "to buffer" : "to host", big ? 4096 : 512, formats[f][1], pract,
                   beats, last_cycle - first_cycle + 1);
          wait_idle("full rate");
        end
      end
    end
  endtask

  // Transfers of the largest data size, with a reference tag miss on the last block
  task automatic longest();
    random_traffic();
    for (int to_buffer = 0; to_buffer < 2; to_buffer++) begin
      for (int big = 0; big < 2; big++) begin
        tnv_pi_cmd_t cmd;
        damage_e damage[$];
        int damage_at[$];
        pi_xfer x;
        int blocks;
        blocks = big ? 64 : 512;
        cmd = make_cmd(
            1'(to_buffer),
            1'(big),
            ($urandom_range(
                0, 1
            ) != 0) ? 16 : 8,
            1'($urandom),
            $urandom_range(
                1, 2
            ),
            1'($urandom),
            1'b0,
            3'b111
        );
        damage = {DamageRef};
        damage_at = {blocks - 1};
        x = make_xfer(cmd, blocks, damage, damage_at);
        check(x.exp_sc == ScRefTagCheck && x.exp_block == blocks - 1,
              "reference model: reference tag miss on the last block");
        enqueue(x);
      end
    end
    wait_idle("largest transfers");
  endtask

  // Metadata beats that come late hold the data at the block end
  task automatic slow_metadata();
    set_traffic(0, 95, 100, 100, 100);
    for (int n = 0; n < 60; n++) begin
      tnv_pi_cmd_t cmd;
      damage_e damage[$];
      int damage_at[$];
      bit big;
      int blocks;
      big = ($urandom_range(0, 3) == 0);
      cmd = make_cmd(
          1'($urandom),
          big,
          ($urandom_range(
              0, 1
          ) != 0) ? 16 : 8,
          1'b0,
          $urandom_range(
              1, 3
          ),
          1'($urandom),
          1'b0,
          3'($urandom)
      );
      blocks = random_blocks(big);
      random_damage(cmd, blocks, damage, damage_at);
      enqueue(make_xfer(cmd, blocks, damage, damage_at));
    end
    wait_idle("slow metadata");
  endtask

  // Short transfers back to back keep the host side busy
  task automatic back_to_back();
    set_traffic(0, 0, 100, 100, 100);
    for (int to_buffer = 0; to_buffer < 2; to_buffer++) begin
      for (int extended = 0; extended < 2; extended++) begin
        int beats;
        int first_cycle;
        int last_cycle;
        int moved;
        beats = 0;
        for (int n = 0; n < 16; n++) begin
          tnv_pi_cmd_t cmd;
          damage_e damage[$];
          int damage_at[$];
          pi_xfer x;
          cmd = make_cmd(1'(to_buffer), 1'b0, 8, 1'(extended), 1, 1'b0, 1'b0, 3'b111);
          x   = make_xfer(cmd, $urandom_range(1, 2), damage, damage_at);
          beats += to_buffer ? (x.in_data.size() + 63) / 64 : (x.exp_data.size() + 63) / 64;
          enqueue(x);
        end
        first_cycle = -1;
        last_cycle = -1;
        moved = 0;
        while (moved < beats) begin
          @(posedge clk);
          if (to_buffer ? (in_valid && in_ready) : (out_valid && out_ready)) begin
            if (first_cycle < 0) first_cycle = cycle;
            last_cycle = cycle;
            moved++;
          end
        end
        check(last_cycle - first_cycle + 1 == beats, $sformatf(
              "%s, extended %0d: 16 transfers of %0d host beats took %0d cycles",
              to_buffer ? "to buffer" : "to host",
              extended,
              beats,
              last_cycle - first_cycle + 1
              ));
        $display("tb_pi: MEASURE pi back to back %s extended %0d: %0d host beats in %0d cycles",
                 to_buffer ? "to buffer" : "to host", extended, beats,
                 last_cycle - first_cycle + 1);
        wait_idle("back to back");
      end
    end
  endtask

  // Park a transfer at a random beat, run another whole one, then resume
  task automatic park_resume(input int rounds);
    for (int r = 0; r < rounds; r++) begin
      tnv_pi_cmd_t cmd;
      damage_e damage[$];
      int damage_at[$];
      pi_xfer a;
      pi_xfer b;
      tnv_pi_state_t saved;
      tnv_pi_beat_t rest_in[$];
      tnv_pi_beat_t rest_md[$];
      pi_xfer saved_data[$];
      pi_xfer saved_md[$];
      pi_xfer saved_done[$];
      fail_t saved_fail[$];
      int beats;
      int parked_at;
      bit big;
      bit drop;
      random_traffic();
      drop = ($urandom_range(0, 3) == 0);
      big = ($urandom_range(0, 3) == 0);
      cmd = make_cmd(
          1'($urandom),
          big,
          ($urandom_range(
              0, 1
          ) != 0) ? 16 : 8,
          1'($urandom),
          $urandom_range(
              0, 3
          ),
          1'($urandom),
          1'($urandom),
          3'($urandom)
      );
      random_damage(cmd, big ? 3 : 10, damage, damage_at);
      a = make_xfer(cmd, big ? 3 : 10, damage, damage_at);
      cmd = make_cmd(
          1'($urandom),
          1'b0,
          ($urandom_range(
              0, 1
          ) != 0) ? 16 : 8,
          1'($urandom),
          $urandom_range(
              1, 3
          ),
          1'($urandom),
          1'($urandom),
          3'($urandom)
      );
      random_damage(cmd, 5, damage, damage_at);
      b = make_xfer(cmd, 5, damage, damage_at);
      beats = (a.in_data.size() + 63) / 64;
      in_taken = 0;
      park_at = $urandom_range(0, beats - 1);
      parked_at = park_at;
      enqueue(a);
      while (start_q.size() != 0) @(posedge clk);
      while (!park) @(posedge clk);
      while (!quiet) @(posedge clk);
      @(posedge clk);
      check(quiet && park, "parked unit stays quiet");
      saved = state;
      park_at = -1;
      rest_in = in_q;
      rest_md = md_q;
      in_q = {};
      md_q = {};
      saved_data = data_order;
      saved_md = md_order;
      saved_done = done_order;
      saved_fail = fail_q;
      data_order = {};
      md_order = {};
      done_order = {};
      fail_q = {};
      enqueue(b);
      while (!(start_valid && start_ready)) @(posedge clk);
      park <= 1'b0;
      wait_idle("parked transfer's replacement");
      parks++;

      // A stopped transfer is dropped by the start that replaced it
      if (drop) begin
        drops++;
        continue;
      end

      restore <= saved;
      restore_valid <= 1'b1;
      @(posedge clk);
      while (!restore_ready) @(posedge clk);
      restore_valid <= 1'b0;
      in_q = rest_in;
      md_q = rest_md;
      data_order = saved_data;
      md_order = saved_md;
      done_order = saved_done;
      fail_q = saved_fail;
      wait_idle($sformatf("resume after %0d of %0d beats", parked_at, beats));
    end
  endtask

  initial begin
    rst_n = 1'b0;
    restore_valid = 1'b0;
    restore = '0;
    park_at = -1;
    set_traffic(0, 0, 100, 100, 100);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // The reference CRC against the published check value of CRC-16/T10-DIF
    begin
      logic [15:0] crc;
      string text;
      text = "123456789";
      crc  = '0;
      for (int i = 0; i < text.len(); i++) crc = crc_step(crc, text[i]);
      check(crc == 16'hD0DB, $sformatf("reference CRC of 123456789 is %h, expected D0DB", crc));
    end

    full_rate();
    back_to_back();
    error_positions();
    escape_blocks();
    sweep();
    no_pi();
    longest();
    slow_metadata();
    park_resume(200);
    random_mix(1000);

    $display("tb_pi: %0d transfers, %0d with a failure, %0d escapes, %0d parks (%0d dropped)",
             transfers, failing, escapes, parks, drops);
    $display("tb_pi: %0d checks in %0d cycles", passed, cycle);
    if (failed != 0) $fatal(1, "tb_pi failed");
    $display("tb_pi: passed");
    $finish;
  end

endmodule
