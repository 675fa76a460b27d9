// Context and link tag order counters

module lsc_sched_order
  import lsc_pkg::*;
  import lsc_sched_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   push_valid,
    input  opcode_e                push_opcode,
    input  role_e                  push_role,
    input  ctx_t                   push_ctx,
    input  pair_t                  push_pair,
    input  logic    [  NumCtx-1:0] leave_ctx,
    input  logic    [  NumCtx-1:0] leave_cross,
    input  logic    [NumPairs-1:0] leave_tag,
    input  logic    [NumLinks-1:0] hello,
    output order_t                 pushed_all   [  NumCtx],
    output order_t                 pushed_cross [  NumCtx],
    output order_t                 pushed_tag   [NumPairs],
    output order_t                 started_all  [  NumCtx],
    output order_t                 started_cross[  NumCtx],
    output order_t                 started_tag  [NumPairs],
    output logic    [NumPairs-1:0] marked,
    output logic    [NumLinks-1:0] hello_marks
);

  // Queued cross-instance merges of each tag that a HELLO has marked. They
  // leave the queue in push order, so a count is enough.
  order_t marked_left     [NumPairs];

  logic   push_taker;
  logic   push_cross;
  order_t started_tag_next[NumPairs];
  order_t queued_now      [NumPairs];
  order_t queued_after    [NumPairs];

  // Count the queued merges of each tag with and without a leave in this
  // cycle, because the leave comes late from the grant
  always_comb begin
    push_taker = push_valid && takes_ctx(push_opcode);
    push_cross = push_taker && is_cross(push_opcode, push_role);
    for (int k = 0; k < NumPairs; k++) begin
      started_tag_next[k] = started_tag[k] + order_t'(leave_tag[k]);
      queued_now[k] = pushed_tag[k] - started_tag[k];
      queued_after[k] = queued_now[k] - 1'b1;
      marked[k] = marked_left[k] != '0;
    end
  end

  // Count takers per context
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NumCtx; c++) begin
        pushed_all[c] <= '0;
        pushed_cross[c] <= '0;
        started_all[c] <= '0;
        started_cross[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (push_taker && push_ctx == ctx_t'(c)) begin
          pushed_all[c] <= pushed_all[c] + 1'b1;
          if (push_cross) begin
            pushed_cross[c] <= pushed_cross[c] + 1'b1;
          end
        end
        if (leave_ctx[c]) begin
          started_all[c] <= started_all[c] + 1'b1;
        end
        if (leave_cross[c]) begin
          started_cross[c] <= started_cross[c] + 1'b1;
        end
      end
    end
  end

  // Count cross-instance merges per link tag and mark them at HELLO
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < NumPairs; k++) begin
        pushed_tag[k]  <= '0;
        started_tag[k] <= '0;
        marked_left[k] <= '0;
      end
    end else begin
      for (int k = 0; k < NumPairs; k++) begin
        if (push_cross && push_pair == pair_t'(k)) begin
          pushed_tag[k] <= pushed_tag[k] + 1'b1;
        end
        started_tag[k] <= started_tag_next[k];
        if (hello[k/NumLinkTags]) begin
          marked_left[k] <= leave_tag[k] ? queued_after[k] : queued_now[k];
        end else if (leave_tag[k] && marked[k]) begin
          marked_left[k] <= marked_left[k] - 1'b1;
        end
      end
    end
  end

  // Report whether a HELLO found queued merges to mark
  always_comb begin
    for (int l = 0; l < NumLinks; l++) begin
      hello_marks[l] = 1'b0;
      for (int t = 0; t < NumLinkTags; t++) begin
        hello_marks[l] |= hello[l] && (leave_tag[l*NumLinkTags+t] ?
            queued_after[l*NumLinkTags+t] != '0 : queued_now[l*NumLinkTags+t] != '0);
      end
    end
  end

endmodule
