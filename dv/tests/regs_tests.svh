// Register, header and reset tests

`include "regs_table.svh"

// Register bus access

string regs_test_name = "";

function automatic string regs_inst_name(int inst);
  return inst == 0 ? "a" : "b";
endfunction

task automatic regs_note(string message);
  $display("[%0d] %s: %s", cycle, regs_test_name, message);
endtask

task automatic regs_fail(string message);
  fail(message);
endtask

// Serve register accesses from one forked process per instance. Every test
// reaches the bus models through these two processes, so that Verilator builds
// their code once instead of inlining it at each of several hundred call sites.
bit regs_bus_write[2];
bit [11:0] regs_bus_addr[2];
bit [31:0] regs_bus_wdata[2];
bit [3:0] regs_bus_strb[2];
logic [31:0] regs_bus_rdata[2];
bit regs_bus_err[2];
longint regs_bus_cycle[2];
int regs_bus_requests_a;
int regs_bus_requests_b;
int regs_bus_served_a;
int regs_bus_served_b;

task automatic regs_bus_server(int inst);
  forever begin
    logic [31:0] rdata;
    logic err;

    // Wait on scalars, because Verilator does not wake a wait on an array
    // element chosen by a task argument
    if (inst == 0) wait (regs_bus_requests_a != regs_bus_served_a);
    else wait (regs_bus_requests_b != regs_bus_served_b);
    if (inst == 0) begin
      if (regs_bus_write[inst])
        apb_a.write(regs_bus_addr[inst], regs_bus_wdata[inst], regs_bus_strb[inst], err);
      else apb_a.read(regs_bus_addr[inst], rdata, err);
    end else begin
      if (regs_bus_write[inst])
        apb_b.write(regs_bus_addr[inst], regs_bus_wdata[inst], regs_bus_strb[inst], err);
      else apb_b.read(regs_bus_addr[inst], rdata, err);
    end

    // The access ends at this rising edge, so cycle still holds its number
    regs_bus_cycle[inst] = cycle;
    regs_bus_rdata[inst] = rdata;
    regs_bus_err[inst]   = err === 1'b1;
    if (inst == 0) regs_bus_served_a++;
    else regs_bus_served_b++;
  end
endtask

task automatic regs_bus(int inst, bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
                        output logic [31:0] rdata, output bit err);
  regs_bus_write[inst] = write;
  regs_bus_addr[inst]  = addr;
  regs_bus_wdata[inst] = wdata;
  regs_bus_strb[inst]  = strb;
  if (inst == 0) begin
    regs_bus_requests_a++;
    wait (regs_bus_served_a == regs_bus_requests_a);
  end else begin
    regs_bus_requests_b++;
    wait (regs_bus_served_b == regs_bus_requests_b);
  end
  rdata = regs_bus_rdata[inst];
  err   = regs_bus_err[inst];
endtask

task automatic regs_write(int inst, bit [11:0] addr, bit [31:0] data, bit [3:0] strb,
                          output bit err);
  logic [31:0] unused;
  regs_bus(inst, 1, addr, data, strb, unused, err);
endtask

task automatic regs_read(int inst, bit [11:0] addr, output logic [31:0] data, output bit err);
  regs_bus(inst, 0, addr, 0, 0, data, err);
endtask

// Write and expect the given pslverr
task automatic regs_write_check(int inst, bit [11:0] addr, bit [31:0] data, bit [3:0] strb,
                                bit expect_err, string what);
  bit err;
  regs_write(inst, addr, data, strb, err);
  if (err !== expect_err)
    regs_fail($sformatf(
              "%s: write 0x%08h strobes %b to 0x%03h of %s gave pslverr %0b, expected %0b",
              what,
              data,
              strb,
              addr,
              regs_inst_name(
                  inst
              ),
              err,
              expect_err
              ));
endtask

task automatic regs_set(int inst, bit [11:0] addr, bit [31:0] data);
  regs_write_check(inst, addr, data, 4'hF, 0, "set");
endtask

task automatic regs_get(int inst, bit [11:0] addr, output bit [31:0] data);
  logic [31:0] raw;
  bit err;
  regs_read(inst, addr, raw, err);
  if (err || $isunknown(raw))
    regs_fail($sformatf(
              "read of 0x%03h of %s gave pslverr %0b and data 0x%08h",
              addr,
              regs_inst_name(
                  inst
              ),
              err,
              raw
              ));
  data = raw;
endtask

// Read and compare under a mask
task automatic regs_expect(int inst, bit [11:0] addr, bit [31:0] expected, bit [31:0] mask,
                           string what);
  logic [31:0] raw;
  bit err;
  regs_read(inst, addr, raw, err);
  if (err)
    regs_fail($sformatf("%s: read of 0x%03h of %s gave pslverr", what, addr, regs_inst_name(inst)));
  else if ((raw & mask) !== (expected & mask))
    regs_fail($sformatf(
              "%s: 0x%03h of %s read 0x%08h, expected 0x%08h under mask 0x%08h",
              what,
              addr,
              regs_inst_name(
                  inst
              ),
              raw,
              expected,
              mask
              ));
endtask

// Check every register against its reset value
task automatic regs_check_reset_values(int inst, string what);
  for (int index = 0; index < RegCount; index++) begin
    reg_info_t info = reg_info(index);
    regs_expect(inst, info.addr, info.reset_value, 32'hFFFF_FFFF, {what, " ", info.name});
  end
endtask

// Read every listed register
task automatic regs_dump(int inst, output bit [31:0] values[RegCount]);
  for (int index = 0; index < RegCount; index++)
    regs_get(inst, reg_info(index).addr, values[index]);
endtask

// Instruction push model

int push_level;
int push_conds;
int push_refused;
int push_reason;

task automatic push_model_clear();
  push_level   = 0;
  push_conds   = 0;
  push_refused = 0;
  push_reason  = 0;
endtask

task automatic push_raw(int inst, bit [63:0] instr, output bit err);
  regs_write_check(inst, RegAddrInstrLo, instr[31:0], 4'hF, 0, "instruction low word");
  regs_write(inst, RegAddrInstrHi, instr[63:32], 4'hF, err);
endtask

// Push and check the outcome against the model
task automatic push_expect(int inst, bit [63:0] instr, int reason, string what);
  bit err;
  bit [3:0] opcode = instr[63:60];
  int id = instr[51:44];
  bit [31:0] outcome_before;
  bit [31:0] irq_status;
  bit tracked = opcode inside {OpMergeZz, OpMergeXx, OpSplit, OpMeasure};

  if (tracked) regs_get(inst, RegAddrOutcome + 12'(4 * id), outcome_before);
  push_raw(inst, instr, err);
  if (err !== (reason != 0))
    regs_fail(
        $sformatf(
        "%s: push 0x%016h gave pslverr %0b, expected refusal reason %0d", what, instr, err, reason
        ));

  if (reason != 0) begin
    push_refused++;
    push_reason = reason;
  end else begin
    push_level++;
    if (opcode == OpCond) push_conds++;
  end
  regs_expect(inst, RegAddrQueue, {
              13'b0, 3'(push_reason), 3'b0, 5'(push_conds), 1'b0, 7'(push_level)}, 32'hFFFF_FFFF, {
              what, ", QUEUE"});
  regs_expect(inst, RegAddrCntPushRefused, push_refused, 32'hFFFF_FFFF, {what, ", CNT_PUSH_REFUSED"
              });
  regs_get(inst, RegAddrIrqStatus, irq_status);
  if (irq_status[IrqQueue] != (reason != 0))
    regs_fail(
        $sformatf(
        "%s: queue cause is %0b after a push with reason %0d", what, irq_status[IrqQueue], reason));
  if (irq_status[IrqQueue]) regs_set(inst, RegAddrIrqStatus, 32'(1 << IrqQueue));

  if (tracked)
    regs_expect(inst, RegAddrOutcome + 12'(4 * id), reason == 0 ? 32'h1 : outcome_before, 32'h3, {
                what, ", OUTCOME in flight"});
endtask

// Planned pushes, run in order by one loop
typedef struct {
  logic [63:0] instr;
  int reason;
  string what;
} push_step_t;

push_step_t push_plan[$];

function automatic void push_step(logic [63:0] instr, int reason, string what);
  push_step_t step;
  step.instr  = instr;
  step.reason = reason;
  step.what   = what;
  push_plan.push_back(step);
endfunction

task automatic push_run_plan(int inst);
  foreach (push_plan[index])
    push_expect(inst, push_plan[index].instr, push_plan[index].reason, push_plan[index].what);
  push_plan.delete();
endtask

`include "regs_run.svh"
`include "regs_basic.svh"
`include "regs_irq.svh"
`include "regs_reset.svh"
`include "regs_flow.svh"

