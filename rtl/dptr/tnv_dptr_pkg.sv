// Walk context and codes shared by the data pointer walks
package tnv_dptr_pkg;
  import tnv_pkg::*;

  localparam int unsigned PageW = 12;
  localparam int unsigned PageBytes = 1 << PageW;
  localparam int unsigned PageEntries = PageBytes / 8;
  localparam int unsigned ListW = 10;
  localparam int unsigned PagesW = LenW - PageW;
  localparam int unsigned EntryW = 3;
  localparam int unsigned DescW = 128;
  localparam int unsigned CountW = 9;
  localparam int unsigned SegCountW = 7;

  // SGL limits per command, metadata SGL included
  localparam int unsigned MaxDescriptors = 256;
  localparam int unsigned MaxSegments = 64;

  // A segment is read up to one descriptor past the command's limit
  localparam int unsigned SegDescCap = MaxDescriptors + 1;

  localparam logic [7:0] ScSglGranularity = 8'h1E;

  localparam logic [3:0] SglDataBlock = 4'h0;
  localparam logic [3:0] SglBitBucket = 4'h1;
  localparam logic [3:0] SglSegment = 4'h2;
  localparam logic [3:0] SglLastSegment = 4'h3;
  localparam logic [3:0] SglSubAddress = 4'h0;
  localparam logic [3:0] SglSubOffset = 4'h1;

  typedef enum logic [3:0] {
    WalkFirst = 4'd0,
    WalkSecond = 4'd1,
    WalkList = 4'd2,
    WalkSgl1 = 4'd3,
    WalkSgl = 4'd4,
    WalkMeta = 4'd5,
    WalkMetaSgl = 4'd6,
    WalkError = 4'd7,
    WalkEnd = 4'd8
  } walk_state_e;

  // Which segment the descriptors come from: SGL1 or MPTR alone, a Segment, a Last Segment
  typedef enum logic [1:0] {
    SegSingle = 2'd0,
    SegMiddle = 2'd1,
    SegLast = 2'd2
  } seg_kind_e;

  // Step state of one walk. page_left counts PRP list entries left in the list
  // page, or SGL descriptors left in the segment.
  typedef struct packed {
    walk_state_e state;
    tnv_status_t error;
    logic [LenW-1:0] remaining;
    logic [PagesW-1:0] entries_left;
    logic [ListW-1:0] page_left;
    seg_kind_e seg_kind;
    logic [CountW-1:0] descriptors;
    logic [SegCountW-1:0] segments;
    logic meta;
  } walk_ctx_t;

  // Fields of a transfer that the walk start decodes
  typedef struct packed {
    logic [1:0] psdt;
    logic [PageW-1:0] dptr1_off;
    logic [PageW-1:0] dptr2_off;
    logic [LenW-1:0] len;
  } start_fields_t;

  /* verilator lint_off UNUSEDSIGNAL */  // the rest of the record is not decoded at the start
  function automatic start_fields_t start_fields(input tnv_xfer_t x);
    start_fields_t f;
    f.psdt = x.psdt;
    f.dptr1_off = x.dptr1[PageW-1:0];
    f.dptr2_off = x.dptr2[PageW-1:0];
    f.len = x.len;
    return f;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Offset and field errors are final, a failed descriptor read may be retried
  function automatic tnv_status_t generic_status(input logic [7:0] sc);
    tnv_status_t s;
    s = '0;
    s.sct = SctGeneric;
    s.sc = sc;
    s.dnr = (sc != ScDataXferError);
    return s;
  endfunction

  // Metadata walked after the data, from its own pointer
  function automatic logic meta_separate(input logic [LenW-1:0] meta_len, input logic extended);
    return (meta_len != '0) && !extended;
  endfunction

endpackage
