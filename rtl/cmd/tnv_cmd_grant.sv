// Grant reader of tnv_cmd. Every GRANT is taken at once and its tag joins one
// of its function's two lists of granted transfers, for admin and for I/O
// commands. Lists whose function tnv_dptr can take are served round robin, and
// the head tag's command is read back from the command table and leaves as the
// transfer record that starts the walk, so a function tnv_dptr cannot take
// holds up no other and a function's admin transfers never queue behind its
// I/O transfers.
module tnv_cmd_grant
  import tnv_pkg::*;
  import tnv_cmd_pkg::*;
#(
    parameter tnv_cfg_t Cfg = TNV_CLIENT,
    localparam int unsigned TagIdxW = $clog2(Cfg.num_tags)
) (
    input logic clk,
    input logic rst_n,

    // Tags given in the last stage, with their function
    input logic alloc,
    input logic [TagW-1:0] alloc_tag,
    input logic [FnW-1:0] alloc_fn,
    input logic alloc_admin,

    // Grants from tnv_be
    input logic grant_valid,
    output logic grant_ready,
    input tnv_grant_t grant,

    // Command table port
    input logic port_busy,
    output logic read_req,
    output logic [TagIdxW-1:0] read_addr,
    output logic urgent,
    /* verilator lint_off UNUSEDSIGNAL */  // status fields matter only to fused pairing
    input tnv_cmd_entry_t rdata,
    /* verilator lint_on UNUSEDSIGNAL */

    // Namespace format of the command read back
    output logic [31:0] lookup_nsid,
    input tnv_lbaf_t lookup_lbaf,

    // Transfers to tnv_dptr
    input logic [Cfg.num_fn-1:0] xfer_fn_room,
    output logic xfer_valid,
    input logic xfer_ready,
    output tnv_xfer_t xfer
);

  localparam int unsigned NumFn = Cfg.num_fn;
  localparam int unsigned FnIdxW = (NumFn > 1) ? $clog2(NumFn) : 1;
  localparam int unsigned NumLists = 2 * NumFn;
  localparam int unsigned ListIdxW = $clog2(NumLists);
  localparam int unsigned ListCountW = $clog2(Cfg.num_tags + 1);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned Patience = 3;
  // Transfers of one function between its pick and tnv_dptr, which keeps room for them
  localparam int unsigned InFlight = XferInFlight;
  localparam int unsigned InFlightW = $clog2(InFlight + 1);

  typedef struct packed {
    logic [BaddrW-1:0] buf_addr;
    logic [LenW-1:0]   xfer_len;
  } grant_info_t;

  /* verilator lint_off UNUSEDSIGNAL */  // the client build has one function and ignores fn
  function automatic logic [FnIdxW-1:0] fn_index(input logic [FnW-1:0] fn);
    return (NumFn > 1) ? FnIdxW'(fn) : '0;
  endfunction

  // List l holds the admin transfers of function l / 2 when l is odd
  function automatic logic [ListIdxW-1:0] list_index(input logic [FnIdxW-1:0] fn, input logic admin);
    return (NumFn > 1) ? ListIdxW'({fn, admin}) : ListIdxW'(admin);
  endfunction

  function automatic logic [FnIdxW-1:0] list_fn(input logic [ListIdxW-1:0] list);
    return (NumFn > 1) ? FnIdxW'(list >> 1) : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Grant in: its buffer and length wait by tag. With several functions the
  // tag's function and kind are looked up first, and the tag joins its list
  // two cycles after the grant, otherwise at once.
  logic grant_take;
  logic append_valid;
  logic [TagIdxW-1:0] append_tag;
  logic [ListIdxW-1:0] append_fn;
  grant_info_t info_rdata;

  assign grant_ready = 1'b1;
  assign grant_take  = grant_valid;

  if (NumFn > 1) begin : g_fn_table
    logic [ListIdxW-1:0] look_fn;
    logic look_valid_q;
    logic [TagIdxW-1:0] look_tag_q;
    logic append_valid_q;
    logic [TagIdxW-1:0] append_tag_q;
    logic [ListIdxW-1:0] append_fn_q;

    tnv_ram_1r1w #(
        .Depth(Cfg.num_tags),
        .Width(ListIdxW)
    ) u_fn (
        .clk(clk),
        .re(grant_take),
        .raddr(TagIdxW'(grant.tag)),
        .rdata(look_fn),
        .we(alloc),
        .waddr(TagIdxW'(alloc_tag)),
        .wdata(list_index(fn_index(alloc_fn), alloc_admin))
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        look_valid_q <= 1'b0;
        look_tag_q   <= '0;
        append_valid_q <= 1'b0;
        append_tag_q   <= '0;
        append_fn_q    <= '0;
      end else begin
        look_valid_q <= grant_take;
        if (grant_take) look_tag_q <= TagIdxW'(grant.tag);
        append_valid_q <= look_valid_q;
        if (look_valid_q) begin
          append_tag_q <= look_tag_q;
          append_fn_q  <= look_fn;
        end
      end
    end

    assign append_valid = append_valid_q;
    assign append_tag   = append_tag_q;
    assign append_fn    = append_fn_q;
  end else begin : g_one_fn
    // One admin flag per tag, so the tag joins its list in the grant's cycle
    logic [Cfg.num_tags-1:0] admin_q;
    logic unused_alloc;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        admin_q <= '0;
      end else if (alloc) begin
        admin_q[TagIdxW'(alloc_tag)] <= alloc_admin;
      end
    end

    assign unused_alloc = (^alloc_fn) ^ (^alloc_tag[TagW-1:TagIdxW]);
    assign append_valid = grant_take;
    assign append_tag   = TagIdxW'(grant.tag);
    assign append_fn    = list_index('0, admin_q[TagIdxW'(grant.tag)]);
  end

  // Granted tags per list, linked through a next-tag RAM, and transfers out
  // per function
  logic [TagIdxW-1:0] head_q[NumLists];
  logic [TagIdxW-1:0] tail_q[NumLists];
  logic [ListCountW-1:0] count_q[NumLists];
  logic [InFlightW-1:0] flight_q[NumFn];
  logic [TagIdxW-1:0] next_rdata;

  // Pick, from flops alone. A function's flags lag a cycle, which is safe
  // because picks are three cycles apart and a function with InFlight - 1
  // transfers out still has room for one more.
  logic q_valid_q;
  logic p_valid_q;
  logic [TagIdxW-1:0] p_tag_q;
  logic [ListIdxW-1:0] p_fn_q;
  logic p_several_q;
  logic [NumLists-1:0] pickable_q;
  logic [NumLists-1:0] pick_grant;
  logic [ListIdxW-1:0] pick_idx;
  logic pick_any;
  logic pick;
  logic [TagIdxW-1:0] pick_tag;
  logic pick_several;
  logic load_q;
  logic [ListIdxW-1:0] load_fn_q;

  // A pick is taken off its list's count and added to its function's
  // transfers a cycle later, from the registered pick, which keeps the
  // arbiter off every count. Until then the pending pick is allowed for
  // wherever a count is read.
  logic [NumLists-1:0] pop_pending;
  logic [NumFn-1:0] flight_pending;

  always_comb begin
    for (int unsigned l = 0; l < NumLists; l++) begin
      pop_pending[l] = p_valid_q && p_fn_q == ListIdxW'(l);
    end
    for (int unsigned f = 0; f < NumFn; f++) begin
      flight_pending[f] = p_valid_q && list_fn(p_fn_q) == FnIdxW'(f);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pickable_q <= '0;
    end else begin
      for (int unsigned l = 0; l < NumLists; l++) begin
        pickable_q[l] <= (count_q[l] != '0) && !(pop_pending[l] && count_q[l] == ListCountW'(1))
            && xfer_fn_room[l/2]
            && ((flight_q[l/2] + InFlightW'(flight_pending[l/2])) < InFlightW'(InFlight));
      end
    end
  end

  tnv_rr_arb #(
      .N(NumLists)
  ) u_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(pickable_q),
      .advance(pick),
      .grant(pick_grant),
      .grant_idx(pick_idx),
      .grant_valid(pick_any)
  );


  assign pick = pick_any && !p_valid_q && !q_valid_q;

  // Append. A tag appended to a list of one whose tag is picked in the same
  // cycle is linked behind it like any other, and the pick counts as one from
  // a longer list, so the head is loaded from the next-tag RAM. Setting the
  // head directly would put the arbiter in front of every head register.
  logic [TagIdxW-1:0] append_tail;
  logic [ListCountW-1:0] append_count;
  logic append_head;
  logic link_write;
  logic [NumLists-1:0] append_behind;

  assign append_tail = tail_q[append_fn];
  assign append_count = count_q[append_fn];
  assign append_head = (append_count == '0) ||
      (append_count == ListCountW'(1) && pop_pending[append_fn]);
  assign link_write = append_valid && !append_head;

  always_comb begin
    pick_tag = '0;
    pick_several = 1'b0;
    for (int unsigned l = 0; l < NumLists; l++) begin
      append_behind[l] = append_valid && append_fn == ListIdxW'(l);
      pick_tag = pick_tag | (head_q[l] & {TagIdxW{pick_grant[l]}});
      pick_several = pick_several | (pick_grant[l] &&
          (count_q[l] > ListCountW'(1) || append_behind[l]));
    end
  end

  tnv_ram_1r1w #(
      .Depth(Cfg.num_tags),
      .Width(TagIdxW)
  ) u_next (
      .clk(clk),
      .re(p_valid_q),
      .raddr(p_tag_q),
      .rdata(next_rdata),
      .we(link_write),
      .waddr(append_tail),
      .wdata(append_tag)
  );

  tnv_ram_1r1w #(
      .Depth(Cfg.num_tags),
      .Width($bits(grant_info_t))
  ) u_info (
      .clk(clk),
      .re(p_valid_q),
      .raddr(p_tag_q),
      .rdata(info_rdata),
      .we(grant_take),
      .waddr(TagIdxW'(grant.tag)),
      .wdata({grant.buf_addr, grant.xfer_len})
  );

  // List state. The picked tag is registered before it addresses the RAMs, and
  // a pick from a list of two or more loads the new head from the next-tag RAM
  // two cycles later, before the next pick.
  logic xfer_take;
  logic [FnIdxW-1:0] xfer_fn;

  assign xfer_take = xfer_valid && xfer_ready;
  assign xfer_fn   = fn_index(xfer.fn);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_valid_q <= 1'b0;
      p_tag_q <= '0;
      p_fn_q <= '0;
      p_several_q <= 1'b0;
      load_q <= 1'b0;
      load_fn_q <= '0;
      for (int unsigned l = 0; l < NumLists; l++) begin
        head_q[l]  <= '0;
        tail_q[l]  <= '0;
        count_q[l] <= '0;
      end
      for (int unsigned f = 0; f < NumFn; f++) flight_q[f] <= '0;
    end else begin
      p_valid_q <= pick;
      if (pick) begin
        p_tag_q <= pick_tag;
        p_fn_q <= pick_idx;
        p_several_q <= pick_several;
      end
      load_q <= p_valid_q && p_several_q;
      if (p_valid_q) load_fn_q <= p_fn_q;
      if (load_q) head_q[load_fn_q] <= next_rdata;

      for (int unsigned l = 0; l < NumLists; l++) begin
        logic push;
        logic pop;
        push = append_valid && append_fn == ListIdxW'(l);
        pop  = pop_pending[l];
        if (push) begin
          tail_q[l] <= append_tag;
          if (append_head) head_q[l] <= append_tag;
        end
        if (push && !pop) count_q[l] <= count_q[l] + 1'b1;
        else if (pop && !push) count_q[l] <= count_q[l] - 1'b1;
      end

      for (int unsigned f = 0; f < NumFn; f++) begin
        logic pop;
        pop = flight_pending[f];
        if (pop && !(xfer_take && xfer_fn == FnIdxW'(f))) flight_q[f] <= flight_q[f] + 1'b1;
        else if (!pop && xfer_take && xfer_fn == FnIdxW'(f)) flight_q[f] <= flight_q[f] - 1'b1;
      end
    end
  end

  // Table read. The picked grant waits for a free cycle on the port, with
  // room kept in the transfer queue for the word in flight. One that has
  // waited a few cycles holds off the decode stage's next table write, so a
  // steady SQE stream cannot starve it.
  logic [TagIdxW-1:0] q_tag_q;
  logic [1:0] q_wait_q;
  logic g2_valid;
  logic [TagIdxW-1:0] g2_tag;
  grant_info_t g2_info;
  logic xfer_push;
  tnv_xfer_t xfer_push_data;
  logic xfer_in_ready;
  logic [OutCountW-1:0] xfer_count;
  logic out_room;

  assign out_room = (32'(xfer_count) + 32'(g2_valid) < OutDepth);
  assign urgent = q_valid_q && q_wait_q == 2'(Patience) && out_room;
  assign read_req = q_valid_q && !port_busy && out_room;
  assign read_addr = q_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_valid_q <= 1'b0;
      q_tag_q <= '0;
      q_wait_q <= '0;
      g2_valid <= 1'b0;
      g2_tag <= '0;
      g2_info <= '0;
    end else begin
      if (p_valid_q) begin
        q_valid_q <= 1'b1;
        q_tag_q   <= p_tag_q;
        q_wait_q  <= '0;
      end else if (read_req) begin
        q_valid_q <= 1'b0;
      end else if (q_valid_q && q_wait_q != 2'(Patience)) begin
        q_wait_q <= q_wait_q + 1'b1;
      end
      g2_valid <= read_req;
      if (read_req) begin
        g2_tag  <= q_tag_q;
        g2_info <= info_rdata;
      end
    end
  end

  // Transfer record
  logic block_cmd;
  logic [16:0] blocks;
  logic pi_hidden;
  logic [LenW-1:0] host_meta_len;

  assign lookup_nsid = rdata.sqe.nsid;
  assign block_cmd = !rdata.admin && rdata.sqe.opc != OpcDsm;
  assign blocks = {1'b0, rdata.sqe.cdw12[15:0]} + 17'd1;
  assign xfer_push = g2_valid;

  // With PRACT and MS 8 the host moves no metadata, and extended metadata
  // counts in the host data length
  assign pi_hidden = pract_hides_pi(lookup_lbaf, rdata.sqe.cdw12[29]);
  assign host_meta_len = (block_cmd && !pi_hidden) ? LenW'(blocks) * LenW'(lookup_lbaf.ms) : '0;

  always_comb begin
    xfer_push_data = '0;
    xfer_push_data.tag = TagW'(g2_tag);
    xfer_push_data.fn = rdata.fn;
    xfer_push_data.dir = rdata.dir;
    xfer_push_data.psdt = rdata.admin ? 2'b00 : rdata.sqe.psdt;
    xfer_push_data.dptr1 = rdata.sqe.dptr1;
    xfer_push_data.dptr2 = rdata.sqe.dptr2;
    xfer_push_data.mptr = rdata.sqe.mptr;
    xfer_push_data.len = rdata.admin ? g2_info.xfer_len : rdata.len;
    if (block_cmd && lookup_lbaf.extended) xfer_push_data.len = rdata.len + host_meta_len;
    xfer_push_data.meta_len = host_meta_len;
    xfer_push_data.buf_addr = g2_info.buf_addr;
    if (block_cmd) begin
      xfer_push_data.pi.lbaf = lookup_lbaf;
      xfer_push_data.pi.pract = rdata.sqe.cdw12[29];
      xfer_push_data.pi.prchk = rdata.sqe.cdw12[28:26];
      xfer_push_data.pi.ref_tag = rdata.sqe.cdw14;
      xfer_push_data.pi.app_tag = rdata.sqe.cdw15[15:0];
      xfer_push_data.pi.app_mask = rdata.sqe.cdw15[31:16];
      xfer_push_data.pi.lba = rdata.sqe.cdw10;
    end
  end

  tnv_fifo #(
      .data_t(tnv_xfer_t),
      .Depth (OutDepth)
  ) u_xfer_out (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(xfer_push),
      .in_ready(xfer_in_ready),
      .in_data(xfer_push_data),
      .out_valid(xfer_valid),
      .out_ready(xfer_ready),
      .out_data(xfer),
      .count(xfer_count)
  );

`ifndef SYNTHESIS
  a_xfer_room :
  assert property (@(posedge clk) disable iff (!rst_n) xfer_push |-> xfer_in_ready);
  a_read_free_port :
  assert property (@(posedge clk) disable iff (!rst_n) read_req |-> !port_busy);
  a_pick_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pick_grant));
  a_head_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) load_q |-> !(pick && pick_grant[load_fn_q]));

  // Every pick takes the oldest tag of its list, by a plain queue per list
  logic [TagIdxW-1:0] ref_tags[NumLists] [Cfg.num_tags];
  logic [TagIdxW-1:0] ref_rd  [NumLists];
  logic [TagIdxW-1:0] ref_wr  [NumLists];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned l = 0; l < NumLists; l++) begin
        ref_rd[l] <= '0;
        ref_wr[l] <= '0;
      end
    end else begin
      if (append_valid) begin
        ref_tags[append_fn][ref_wr[append_fn]] <= append_tag;
        ref_wr[append_fn] <= ref_wr[append_fn] + 1'b1;
      end
      if (pick) ref_rd[pick_idx] <= ref_rd[pick_idx] + 1'b1;
    end
  end

  // Counts taken at the pick against the late ones
  logic [ListCountW-1:0] count_ref[NumLists];
  logic [InFlightW-1:0] flight_ref[NumFn];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned l = 0; l < NumLists; l++) count_ref[l] <= '0;
      for (int unsigned f = 0; f < NumFn; f++) flight_ref[f] <= '0;
    end else begin
      for (int unsigned l = 0; l < NumLists; l++) begin
        count_ref[l] <= count_ref[l] + ListCountW'(append_valid && append_fn == ListIdxW'(l))
            - ListCountW'(pick && pick_grant[l]);
      end
      for (int unsigned f = 0; f < NumFn; f++) begin
        flight_ref[f] <= flight_ref[f] + InFlightW'(pick && list_fn(pick_idx) == FnIdxW'(f)) -
            InFlightW'(xfer_take && xfer_fn == FnIdxW'(f));
      end
    end
  end

  // One bit a list or function for each rule, each rule checked by one
  // assertion
  logic [NumLists-1:0] count_bad;
  logic [NumFn-1:0] flight_bad;
  logic [NumLists-1:0] list_over;

  always_comb begin
    for (int unsigned l = 0; l < NumLists; l++) begin
      count_bad[l] = count_q[l] - ListCountW'(pop_pending[l]) != count_ref[l];
      list_over[l] = 32'(count_q[l]) > Cfg.num_tags || flight_q[l/2] > InFlightW'(InFlight);
    end
    for (int unsigned f = 0; f < NumFn; f++) begin
      flight_bad[f] = flight_q[f] + InFlightW'(flight_pending[f]) != flight_ref[f];
    end
  end

  a_count_ref :
  assert property (@(posedge clk) disable iff (!rst_n) count_bad == '0);
  a_flight_ref :
  assert property (@(posedge clk) disable iff (!rst_n) flight_bad == '0);

  a_pick_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick |-> pick_tag == ref_tags[pick_idx][ref_rd[pick_idx]]);
  a_xfer_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) xfer_take |-> flight_q[xfer_fn] != '0);
  a_xfer_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      xfer_valid && !xfer_ready |=> xfer_valid && $stable(
      xfer
  ));
  a_list_bound :
  assert property (@(posedge clk) disable iff (!rst_n) list_over == '0);
`endif

endmodule
