// Protection information checks of separate metadata on Writes (enterprise
// build). As a protected Write's data stream leaves tnv_pi for the buffer, we
// take the CRC of every block and keep the guards in a RAM, eight to a word,
// by walk and block. When the walk's metadata stream follows, each metadata
// beat reads the guards of its blocks and checks their PI, and the first
// failing block of the walk gives the status that ends the transfer.
module tnv_dma_h2b_sep
  import tnv_pkg::*;
  import tnv_dma_pkg::*;
  import tnv_pi_pkg::*;
  import tnv_pi_crc_pkg::*;
#(
    parameter tnv_cfg_t Cfg = TNV_ENTERPRISE,
    parameter type state_t = tnv_pi_guard_state_t
) (
    input logic clk,
    input logic rst_n,
    input logic tap_valid,
    input logic tap_meta,
    input logic [WalkW-1:0] tap_walk,
    input logic [RegionW-1:0] tap_index,
    input logic tap_last,
    input logic [DataW-1:0] tap_data,
    input logic [StrbW-1:0] tap_strb,
    input tnv_pi_ctl_t tap_ctl,
    input logic [WalkW-1:0] result_walk,
    output logic result_failed,
    output tnv_status_t result_status,
    input logic load,
    input state_t load_state,
    output state_t state,
    output logic busy
);

  if (!Cfg.has_pi) begin : g_no_pi
    $error("tnv_dma_h2b_sep is built only where the configuration has protection information");
  end

  localparam int unsigned NumWalks = 1 << WalkW;
  localparam int unsigned GuardsPerWord = 8;
  localparam int unsigned WordIndexW = 6;
  localparam int unsigned GuardDepth = NumWalks << WordIndexW;
  localparam int unsigned GuardAddrW = WalkW + WordIndexW;
  localparam int unsigned BlockIndexW = WordIndexW + 3;

  // Failure codes, in check order
  localparam logic [1:0] CodeNone = 2'd0;
  localparam logic [1:0] CodeGuard = 2'd1;
  localparam logic [1:0] CodeApp = 2'd2;
  localparam logic [1:0] CodeRef = 2'd3;

  // Guard store
  logic guard_we_q;
  logic [GuardAddrW-1:0] guard_waddr_q;
  logic [GuardsPerWord-1:0][15:0] guard_wdata_q;
  logic guard_re;
  logic [GuardAddrW-1:0] guard_raddr;
  logic [GuardsPerWord-1:0][15:0] guard_rdata;

  tnv_ram_1r1w #(
      .Depth(GuardDepth),
      .Width(GuardsPerWord * 16)
  ) u_guards (
      .clk(clk),
      .re(guard_re),
      .raddr(guard_raddr),
      .rdata(guard_rdata),
      .we(guard_we_q),
      .waddr(guard_waddr_q),
      .wdata(guard_wdata_q)
  );

  // Data beats, lane shares
  logic data1_valid_q;
  logic [WalkW-1:0] data1_walk_q;
  logic [RegionW-1:0] data1_index_q;
  logic data1_big_q;
  logic data1_last_q;
  logic [Words-1:0][15:0] data1_share_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) data1_valid_q <= 1'b0;
    else data1_valid_q <= tap_valid && !tap_meta;
  end

  // The beat registers load in every cycle, so that the buffer's ready,
  // which decides a tap, drives only the valid flops
  always_ff @(posedge clk) begin
    data1_walk_q  <= tap_walk;
    data1_index_q <= tap_index;
    data1_big_q   <= (tap_ctl.lbaf.lbads == 4'd12);
    data1_last_q  <= tap_last;
    for (int lane = 0; lane < int'(Words); lane++) begin
      data1_share_q[lane] <= lane_share(lane, tap_data[lane*WordW+:WordW]);
    end
  end

  // Block CRC, and the word of guards written once full or at the stream's end
  state_t run_q;
  logic [15:0] beat_crc;
  logic [15:0] crc_next;
  logic [5:0] beat_in_block;
  logic block_start;
  logic block_end;
  logic [BlockIndexW-1:0] block;
  logic [GuardsPerWord-1:0][15:0] guards_next;

  assign state = run_q;

  always_comb begin
    beat_crc = '0;
    for (int lane = 0; lane < int'(Words); lane++) beat_crc ^= data1_share_q[lane];
    beat_in_block = data1_big_q ? data1_index_q[5:0] : {3'b000, data1_index_q[2:0]};
    block = data1_big_q ? BlockIndexW'(data1_index_q[RegionW-1:6]) :
        BlockIndexW'(data1_index_q[RegionW-1:3]);
    block_start = (beat_in_block == '0);
    block_end = data1_big_q ? (beat_in_block == 6'd63) : (beat_in_block == 6'd7);
    crc_next = block_start ? beat_crc : (times(Shift512, run_q.crc) ^ beat_crc);
    guards_next = run_q.guards;
    guards_next[block[2:0]] = crc_next;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_we_q <= 1'b0;
    end else begin
      guard_we_q <= data1_valid_q && block_end && ((block[2:0] == 3'd7) || data1_last_q);
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      run_q <= load_state;
    end else if (data1_valid_q) begin
      run_q.crc <= crc_next;
      if (block_end) run_q.guards <= guards_next;
    end
    if (data1_valid_q && block_end) begin
      guard_waddr_q <= {data1_walk_q, block[BlockIndexW-1:3]};
      guard_wdata_q <= guards_next;
    end
  end

  // Metadata beats: the tap register issues the guard read
  logic meta0_valid_q;
  logic [WalkW-1:0] meta0_walk_q;
  logic [RegionW-1:0] meta0_index_q;
  logic [DataW-1:0] meta0_data_q;
  logic [Words-1:0] meta0_words_q;
  logic meta0_wide_q;
  logic [31:0] meta0_ref_start_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the format, tags and PRCHK are used
  tnv_pi_ctl_t meta0_ctl_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) meta0_valid_q <= 1'b0;
    else meta0_valid_q <= tap_valid && tap_meta;
  end

  always_ff @(posedge clk) begin
    meta0_walk_q <= tap_walk;
    meta0_index_q <= tap_index;
    meta0_data_q <= tap_data;
    meta0_ctl_q <= tap_ctl;
    meta0_wide_q <= (tap_ctl.lbaf.ms == 5'd16);
    meta0_ref_start_q <= (tap_ctl.lbaf.pi_type == 3'd1) ? tap_ctl.lba : tap_ctl.ref_tag;
    for (int w = 0; w < int'(Words); w++) meta0_words_q[w] <= tap_strb[8*w];
  end

  logic meta0_wide;

  // The format's width and the first reference tag come from flops, so that
  // the tag adder below starts at a register
  assign meta0_wide = meta0_wide_q;
  assign guard_re = meta0_valid_q;
  assign guard_raddr = meta0_wide ? {meta0_walk_q, meta0_index_q[WordIndexW:1]} :
      {meta0_walk_q, meta0_index_q[WordIndexW-1:0]};

  // PI words of the beat's blocks, eight with MS 8 and four with MS 16
  logic meta1_valid_q;
  logic [WalkW-1:0] meta1_walk_q;
  logic meta1_first_q;
  logic meta1_wide_q;
  logic meta1_half_q;
  logic meta1_guard_meta_q;
  logic [GuardsPerWord-1:0] meta1_blocks_q;
  logic [GuardsPerWord-1:0][WordW-1:0] meta1_pi_q;
  logic [3:0][15:0] meta1_share_q;
  logic [31:0] meta1_ref_base_q;
  logic [2:0] meta1_type_q;
  logic [2:0] meta1_prchk_q;
  logic [15:0] meta1_app_tag_q;
  logic [15:0] meta1_app_mask_q;
  logic [31:0] block_base;

  assign block_base = meta0_wide ? {16'b0, meta0_index_q, 2'b00} : {15'b0, meta0_index_q, 3'b000};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) meta1_valid_q <= 1'b0;
    else meta1_valid_q <= meta0_valid_q;
  end

  always_ff @(posedge clk) begin
    if (meta0_valid_q) begin
      meta1_walk_q <= meta0_walk_q;
      meta1_first_q <= (meta0_index_q == '0);
      meta1_wide_q <= meta0_wide;
      meta1_half_q <= meta0_index_q[0];
      meta1_guard_meta_q <= meta0_wide && !meta0_ctl_q.lbaf.pi_first;
      meta1_ref_base_q <= meta0_ref_start_q + block_base;
      meta1_type_q <= meta0_ctl_q.lbaf.pi_type;
      meta1_prchk_q <= meta0_ctl_q.prchk;
      meta1_app_tag_q <= meta0_ctl_q.app_tag;
      meta1_app_mask_q <= meta0_ctl_q.app_mask;
      for (int k = 0; k < int'(GuardsPerWord); k++) begin
        if (meta0_wide) begin
          if (k < 4) begin
            meta1_blocks_q[k] <= meta0_words_q[2*k];
            meta1_pi_q[k] <= meta0_ctl_q.lbaf.pi_first ? meta0_data_q[128*k+:WordW] :
                meta0_data_q[128*k+WordW+:WordW];
          end else begin
            meta1_blocks_q[k] <= 1'b0;
            meta1_pi_q[k] <= '0;
          end
        end else begin
          meta1_blocks_q[k] <= meta0_words_q[k];
          meta1_pi_q[k] <= meta0_data_q[WordW*k+:WordW];
        end
      end
      for (int k = 0; k < 4; k++) begin
        meta1_share_q[k] <= lane_share(Words - 1, meta0_data_q[128*k+:WordW]);
      end
    end
  end

  // Checks of each block against its kept guard
  logic [GuardsPerWord-1:0][1:0] code;

  always_comb begin
    for (int k = 0; k < int'(GuardsPerWord); k++) begin
      logic [15:0] guard;
      logic [15:0] pi_guard;
      logic [15:0] pi_app;
      logic [31:0] pi_ref;
      logic escape;
      logic guard_bad;
      logic app_bad;
      logic ref_bad;
      if (meta1_wide_q) begin
        guard = (k < 4) ? guard_rdata[{meta1_half_q, 2'(k)}] : '0;
        if (meta1_guard_meta_q && k < 4) guard = times(Shift64, guard) ^ meta1_share_q[k%4];
      end else begin
        guard = guard_rdata[k];
      end
      pi_guard = {meta1_pi_q[k][7:0], meta1_pi_q[k][15:8]};
      pi_app = {meta1_pi_q[k][23:16], meta1_pi_q[k][31:24]};
      pi_ref = {
        meta1_pi_q[k][39:32], meta1_pi_q[k][47:40], meta1_pi_q[k][55:48], meta1_pi_q[k][63:56]
      };
      escape = (pi_app == 16'hFFFF) && ((meta1_type_q != 3'd3) || (pi_ref == 32'hFFFF_FFFF));
      guard_bad = meta1_prchk_q[ChkGuard] && (pi_guard != guard);
      app_bad = meta1_prchk_q[ChkApp] &&
          (((pi_app ^ meta1_app_tag_q) & meta1_app_mask_q) != 16'h0000);
      ref_bad = meta1_prchk_q[ChkRef] && (meta1_type_q != 3'd3) &&
          (pi_ref != meta1_ref_base_q + 32'(k));
      if (!meta1_blocks_q[k] || escape) code[k] = CodeNone;
      else if (guard_bad) code[k] = CodeGuard;
      else if (app_bad) code[k] = CodeApp;
      else if (ref_bad) code[k] = CodeRef;
      else code[k] = CodeNone;
    end
  end

  logic meta2_valid_q;
  logic [WalkW-1:0] meta2_walk_q;
  logic meta2_first_q;
  logic [GuardsPerWord-1:0][1:0] meta2_code_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) meta2_valid_q <= 1'b0;
    else meta2_valid_q <= meta1_valid_q;
  end

  always_ff @(posedge clk) begin
    if (meta1_valid_q) begin
      meta2_walk_q  <= meta1_walk_q;
      meta2_first_q <= meta1_first_q;
      meta2_code_q  <= code;
    end
  end

  // First failure of each walk, in block order
  logic [1:0] beat_code;
  logic [NumWalks-1:0] failed_q;
  logic [1:0] failed_code_q[NumWalks];

  always_comb begin
    beat_code = CodeNone;
    for (int k = GuardsPerWord - 1; k >= 0; k--) begin
      if (meta2_code_q[k] != CodeNone) beat_code = meta2_code_q[k];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failed_q <= '0;
      for (int w = 0; w < int'(NumWalks); w++) failed_code_q[w] <= CodeNone;
    end else if (meta2_valid_q && (meta2_first_q || !failed_q[meta2_walk_q])) begin
      failed_q[meta2_walk_q] <= (beat_code != CodeNone);
      failed_code_q[meta2_walk_q] <= beat_code;
    end
  end

  always_comb begin
    result_failed = failed_q[result_walk];
    result_status = '0;
    result_status.dnr = 1'b1;
    result_status.sct = SctMediaIntegrity;
    unique case (failed_code_q[result_walk])
      CodeGuard: result_status.sc = ScGuardCheck;
      CodeApp:   result_status.sc = ScAppTagCheck;
      default:   result_status.sc = ScRefTagCheck;
    endcase
  end

  assign busy = data1_valid_q || guard_we_q || meta0_valid_q || meta1_valid_q || meta2_valid_q;

`ifndef SYNTHESIS
  // A walk's guards are all written before its metadata reads them
  a_no_read_of_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      guard_we_q && guard_re |-> guard_waddr_q != guard_raddr);
  a_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(data1_valid_q && meta0_valid_q && data1_walk_q == meta0_walk_q));
  a_load_idle :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> !data1_valid_q);
  a_block_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      data1_valid_q |-> (data1_index_q >> (data1_big_q ? 6 : 3)) < RegionW'(1 << BlockIndexW));
`endif

endmodule