// The header check needs its C file in the build, which also defines
// REGS_HEADER_C
`ifdef REGS_HEADER_C
`include "regs_header.svh"
`else
task automatic regs_header_test();
  regs_fail("the build has no dv/tests/regs_header.c and no REGS_HEADER_C define");
endtask
`endif

// Start the helper processes that run beside every test
task automatic regs_start_helpers();
  for (int inst = 0; inst < 2; inst++) begin
    fork
      automatic int side = inst;
      regs_bus_server(side);
      regs_traffic_readout(side);
      regs_traffic_records(side);
    join_none
  end
endtask

// Name the test and start its helpers
task automatic regs_begin(input string name);
  regs_test_name = name;
  regs_start_helpers();
endtask

// Dispatch
`LSC_TEST("regs_reset_values", begin regs_begin("regs_reset_values"); regs_reset_values_test(); end)
`LSC_TEST("regs_access", begin regs_begin("regs_access"); regs_access_test(); end)
`LSC_TEST("regs_push_refusal", begin regs_begin("regs_push_refusal"); regs_push_refusal_test(); end)
`LSC_TEST("regs_irq", begin regs_begin("regs_irq"); regs_irq_test(); end)
`LSC_TEST("regs_log", begin regs_begin("regs_log"); regs_log_test(); end)
`LSC_TEST("reset_first_access",
          begin regs_begin("reset_first_access"); reset_first_access_test(); end)
