// Types shared by the submodules of tnv_pi and by the movers that hold it
package tnv_pi_pkg;
  import tnv_pkg::*;
  import tnv_pi_crc_pkg::*;

  localparam int unsigned WordW = 64;
  localparam int unsigned Words = DataW / WordW;
  localparam int unsigned MetaW = 2 * WordW;
  localparam int unsigned BlockW = 16;
  localparam int unsigned SplitRes = Words - 1;
  localparam int unsigned MergeRes = Words;

  // PRCHK bits of tnv_pi_ctl_t, unused in a build whose movers do not hold tnv_pi
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned ChkGuard = 2;
  localparam int unsigned ChkApp = 1;
  localparam int unsigned ChkRef = 0;
  /* verilator lint_on UNUSEDPARAM */

  // One transfer through the unit
  typedef struct packed {
    logic to_buffer;
    tnv_pi_ctl_t ctl;
    logic [31:0] lba;
  } tnv_pi_cmd_t;

  // Stream beat on any of the four data ports
  typedef struct packed {
    logic [DataW-1:0] data;
    logic [StrbW-1:0] strb;
    logic last;
  } tnv_pi_beat_t;

  // Result of a transfer, with the index of its first failing block
  typedef struct packed {
    tnv_status_t status;
    logic [BlockW-1:0] block;
  } tnv_pi_done_t;

  // One data beat of a logical block, with the block's metadata on its last beat
  typedef struct packed {
    tnv_pi_cmd_t cmd;
    logic [DataW-1:0] data;
    logic [StrbW-1:0] strb;
    logic [MetaW-1:0] meta;
    logic block_end;
    logic first;
    logic last;
  } tnv_pi_item_t;

  // Layout of a transfer, decoded from its command
  typedef struct packed {
    logic big_block;
    logic [1:0] buf_words;
    logic [1:0] host_words;
    logic extended;
    logic pi_on;
    logic hidden;
    logic guard_meta;
    logic pi_word;
  } tnv_pi_mode_t;

  // Running state, saved and restored through the park port
  typedef struct packed {
    logic first;
    logic md_phase;
    logic [5:0] beat;
    logic [2:0] res_words;
    logic [SplitRes-1:0][WordW-1:0] res;
    logic [DataW-1:0] held;
    logic md_full;
    logic [2:0] md_pos;
    logic [DataW-1:0] md_buf;
  } tnv_pi_split_state_t;

  typedef struct packed {
    logic [15:0] crc;
    logic crc_first;
    logic [BlockW-1:0] block;
    logic [31:0] ref_tag;
    logic failed;
    tnv_pi_done_t failure;
  } tnv_pi_check_state_t;

  typedef struct packed {
    logic [2:0] pos;
    logic [Words-1:0][WordW-1:0] buffer;
  } tnv_pi_pack_state_t;

  typedef struct packed {
    logic [3:0] count;
    logic [MergeRes-1:0][WordW-1:0] res;
  } tnv_pi_merge_state_t;

  // Guards of a Write's separate metadata blocks, kept by the host-to-buffer
  // mover while the data passes: the running CRC and the word being filled
  typedef struct packed {
    logic [15:0] crc;
    logic [7:0][15:0] guards;
  } tnv_pi_guard_state_t;

  typedef struct packed {
    logic active;
    tnv_pi_cmd_t cmd;
    tnv_pi_split_state_t split;
    tnv_pi_check_state_t check;
    tnv_pi_pack_state_t pack;
    tnv_pi_merge_state_t merge;
  } tnv_pi_state_t;

  /* verilator lint_off UNUSEDSIGNAL */  // only the format and PRACT decide the layout
  function automatic tnv_pi_mode_t pi_mode(input tnv_pi_cmd_t cmd);
    tnv_pi_mode_t mode;
    logic [1:0] words;
    words = (cmd.ctl.lbaf.ms == 5'd16) ? 2'd2 : (cmd.ctl.lbaf.ms == 5'd8) ? 2'd1 : 2'd0;
    mode.big_block = (cmd.ctl.lbaf.lbads == 4'd12);
    mode.buf_words = words;
    mode.pi_on = (cmd.ctl.lbaf.pi_type != 3'd0) && (words != 2'd0);
    mode.hidden = mode.pi_on && cmd.ctl.pract && (words == 2'd1);
    mode.host_words = mode.hidden ? 2'd0 : words;
    mode.extended = cmd.ctl.lbaf.extended && (words != 2'd0);
    mode.guard_meta = (words == 2'd2) && !cmd.ctl.lbaf.pi_first;
    mode.pi_word = mode.guard_meta;
    return mode;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // CRC pieces over GF(2): a 16 x 16 matrix times a CRC, and one 8-byte
  // lane's share of a beat's CRC
  function automatic logic [15:0] times(input logic [15:0][15:0] matrix, input logic [15:0] value);
    logic [15:0] result;
    for (int k = 0; k < 16; k++) result[k] = ^(matrix[k] & value);
    return result;
  endfunction

  function automatic logic [15:0] lane_share(input int unsigned lane, input logic [WordW-1:0] word);
    logic [15:0] result;
    for (int k = 0; k < 16; k++) result[k] = ^(LaneMask[lane][k] & word);
    return result;
  endfunction

  // Bytes below the given count of words
  function automatic logic [StrbW-1:0] word_strobes(input logic [3:0] count);
    logic [StrbW-1:0] strb;
    for (int w = 0; w < Words; w++) begin
      strb[w*8+:8] = (4'(w) < count) ? 8'hFF : 8'h00;
    end
    return strb;
  endfunction

endpackage
