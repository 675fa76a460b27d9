// Feed-forward unit with the lookup ports flat

module lsc_ffwd_ports
  import lsc_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
           lsc_cond_if.ffwd   cond,
           lsc_commit_if.dst  commit_bus,
           lsc_frame_if.ffwd  frame,
    output op_id_t            otab_id        [2],
    input  otab_row_t         otab_row       [2],
    output logic              otab_set_valid,
    output op_id_t            otab_set_id,
    output logic              iss_tvalid,
    input  logic              iss_tready,
    output logic       [31:0] iss_tdata
);

  // Two lookups, one for each awaited operation
  lsc_otab_if #(.Ports(2)) otab ();

  lsc_ffwd u_ffwd (
      .clk       (clk),
      .rst_n     (rst_n),
      .cond      (cond),
      .otab      (otab),
      .commit_bus(commit_bus),
      .frame     (frame),
      .iss_tvalid(iss_tvalid),
      .iss_tready(iss_tready),
      .iss_tdata (iss_tdata)
  );

  assign otab_id        = otab.id;
  assign otab.row       = otab_row;
  assign otab_set_valid = otab.set_valid;
  assign otab_set_id    = otab.set_id;

endmodule
