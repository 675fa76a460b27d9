// Outcome table

module lsc_commit_otab
  import lsc_pkg::*;
#(
    parameter int unsigned ReadPorts  = 4,
    parameter int unsigned WritePorts = 2
) (
    input  logic      clk,
    input  logic      rst_n,
    input  logic      set_valid,
    input  op_id_t    set_id,
    input  logic      commit_valid[WritePorts],
    input  commit_t   commit_data [WritePorts],
    input  logic      commit_owed [WritePorts],
    input  logic      settle_valid,
    input  op_id_t    settle_id,
    input  logic      clear_owed,
    input  op_id_t    rd_id       [ ReadPorts],
    output otab_row_t rd_row      [ ReadPorts]
);

  otab_row_t rows     [NumOpIds];
  otab_row_t rows_next[NumOpIds];

  // Update rows, a set winning over a commit. At most one commit port is
  // valid in a cycle. A late final record or CLEAR_OWED at the commit edge
  // of a timeout wins over the owed bit that the commit sets, because the
  // record it waits for has then come or will never come.
  always_comb begin
    for (int i = 0; i < NumOpIds; i++) begin
      rows_next[i] = rows[i];
      if (set_valid && (set_id == op_id_t'(i))) begin
        rows_next[i].in_flight = 1'b1;
        rows_next[i].committed = 1'b0;
      end else begin
        for (int w = 0; w < WritePorts; w++) begin
          if (commit_valid[w] && (commit_data[w].op_id == op_id_t'(i))) begin
            rows_next[i] = '{
                owed: commit_owed[w],
                in_flight: 1'b0,
                committed: 1'b1,
                outcome: commit_data[w].outcome,
                unreliable: commit_data[w].unreliable
            };
          end
        end
      end
      if (clear_owed || (settle_valid && (settle_id == op_id_t'(i)))) begin
        rows_next[i].owed = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < NumOpIds; i++) begin
        rows[i] <= '0;
      end
    end else begin
      rows <= rows_next;
    end
  end

  // Look up rows
  for (genvar p = 0; p < ReadPorts; p++) begin : g_read
    assign rd_row[p] = rows[rd_id[p]];
  end

endmodule
