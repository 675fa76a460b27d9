// Parity checker stub for netlist runs

// The top-level testbench reads worst_latency and latency_count of the parity
// checker at the end of a test, and its seam monitor reads the checker's view
// of the seams and pairings. The bound checkers cannot reach into a netlist,
// so this stub is bound in its place, reports no parities and shows no seam.
module lsc_gate_checker_stub;

  // Seam contexts of the block, as in the design's package, which netlist
  // runs do not read
  localparam int NumContexts = 4;

  if (1) begin : u_parity_checker
    int         worst_latency = 0;
    int         latency_count = 0;
    logic       boundary = 1'b0;
    logic       seam_beat         [NumContexts] = '{default: 1'b0};
    logic       x_busy            [NumContexts] = '{default: 1'b0};
    logic       x_owner           [NumContexts] = '{default: 1'b0};
    logic       x_west            [NumContexts] = '{default: 1'b0};
    logic [1:0] x_tag             [NumContexts] = '{default: 2'd0};
    logic       partial_sent      [NumContexts] = '{default: 1'b0};
    logic       partial_erased    [NumContexts] = '{default: 1'b0};
    logic       joint_parity      [NumContexts] = '{default: 1'b0};
    logic       par_erased        [NumContexts] = '{default: 1'b0};
  end

endmodule

bind lsc_top lsc_gate_checker_stub u_parity ();
