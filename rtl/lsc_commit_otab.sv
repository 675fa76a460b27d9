// Outcome table

module lsc_commit_otab
  import lsc_pkg::*;
#(
    parameter int unsigned ReadPorts = 4
) (
    input  logic      clk,
    input  logic      rst_n,
    input  logic      set_valid,
    input  op_id_t    set_id,
    input  logic      commit_valid,
    input  op_id_t    commit_id,
    input  logic      commit_outcome,
    input  logic      commit_unreliable,
    input  op_id_t    rd_id            [ReadPorts],
    output otab_row_t rd_row           [ReadPorts]
);

  otab_row_t rows[NumOpIds];

  // Update rows, a set winning over a commit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < NumOpIds; i++) begin
        rows[i] <= '0;
      end
    end else begin
      for (int i = 0; i < NumOpIds; i++) begin
        if (set_valid && (set_id == op_id_t'(i))) begin
          rows[i].in_flight <= 1'b1;
          rows[i].committed <= 1'b0;
        end else if (commit_valid && (commit_id == op_id_t'(i))) begin
          rows[i] <= '{
              in_flight: 1'b0,
              committed: 1'b1,
              outcome: commit_outcome,
              unreliable: commit_unreliable
          };
        end
      end
    end
  end

  // Look up rows
  for (genvar p = 0; p < ReadPorts; p++) begin : g_read
    assign rd_row[p] = rows[rd_id[p]];
  end

endmodule
