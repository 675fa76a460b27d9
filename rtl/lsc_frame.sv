// Pauli frame

module lsc_frame
  import lsc_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          lsc_commit_if.dst  commit_bus,
          lsc_frame_if.frame frame
);

  logic   [NumPatches-1:0] fx_q;
  logic   [NumPatches-1:0] fz_q;
  xform_t                  xform_q[NumPatches];
  logic   [NumPatches-1:0] fx_d;
  logic   [NumPatches-1:0] fz_d;
  xform_t                  xform_d[NumPatches];

  always_comb begin
    for (int p = 0; p < NumPatches; p++) begin
      pauli_t update;
      pauli_t next_pauli;
      xform_t next_xform;

      // Gather the updates of this cycle in the current basis
      update = PauliI;
      if (commit_bus.upd_valid && commit_bus.upd.patch == patch_t'(p)) begin
        update ^= pauli_adjust(commit_bus.upd.pauli, commit_bus.upd.xform, xform_q[p]);
      end
      if (frame.cond_valid && frame.cond_upd.patch == patch_t'(p)) begin
        update ^= pauli_adjust(frame.cond_upd.pauli, frame.cond_upd.xform, xform_q[p]);
      end
      next_pauli = {fx_q[p], fz_q[p]} ^ update;
      next_xform = xform_q[p];

      // Apply the gates after the updates. S and H never meet on one patch,
      // because a patch stays held until the cycle after its S issues.
      if (frame.s_valid && frame.s_patch == patch_t'(p)) begin
        next_pauli = pauli_apply(next_pauli, XformS);
        next_xform = xform_mul(next_xform, XformS);
      end
      if (frame.h_start[p]) begin
        next_pauli = pauli_apply(next_pauli, XformH);
        next_xform = xform_mul(next_xform, XformH);
      end

      fx_d[p] = next_pauli[1];
      fz_d[p] = next_pauli[0];
      xform_d[p] = next_xform;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fx_q <= '0;
      fz_q <= '0;
      for (int p = 0; p < NumPatches; p++) begin
        xform_q[p] <= XformIdentity;
      end
    end else begin
      fx_q <= fx_d;
      fz_q <= fz_d;
      xform_q <= xform_d;
    end
  end

  assign frame.fx = fx_q;
  assign frame.fz = fz_q;
  assign frame.xform = xform_q;

endmodule
