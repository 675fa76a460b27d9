// Boundary map assertions

module lsc_bmap_checker
  import lsc_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    running,
    input logic                    boundary,
    input logic                    frame_busy,
    input logic       [NumCtx-1:0] ctx_open,
    input logic       [NumCtx-1:0] ctx_done,
    input logic       [NumCtx-1:0] reserved,
    input logic                    swapped,
    input logic                    swap_req,
    input logic                    swap_pending,
    input logic                    conflict,
    input logic       [      31:0] rd_data,
    input logic                    copy,
    input map_entry_t              shadow      [NumSlots],
    input map_entry_t              active      [NumSlots]
);

  localparam int unsigned StoppedCopyCycles = 8;
  localparam int unsigned NibbleW = 4;
  localparam int unsigned WaitW = $clog2(StoppedCopyCycles + 2);

  logic [NumCtx-1:0] changed_ref;
  logic [NumCtx-1:0] held_now;
  logic [ WaitW-1:0] stopped_wait;

  // Contexts referenced by changed entries, from the banks as they are now
  always_comb begin
    changed_ref = '0;
    for (int slot = 0; slot < NumSlots; slot++) begin
      if (shadow[slot] != active[slot]) begin
        if (shadow[slot].valid) begin
          changed_ref[shadow[slot].ctx] = 1'b1;
        end
        if (active[slot].valid) begin
          changed_ref[active[slot].ctx] = 1'b1;
        end
      end
    end
  end

  // Find contexts open in this cycle or reserved. One whose last parity closes
  // in this cycle is no longer open.
  assign held_now = (ctx_open & ~ctx_done) | reserved;

  // Count cycles of a pending swap while the cadence is stopped
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stopped_wait <= '0;
    end else if (swap_pending && !running) begin
      stopped_wait <= stopped_wait + 1'b1;
    end else begin
      stopped_wait <= '0;
    end
  end

  // Swap rule
  a_copy_only_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) copy && running |-> boundary);

  a_copy_not_while_frame :
  assert property (@(posedge clk) disable iff (!rst_n) copy && running |-> !frame_busy);

  a_copy_no_open_context_changed :
  assert property (@(posedge clk) disable iff (!rst_n)
      copy && running |-> (changed_ref & held_now) == '0);

  a_copy_only_when_pending :
  assert property (@(posedge clk) disable iff (!rst_n) copy |-> swap_pending);

  a_stopped_copy_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) stopped_wait < WaitW'(StoppedCopyCycles));

  // Status outputs
  a_swapped_follows_copy :
  assert property (@(posedge clk) disable iff (!rst_n) swapped == $past(copy));

  a_pending_held :
  assert property (@(posedge clk) disable iff (!rst_n) swap_pending && !copy |=> swap_pending);

  a_request_sets_pending :
  assert property (@(posedge clk) disable iff (!rst_n) swap_req && !copy |=> swap_pending);

  a_conflict_while_pending :
  assert property (@(posedge clk) disable iff (!rst_n) conflict |-> swap_pending);

  a_window_reserved_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rd_data & {(32 / NibbleW) {NibbleW'(1 << (NibbleW - 1))}}) == '0);

  // Cover points of the test plan
  logic conflict_q;

  always_ff @(posedge clk) begin
    conflict_q <= rst_n && conflict;
  end

  c_swap_deferred :
  cover property (@(posedge clk) disable iff (!rst_n) conflict && !conflict_q);

  c_swap_deferred_again :
  cover property (@(posedge clk) disable iff (!rst_n)
      running && boundary && swap_pending && !copy && conflict);

  c_swap_after_deferral :
  cover property (@(posedge clk) disable iff (!rst_n) running && copy && conflict);

  c_copy_as_context_closes :
  cover property (@(posedge clk) disable iff (!rst_n)
      running && copy && (changed_ref & ctx_open & ctx_done) != '0);

endmodule

// Bind at the top, because the open and reserved contexts come from the
// scheduler and the parity unit
bind lsc_top lsc_bmap_checker u_bmap_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .running     (cadence.running),
    .boundary    (cadence.boundary),
    .frame_busy  (mask_map.frame_busy),
    .ctx_open    (u_sched.u_grant.u_plan.ctx_open),
    .ctx_done    (parity_res.ctx_done),
    .reserved    (u_sched.reserved),
    .swapped     (mask_map.swapped),
    .swap_req    (mapwin.swap_req),
    .swap_pending(mapwin.swap_pending),
    .conflict    (mapwin.conflict),
    .rd_data     (mapwin.rd_data),
    .copy        (u_bmap.copy),
    .shadow      (u_bmap.shadow),
    .active      (u_bmap.active)
);
