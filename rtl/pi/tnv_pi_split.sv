// Front end of tnv_pi. It turns the incoming stream into one item per logical
// block beat, with the block's metadata attached to its last beat. Extended
// host blocks are realigned in 8-byte words, since each block's data starts
// one metadata size further into the beat than the block before. Separate
// metadata is taken from the metadata stream, 8 or 4 blocks to a beat.
module tnv_pi_split
  import tnv_pkg::*;
  import tnv_pi_pkg::*;
#(
    parameter type cmd_t   = tnv_pi_cmd_t,
    parameter type beat_t  = tnv_pi_beat_t,
    parameter type item_t  = tnv_pi_item_t,
    parameter type state_t = tnv_pi_split_state_t
) (
    input  logic   clk,
    input  logic   rst_n,
    input  logic   start,
    input  cmd_t   start_cmd,
    input  logic   active,
    input  logic   hold,
    output cmd_t   cmd,
    input  logic   in_valid,
    output logic   in_ready,
    input  beat_t  in_beat,
    input  logic   md_valid,
    output logic   md_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // metadata beats are always whole
    input  beat_t  md_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic   out_valid,
    input  logic   out_ready,
    output item_t  out_item,
    output logic   finish,
    input  logic   load,
    input  cmd_t   load_cmd,
    input  state_t load_state,
    output state_t state,
    output logic   empty
);

  // Layout of the transfer, decoded once as it starts
  /* verilator lint_off UNUSEDSIGNAL */  // the checks are made downstream
  tnv_pi_mode_t mode;
  /* verilator lint_on UNUSEDSIGNAL */
  cmd_t next_cmd;
  logic extended;
  logic [1:0] meta_words;
  logic separate;
  logic big_block;

  assign next_cmd = load ? load_cmd : start_cmd;
  assign mode = pi_mode(next_cmd);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd <= '0;
      extended <= 1'b0;
      meta_words <= 2'd0;
      separate <= 1'b0;
      big_block <= 1'b0;
    end else if (start || load) begin
      cmd <= next_cmd;
      extended <= next_cmd.to_buffer && mode.extended;
      meta_words <= next_cmd.to_buffer ? mode.host_words : mode.buf_words;
      separate <= !(next_cmd.to_buffer && mode.extended) &&
          ((next_cmd.to_buffer ? mode.host_words : mode.buf_words) != 2'd0);
      big_block <= mode.big_block;
    end
  end

  // Running state
  state_t run;
  logic   item_valid;
  item_t  item;

  assign state = run;
  assign empty = !item_valid;

  // Block position
  logic block_end;
  logic [3:0] res_count;
  logic [3:0] need;

  assign block_end = !run.md_phase && (run.beat == (big_block ? 6'd63 : 6'd7));
  assign res_count = {1'b0, run.res_words};
  assign need = {2'b00, meta_words};

  // Input words and the realigned window
  logic [Words-1:0][WordW-1:0] in_word;
  logic [Words-1:0][WordW-1:0] window;

  assign in_word = in_beat.data;

  always_comb begin
    for (int w = 0; w < Words; w++) begin
      if (4'(w) < res_count) window[w] = run.res[w];
      else window[w] = in_word[3'(4'(w)-res_count)];
    end
  end

  function automatic logic [WordW-1:0] word_at(input logic [Words-1:0][WordW-1:0] words,
                                               input logic [3:0] index);
    return (index < 4'(Words)) ? words[index[2:0]] : '0;
  endfunction

  // Separate metadata source
  logic [Words-1:0][WordW-1:0] md_word;
  logic md_needed;
  logic md_ok;

  // A metadata beat is taken as soon as the last one is used up, well before
  // the next block end needs it, so its valid stays off the input paths
  assign md_word = run.md_buf;
  assign md_needed = separate && block_end;
  assign md_ok = !md_needed || run.md_full;

  // Step of one input beat
  logic out_free;
  logic take;
  logic emit;
  logic to_md_phase;
  logic [3:0] res_base;
  logic [2:0] res_next_count;
  logic [MetaW-1:0] meta;
  logic [DataW-1:0] data;

  assign out_free = !item_valid || out_ready;
  assign take = active && !hold && in_valid && out_free && md_ok;
  assign in_ready = active && !hold && out_free && md_ok;
  assign md_ready = active && !hold && separate && !run.md_full;

  always_comb begin
    to_md_phase = 1'b0;
    res_base = 4'(Words);
    res_next_count = 3'd0;
    meta = '0;
    data = window;
    if (!extended) begin
      data = in_beat.data;
      if (md_needed) begin
        meta[WordW-1:0] = md_word[run.md_pos];
        if (meta_words == 2'd2) meta[MetaW-1:WordW] = md_word[run.md_pos+3'd1];
      end
    end else if (run.md_phase) begin
      // The residue is always a whole number of metadata sizes, so a block's
      // metadata is either all in the residue or all at the start of this beat
      data = run.held;
      if (meta_words == 2'd2) meta = {in_word[1], in_word[0]};
      else meta[WordW-1:0] = in_word[0];
      res_base = need;
      res_next_count = 3'(4'(Words) - need);
    end else if (block_end && (res_count >= need)) begin
      meta[WordW-1:0] = word_at(in_word, 4'(Words) - res_count);
      if (meta_words == 2'd2) begin
        meta[MetaW-1:WordW] = word_at(in_word, 4'(Words) - res_count + 4'd1);
      end
      res_base = 4'(Words) - res_count + need;
      res_next_count = 3'(res_count - need);
    end else if (block_end && !in_beat.last) begin
      to_md_phase = 1'b1;
      res_base = 4'(Words) - res_count;
      res_next_count = 3'd0;
    end else begin
      res_base = 4'(Words) - res_count;
      res_next_count = run.res_words;
    end
  end

  assign emit = take && !to_md_phase;

  // Output item
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_valid <= 1'b0;
    end else if (load) begin
      item_valid <= 1'b0;
    end else if (out_free) begin
      item_valid <= emit;
    end
  end

  always_ff @(posedge clk) begin
    if (emit && out_free) begin
      item.cmd <= cmd;
      item.data <= data;
      item.strb <= extended ? '1 : in_beat.strb;
      item.meta <= meta;
      item.block_end <= run.md_phase || (block_end && (!extended || (res_count >= need)));
      item.first <= run.first;
      item.last <= in_beat.last;
    end
  end

  assign out_valid = item_valid;
  assign out_item = item;
  assign finish = emit && in_beat.last;

  // Running state update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run <= '0;
    end else if (load) begin
      run <= load_state;
    end else if (start) begin
      run <= '0;
      run.first <= 1'b1;
    end else begin
      if (md_valid && md_ready) begin
        run.md_buf  <= md_beat.data;
        run.md_full <= 1'b1;
      end
      if (take) begin
        if (emit) run.first <= 1'b0;
        if (in_beat.last && !to_md_phase) begin
          run <= '0;
        end else begin
          if (!run.md_phase) begin
            run.beat <= block_end ? 6'd0 : run.beat + 6'd1;
          end
          run.md_phase  <= to_md_phase;
          run.res_words <= 3'(res_next_count);
          for (int w = 0; w < int'(SplitRes); w++) begin
            run.res[w] <= word_at(in_word, res_base + 4'(w));
          end
          if (to_md_phase) run.held <= window;
          if (md_needed) begin
            run.md_pos <= run.md_pos + 3'(meta_words);
            if (3'(run.md_pos + 3'(meta_words)) == 3'd0) run.md_full <= 1'b0;
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n || load)
      out_valid && !out_ready |=> out_valid && $stable(
      out_item
  ));
  a_md_phase_extended :
  assert property (@(posedge clk) disable iff (!rst_n) run.md_phase |-> extended);
  a_md_phase_count :
  assert property (@(posedge clk) disable iff (!rst_n) run.md_phase |-> run.res_words == 3'd0);
  a_res_whole_metadata :
  assert property (@(posedge clk) disable iff (!rst_n)
      extended && (meta_words == 2'd2) |-> !run.res_words[0]);
  a_md_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) md_ready |-> !(take && md_needed));
  a_md_whole_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      md_needed && (meta_words == 2'd2) |-> !run.md_pos[0]);
`endif

endmodule
