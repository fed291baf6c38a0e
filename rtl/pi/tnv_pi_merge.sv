// Interleaves block data and metadata into the extended host stream. Each
// block adds one or two metadata words, so the residue grows until it holds a
// whole beat, which then goes out without taking an input beat. The residue
// is a whole number of metadata sizes and never more than a beat.
module tnv_pi_merge
  import tnv_pkg::*;
  import tnv_pi_pkg::*;
#(
    parameter type item_t  = tnv_pi_item_t,
    parameter type beat_t  = tnv_pi_beat_t,
    parameter type state_t = tnv_pi_merge_state_t
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    output logic in_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // the command travels for the other stages
    input item_t in_item,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [1:0] words,
    output logic out_valid,
    input logic out_ready,
    output beat_t out_beat,
    output logic busy,
    input logic load,
    input state_t load_state,
    output state_t state
);

  localparam int unsigned InWords = Words + 2;
  localparam int unsigned WindowWords = 2 * Words;

  state_t run;
  logic   ending;

  assign state = run;

  // Incoming words placed behind the residue
  logic [InWords-1:0][WordW-1:0] incoming;
  logic [3:0] incoming_count;
  logic [WindowWords-1:0][WordW-1:0] window;
  logic [4:0] total;

  always_comb begin
    incoming = '0;
    incoming[Words-1:0] = in_item.data;
    incoming[Words] = in_item.meta[WordW-1:0];
    incoming[Words+1] = in_item.meta[MetaW-1:WordW];
    incoming_count = in_item.block_end ? 4'(Words) + 4'(words) : 4'(Words);
    total = 5'(run.count) + 5'(incoming_count);
    for (int w = 0; w < int'(WindowWords); w++) begin
      if (5'(w) < 5'(run.count)) begin
        window[w] = run.res[w];
      end else if (5'(w) - 5'(run.count) < 5'(InWords)) begin
        window[w] = incoming[4'(5'(w)-5'(run.count))];
      end else begin
        window[w] = '0;
      end
    end
  end

  // Flush of a full residue or of the end of the transfer
  logic flushing;
  logic take;
  logic [3:0] out_count;

  assign flushing = ending || (run.count >= 4'(Words));
  assign busy = flushing;
  assign in_ready = !flushing && out_ready;
  assign take = in_valid && in_ready;
  assign out_valid = flushing || in_valid;

  always_comb begin
    if (flushing) out_count = run.count;
    else out_count = 4'(Words);
    out_beat.data = flushing ? run.res[Words-1:0] : window[Words-1:0];
    out_beat.strb = word_strobes(out_count);
    if (flushing) out_beat.last = ending;
    else out_beat.last = in_item.last && (total == 5'(Words));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run <= '0;
      ending <= 1'b0;
    end else if (load) begin
      run <= load_state;
      ending <= 1'b0;
    end else if (flushing && out_ready) begin
      run.count <= '0;
      ending <= 1'b0;
    end else if (take) begin
      run.count <= 4'(total - 5'(Words));
      for (int w = 0; w < int'(MergeRes); w++) run.res[w] <= window[w+Words];
      if (in_item.last && (total > 5'(Words))) ending <= 1'b1;
    end
  end

`ifndef SYNTHESIS
  a_residue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) run.count <= 4'(MergeRes));
  a_whole_beats :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> total >= 5'(Words));
`endif

endmodule