`LSC_TEST("reset_apb_held", begin regs_begin("reset_apb_held"); reset_apb_held_test(); end)
`LSC_TEST("reset_outputs", begin regs_begin("reset_outputs"); reset_outputs_test(); end)
`LSC_TEST("reset_mid_traffic", begin regs_begin("reset_mid_traffic"); reset_mid_traffic_test(); end)
`LSC_TEST("reset_random_start",
          begin regs_begin("reset_random_start"); reset_random_start_test(); end)
`LSC_TEST("frame_s_gate", begin regs_begin("frame_s_gate"); frame_s_gate_test(); end)
`LSC_TEST("ffwd_arm_timing", begin regs_begin("ffwd_arm_timing"); ffwd_arm_timing_test(); end)
`LSC_TEST("session_stale_record",
          begin regs_begin("session_stale_record"); session_stale_record_test(); end)
`LSC_TEST("regs_shadow", begin regs_begin("regs_shadow"); regs_shadow_test(); end)
`LSC_TEST("regs_map_window", begin regs_begin("regs_map_window"); regs_map_window_test(); end)
`LSC_TEST("regs_counters", begin regs_begin("regs_counters"); regs_counters_test(); end)
`LSC_TEST("erasure_late_round",
          begin regs_begin("erasure_late_round"); erasure_late_round_test(); end)
`LSC_TEST("push_at_commit", begin regs_begin("push_at_commit"); push_at_commit_test(); end)
`LSC_TEST("regs_header", begin regs_begin("regs_header"); regs_header_test(); end)
