// MSI-X table, vector masks and pending bits. Each interrupt request either
// reads the vector's table entry and sends its message, or sets the pending
// bit when the vector, its function or MSI-X itself is off. A scan over the
// pending bits, one group of 32 vectors a cycle, sends what an unmask opened.
// Requests leave their queue through interrupt coalescing. An FLR clears the
// function's entries, masks and pending bits one vector a cycle, with the
// entries written through the RAM port.
module tnv_cpl_msix
  import tnv_pkg::*;
  import tnv_fn_pkg::*;
#(
    parameter tnv_cfg_t Cfg = TNV_CLIENT,
    parameter int unsigned CoalTickCycles = 33300
) (
    input logic clk,
    input logic rst_n,
    input logic raise_valid,
    output logic raise_ready,
    input logic [VecW-1:0] raise_vec,
    input logic [FnW-1:0] raise_fn,
    output logic msg_valid,
    input logic msg_ready,
    output tnv_hwr_req_t msg,
    input logic mmio_valid,
    output logic mmio_ready,
    input tnv_mmio_req_t mmio_req,
    output logic mmio_rsp_valid,
    output tnv_mmio_rsp_t mmio_rsp,
    input logic [Cfg.num_fn-1:0] fn_live,
    /* verilator lint_off UNUSEDSIGNAL */  // queue ranges, tag quota and valid are for other units
    input tnv_be_fn_t fn_map[Cfg.num_fn],
    /* verilator lint_on UNUSEDSIGNAL */
    input tnv_vec_owner_t vec_owner[Cfg.num_vec],
    input logic [15:0] coalesce[Cfg.num_fn],
    input logic [Cfg.num_vec-1:0] vec_cd,
    input logic flr_valid,
    input logic [FnW-1:0] flr_fn,
    output logic [Cfg.num_fn-1:0] fn_busy,
    input logic msix_ctl_valid,
    input logic [FnW-1:0] msix_ctl_fn,
    /* verilator lint_off UNUSEDSIGNAL */  // only the enable and function mask are used
    input tnv_be_msix_t msix_ctl
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned NumFn = Cfg.num_fn;
  localparam int unsigned NumVec = Cfg.num_vec;
  localparam int unsigned VecIdxW = $clog2(NumVec);
  localparam int unsigned FnIdxW = (NumFn > 1) ? $clog2(NumFn) : 1;
  localparam int unsigned FnPad = 2 ** FnIdxW;
  localparam int unsigned VecPad = 2 ** VecIdxW;
  localparam int unsigned GroupSize = 32;
  localparam int unsigned NumGroups = (NumVec + GroupSize - 1) / GroupSize;
  localparam int unsigned GroupW = (NumGroups > 1) ? $clog2(NumGroups) : 1;
  localparam int unsigned GroupPad = 2 ** GroupW;
  localparam int unsigned PbaShiftW = VecW + 1;
  localparam int unsigned RaiseDepth = 4;
  localparam int unsigned LocalVecW = 9;
  localparam int unsigned RaiseCntW = $clog2(RaiseDepth + 1);

  typedef struct packed {
    logic [FnW-1:0]  fn;
    logic [VecW-1:0] vec;
  } raise_t;

  localparam logic [1:0] DwAddrLo = 2'd0;
  localparam logic [1:0] DwAddrHi = 2'd1;
  localparam logic [1:0] DwData = 2'd2;
  localparam logic [1:0] DwControl = 2'd3;

  // Table word
  typedef struct packed {
    logic [31:0] msg_data;
    logic [31:0] addr_hi;
    logic [29:0] addr_lo;
  } entry_t;

  localparam int unsigned EntryW = $bits(entry_t);

  typedef enum logic [2:0] {
    MmIdle,
    MmSimple,
    MmRamRead,
    MmRamData,
    MmRamWrite
  } mm_state_e;

  typedef enum logic [1:0] {
    KindNone,
    KindTable,
    KindControl,
    KindPba
  } mm_kind_e;

  // Vector state in flops
  logic [NumVec-1:0] vmask;
  logic [NumVec-1:0] pend;
  logic [NumFn-1:0] msix_en;
  logic [NumFn-1:0] fn_mask;
  logic [NumFn-1:0] fn_on;
  logic [NumFn-1:0] fn_open;
  logic [FnPad-1:0] fn_on_pad;
  logic [FnPad-1:0] fn_open_pad;
  logic [VecPad-1:0] vmask_pad;
  tnv_vec_owner_t owner_pad[GroupPad*GroupSize];

  // RAM port
  logic ram_req;
  logic ram_we;
  logic [VecIdxW-1:0] ram_addr;
  entry_t ram_wdata;
  entry_t ram_rdata;
  logic init_active;
  logic [VecIdxW-1:0] init_idx;
  logic [VecIdxW-1:0] msg_addr;
  logic [NumFn-1:0] fn_live_q;

  // FLR clear
  logic [NumFn-1:0] flr_hit;
  logic [NumFn-1:0] flr_pend;
  logic [FnIdxW-1:0] flr_pick;
  logic flr_active;
  logic [FnIdxW-1:0] flr_cur;
  logic [VecIdxW-1:0] flr_idx;
  logic [LocalVecW-1:0] flr_left;
  /* verilator lint_off UNUSEDSIGNAL */  // only the vector range and valid are read
  tnv_be_fn_t flr_map;
  /* verilator lint_on UNUSEDSIGNAL */
  logic flr_go;
  logic [RaiseCntW-1:0] raise_cnt[NumFn];
  logic raise_take_q;
  logic [FnW-1:0] raise_take_fn_q;

  // Interrupt requests, queued and after coalescing
  logic q_valid;
  logic q_ready;
  raise_t raise_in;
  /* verilator lint_off UNUSEDSIGNAL */  // vector numbers stay below num_vec
  raise_t q_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic rq_valid;
  logic rq_ready;
  logic [VecIdxW-1:0] rq_vec;
  logic [FnW-1:0] rq_fn_full;
  logic [FnIdxW-1:0] rq_fn;
  logic rq_on;
  logic rq_open;
  logic rd_ok;
  logic rd_raise;
  logic rd_scan;
  logic rd_valid_q;
  logic [VecIdxW-1:0] rd_vec_q;
  logic [FnIdxW-1:0] rd_fn_q;
  logic msg_valid_q;
  tnv_hwr_req_t msg_q;
  logic land_on;
  logic land_open;

  // Pending scan
  logic [GroupPad*GroupSize-1:0] pend_pad;
  logic [GroupW-1:0] scan_grp;
  logic [GroupSize-1:0] scan_cand;
  logic [GroupSize-1:0] scan_open;
  logic [FnIdxW-1:0] scan_fn[GroupSize];
  logic [4:0] scan_pos;
  logic scan_valid_q;
  logic [VecIdxW-1:0] scan_vec_q;
  logic [FnIdxW-1:0] scan_fn_q;

  // Pending bit updates
  logic set_a_valid;
  logic [VecIdxW-1:0] set_a_vec;
  logic set_b_valid;
  logic [VecIdxW-1:0] set_b_vec;

  // MMIO
  mm_state_e mm_state;
  mm_kind_e mm_kind;
  logic [VecIdxW-1:0] mm_vec;
  logic [1:0] mm_dword;
  logic mm_write;
  logic [AxilDataW-1:0] mm_wdata;
  logic [AxilDataW/8-1:0] mm_wstrb;
  logic [PbaShiftW-1:0] mm_pba_first;
  logic [5:0] mm_pba_count;
  mm_kind_e acc_kind;
  tnv_be_fn_t acc_map;
  logic [LocalVecW-1:0] acc_local;
  logic [VecIdxW-1:0] acc_vec;
  logic [14:0] acc_pba_local;
  logic [15:0] acc_pba_left;
  logic mm_ram;
  logic [AxilDataW-1:0] mm_wmask;
  logic [AxilDataW-1:0] mm_field;
  logic [AxilDataW-1:0] mm_merged;
  entry_t mm_entry;
  entry_t mm_entry_q;
  logic [AxilDataW-1:0] pba_word;
  logic [VecPad+GroupSize-1:0] pba_shifted;
  logic mmio_rsp_valid_q;
  logic [AxilDataW-1:0] mmio_rdata_q;

  // A vector is on while MSI-X of its function is enabled and the controller
  // is live, and open when no mask is set as well. Requests for a vector that
  // is off are dropped, and those for a closed one set its pending bit.
  // Reads of the padded copies stay inside the arrays for any index.
  assign fn_on = msix_en & fn_live_q;
  assign fn_open = fn_on & ~fn_mask;
  assign fn_on_pad = FnPad'(fn_on);
  assign fn_open_pad = FnPad'(fn_open);
  assign vmask_pad = VecPad'(vmask);

  for (genvar v = 0; v < GroupPad * GroupSize; v++) begin : g_owner
    if (v < NumVec) begin : g_used
      assign owner_pad[v] = vec_owner[v];
    end else begin : g_unused
      assign owner_pad[v] = '0;
    end
  end

  // The live state is taken a cycle late to keep the reset inputs off the
  // RAM path. The completion slots drop a dead function's entries at once.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fn_live_q <= '0;
    else fn_live_q <= fn_live;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msix_en <= '0;
      fn_mask <= '0;
    end else begin
      for (int unsigned f = 0; f < NumFn; f++) begin
        if (flr_hit[f]) begin
          msix_en[f] <= 1'b0;
          fn_mask[f] <= 1'b0;
        end else if (msix_ctl_valid && msix_ctl_fn == FnW'(f)) begin
          msix_en[f] <= msix_ctl.msix_enable;
          fn_mask[f] <= msix_ctl.fn_mask;
        end
      end
    end
  end

  // FLR: enable and function mask return to their reset values at once,
  // which closes every vector of the function, and the table entries, masks
  // and pending bits follow one vector a cycle
  always_comb begin
    for (int unsigned f = 0; f < NumFn; f++) flr_hit[f] = flr_valid && (flr_fn == FnW'(f));
    flr_pick = '0;
    for (int f = NumFn - 1; f >= 0; f--) begin
      if (flr_pend[f]) flr_pick = FnIdxW'(f);
    end
  end

  assign flr_map = fn_map[flr_pick];

  assign flr_go = flr_active && !init_active && !mm_ram && !rd_valid_q
                  && (mm_state != MmRamData);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flr_pend <= '0;
      flr_active <= 1'b0;
      flr_cur <= '0;
      flr_idx <= '0;
      flr_left <= '0;
    end else begin
      // A function without vectors has no entries to clear
      if (!flr_active && flr_pend != '0) begin
        flr_active <= flr_map.valid && (flr_map.vec_count != '0);
        flr_cur <= flr_pick;
        flr_idx <= VecIdxW'(flr_map.vec_base);
        flr_left <= LocalVecW'(flr_map.vec_count - 1'b1);
      end else if (flr_go) begin
        flr_idx <= flr_idx + 1'b1;
        flr_left <= flr_left - 1'b1;
        if (flr_left == '0) flr_active <= 1'b0;
      end

      for (int unsigned f = 0; f < NumFn; f++) begin
        if (flr_hit[f]) flr_pend[f] <= 1'b1;
        else if (!flr_active && flr_pend != '0 && flr_pick == FnIdxW'(f)) flr_pend[f] <= 1'b0;
      end
    end
  end

  // Table contents are cleared after reset to their reset values. Accesses
  // to the RAM wait until the sweep ends.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active <= 1'b1;
      init_idx <= '0;
    end else if (init_active) begin
      init_idx <= init_idx + 1'b1;
      if (init_idx == VecIdxW'(NumVec - 1)) init_active <= 1'b0;
    end
  end

  // Interrupt request queue. The request carries the function of its
  // completion, which owns the vector, all the way to its message.
  /* verilator lint_off PINCONNECTEMPTY */  // the fill level is not needed
  assign raise_in = '{fn: raise_fn, vec: raise_vec};

  tnv_fifo #(
      .data_t(raise_t),
      .Depth (RaiseDepth)
  ) u_raise_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(raise_valid),
      .in_ready(raise_ready),
      .in_data(raise_in),
      .out_valid(q_valid),
      .out_ready(q_ready),
      .out_data(q_head),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Requests of each function still queued or on their way to a message, for
  // its busy level. Coalescing state is not counted, since it ends with the
  // function's live state. A request is counted a cycle after it is taken to
  // keep the reset inputs off the counters, and the queue cannot hand it on
  // sooner.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raise_take_q <= 1'b0;
      raise_take_fn_q <= '0;
    end else begin
      raise_take_q <= raise_valid && raise_ready;
      raise_take_fn_q <= raise_in.fn;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned f = 0; f < NumFn; f++) raise_cnt[f] <= '0;
    end else begin
      for (int unsigned f = 0; f < NumFn; f++) begin
        if ((raise_take_q && raise_take_fn_q == FnW'(f))
            && !(q_valid && q_ready && q_head.fn == FnW'(f))) begin
          raise_cnt[f] <= raise_cnt[f] + 1'b1;
        end else if (!(raise_take_q && raise_take_fn_q == FnW'(f))
                     && (q_valid && q_ready && q_head.fn == FnW'(f))) begin
          raise_cnt[f] <= raise_cnt[f] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned f = 0; f < NumFn; f++) begin
      fn_busy[f] = (raise_cnt[f] != '0) || (raise_take_q && raise_take_fn_q == FnW'(f))
                   || flr_pend[f] || (flr_active && flr_cur == FnIdxW'(f))
                   || (rq_valid && rq_fn_full == FnW'(f))
                   || (rd_valid_q && rd_fn_q == FnIdxW'(f))
                   || (msg_valid_q && msg_q.fn == FnW'(f));
    end
  end

  tnv_cpl_coal #(
      .Cfg(Cfg),
      .TickCycles(CoalTickCycles)
  ) u_coal (
      .clk(clk),
      .rst_n(rst_n),
      .coalesce(coalesce),
      .vec_cd(vec_cd),
      .fn_live(fn_live_q),
      .in_valid(q_valid),
      .in_ready(q_ready),
      .in_vec(VecIdxW'(q_head.vec)),
      .in_fn(q_head.fn),
      .out_valid(rq_valid),
      .out_ready(rq_ready),
      .out_vec(rq_vec),
      .out_fn(rq_fn_full),
      .fn_map(fn_map),
      .vec_owner(vec_owner)
  );

  assign rq_fn = FnIdxW'(rq_fn_full);
  assign rq_on = fn_on_pad[rq_fn];
  assign rq_open = rq_on && fn_open_pad[rq_fn] && !vmask_pad[rq_vec];

  // Message reads, one at a time, land in the message register
  assign rd_ok = !init_active && !flr_active && !mm_ram && !rd_valid_q
                 && (!msg_valid_q || msg_ready);
  assign rd_raise = rq_valid && rq_open && rd_ok;
  assign rd_scan = scan_valid_q && rd_ok && !(rq_valid && rq_open);
  assign rq_ready = !rq_open || rd_ok;
  assign land_on = fn_on_pad[rd_fn_q];
  assign land_open = fn_open_pad[rd_fn_q] && !vmask_pad[rd_vec_q];

  assign set_a_valid = rq_valid && rq_on && !rq_open;
  assign set_a_vec = rq_vec;
  assign set_b_valid = rd_valid_q && land_on && !land_open;
  assign set_b_vec = rd_vec_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
      rd_vec_q <= '0;
      rd_fn_q <= '0;
      msg_valid_q <= 1'b0;
      msg_q <= '0;
    end else begin
      rd_valid_q <= rd_raise || rd_scan;
      if (rd_raise) begin
        rd_vec_q <= rq_vec;
        rd_fn_q  <= rq_fn;
      end else if (rd_scan) begin
        rd_vec_q <= scan_vec_q;
        rd_fn_q  <= scan_fn_q;
      end

      // A vector masked while its entry was read keeps the message pending
      if (rd_valid_q && land_open) begin
        msg_valid_q <= 1'b1;
        msg_q.addr <= {ram_rdata.addr_hi, ram_rdata.addr_lo, 2'b00};
        msg_q.data <= CqeW'(ram_rdata.msg_data);
        msg_q.msi <= 1'b1;
        msg_q.fn <= FnW'(rd_fn_q);
      end else if (msg_ready) begin
        msg_valid_q <= 1'b0;
      end
    end
  end

  assign msg_valid = msg_valid_q;
  assign msg = msg_q;

  // Pending bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend <= '0;
    end else begin
      for (int unsigned v = 0; v < NumVec; v++) begin
        if (flr_go && flr_idx == VecIdxW'(v)) begin
          pend[v] <= 1'b0;
        end else if ((set_a_valid && set_a_vec == VecIdxW'(v))
                     || (set_b_valid && set_b_vec == VecIdxW'(v))) begin
          pend[v] <= 1'b1;
        end else if (rd_scan && scan_vec_q == VecIdxW'(v)) begin
          pend[v] <= 1'b0;
        end
      end
    end
  end

  // Pending scan. Only the group in turn looks up its owners' state.
  assign pend_pad = (GroupPad * GroupSize)'(pend);

  always_comb begin
    for (int unsigned i = 0; i < GroupSize; i++) begin
      scan_fn[i] = FnIdxW'(owner_pad[scan_grp*GroupSize+i].fn);
      scan_open[i] = owner_pad[scan_grp*GroupSize+i].valid && fn_open_pad[scan_fn[i]]
                     && !vmask_pad[VecIdxW'(scan_grp*GroupSize+i)];
    end
  end

  assign scan_cand = pend_pad[scan_grp*GroupSize+:GroupSize] & scan_open;

  always_comb begin
    scan_pos = '0;
    for (int i = GroupSize - 1; i >= 0; i--) begin
      if (scan_cand[i]) scan_pos = 5'(i);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_grp <= '0;
      scan_valid_q <= 1'b0;
      scan_vec_q <= '0;
      scan_fn_q <= '0;
    end else if (rd_scan) begin
      scan_valid_q <= 1'b0;
    end else if (!scan_valid_q) begin
      if (scan_cand != '0) begin
        scan_valid_q <= 1'b1;
        scan_vec_q   <= VecIdxW'({scan_grp, scan_pos});
        scan_fn_q    <= scan_fn[scan_pos];
      end else if (scan_grp == GroupW'(NumGroups - 1)) begin
        scan_grp <= '0;
      end else begin
        scan_grp <= scan_grp + 1'b1;
      end
    end
  end

  // MMIO decode. An entry or pending bit past the function's vectors reads 0.
  assign acc_map = fn_map[FnIdxW'(mmio_req.fn)];

  always_comb begin
    acc_local = mmio_req.addr[12:4];
    acc_vec = VecIdxW'(fn_global_vec(acc_map, 16'(acc_local)));
    acc_pba_local = {mmio_req.addr[11:2], 5'h00};
    acc_pba_left = 16'(acc_map.vec_count) - 16'(acc_pba_local);
    if (mmio_req.addr[15:13] == 3'b010) begin
      if (!fn_vec_owned(acc_map, 16'(acc_local))) acc_kind = KindNone;
      else if (mmio_req.addr[3:2] == DwControl) acc_kind = KindControl;
      else acc_kind = KindTable;
    end else if (mmio_req.addr[15:12] == 4'h6) begin
      acc_kind = KindPba;
    end else begin
      acc_kind = KindNone;
    end
  end

  assign pba_shifted = (VecPad + GroupSize)'(pend) >> mm_pba_first;

  always_comb begin
    for (int unsigned j = 0; j < GroupSize; j++) begin
      pba_word[j] = pba_shifted[j] && (6'(j) < mm_pba_count);
    end
  end

  assign mm_ram   = (mm_state == MmRamRead && !init_active && !flr_active)
                    || (mm_state == MmRamWrite);
  assign mm_wmask = {{8{mm_wstrb[3]}}, {8{mm_wstrb[2]}}, {8{mm_wstrb[1]}}, {8{mm_wstrb[0]}}};

  always_comb begin
    unique case (mm_dword)
      DwAddrLo: mm_field = {ram_rdata.addr_lo, 2'b00};
      DwAddrHi: mm_field = ram_rdata.addr_hi;
      DwData:   mm_field = ram_rdata.msg_data;
      default:  mm_field = '0;
    endcase
    mm_merged = (mm_field & ~mm_wmask) | (mm_wdata & mm_wmask);
    mm_entry  = ram_rdata;
    unique case (mm_dword)
      DwAddrLo: mm_entry.addr_lo = mm_merged[31:2];
      DwAddrHi: mm_entry.addr_hi = mm_merged;
      DwData:   mm_entry.msg_data = mm_merged;
      default:  ;
    endcase
  end

  assign mmio_ready = (mm_state == MmIdle);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mm_state <= MmIdle;
      mm_kind <= KindNone;
      mm_vec <= '0;
      mm_dword <= '0;
      mm_write <= 1'b0;
      mm_wdata <= '0;
      mm_wstrb <= '0;
      mm_pba_first <= '0;
      mm_pba_count <= '0;
      mm_entry_q <= '0;
      mmio_rsp_valid_q <= 1'b0;
      mmio_rdata_q <= '0;
    end else begin
      mmio_rsp_valid_q <= 1'b0;
      unique case (mm_state)
        MmIdle: begin
          if (mmio_valid) begin
            mm_write <= mmio_req.write;
            mm_wdata <= mmio_req.wdata;
            mm_wstrb <= mmio_req.wstrb;
            mm_kind <= acc_kind;
            mm_vec <= acc_vec;
            mm_dword <= mmio_req.addr[3:2];
            mm_pba_first <= PbaShiftW'(acc_map.vec_base) + PbaShiftW'(acc_pba_local);
            if (!acc_map.valid || acc_pba_local >= 15'(acc_map.vec_count)) mm_pba_count <= '0;
            else if (acc_pba_left >= 16'(GroupSize)) mm_pba_count <= 6'(GroupSize);
            else mm_pba_count <= 6'(acc_pba_left);
            mm_state <= (acc_kind == KindTable) ? MmRamRead : MmSimple;
          end
        end
        MmSimple: begin
          mmio_rsp_valid_q <= 1'b1;
          mm_state <= MmIdle;
          unique case (mm_kind)
            KindControl: mmio_rdata_q <= {31'h0, vmask_pad[mm_vec]};
            KindPba: mmio_rdata_q <= pba_word;
            default: mmio_rdata_q <= '0;
          endcase
        end
        MmRamRead: begin
          if (!init_active && !flr_active) mm_state <= MmRamData;
        end
        MmRamData: begin
          if (mm_write) begin
            mm_entry_q <= mm_entry;
            mm_state   <= MmRamWrite;
          end else begin
            mmio_rsp_valid_q <= 1'b1;
            mmio_rdata_q <= mm_field;
            mm_state <= MmIdle;
          end
        end
        MmRamWrite: begin
          mmio_rsp_valid_q <= 1'b1;
          mmio_rdata_q <= '0;
          mm_state <= MmIdle;
        end
        default: mm_state <= MmIdle;
      endcase
    end
  end

  // Vector control writes, masks reset to set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vmask <= '1;
    end else begin
      for (int unsigned v = 0; v < NumVec; v++) begin
        if (flr_go && flr_idx == VecIdxW'(v)) begin
          vmask[v] <= 1'b1;
        end else if (mm_state == MmSimple && mm_kind == KindControl && mm_write && mm_wstrb[0]
                     && mm_vec == VecIdxW'(v)) begin
          vmask[v] <= mm_wdata[0];
        end
      end
    end
  end

  assign mmio_rsp_valid = mmio_rsp_valid_q;
  assign mmio_rsp.rdata = mmio_rdata_q;
  assign mmio_rsp.err = 1'b0;

  // RAM port, in order of priority: reset sweep, register accesses, message
  // reads. The message address is chosen ahead of the grant to keep the
  // grant off the RAM inputs.
  assign msg_addr = (rq_valid && rq_open) ? rq_vec : scan_vec_q;

  always_comb begin
    ram_req = 1'b0;
    ram_we = 1'b0;
    ram_addr = msg_addr;
    ram_wdata = mm_entry_q;
    if (init_active) begin
      ram_req = 1'b1;
      ram_we = 1'b1;
      ram_addr = init_idx;
      ram_wdata = '0;
    end else if (flr_go) begin
      ram_req = 1'b1;
      ram_we = 1'b1;
      ram_addr = flr_idx;
      ram_wdata = '0;
    end else if (mm_state == MmRamRead && !flr_active) begin
      ram_req  = 1'b1;
      ram_addr = mm_vec;
    end else if (mm_state == MmRamWrite) begin
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = mm_vec;
    end else begin
      ram_req = rd_raise || rd_scan;
    end
  end

  tnv_ram_1rw #(
      .Depth(NumVec),
      .Width(EntryW)
  ) u_table (
      .clk(clk),
      .req(ram_req),
      .we(ram_we),
      .addr(ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

`ifndef SYNTHESIS
  logic mm_outstanding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mm_outstanding <= 1'b0;
    else if (mmio_valid && mmio_ready) mm_outstanding <= 1'b1;
    else if (mmio_rsp_valid) mm_outstanding <= 1'b0;
  end

  a_msg_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      msg_valid && !msg_ready |=> msg_valid && $stable(
      msg
  ));
  a_mmio_one_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) mmio_rsp_valid |-> mm_outstanding);
  a_mmio_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n)
      mmio_valid && mmio_ready |-> !mm_outstanding || mmio_rsp_valid);
  a_ram_one_user :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {init_active, flr_go, mm_ram, rd_raise || rd_scan}
  ));
  a_flr_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      flr_go |-> owner_pad[flr_idx].valid && owner_pad[flr_idx].fn == FnW'(flr_cur));
  a_msg_land_free :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid_q |-> !msg_valid_q || msg_ready);
`endif

endmodule
