// Combinational minimum over N keyed entries, the lowest index wins a tie
module tnv_arb_min #(
    parameter int unsigned N = 32,
    parameter int unsigned KeyW = 5,
    parameter int unsigned DataW = 8,
    localparam int unsigned IndexW = (N > 1) ? $clog2(N) : 1
) (
    input logic [N-1:0] valid,
    input logic [N-1:0][KeyW-1:0] key,
    input logic [N-1:0][DataW-1:0] data,
    output logic found,
    output logic [KeyW-1:0] min_key,
    output logic [DataW-1:0] min_data,
    output logic [IndexW-1:0] min_index
);

  localparam int unsigned Levels = (N > 1) ? $clog2(N) : 0;
  localparam int unsigned Width = 1 << Levels;

  typedef struct packed {
    logic valid;
    logic [KeyW-1:0] key;
    logic [DataW-1:0] data;
    logic [IndexW-1:0] index;
  } node_t;

  // Heap order: node 0 is the root, leaves start at Width - 1
  node_t node[2*Width-1];

  for (genvar k = 0; k < Width; k++) begin : g_leaf
    if (k < N) begin : g_used
      assign node[Width-1+k] = '{
              valid: valid[k],
              key: key[k],
              data: data[k],
              index: IndexW'(k)
          };
    end else begin : g_pad
      assign node[Width-1+k] = '0;
    end
  end

  for (genvar k = 0; k < Width - 1; k++) begin : g_merge
    logic take_left;
    assign take_left = node[2*k+1].valid && (!node[2*k+2].valid || node[2*k+1].key <= node[2*k+2].key);
    assign node[k] = take_left ? node[2*k+1] : node[2*k+2];
  end

  assign found = node[0].valid;
  assign min_key = node[0].key;
  assign min_data = node[0].data;
  assign min_index = node[0].index;

endmodule
