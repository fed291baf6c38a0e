// Simulation check that WLAST closes every write burst at its AWLEN
module tnv_wlast_check (
    input logic clk,
    input logic rst_n,
    input logic aw_take,
    input logic [7:0] aw_len,
    input logic w_valid,
    input logic w_take,
    input logic w_last
);

`ifndef SYNTHESIS
  // Burst lengths as the bus saw them
  int unsigned bus_aw_beats[$];
  int unsigned bus_w_count;
  logic bus_w_last;
  logic bus_aw_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_aw_beats.delete();
      bus_w_count <= 0;
    end else begin
      if (aw_take) bus_aw_beats.push_back(int'(aw_len) + 1);
      if (w_take && bus_aw_beats.size() != 0) begin
        if (bus_w_count + 1 == bus_aw_beats[0]) begin
          void'(bus_aw_beats.pop_front());
          bus_w_count <= 0;
        end else begin
          bus_w_count <= bus_w_count + 1;
        end
      end
    end
  end

  always_comb begin
    bus_aw_open = (bus_aw_beats.size() != 0);
    bus_w_last  = bus_aw_open && (bus_w_count + 1 == bus_aw_beats[0]);
  end

  a_wlast_matches_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_valid |-> bus_aw_open && (w_last == bus_w_last));
`endif

endmodule
