// Register file checks

module lsc_regs_checker
  import lsc_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic [              11:0] paddr,
    input logic                      psel,
    input logic                      penable,
    input logic                      pwrite,
    input logic [              31:0] pwdata,
    input logic [               3:0] pstrb,
    input logic                      pready,
    input logic                      pslverr,
    input logic [              31:0] prdata,
    input logic                      irq,
    input logic [     NumCauses-1:0] irq_status,
    input logic [     NumCauses-1:0] irq_enable,
    input logic [$clog2(LogDepth):0] log_level,
    input logic                      log_pop,
    input logic                      log_push,
    input logic [      NumLinks-1:0] link_error,
    input logic                      sched_link_error,
    input logic                      parity_link_error,
    input logic [              15:0] link_count,
    input logic                      link_count_write
);

  localparam int unsigned LevelW = $clog2(LogDepth) + 1;
  localparam logic [LevelW-1:0] LogFull = LevelW'(LogDepth);

  logic [48:0] request;
  logic [48:0] request_q;
  logic        setup_q;
  logic        waiting_q;
  logic        reset_setup_q;
  logic [ 2:0] link_events;
  logic        link_live_q;
  logic [15:0] link_count_q;
  logic [ 2:0] link_events_q;
  logic        link_write_q;
  logic [16:0] link_sum;

  // Remember the previous bus cycle, forgetting a transfer cut by reset
  assign request = {paddr, pwrite, pwdata, pstrb};

  always_ff @(posedge clk) begin
    request_q <= request;
    setup_q   <= rst_n && psel && !penable;
    waiting_q <= rst_n && psel && penable && !pready;
  end

  // Remember an access set up in reset until it ends
  always_ff @(posedge clk) begin
    if (psel && !penable && !rst_n) begin
      reset_setup_q <= 1'b1;
    end else if (!psel || (penable && pready)) begin
      reset_setup_q <= 1'b0;
    end
  end

  // Follow a setup phase with an access phase of the same transfer
  assert property (@(posedge clk) disable iff (!rst_n)
      setup_q |-> psel && penable && request == request_q)
  else $error("apb: setup phase not followed by a matching access phase");

  // Hold a waiting access stable
  assert property (@(posedge clk) disable iff (!rst_n)
      waiting_q |-> psel && penable && request == request_q)
  else $error("apb: access phase changed while waiting");

  // Enter an access only from a setup phase
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
  else $error("apb: penable without psel");

  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && pready |=> !penable)
  else $error("apb: access phase not ended after completion");

  // Stall the bus in reset and in the cycle after
  assert property (@(posedge clk) !rst_n |-> !pready && !pslverr && !irq)
  else $error("apb: bus not held in reset");

  assert property (@(posedge clk) !rst_n |=> !pready && !pslverr && !irq)
  else $error("apb: bus not held in the cycle after reset");

  // End an access set up in reset with an error and no data
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_setup_q && psel && penable && pready |-> pslverr && prdata == '0)
  else $error("apb: access set up in reset was performed");

  // Report errors only in a completing access
  assert property (@(posedge clk) pslverr |-> psel && penable && pready)
  else $error("apb: pslverr outside an access");

  // Drive the interrupt from the enabled causes
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable))
  else $error("regs: irq disagrees with IRQ_STATUS and IRQ_ENABLE");

  // Keep the log level in bounds
  assert property (@(posedge clk) disable iff (!rst_n) log_level <= LogFull)
  else $error("regs: log level %0d above the depth", log_level);

  assert property (@(posedge clk) disable iff (!rst_n)
      log_level == '0 && log_pop && !log_push |=> log_level == '0)
  else $error("regs: pop of an empty log changed the level");

  assert property (@(posedge clk) disable iff (!rst_n) log_level == LogFull && log_push && !log_pop |=> log_level == LogFull)
  else $error("regs: push into a full log changed the level");

  // Count every link error of the cycle, up to one per link and unit
  assign link_events = 3'($countones({link_error, sched_link_error, parity_link_error}));

  always_ff @(posedge clk) begin
    link_live_q   <= rst_n;
    link_count_q  <= link_count;
    link_events_q <= link_events;
    link_write_q  <= link_count_write;
  end

  assign link_sum = {1'b0, link_count_q} + 17'(link_events_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      link_live_q && !link_write_q && !link_sum[16] |-> link_count == link_sum[15:0])
  else $error("regs: CNT_LINK_ERR did not add the link errors of the cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
      link_live_q && link_write_q |-> link_count == 16'(link_events_q))
  else $error("regs: CNT_LINK_ERR write did not keep the errors of its cycle");

  assert property (@(posedge clk) disable iff (!rst_n) link_events != '0 |=> irq_status[CauseLink])
  else $error("regs: link error did not raise the link cause");

endmodule

bind lsc_regs lsc_regs_checker u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .paddr            (paddr),
    .psel             (psel),
    .penable          (penable),
    .pwrite           (pwrite),
    .pwdata           (pwdata),
    .pstrb            (pstrb),
    .pready           (pready),
    .pslverr          (pslverr),
    .prdata           (prdata),
    .irq              (irq),
    .irq_status       (irq_status_q),
    .irq_enable       (irq_enable_q),
    .log_level        (log_level),
    .log_pop          (log_pop),
    .log_push         (commit_bus.valid),
    .link_error       (events.link_error),
    .sched_link_error (events.sched_link_error),
    .parity_link_error(events.parity_link_error),
    .link_count       (counter_q[CntLinkErr]),
    .link_count_write (write && reg_sel == RegCounter && counter_sel == CounterW'(CntLinkErr))
);
