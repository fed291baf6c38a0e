// Two-entry skid buffer that registers both valid and ready
module tnv_skid #(
    parameter type data_t = logic [7:0]
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    output logic in_ready,
    input data_t in_data,
    output logic out_valid,
    input logic out_ready,
    output data_t out_data
);

  data_t main_data;
  data_t spare_data;
  logic main_full;
  logic spare_full;

  assign in_ready = !spare_full;
  assign out_valid = main_full;
  assign out_data = main_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_full <= 1'b0;
      spare_full <= 1'b0;
    end else begin
      if (out_ready || !main_full) begin
        main_full <= spare_full || in_valid;
        spare_full <= 1'b0;
      end else if (in_valid && in_ready) begin
        spare_full <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_ready || !main_full) begin
      main_data <= spare_full ? spare_data : in_data;
    end
    if (in_valid && in_ready && main_full && !out_ready) begin
      spare_data <= in_data;
    end
  end

`ifndef SYNTHESIS
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(out_data));
  a_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) !(spare_full && !main_full));
`endif

endmodule
