// Decoder register checks

module lsc_dec_regs_checker
  import lsc_dec_pkg::*;
#(
    parameter int unsigned NumCounters = 10
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic       [         11:0] paddr,
    input logic                       psel,
    input logic                       penable,
    input logic                       pwrite,
    input logic       [         31:0] pwdata,
    input logic       [          3:0] pstrb,
    input logic                       pready,
    input logic                       pslverr,
    input logic       [         31:0] prdata,
    input logic                       irq,
    input logic       [          3:0] reg_kind,
    input logic                       write,
    input logic                       read,
    input logic                       error,
    input logic                       range_error,
    input logic                       refused,
    input logic       [          3:0] strb,
    input logic       [NumCauses-1:0] irq_status,
    input logic       [NumCauses-1:0] irq_enable,
    input logic       [NumCauses-1:0] causes,
    input logic       [ CounterW-1:0] counter_value[NumCounters],
    input logic                       counter_inc  [NumCounters],
    input logic       [ CounterW-1:0] max_decode,
    input win_count_t                 commit_layers,
    input win_count_t                 buffer_layers,
    input logic                       cfg_flush,
    input logic                       graph_write,
    input logic                       graph_bank,
    input logic       [ NumBanks-1:0] bank_in_use,
    input logic                       swap_request,
    input op_id_t                     op_addr,
    input logic                       op_write,
    input logic                       asym
);

  localparam logic [3:0] KindNone = 4'd0;
  localparam logic [3:0] KindCtrl = 4'd2;
  localparam logic [3:0] KindIrqStatus = 4'd4;
  localparam logic [3:0] KindGraphData2 = 4'd9;
  localparam logic [3:0] KindGraphSwap = 4'd10;
  localparam logic [3:0] KindOpData = 4'd12;
  localparam logic [3:0] KindCounter = 4'd13;
  localparam int unsigned NumKinds = 15;

  logic [48:0] request;
  logic [48:0] request_q;
  logic        setup_q;
  logic        live_q;

  // Remember the previous bus cycle
  assign request = {paddr, pwrite, pwdata, pstrb};

  always_ff @(posedge clk) begin
    request_q <= request;
    setup_q   <= rst_n && psel && !penable;
    live_q    <= rst_n;
  end

  // Follow a setup phase with an access phase of the same transfer
  assert property (@(posedge clk) disable iff (!rst_n)
      setup_q |-> psel && penable && request == request_q)
  else $error("dec apb: setup phase not followed by a matching access phase");

  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
  else $error("dec apb: penable without psel");

  // Hold the bus off in reset and in the cycle in which it ends
  assert property (@(posedge clk) !rst_n |-> !pready && !pslverr && !irq)
  else $error("dec regs: bus or interrupt active in reset");

  assert property (@(posedge clk) !rst_n |=> !pready && !pslverr && !irq)
  else $error("dec regs: bus or interrupt active in the cycle reset ends");

  // Complete every access out of reset at once
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && live_q |-> pready)
  else $error("dec regs: wait state outside reset");

  // Report errors only in a completing access, and read data only in a read
  assert property (@(posedge clk) pslverr |-> psel && penable && pready)
  else $error("dec regs: pslverr outside an access");

  assert property (@(posedge clk) disable iff (!rst_n) !(read && !error) |-> prdata == '0)
  else $error("dec regs: read data outside a read");

  // Answer unlisted addresses and writes out of range with an error
  assert property (@(posedge clk) disable iff (!rst_n)
      (read || write) && reg_kind == KindNone |-> pslverr)
  else $error("dec regs: unlisted address completed without an error");

  assert property (@(posedge clk) disable iff (!rst_n) write && range_error |-> pslverr)
  else $error("dec regs: write out of range completed without an error");

  // Keep the window configuration in the specification's range
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_layers >= 1 && commit_layers <= win_count_t'(MaxCommit)
      && buffer_layers >= 1 && buffer_layers <= win_count_t'(MaxBuffer)
      && commit_layers + buffer_layers <= win_count_t'(MaxWindow))
  else $error("dec regs: window configuration out of range");

  assert property (@(posedge clk) disable iff (!rst_n) cfg_flush |-> write && reg_kind == KindCtrl)
  else $error("dec regs: flush without a CTRL write");

  // Never write a bank in use, and count every refusal
  assert property (@(posedge clk) disable iff (!rst_n) graph_write |-> !bank_in_use[graph_bank])
  else $error("dec regs: graph write to a bank in use");

  assert property (@(posedge clk) disable iff (!rst_n) refused |-> pslverr && !graph_write)
  else $error("dec regs: refused graph write not answered with an error");

  // Follow IRQ_STATUS and IRQ_ENABLE one cycle later
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && live_q |-> irq == $past(
      |(irq_status & irq_enable)
  ))
  else $error("dec regs: irq does not follow IRQ_STATUS and IRQ_ENABLE");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && causes != '0 |=> (irq_status & $past(
      causes
  )) == $past(
      causes
  ))
  else $error("dec regs: an event did not raise its cause");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !(write && reg_kind == KindIrqStatus) |=> (irq_status & $past(
      irq_status
  )) == $past(
      irq_status
  ))
  else $error("dec regs: a cause cleared without a write");

  // Count each event once and stop at the top
  logic [NumCounters-1:0][CounterW-1:0] counters;
  logic [NumCounters-1:0]               counted;

  always_comb begin
    for (int c = 0; c < NumCounters; c++) begin
      counters[c] = counter_value[c];
      counted[c]  = counter_inc[c];
    end
  end

  for (genvar c = 0; c < NumCounters; c++) begin : g_counter
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && counters[c] != '1 && counted[c] |=> counters[c] == $past(
        counters[c]
    ) + 1)
    else $error("dec regs: counter %0d did not count its event", c);

    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && (!counted[c] || counters[c] == '1) |=> $stable(
        counters[c]
    ))
    else $error("dec regs: counter %0d changed without an event", c);
  end

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |=> max_decode >= $past(max_decode))
  else $error("dec regs: MAX_DECODE went down");

  // Step the operation table address on each OP_DATA write
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && op_write |=> op_addr == $past(
      op_addr
  ) + 1'b1)
  else $error("dec regs: OP_ADDR did not step after an OP_DATA write");

  // Cover points of the test plan
  for (genvar k = 1; k < NumKinds; k++) begin : g_kind
    c_read_kind :
    cover property (@(posedge clk) disable iff (!rst_n) read && reg_kind == 4'(k));

    c_write_kind :
    cover property (@(posedge clk) disable iff (!rst_n) write && reg_kind == 4'(k));

    for (genvar b = 0; b < 4; b++) begin : g_strobe
      c_strobe_alone :
      cover property (@(posedge clk) disable iff (!rst_n)
          write && reg_kind == 4'(k) && strb == 4'(1 << b));
    end
  end

  c_unlisted_access :
  cover property (@(posedge clk) disable iff (!rst_n) (read || write) && reg_kind == KindNone);

  c_ctrl_out_of_range :
  cover property (@(posedge clk) disable iff (!rst_n) write && reg_kind == KindCtrl && range_error);

  c_ctrl_flush :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_flush);

  c_graph_refused :
  cover property (@(posedge clk) disable iff (!rst_n) refused);

  c_graph_written :
  cover property (@(posedge clk) disable iff (!rst_n) write && reg_kind == KindGraphData2 && !error);

  c_swap_requested :
  cover property (@(posedge clk) disable iff (!rst_n) swap_request);

  c_op_written :
  cover property (@(posedge clk) disable iff (!rst_n) write && reg_kind == KindOpData && !error);

  c_op_address_wraps :
  cover property (@(posedge clk) disable iff (!rst_n) op_write && op_addr == '1);

  c_counter_write :
  cover property (@(posedge clk) disable iff (!rst_n) write && reg_kind == KindCounter);

  c_swap_read_pending :
  cover property (@(posedge clk) disable iff (!rst_n) read && reg_kind == KindGraphSwap && prdata[31]);

  c_asym_counted :
  cover property (@(posedge clk) disable iff (!rst_n) asym);

  for (genvar c = 0; c < NumCauses; c++) begin : g_cause
    c_cause_raised :
    cover property (@(posedge clk) disable iff (!rst_n) causes[c]);

    c_irq_enable_alone :
    cover property (@(posedge clk) disable iff (!rst_n) irq && irq_enable == NumCauses'(1 << c));

    c_cause_clear_with_event :
    cover property (@(posedge clk) disable iff (!rst_n)
        write && reg_kind == KindIrqStatus && strb[0] && pwdata[c] && causes[c]);
  end

  // Accesses set up as reset ends and held over a reset
  logic reset_q;

  always_ff @(posedge clk) begin
    reset_q <= !rst_n;
  end

  c_setup_as_reset_ends :
  cover property (@(posedge clk) rst_n && reset_q && psel && !penable);

  c_access_held_over_reset :
  cover property (@(posedge clk) !rst_n && psel && penable);

endmodule

bind lsc_dec_regs lsc_dec_regs_checker u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .paddr        (paddr),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .pwdata       (pwdata),
    .pstrb        (pstrb),
    .pready       (pready),
    .pslverr      (pslverr),
    .prdata       (prdata),
    .irq          (irq),
    .reg_kind     (reg_sel),
    .write        (write),
    .read         (read),
    .error        (error),
    .range_error  (range_error),
    .refused      (refused),
    .strb         (strb),
    .irq_status   (irq_status_q),
    .irq_enable   (irq_enable_q),
    .causes       (causes),
    .counter_value(counter_q),
    .counter_inc  (counter_inc),
    .max_decode   (max_decode_q),
    .commit_layers(cfg.commit_layers),
    .buffer_layers(cfg.buffer_layers),
    .cfg_flush    (cfg.flush),
    .graph_write  (gwr.wr_valid),
    .graph_bank   (gwr.wr_bank),
    .bank_in_use  (gwr.bank_in_use),
    .swap_request (gwr.swap_valid),
    .op_addr      (op_addr_q),
    .op_write     (write_ok && reg_sel == RegOpData),
    .asym         (gwr.asym)
);
