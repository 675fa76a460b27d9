// Cross-instance report proof harness

module lsc_parity_xlink_formal
  import lsc_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
    input logic         [         7:0]                  link_timeout,
    input logic                                         plan_valid,
    input logic         [  NumCtx-1:0]                  plan_active,
    input ctx_link_t    [  NumCtx-1:0]                  plan_xlink,
    input logic                                         open_start,
    input round_t                                       open_round,
    input logic         [  NumCtx-1:0]                  open_active,
    input logic         [  NumCtx-1:0]                  open_entry_valid,
    input entry_t       [  NumCtx-1:0]                  open_entry,
    input logic         [  NumCtx-1:0]                  open_parity_round,
    input logic         [  NumCtx-1:0]                  open_last_round,
    input ctx_link_t    [  NumCtx-1:0]                  open_xlink,
    input logic                                         win_valid,
    input round_t                                       win_round,
    input logic         [  NumCtx-1:0]                  win_active,
    input logic         [  NumCtx-1:0]                  win_parity_round,
    input ctx_link_t    [  NumCtx-1:0]                  win_xlink,
    input logic         [  NumCtx-1:0]                  closed,
    input logic         [  NumCtx-1:0]                  close,
    input logic         [  NumCtx-1:0]                  close_parity,
    input logic         [  NumCtx-1:0]                  close_erased,
    input logic                                         drain,
    input link_report_t [NumLinks-1:0][NumLinkTags-1:0] rx_report,
    input logic         [NumLinks-1:0]                  hello
);

  localparam int unsigned CountW = 6;
  localparam int unsigned PairRounds = (1 << DistW);
  localparam int unsigned RoundsWaiting = 5;

  typedef logic [CountW-1:0] count_t;

  // Unit under proof
  logic         plan_active_u      [  NumCtx];
  ctx_link_t    plan_xlink_u       [  NumCtx];
  logic         open_active_u      [  NumCtx];
  logic         open_entry_valid_u [  NumCtx];
  entry_t       open_entry_u       [  NumCtx];
  logic         open_parity_round_u[  NumCtx];
  logic         open_last_round_u  [  NumCtx];
  ctx_link_t    open_xlink_u       [  NumCtx];
  logic         win_active_u       [  NumCtx];
  logic         win_parity_round_u [  NumCtx];
  ctx_link_t    win_xlink_u        [  NumCtx];
  logic         closed_u           [  NumCtx];
  logic         close_u            [  NumCtx];
  logic         close_parity_u     [  NumCtx];
  logic         close_erased_u     [  NumCtx];
  link_report_t rx_report_u        [NumLinks] [NumLinkTags];
  logic         hello_u            [NumLinks];
  link_report_t tx_report          [NumLinks] [NumLinkTags];
  logic         settle             [  NumCtx];
  logic         settle_par         [  NumCtx];
  logic         settle_value       [  NumCtx];
  logic         settle_erased      [  NumCtx];
  logic         settle_era         [  NumCtx];
  logic         settle_end         [  NumCtx];
  entry_t       settle_entry       [  NumCtx];
  round_t       settle_round       [  NumCtx];
  logic         done               [  NumCtx];
  link_err_t    link_errors;

  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx
    assign plan_active_u[c]       = plan_active[c];
    assign plan_xlink_u[c]        = plan_xlink[c];
    assign open_active_u[c]       = open_active[c];
    assign open_entry_valid_u[c]  = open_entry_valid[c];
    assign open_entry_u[c]        = open_entry[c];
    assign open_parity_round_u[c] = open_parity_round[c];
    assign open_last_round_u[c]   = open_last_round[c];
    assign open_xlink_u[c]        = open_xlink[c];
    assign win_active_u[c]        = win_active[c];
    assign win_parity_round_u[c]  = win_parity_round[c];
    assign win_xlink_u[c]         = win_xlink[c];
    assign closed_u[c]            = closed[c];
    assign close_u[c]             = close[c];
    assign close_parity_u[c]      = close_parity[c];
    assign close_erased_u[c]      = close_erased[c];
  end

  for (genvar l = 0; l < NumLinks; l++) begin : g_link
    assign hello_u[l] = hello[l];
    for (genvar t = 0; t < NumLinkTags; t++) begin : g_tag
      assign rx_report_u[l][t] = rx_report[l][t];
    end
  end

  lsc_parity_xlink u_xlink (
      .clk              (clk),
      .rst_n            (rst_n),
      .link_timeout     (link_timeout),
      .plan_valid       (plan_valid),
      .plan_active      (plan_active_u),
      .plan_xlink       (plan_xlink_u),
      .open_start       (open_start),
      .open_round       (open_round),
      .open_active      (open_active_u),
      .open_entry_valid (open_entry_valid_u),
      .open_entry       (open_entry_u),
      .open_parity_round(open_parity_round_u),
      .open_last_round  (open_last_round_u),
      .open_xlink       (open_xlink_u),
      .win_valid        (win_valid),
      .win_round        (win_round),
      .win_active       (win_active_u),
      .win_parity_round (win_parity_round_u),
      .win_xlink        (win_xlink_u),
      .closed           (closed_u),
      .close            (close_u),
      .close_parity     (close_parity_u),
      .close_erased     (close_erased_u),
      .drain            (drain),
      .rx_report        (rx_report_u),
      .hello            (hello_u),
      .tx_report        (tx_report),
      .settle           (settle),
      .settle_par       (settle_par),
      .settle_value     (settle_value),
      .settle_erased    (settle_erased),
      .settle_era       (settle_era),
      .settle_end       (settle_end),
      .settle_entry     (settle_entry),
      .settle_round     (settle_round),
      .done             (done),
      .link_errors      (link_errors)
  );

  // Start in reset
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    m_start_in_reset : assume (!first_cycle || !rst_n);
  end

  // Pair context 0 alone, on east tag 0, so that every report of that tag is
  // one that its pairings may claim
  logic plan_ok;

  always_comb begin
    plan_ok = !plan_active[0] || (plan_xlink[0].role == RoleLocal)
        || (!plan_xlink[0].link_west && (plan_xlink[0].tag == '0));
    for (int c = 1; c < NumCtx; c++) begin
      plan_ok &= !plan_active[c] || (plan_xlink[c].role == RoleLocal);
    end
  end

  always_comb begin
    m_one_pairing : assume (plan_ok);
  end

  // Pairing of context 0, as the unit holds it
  logic run;
  logic owner;
  logic epoch;
  logic starts;

  assign run    = u_xlink.pair_run[0];
  assign owner  = u_xlink.pair_owner[0];
  assign epoch  = u_xlink.pair_epoch[0];
  assign starts = u_xlink.new_pair[0];

  // Reports of the running owner pairing's epoch, and rounds opened for it
  logic   report_now;
  logic   round_now;
  count_t reports_left;
  count_t rounds_left;
  count_t rounds_opened;
  logic   par_given;

  assign report_now = run && owner && rx_report[LinkEast][0].valid
      && (rx_report[LinkEast][0].epoch == epoch);
  assign round_now = open_start && open_active[0]
      && (open_entry_valid[0] || open_xlink[0].split_round) && (open_xlink[0].role == RoleOwner);

  always_ff @(posedge clk) begin
    if (!rst_n || starts) begin
      reports_left  <= '0;
      rounds_left   <= '0;
      rounds_opened <= '0;
      par_given     <= 1'b0;
    end else begin
      reports_left <= reports_left + count_t'(report_now && (reports_left != '1))
          - count_t'(settle[0] && !settle_erased[0]);
      rounds_left <= rounds_left + count_t'(round_now) - count_t'(settle[0]);
      rounds_opened <= rounds_opened + count_t'(round_now);
      par_given <= !settle[0] && (par_given || settle_par[0]);
    end
  end

  // Open no more rounds in a pairing than a merge of the longest distance
  // and its split, and let no more wait than the read-out timers allow
  always_comb begin
    m_round_limits :
    assume (!round_now || ((rounds_opened < count_t'(PairRounds))
        && (rounds_left < count_t'(RoundsWaiting))));
  end

  // Use each report for one round at most, since a clean round needs one
  always_comb begin
    a_report_once :
    assert (!rst_n || !settle[0] || settle_erased[0] || (reports_left != '0) || report_now);
  end

  // Settle a round only once it has begun, and once
  always_comb begin
    a_settle_begun : assert (!rst_n || !settle[0] || (rounds_left != '0));
  end

  // Give the combined parity of a round at most once
  always_comb begin
    a_partial_once : assert (!rst_n || !settle_par[0] || !par_given);
  end

  // Reach the cases that the proofs cover
  always_comb begin
    c_clean_settle : cover (rst_n && settle[0] && !settle_erased[0] && settle_par[0]);
  end

  always_comb begin
    c_settle_after_partial : cover (rst_n && settle[0] && par_given);
  end

  always_comb begin
    c_owner_done : cover (rst_n && done[0] && owner);
  end

endmodule
