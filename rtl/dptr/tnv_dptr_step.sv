// One step of a walk: a PRP page, a list entry or chain hop, or one SGL
// descriptor, checked and turned into a segment, a segment hop or an error.
// Separate metadata follows the data as a contiguous segment or its own SGL.
module tnv_dptr_step
  import tnv_pkg::*;
  import tnv_dptr_pkg::*;
(
    input walk_ctx_t ctx,
    /* verilator lint_off UNUSEDSIGNAL */  // the protection and buffer fields are the movers'
    input tnv_xfer_t xfer,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [WalkW-1:0] walk,
    input logic started,
    input logic [DataW-1:0] beat,
    input logic [EntryW-1:0] entry_idx,
    input logic [EntryW-1:0] slot_last,
    input logic slot_err,
    output logic seg_valid,
    output tnv_seg_t seg,
    output walk_ctx_t ctx_next,
    output logic consume,
    output logic slot_done,
    output logic [EntryW-1:0] entry_next,
    output logic hop,
    output logic [HaddrW-1:3] hop_addr,
    output logic [ListW-1:0] hop_qwords,
    output logic chase_set,
    output logic data_seg
);

  // PRP entry and page arithmetic
  logic [63:0] entry;
  logic [LenW-1:0] first_room;
  logic [LenW-1:0] first_len;
  logic [LenW-1:0] page_len;
  logic first_end;
  logic page_end;
  logic [LenW-1:0] first_rest;
  logic [LenW-1:0] page_rest;
  logic chain;
  logic [ListW-1:0] hop_room;
  logic [ListW-1:0] hop_entries;

  assign entry = beat[entry_idx*64+:64];
  assign first_room = LenW'(PageBytes) - LenW'(xfer.dptr1[PageW-1:0]);
  assign first_end = (ctx.remaining <= first_room);
  assign page_end = (ctx.remaining <= LenW'(PageBytes));
  assign first_len = first_end ? ctx.remaining : first_room;
  assign page_len = page_end ? ctx.remaining : LenW'(PageBytes);

  // The bytes left after a page are formed beside the compare rather than
  // from its result, which kept a 32-bit subtract behind a select
  assign first_rest = first_end ? '0 : ctx.remaining - first_room;
  assign page_rest = page_end ? '0 : ctx.remaining - LenW'(PageBytes);

  // The last entry of a list page chains only when more than one data entry is left
  assign chain = (ctx.page_left == ListW'(1)) && (ctx.entries_left > PagesW'(1));
  assign hop_room = ListW'(PageEntries) - ListW'(entry[PageW-1:3]);
  assign hop_entries = (ctx.entries_left > PagesW'(hop_room)) ? hop_room :
      ListW'(ctx.entries_left);

  // SGL descriptor fields
  /* verilator lint_off UNUSEDSIGNAL */  // bytes 12 to 14 of a descriptor are reserved
  logic [DescW-1:0] desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [63:0] desc_addr;
  logic [31:0] desc_len;
  logic [3:0] desc_type;
  logic [3:0] desc_sub;
  logic last_in_seg;
  logic final_desc;
  logic is_block;
  logic is_seg_desc;
  logic complete;
  logic [7:0] length_sc;
  logic [31:0] seg_descs;
  logic [7:0] sgl_sc;

  assign desc = (ctx.state == WalkSgl1) ? {xfer.dptr2, xfer.dptr1} : beat[entry_idx[2:1]*DescW+:DescW];
  assign desc_addr = desc[63:0];
  assign desc_len = desc[95:64];
  assign desc_type = desc[127:124];
  assign desc_sub = desc[123:120];
  assign last_in_seg = (ctx.seg_kind == SegSingle) || (ctx.page_left == ListW'(1));
  assign final_desc = last_in_seg && (ctx.seg_kind != SegMiddle);
  assign is_block = (desc_type == SglDataBlock) || (desc_type == SglBitBucket);
  assign is_seg_desc = (desc_type == SglSegment) || (desc_type == SglLastSegment);
  assign complete = (LenW'(desc_len) == ctx.remaining);
  assign length_sc = ctx.meta ? ScInvalidSglMetaLen : ScInvalidSglDataLen;
  assign seg_descs = desc_len >> 4;

  // Checks in the order of the specification; zero means the descriptor is good
  always_comb begin
    sgl_sc = ScSuccess;
    if (ctx.state == WalkSgl && slot_err) begin
      sgl_sc = ScDataXferError;
    end else if (ctx.descriptors == CountW'(MaxDescriptors)) begin
      sgl_sc = ScInvalidSglCount;
    end else if (desc_sub == SglSubOffset) begin
      sgl_sc = ScSglOffsetInvalid;
    end else if (!(is_block || is_seg_desc) || desc_sub != SglSubAddress ||
                 (desc_type == SglBitBucket && (xfer.dir != DirB2H || ctx.meta))) begin
      sgl_sc = ScInvalidSglType;
    end else if (is_seg_desc && (!last_in_seg || ctx.seg_kind == SegLast || desc_len == '0 ||
                                 desc_len[3:0] != '0 || desc_addr[3:0] != '0)) begin
      sgl_sc = ScInvalidSglLastSeg;
    end else if (is_block && last_in_seg && ctx.seg_kind == SegMiddle) begin
      sgl_sc = ScInvalidSglLastSeg;
    end else if (is_seg_desc && ctx.segments == SegCountW'(MaxSegments)) begin
      sgl_sc = ScInvalidSglCount;
    end else if (desc_type == SglDataBlock && (desc_addr[1:0] != '0 || desc_len[1:0] != '0)) begin
      sgl_sc = ScSglGranularity;
    end else if (is_block && (LenW'(desc_len) > ctx.remaining || complete != final_desc)) begin
      sgl_sc = length_sc;
    end
  end

  // Step result
  logic data_end;

  always_comb begin
    seg = '0;
    seg.walk = walk;
    seg.tag = xfer.tag;
    seg.first = !started;
    seg.last = 1'b1;
    seg.meta = ctx.meta;
    seg_valid = 1'b0;
    ctx_next = ctx;
    consume = 1'b0;
    entry_next = entry_idx + 1'b1;
    hop = 1'b0;
    hop_addr = '0;
    hop_qwords = '0;
    chase_set = 1'b0;
    data_seg = 1'b0;
    data_end = 1'b0;

    case (ctx.state)
      WalkFirst: begin
        seg_valid = 1'b1;
        data_seg = 1'b1;
        seg.addr = xfer.dptr1;
        seg.len = first_len;
        data_end = first_end;
        ctx_next.remaining = first_rest;
        ctx_next.error = generic_status(ScInvalidPrpOffset);
        if (data_end) ctx_next.state = WalkEnd;
        else if (ctx.entries_left == PagesW'(1)) ctx_next.state = WalkSecond;
        else if (xfer.dptr2[2:0] != '0) ctx_next.state = WalkError;
        else ctx_next.state = WalkList;
      end

      WalkSecond: begin
        seg_valid = 1'b1;
        ctx_next.state = WalkEnd;
        if (xfer.dptr2[PageW-1:0] != '0) begin
          seg.err = 1'b1;
          seg.status = generic_status(ScInvalidPrpOffset);
        end else begin
          data_seg = 1'b1;
          data_end = 1'b1;
          seg.addr = xfer.dptr2;
          seg.len = ctx.remaining;
          ctx_next.remaining = '0;
        end
      end

      WalkList: begin
        consume = 1'b1;
        if (slot_err) begin
          seg_valid = 1'b1;
          ctx_next.state = WalkEnd;
          seg.err = 1'b1;
          seg.status = generic_status(ScDataXferError);
        end else if (chain) begin
          if (entry[2:0] != '0) begin
            seg_valid = 1'b1;
            ctx_next.state = WalkEnd;
            seg.err = 1'b1;
            seg.status = generic_status(ScInvalidPrpOffset);
          end else begin
            hop = 1'b1;
            hop_addr = entry[HaddrW-1:3];
            hop_qwords = hop_entries;
            ctx_next.page_left = hop_entries;
          end
        end else if (entry[PageW-1:0] != '0) begin
          seg_valid = 1'b1;
          ctx_next.state = WalkEnd;
          seg.err = 1'b1;
          seg.status = generic_status(ScInvalidPrpOffset);
        end else begin
          seg_valid = 1'b1;
          data_seg = 1'b1;
          seg.addr = entry;
          seg.len = page_len;
          data_end = page_end;
          ctx_next.remaining = page_rest;
          ctx_next.entries_left = ctx.entries_left - 1'b1;
          ctx_next.page_left = ctx.page_left - 1'b1;
          if (data_end) ctx_next.state = WalkEnd;
        end
      end

      WalkSgl1, WalkSgl: begin
        consume = (ctx.state == WalkSgl);
        entry_next = entry_idx + EntryW'(2);
        ctx_next.descriptors = ctx.descriptors + 1'b1;
        ctx_next.page_left = ctx.page_left - 1'b1;
        if (sgl_sc != ScSuccess) begin
          seg_valid = 1'b1;
          ctx_next.state = WalkEnd;
          seg.err = 1'b1;
          seg.status = generic_status(sgl_sc);
        end else if (is_seg_desc) begin
          hop = 1'b1;
          chase_set = 1'b1;
          hop_addr = desc_addr[HaddrW-1:3];
          hop_qwords = (seg_descs > 32'(SegDescCap)) ? ListW'(2 * SegDescCap) :
              ListW'(seg_descs << 1);
          ctx_next.page_left = (seg_descs > 32'(SegDescCap)) ? ListW'(SegDescCap) :
              ListW'(seg_descs);
          ctx_next.seg_kind = (desc_type == SglLastSegment) ? SegLast : SegMiddle;
          ctx_next.segments = ctx.segments + 1'b1;
          ctx_next.state = WalkSgl;
        end else begin
          // Zero-length blocks move nothing unless they end the walk
          seg_valid = (desc_len != '0) || complete;
          data_seg = (desc_len != '0);
          data_end = complete;
          seg.addr = desc_addr;
          seg.len = LenW'(desc_len);
          seg.bucket = (desc_type == SglBitBucket);
          ctx_next.remaining = ctx.remaining - LenW'(desc_len);
          if (complete) ctx_next.state = WalkEnd;
        end
      end

      WalkMeta: begin
        seg_valid = 1'b1;
        ctx_next.state = WalkEnd;
        if (xfer.mptr[1:0] != '0) begin
          seg.err = 1'b1;
          seg.status = generic_status(ScInvalidField);
        end else begin
          data_seg = 1'b1;
          data_end = 1'b1;
          seg.addr = xfer.mptr;
          seg.len = xfer.meta_len;
          ctx_next.remaining = '0;
        end
      end

      WalkMetaSgl: begin
        if (xfer.mptr[3:0] != '0) begin
          seg_valid = 1'b1;
          seg.err = 1'b1;
          seg.status = generic_status(ScInvalidSglLastSeg);
          ctx_next.state = WalkEnd;
        end else begin
          hop = 1'b1;
          chase_set = 1'b1;
          hop_addr = xfer.mptr[HaddrW-1:3];
          hop_qwords = ListW'(2);
          ctx_next.page_left = ListW'(1);
          ctx_next.seg_kind = SegSingle;
          ctx_next.remaining = xfer.meta_len;
          ctx_next.state = WalkSgl;
        end
      end

      WalkError: begin
        seg_valid = 1'b1;
        ctx_next.state = WalkEnd;
        seg.err = 1'b1;
        seg.status = ctx.error;
      end

      default: ;
    endcase

    // The data's last segment hands over to the metadata when it is separate
    if (data_end && !ctx.meta && meta_separate(xfer.meta_len, xfer.pi.lbaf.extended)) begin
      seg.last = 1'b0;
      ctx_next.meta = 1'b1;
      ctx_next.state = (xfer.psdt == 2'b10) ? WalkMetaSgl : WalkMeta;
    end else if (seg_valid && !seg.err) begin
      seg.last = data_end;
    end
  end

  assign slot_done = consume && (entry_next - 1'b1 == slot_last);

endmodule
