// Pauli frame checks

module lsc_frame_checker
  import lsc_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic       [NumPatches-1:0] fx,
    input logic       [NumPatches-1:0] fz,
    input xform_t                      xform    [NumPatches],
    input logic                        s_valid,
    input patch_t                      s_patch,
    input logic                        upd_valid,
    input frame_upd_t                  upd
);

  // Determinant over GF(2)
  function automatic logic xform_det(xform_t m);
    return (m[0] & m[3]) ^ (m[1] & m[2]);
  endfunction

  for (genvar p = 0; p < NumPatches; p++) begin : g_patch
    // Keep every transform invertible
    assert property (@(posedge clk) disable iff (!rst_n) xform_det(xform[p]))
    else $error("frame: transform of patch %0d is singular (%b)", p, xform[p]);

    // Leave reset with a clear frame and the identity
    assert property (@(posedge clk) !rst_n |=> !fx[p] && !fz[p] && xform[p] == XformIdentity)
    else $error("frame: patch %0d not cleared by reset", p);
  end

  // Cover points of the test plan
  logic [NumPatches-1:0] gate_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gate_seen <= '0;
    end else if (s_valid) begin
      gate_seen[s_patch] <= 1'b1;
    end
  end

  c_s_turns_x_to_y :
  cover property (@(posedge clk) disable iff (!rst_n) s_valid && fx[s_patch] && !fz[s_patch]);

  c_byproduct_after_s :
  cover property (@(posedge clk) disable iff (!rst_n)
      upd_valid && upd.pauli[1] && gate_seen[upd.patch]);

endmodule

bind lsc_frame lsc_frame_checker u_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .fx   (fx_q),
    .fz   (fz_q),
    .xform(xform_q),
    .s_valid(frame.s_valid),
    .s_patch(frame.s_patch),
    .upd_valid(commit_bus.upd_valid),
    .upd(commit_bus.upd)
);
