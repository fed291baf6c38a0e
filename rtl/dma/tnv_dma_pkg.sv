// Types shared by the submodules of tnv_dma
package tnv_dma_pkg;
  import tnv_pkg::*;

  localparam int unsigned BurstLenW = 6;
  localparam int unsigned BeatsW = LenW - 6;

  // Transfer lengths are held to MDTS (262,144 bytes of data, 8 KiB of
  // metadata, and the back end's ADMIN lengths to the same limit), so beat
  // counts and offsets inside a transfer are added on these few bits
  localparam int unsigned RegionW = 14;
  localparam int unsigned OffsetW = RegionW + 6;
  localparam int unsigned MaxRegionBytes = 262144;

  // Host write burst from the buffer-to-host mover, or its transfer end token
  typedef struct packed {
    logic token;
    logic [WalkW-1:0] walk;
    logic [HaddrW-1:0] addr;
    logic [BurstLenW-1:0] last_beat;
    logic [FnW-1:0] fn;
    logic [TagW-1:0] tag;
    tnv_status_t status;
  } dma_hwr_burst_t;

  typedef struct packed {
    logic [DataW-1:0] data;
    logic [StrbW-1:0] strb;
  } dma_wbeat_t;

  // Buffer region of one segment: beats from the transfer's buffer address
  // plus skip beats
  typedef struct packed {
    logic [BaddrW-1:0] addr;
    logic [RegionW-1:0] skip;
    logic [BeatsW-1:0] beats;
  } dma_breq_t;

  // Logical beat towards the buffer; an item without a beat only ends the transfer
  typedef struct packed {
    logic [DataW-1:0] data;
    logic [StrbW-1:0] strb;
    logic beat;
    logic last;
  } dma_bwbeat_t;

  typedef struct packed {
    logic [DataW-1:0] data;
    logic err;
  } dma_brbeat_t;

  // Host-lane bytes entering the host-to-buffer aligner. A segment starts at
  // start_lane of its first buffer beat, and a flush ends it and its region.
  typedef struct packed {
    logic [DataW-1:0] data;
    logic [5:0] first_byte;
    logic [6:0] byte_count;
    logic start;
    logic [5:0] start_lane;
    logic flush;
  } dma_hbeat_t;

  // One segment scheduled on the buffer-to-host aligner. Its buffer bytes
  // start at lane fill of their own region, and a segment of length zero has
  // no region.
  typedef struct packed {
    logic [5:0] lane;
    logic [5:0] fill;
    logic [LenW-1:0] len;
    logic bucket;
    logic start;
    logic finish;
    logic [WalkW-1:0] walk;
  } dma_bseg_t;

  // Host-lane beat leaving the buffer-to-host aligner
  typedef struct packed {
    logic [DataW-1:0] data;
    logic [StrbW-1:0] strb;
    logic bucket;
    logic start;
    logic seg_last;
    logic finish;
    logic [WalkW-1:0] walk;
    logic err;
  } dma_obeat_t;

  // Metadata beat written on its own, one beat at its buffer address, with
  // the walk whose transfer its write response belongs to
  typedef struct packed {
    logic [WalkW-1:0] walk;
    logic [BaddrW-1:0] addr;
    logic [DataW-1:0] data;
    logic [StrbW-1:0] strb;
  } dma_mdbeat_t;

  // Segment of the host-to-buffer stream as the protection stage sees it
  typedef struct packed {
    logic [WalkW-1:0] walk;
    logic [TagW-1:0] tag;
    logic first;
    logic last;
    logic meta;
    logic err;
    logic stream_end;
    logic [BaddrW-1:0] buf_addr;
    logic [RegionW-1:0] data_beats;
    logic [RegionW-1:0] meta_beats;
    tnv_pi_ctl_t ctl;
  } dma_pseg_t;

  // End of one stay of a walk in the protection stage
  typedef struct packed {
    logic first;
    logic last;
    logic [WalkW-1:0] walk;
    logic [TagW-1:0] tag;
    tnv_status_t status;
  } dma_visit_t;

  // Buffer read job of one buffer-to-host segment. A plain job reads its
  // region as it is. A protected job reads the whole blocks the segment
  // touches with their metadata, and of the host stream that tnv_pi makes
  // from them passes take beats after skip beats. A job with keep leaves the
  // unit's transfer open for the next job, which has cont, reads from the
  // block after the shared one and counts skip from where keep stopped. With
  // hold the last beat of a keep job is passed again as the next one's first.
  typedef struct packed {
    logic pi;
    logic keep;
    logic cont;
    logic hold;
    logic [WalkW-1:0] walk;
    dma_breq_t region;
    logic [RegionW-1:0] md_base;
    logic [15:0] first_block;
    logic [15:0] blocks;
    logic [RegionW-1:0] skip;
    logic [RegionW-1:0] take;
    tnv_pi_ctl_t ctl;
  } dma_bjob_t;

  // Separate metadata goes to the buffer's metadata region, which starts at
  // the next beat after the data

  /* verilator lint_off UNUSEDSIGNAL */  // only the data length is used
  function automatic logic [RegionW-1:0] data_beats(input tnv_xfer_t x);
    return x.len[RegionW+5:6] + RegionW'(x.len[5:0] != '0);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Beats of the buffer's data region. An extended transfer's length counts
  // the metadata the host interleaves, which the buffer keeps apart.
  /* verilator lint_off UNUSEDSIGNAL */  // only the lengths and the format are used
  function automatic logic [RegionW-1:0] buffer_data_beats(input tnv_xfer_t x);
    logic [LenW-1:0] bytes;
    bytes = x.pi.lbaf.extended ? x.len - x.meta_len : x.len;
    return bytes[RegionW+5:6] + RegionW'(bytes[5:0] != '0);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Byte lane i moves to lane i + shift, modulo 64
  function automatic logic [DataW-1:0] rotate_lanes(input logic [DataW-1:0] data,
                                                    input logic [5:0] shift);
    logic [DataW-1:0] value;
    value = data;
    if (shift[0]) value = {value[DataW-9:0], value[DataW-1-:8]};
    if (shift[1]) value = {value[DataW-17:0], value[DataW-1-:16]};
    if (shift[2]) value = {value[DataW-33:0], value[DataW-1-:32]};
    if (shift[3]) value = {value[DataW-65:0], value[DataW-1-:64]};
    if (shift[4]) value = {value[DataW-129:0], value[DataW-1-:128]};
    if (shift[5]) value = {value[DataW-257:0], value[DataW-1-:256]};
    return value;
  endfunction

  // Lanes from low up to, not including, high (high up to 64)
  function automatic logic [StrbW-1:0] lane_range(input logic [6:0] low, input logic [6:0] high);
    logic [StrbW:0] below_high;
    logic [StrbW:0] below_low;
    below_high = ({(StrbW + 1) {1'b1}} << high) ^ {(StrbW + 1) {1'b1}};
    below_low  = ({(StrbW + 1) {1'b1}} << low) ^ {(StrbW + 1) {1'b1}};
    return StrbW'(below_high & ~below_low);
  endfunction

  // A host or buffer error may pass when the command is sent again, a miscompare will not
  function automatic tnv_status_t dma_status(input logic [2:0] sct, input logic [7:0] sc);
    tnv_status_t s;
    s = '0;
    s.sct = sct;
    s.sc = sc;
    s.dnr = !((sct == SctGeneric) && (sc == ScSuccess || sc == ScDataXferError ||
        sc == ScInternalError));
    return s;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // the retry and more bits do not decide success
  function automatic logic status_ok(input tnv_status_t s);
    return (s.sct == SctGeneric) && (s.sc == ScSuccess);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
