// Parity checker stub for netlist runs

// The top-level testbench reads worst_latency and latency_count of the parity
// checker at the end of a test. The bound checkers cannot reach into a
// netlist, so this stub is bound in its place and reports no parities.
module lsc_gate_checker_stub;

  if (1) begin : u_parity_checker
    int worst_latency = 0;
    int latency_count = 0;
  end

endmodule

bind lsc_top lsc_gate_checker_stub u_parity ();
