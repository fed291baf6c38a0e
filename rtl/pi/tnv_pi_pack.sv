// Packs the metadata of successive blocks into whole metadata beats
module tnv_pi_pack
  import tnv_pkg::*;
  import tnv_pi_pkg::*;
#(
    parameter type item_t  = tnv_pi_item_t,
    parameter type beat_t  = tnv_pi_beat_t,
    parameter type state_t = tnv_pi_pack_state_t
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    output logic in_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // only the metadata and block marks are packed
    input item_t in_item,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [1:0] words,
    output logic out_valid,
    input logic out_ready,
    output beat_t out_beat,
    input logic load,
    input state_t load_state,
    output state_t state
);

  state_t run;
  assign state = run;

  logic push;
  logic [3:0] count;
  logic emit;
  logic [Words-1:0][WordW-1:0] merged;

  assign push  = in_item.block_end && (words != 2'd0);
  assign count = push ? 4'(run.pos) + 4'(words) : 4'(run.pos);
  assign emit  = in_valid && ((count == 4'(Words)) || (in_item.last && (count != 4'd0)));

  always_comb begin
    merged = run.buffer;
    if (push) begin
      merged[run.pos] = in_item.meta[WordW-1:0];
      if (words == 2'd2) merged[run.pos+3'd1] = in_item.meta[MetaW-1:WordW];
    end
  end

  // Waiting for room even when no beat is due keeps the metadata word off the ready path
  assign in_ready  = out_ready;
  assign out_valid = emit;
  assign out_beat  = '{data: merged, strb: word_strobes(count), last: in_item.last};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run <= '0;
    end else if (load) begin
      run <= load_state;
    end else if (in_valid && in_ready) begin
      if (emit || in_item.last) begin
        run.pos <= '0;
        run.buffer <= '0;
      end else begin
        run.pos <= count[2:0];
        run.buffer <= merged;
      end
    end
  end

`ifndef SYNTHESIS
  a_whole_blocks :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && push |-> count <= 4'(Words));
`endif

endmodule
