// Minimum over N keyed entries, the lowest index wins a tie. We narrow the
// valid entries down two key bits at a time from the top, keeping those whose
// digit is the smallest still present. For the last digit the lowest index of
// each value is found at once, and the smallest value present picks one of
// them. Every step is a wide OR and a select, so the depth grows with the key
// width and log2(N) rather than with a compare at each level of a tree. With
// Matrix set, for a few entries whose keys settle early, every pair of keys is
// compared ahead and an entry wins when no valid entry beats it.
module tnv_arb_min #(
    parameter int unsigned N = 32,
    parameter int unsigned KeyW = 5,
    parameter int unsigned DataW = 8,
    parameter bit Matrix = 1'b0,
    localparam int unsigned IndexW = (N > 1) ? $clog2(N) : 1
) (
    input logic [N-1:0] valid,
    input logic [N-1:0][KeyW-1:0] key,
    input logic [N-1:0][DataW-1:0] data,
    output logic found,
    output logic [KeyW-1:0] min_key,
    output logic [N-1:0] winner,
    output logic [DataW-1:0] min_data,
    output logic [IndexW-1:0] min_index
);

  localparam int unsigned Digits = (KeyW + 1) / 2;
  localparam int unsigned Levels = (N > 1) ? $clog2(N) : 0;

  if (Matrix) begin : g_matrix
    logic [N-1:0][N-1:0] beaten;

    // beaten[k][j]: entry j goes ahead of entry k
    always_comb begin
      for (int unsigned k = 0; k < N; k++) begin
        for (int unsigned j = 0; j < N; j++) begin
          beaten[k][j] = (j != k) && ((key[j] < key[k]) || ((key[j] == key[k]) && (j < k)));
        end
      end
    end

    always_comb begin
      for (int unsigned k = 0; k < N; k++) winner[k] = valid[k] && !(|(valid & beaten[k]));
    end

    always_comb begin
      for (int unsigned b = 0; b < KeyW; b++) begin
        logic [N-1:0] column;
        for (int unsigned k = 0; k < N; k++) column[k] = key[k][b];
        min_key[b] = |(winner & column);
      end
    end
  end else begin : g_narrow
    // Narrowing, one digit of up to two bits a step
    for (genvar d = 0; d < Digits; d++) begin : g_digit
      localparam int unsigned Hi = KeyW - 1 - 2 * d;
      localparam int unsigned Width = (Hi >= 1) ? 2 : 1;
      localparam int unsigned Lo = Hi + 1 - Width;
      localparam int unsigned Values = 1 << Width;

      logic [N-1:0] cand_in;
      logic [N-1:0] cand_out;
      logic [Values-1:0][N-1:0] column;
      logic [Values-1:0] present;
      logic [Values-1:0] take;
      logic [Width-1:0] digit;

      if (d == 0) begin : g_first
        assign cand_in = valid;
      end else begin : g_next
        assign cand_in = g_digit[d-1].cand_out;
      end

      always_comb begin
        for (int unsigned v = 0; v < Values; v++) begin
          for (int unsigned k = 0; k < N; k++) column[v][k] = (key[k][Hi:Lo] == Width'(v));
        end
      end

      always_comb begin
        logic seen;
        seen  = 1'b0;
        digit = '0;
        for (int unsigned v = 0; v < Values; v++) begin
          present[v] = |(cand_in & column[v]);
          take[v] = present[v] && !seen;
          if (take[v]) digit = Width'(v);
          seen = seen || present[v];
        end
      end

      always_comb begin
        cand_out = '0;
        for (int unsigned v = 0; v < Values; v++) begin
          if (take[v]) cand_out = cand_out | (cand_in & column[v]);
        end
      end

      assign min_key[Hi:Lo] = digit;
    end

    // Lowest index of each value of the last digit, from a prefix OR in log2(N)
    // levels, and the one of the smallest value present
    localparam int unsigned LastValues = 1 << (KeyW - 2 * (Digits - 1));

    logic [LastValues-1:0][N-1:0] first;

    for (genvar v = 0; v < LastValues; v++) begin : g_value
      logic [N-1:0] left;

      assign left = g_narrow.g_digit[Digits-1].cand_in & g_narrow.g_digit[Digits-1].column[v];

      for (genvar l = 0; l <= Levels; l++) begin : g_prefix
        logic [N-1:0] below;

        if (l == 0) begin : g_first
          assign below = left;
        end else begin : g_next
          for (genvar k = 0; k < N; k++) begin : g_bit
            if (k >= (1 << (l - 1))) begin : g_reach
              assign below[k] = g_prefix[l-1].below[k] || g_prefix[l-1].below[k-(1<<(l-1))];
            end else begin : g_edge
              assign below[k] = g_prefix[l-1].below[k];
            end
          end
        end
      end

      assign first[v] = left & ~(g_prefix[Levels].below << 1);
    end

    always_comb begin
      winner = '0;
      for (int unsigned v = 0; v < LastValues; v++) begin
        if (g_narrow.g_digit[Digits-1].take[v]) winner = winner | first[v];
      end
    end
  end

  // Winner's data and index, each bit an OR over the entries so that no chain
  // runs through them
  always_comb begin
    for (int unsigned b = 0; b < DataW; b++) begin
      logic [N-1:0] column;
      for (int unsigned k = 0; k < N; k++) column[k] = data[k][b];
      min_data[b] = |(winner & column);
    end
    for (int unsigned b = 0; b < IndexW; b++) begin
      logic [N-1:0] column;
      for (int unsigned k = 0; k < N; k++) begin
        logic [IndexW-1:0] index;
        index = IndexW'(k);
        column[k] = index[b];
      end
      min_index[b] = |(winner & column);
    end
  end

  assign found = |valid;

endmodule
