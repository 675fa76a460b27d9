// Register tests

// Read every listed register against its reset value
task automatic check_reset_values();
  foreach (reg_table[index]) begin
    logic [31:0] data;
    reg_read(reg_table[index].offset, data);
    if (data !== reg_table[index].reset)
      fail($sformatf(
           "%s reads %08h after reset, expected %08h",
           reg_table[index].name,
           data,
           reg_table[index].reset
           ));
  end
endtask

// Expect pslverr on every offset that the table does not list
task automatic check_unlisted(input int samples);
  logic [11:0] offsets[$];
  for (int offset = 'h030; offset < 'h040; offset += 4) offsets.push_back(12'(offset));
  offsets.push_back(12'h06C);
  offsets.push_back(12'h070);
  offsets.push_back(12'hFFC);
  offsets.push_back(12'h002);
  offsets.push_back(12'h005);
  repeat (samples) begin
    logic [11:0] offset;
    bit listed;
    offset = 12'($urandom_range(12'hFFF));
    listed = 0;
    foreach (reg_table[index]) if (reg_table[index].offset == offset) listed = 1;
    if (!listed) offsets.push_back(offset);
  end
  foreach (offsets[index]) begin
    reg_check_err(offsets[index], 1);
    reg_write_expect(offsets[index], $urandom, 4'hF, 1);
  end
endtask

`LSC_DEC_TEST("regs_reset_values",
              begin
  note("reset value of every register");
  check_reset_values();
  note("unlisted offsets complete with pslverr");
  check_unlisted(24);
  note("registers after the unlisted accesses");
  check_reset_values();
end)

// Write and read back every read-write register
`LSC_DEC_TEST("regs_access",
              begin
  logic [31:0] value;
  note("CTRL over its legal range");
  for (int commit = 1; commit <= 16; commit++) begin
    int buffer;
    buffer = $urandom_range(16, 1);
    reg_write(RegCtrl, {19'h0, 5'(buffer), 3'($urandom_range(7)), 5'(commit)});
    reg_check(RegCtrl, {19'h0, 5'(buffer), 3'h0, 5'(commit)});
  end
  set_ctrl(16, 16);
  reg_check(RegCtrl, 32'h0000_1010);
  set_ctrl(1, 1);
  reg_check(RegCtrl, 32'h0000_0101);

  note("FLUSH reads 0");
  reg_write(RegCtrl, 32'h0001_0404);
  reg_check(RegCtrl, 32'h0000_0404);

  note("IRQ_ENABLE, GRAPH_ADDR, GRAPH_DATA and OP_ADDR with random values");
  repeat (16) begin
    value = $urandom;
    reg_write(RegIrqEnable, value);
    reg_check(RegIrqEnable, value & 32'h1F);
    value = $urandom;
    reg_write(RegGraphAddr, value);
    reg_check(RegGraphAddr, value & 32'h7FF);
    value = $urandom;
    reg_write(RegGraphData0, value);
    reg_check(RegGraphData0, value & 32'h1FFF);
    value = $urandom;
    reg_write(RegGraphData1, value);
    reg_check(RegGraphData1, value);
    value = $urandom;
    reg_write(RegOpAddr, value);
    reg_check(RegOpAddr, value & 32'hFF);
  end
  reg_write(RegIrqEnable, 0);

  note("GRAPH_DATA2 stores the entry and steps the slot, wrapping within the bank");
  reg_write(RegGraphAddr, 32'h0000_07FE);
  for (int step = 0; step < 3; step++) begin
    value = $urandom;
    reg_write(RegGraphData0, 0);
    reg_write(RegGraphData1, 0);
    reg_write(RegGraphData2, value);
    reg_check(RegGraphData2, value);
  end
  reg_check(RegGraphAddr, 32'h0000_0401);
  reg_write(RegGraphAddr, 32'h0000_03FF);
  reg_write(RegGraphData2, 0);
  reg_check(RegGraphAddr, 32'h0000_0000);

  note("OP_DATA stores the entry at OP_ADDR and steps OP_ADDR");
  reg_write(RegOpAddr, 32'd254);
  for (int step = 0; step < 4; step++)
    reg_write(RegOpData, {23'h0, 1'(step), 3'h7, 5'(step + 3)});
  reg_check(RegOpAddr, 32'd2);
  for (int step = 0; step < 4; step++) begin
    reg_write(RegOpAddr, 32'((254 + step) % 256));
    reg_check(RegOpData, {23'h0, 1'(step), 3'h0, 5'(step + 3)});
  end
  reg_write(RegOpAddr, 32'd17);
  reg_check(RegOpData, 32'h0);

  note("GRAPH_SWAP reads back its round and bank, with bit 31 while pending");
  reg_write(RegGraphSwap, 32'hFFFF_1234);
  reg_check(RegGraphSwap, 32'h8001_1234);
  reg_check(RegStatus, 32'h0000_1000, 32'h0000_1F00);
  wait_cycles(5200);
  note("after its check the swap still waits for a layer of round 0x1234 or later");
  reg_check(RegGraphSwap, 32'h8001_1234);
  reg_check(RegStatus, 32'h0000_1000, 32'h0000_1C00);
  drain_outputs();
end)

// Write every entry of a bank empty. After power-up the RAMs hold anything,
// and a swap check reads the listings of every entry, so a bank is cleared
// before a test swaps to it.
task automatic clear_bank(bit bank);
  note($sformatf("writing bank %0d empty", bank));
  reg_write(RegGraphAddr, {21'h0, bank, 10'h0});
  reg_write(RegGraphData0, 0);
  reg_write(RegGraphData1, 0);
  for (int slot = 0; slot < NumSlots; slot++) reg_write(RegGraphData2, 0);
endtask

// Byte strobes
`LSC_DEC_TEST("regs_strobes",
              begin
  note("CTRL byte by byte");
  reg_write_expect(RegCtrl, 32'h0000_0909, 4'b0001, 0);
  reg_check(RegCtrl, 32'h0000_0409);
  reg_write_expect(RegCtrl, 32'h0000_0707, 4'b0010, 0);
  reg_check(RegCtrl, 32'h0000_0709);
  reg_write_expect(RegCtrl, 32'hFFFF_0000, 4'b1100, 0);
  reg_check(RegCtrl, 32'h0000_0709);
  reg_write_expect(RegCtrl, 32'h0000_0000, 4'b0000, 0);
  reg_check(RegCtrl, 32'h0000_0709);

  note("a strobed byte that makes CTRL illegal is refused");
  reg_write_expect(RegCtrl, 32'h0000_1100, 4'b0010, 1);
  reg_check(RegCtrl, 32'h0000_0709);
  reg_write_expect(RegCtrl, 32'h0000_0000, 4'b0001, 1);
  reg_check(RegCtrl, 32'h0000_0709);
  reg_write_expect(RegCtrl, 32'h0000_0000, 4'b0010, 1);
  reg_check(RegCtrl, 32'h0000_0709);
  reg_write_expect(RegCtrl, 32'h0001_0000, 4'b0110, 1);
  reg_check(RegCtrl, 32'h0000_0709);

  note("GRAPH_DATA1, GRAPH_ADDR and IRQ_ENABLE byte by byte");
  reg_write(RegGraphData1, 32'h0000_0000);
  for (int lane = 0; lane < 4; lane++) begin
    logic [31:0] expected;
    expected = '0;
    for (int upto = 0; upto <= lane; upto++) expected[8*upto+:8] = 8'hA0 + 8'(upto);
    reg_write_expect(RegGraphData1, 32'hA3A2_A1A0, 4'(1 << lane), 0);
    reg_check(RegGraphData1, expected);
  end
  reg_write_expect(RegGraphAddr, 32'h0000_0523, 4'b0010, 0);
  reg_check(RegGraphAddr, 32'h0000_0500);
  reg_write_expect(RegGraphAddr, 32'h0000_0623, 4'b0001, 0);
  reg_check(RegGraphAddr, 32'h0000_0523);
  reg_write_expect(RegIrqEnable, 32'h0000_001F, 4'b1110, 0);
  reg_check(RegIrqEnable, 32'h0);
  reg_write_expect(RegIrqEnable, 32'h0000_0015, 4'b0001, 0);
  reg_check(RegIrqEnable, 32'h15);
  reg_write(RegIrqEnable, 0);

  note("OP_ADDR and GRAPH_SWAP by bytes");
  reg_write_expect(RegOpAddr, 32'h0000_0042, 4'b0001, 0);
  reg_check(RegOpAddr, 32'h42);
  reg_write_expect(RegOpAddr, 32'h0000_0099, 4'b1110, 0);
  reg_check(RegOpAddr, 32'h42);
  reg_write_expect(RegGraphSwap, 32'h0001_5678, 4'b0011, 0);
  reg_check(RegGraphSwap, 32'h0000_5678, 32'h0001_FFFF);
  drain_outputs();
end)

// pslverr cases, each of which changes nothing
`LSC_DEC_TEST("regs_errors",
              begin
  logic [31:0] data;
  note("CTRL out of range");
  set_ctrl(5, 3);
  reg_write_expect(RegCtrl, {19'h0, 5'd4, 3'h0, 5'd0}, 4'hF, 1);
  reg_write_expect(RegCtrl, {19'h0, 5'd0, 3'h0, 5'd4}, 4'hF, 1);
  reg_write_expect(RegCtrl, {19'h0, 5'd0, 3'h0, 5'd16}, 4'hF, 1);
  reg_write_expect(RegCtrl, {15'h0, 1'b1, 3'h0, 5'd0, 3'h0, 5'd5}, 4'hF, 1);
  reg_write_expect(RegCtrl, {19'h0, 5'd4, 3'h0, 5'd17}, 4'hF, 1);
  reg_write_expect(RegCtrl, {19'h0, 5'd4, 3'h0, 5'd31}, 4'hF, 1);
  reg_write_expect(RegCtrl, {19'h0, 5'd17, 3'h0, 5'd4}, 4'hF, 1);
  reg_write_expect(RegCtrl, {19'h0, 5'd31, 3'h0, 5'd1}, 4'hF, 1);
  reg_write_expect(RegCtrl, 32'h0001_0000, 4'hF, 1);
  reg_check(RegCtrl, 32'h0000_0305);

  note("writes to read-only registers");
  foreach (reg_table[index])
  if (reg_table[index].read_only) begin
    reg_write_expect(reg_table[index].offset, 32'hFFFF_FFFF, 4'hF, 1);
    reg_check(reg_table[index].offset, reg_table[index].reset);
  end

  note("unlisted offsets");
  check_unlisted(8);

  note("graph writes to a bank named by a pending swap");
  clear_bank(1);
  reg_write(RegGraphSwap, 32'h0001_0100);
  reg_write(RegGraphAddr, 32'h0000_0405);
  reg_write(RegGraphData0, 32'h1);
  reg_write(RegGraphData1, 32'h0);
  reg_write_expect(RegGraphData2, 32'h0, 4'hF, 1);
  reg_check(RegGraphAddr, 32'h0000_0405);
  reg_check(RegCntGraphRefused, 32'd1);
  reg_check(RegIrqStatus, 32'h08);

  note("the other bank takes the write");
  reg_write(RegGraphAddr, 32'h0000_0005);
  reg_write_expect(RegGraphData2, 32'h0, 4'hF, 0);
  reg_check(RegGraphAddr, 32'h0000_0006);

  note("graph writes to bank 1 after the check, while the swap waits for its round");
  wait_cycles(5200);
  reg_check(RegStatus, 32'h0000_1000, 32'h0000_1C00);
  reg_write(RegGraphAddr, 32'h0000_0400);
  reg_write_expect(RegGraphData2, 32'h0, 4'hF, 1);
  reg_check(RegCntGraphRefused, 32'd2);
  reg_read(RegGraphAddr, data);
  if (data !== 32'h400) fail("a refused write stepped GRAPH_ADDR");
  drain_outputs();
end)

// Interrupt causes, enables and the irq line
task automatic expect_irq(logic [4:0] status, logic [4:0] enable);
  logic [31:0] data;
  wait_irq_settle();
  reg_read(RegIrqStatus, data);
  if (data[4:0] !== status) fail($sformatf("IRQ_STATUS %02h, expected %02h", data[4:0], status));
  @(negedge clk);
  if (irq !== |(status & enable))
    fail($sformatf("irq %b with IRQ_STATUS %02h and IRQ_ENABLE %02h", irq, status, enable));
endtask

task automatic send_short_mask_frame(int beats);
  logic [1023:0] mask;
  mask = '0;
  mask_bfm.put_frame_beats(16'h0, mask, beats);
  mask_bfm.wait_idle();
  wait_cycles(4);
endtask

// Cycles of the last mask beat, the rising edges of irq, and the access edge of
// every register access
longint mask_last_cycle;
longint irq_rise_cycle;
longint apb_access_cycle;
logic   irq_before;
always @(posedge clk) begin
  if (mask_valid === 1'b1 && mask_last === 1'b1) mask_last_cycle <= cycle;
  if (irq === 1'b1 && irq_before !== 1'b1) irq_rise_cycle <= cycle;
  if (psel && penable && pready === 1'b1) apb_access_cycle <= cycle;
  irq_before <= irq;
end

// Edges from the last beat of a dropped mask frame to the rise of irq
int frame_cause_latency;

task automatic measure_frame_cause_latency();
  reg_write(RegIrqEnable, 32'h01);
  reg_write(RegIrqStatus, 32'h1F);
  wait_cycles(2);
  if (irq !== 1'b0) fail("irq is still high after every cause was cleared");
  irq_rise_cycle = 0;
  @(negedge clk);
  #1 mask_bfm.put_beat(64'h0, 1'b1);
  wait_cycles(40);
  if (irq_rise_cycle == 0) fail("a dropped mask frame did not raise irq within 40 cycles");
  frame_cause_latency = int'(irq_rise_cycle - mask_last_cycle);
  note($sformatf(
       "irq rose %0d edges after the last beat of a dropped mask frame", frame_cause_latency));
endtask

// Raise the frame cause offset edges after the access edge of a write that
// clears it, then expect the bit set unless the cause came first
task automatic clear_against_cause(int offset);
  int beat_at;
  int write_at;
  int shift;
  logic [31:0] data;
  reg_write(RegIrqStatus, 32'h1F);
  wait_cycles(2);

  // irq is sampled high frame_cause_latency edges after the beat, so the
  // cause was set frame_cause_latency - 2 edges after it; the access edge
  // comes 2 edges after the write is handed to the bus model
  beat_at = 0;
  write_at = frame_cause_latency - 3 - offset;
  shift = write_at < 0 ? -write_at : 0;
  beat_at += shift;
  write_at += shift;
  fork
    begin
      repeat (beat_at) @(negedge clk);
      @(negedge clk);
      #1 mask_bfm.put_beat(64'h0, 1'b1);
    end
    begin
      repeat (write_at) @(negedge clk);
      @(negedge clk);
      #1 reg_write(RegIrqStatus, 32'h01);
    end
  join
  wait_cycles(4);
  reg_read(RegIrqStatus, data);
  note($sformatf(
       "cause %0d edges after its clearing write: beat at %0d, write at %0d, IRQ_STATUS %02h",
       offset,
       mask_last_cycle,
       apb_access_cycle,
       data[4:0]
       ));
  if (offset < 0 && data[0] !== 1'b0)
    fail("a frame cause raised before its clearing write was left set");
  if (offset >= 0 && data[0] !== 1'b1)
    fail($sformatf(
         "a frame cause raised %0d edges after the access edge of its clearing write was lost",
         offset
         ));
endtask

`LSC_DEC_TEST("regs_irq",
              begin
  logic [31:0] data;
  note("a mask frame of 5 beats raises the frame cause");
  send_short_mask_frame(17);
  send_short_mask_frame(5);
  reg_check(RegCntMaskDrop, 32'd1);
  expect_irq(5'h01, 5'h00);
  note("irq follows the enable one cycle later");
  @(negedge clk);
  fork
    reg_write(RegIrqEnable, 32'h01);
    begin
      // Sample the line in the cycle after the enabling write ends
      wait (psel && penable && pready === 1'b1);
      @(negedge clk);
      if (irq !== 1'b0) fail("irq rose in the cycle of the enabling write");
      @(negedge clk);
      if (irq !== 1'b1) fail("irq did not rise one cycle after the enabling write");
    end
  join
  expect_irq(5'h01, 5'h01);

  note("a graph refusal raises the graph cause beside it");
  clear_bank(0);
  reg_write(RegGraphAddr, 0);
  reg_write(RegGraphSwap, 32'h0000_0000);
  reg_write_expect(RegGraphData2, 32'h0, 4'hF, 1);
  expect_irq(5'h09, 5'h01);
  reg_write(RegIrqEnable, 32'h08);
  expect_irq(5'h09, 5'h08);

  note("writing 0 leaves the causes, writing 1 clears one");
  reg_write(RegIrqStatus, 32'h0);
  expect_irq(5'h09, 5'h08);
  reg_write(RegIrqStatus, 32'h1);
  expect_irq(5'h08, 5'h08);
  reg_write_expect(RegIrqStatus, 32'hFF, 4'b0010, 0);
  expect_irq(5'h08, 5'h08);
  reg_write(RegIrqStatus, 32'h8);
  expect_irq(5'h00, 5'h08);

  note("a cause raised one cycle before, in and after the cycle of its clearing write");
  measure_frame_cause_latency();
  for (int offset = -1; offset <= 1; offset++) clear_against_cause(offset);

  note("all enables");
  reg_write(RegIrqEnable, 32'h1F);
  reg_write(RegIrqStatus, 32'h1F);
  expect_irq(5'h00, 5'h1F);
  drain_outputs();
end)

// Register header against the register table. The header is read as text, so
// that the check needs no C build: every plain #define with a number is taken.
int unsigned header_value[string];
int header_checks;

function automatic bit parse_number(string text, output int unsigned value);
  int length;
  length = text.len();
  if (length > 0 && (text[length-1] == "u" || text[length-1] == "U"))
    text = text.substr(0, length - 2);
  if (text.len() > 2 && text.substr(0, 1) == "0x")
    return $sscanf(text.substr(2, text.len() - 1), "%h", value) == 1;
  return $sscanf(text, "%d", value) == 1;
endfunction

task automatic read_header(string path, output bit found);
  int file;
  string line;
  file  = $fopen(path, "r");
  found = file != 0;
  if (!found) return;
  while ($fgets(
      line, file
  )) begin
    string keyword;
    string name;
    string text;
    int unsigned value;
    if ($sscanf(
            line, "%s %s %s", keyword, name, text
        ) == 3 && keyword == "#define" && parse_number(
            text, value
        ))
      header_value[name] = value;
  end
  $fclose(file);
endtask

task automatic expect_header(string name, int unsigned value);
  header_checks++;
  if (!header_value.exists(name)) fail($sformatf("the header has no %s", name));
  else if (header_value[name] != value)
    fail($sformatf(
         "the header gives %s as 0x%0h, the register table 0x%0h", name, header_value[name], value
         ));
endtask

task automatic expect_field(string name, int shift, int width);
  expect_header({name, "_SHIFT"}, shift);
  expect_header({name, "_MASK"}, ((1 << width) - 1) << shift);
endtask

task automatic check_header();
  bit found;
  read_header("sw/lsc_dec_regs.h", found);
  if (!found) fail("sw/lsc_dec_regs.h cannot be read, so the header is not checked");
  else begin
    note($sformatf("%0d numeric definitions in sw/lsc_dec_regs.h", header_value.num()));

    // Offsets, and reset values that the header gives
    foreach (reg_table[index])
    expect_header({"LSC_DEC_", reg_table[index].name}, reg_table[index].offset);
    expect_header("LSC_DEC_ID_VALUE", 32'h4C44_0001);
    expect_header("LSC_DEC_CTRL_RESET", 32'h0000_0404);
    expect_header("LSC_DEC_STATUS_RESET", 0);
    expect_header("LSC_DEC_IRQ_STATUS_RESET", 0);
    expect_header("LSC_DEC_IRQ_ENABLE_RESET", 0);
    expect_header("LSC_DEC_GRAPH_ADDR_RESET", 0);
    expect_header("LSC_DEC_GRAPH_SWAP_RESET", 0);
    expect_header("LSC_DEC_COUNTER_RESET", 0);
    expect_header("LSC_DEC_MAX_DECODE_RESET", 0);

    // Fields
    expect_field("LSC_DEC_CTRL_C", 0, 5);
    expect_field("LSC_DEC_CTRL_B", 8, 5);
    expect_field("LSC_DEC_CTRL_FLUSH", 16, 1);
    expect_field("LSC_DEC_STATUS_LAYERS", 0, 7);
    expect_field("LSC_DEC_STATUS_WINDOW", 8, 1);
    expect_field("LSC_DEC_STATUS_FLUSH_PENDING", 9, 1);
    expect_field("LSC_DEC_STATUS_ACTIVE_BANK", 10, 1);
    expect_field("LSC_DEC_STATUS_ACTIVE_VALID", 11, 1);
    expect_field("LSC_DEC_STATUS_SWAP_PENDING", 12, 1);
    expect_header("LSC_DEC_IRQ_FRAME", 1 << CauseFrame);
    expect_header("LSC_DEC_IRQ_FLUSH", 1 << CauseFlush);
    expect_header("LSC_DEC_IRQ_CAPACITY", 1 << CauseCapacity);
    expect_header("LSC_DEC_IRQ_GRAPH", 1 << CauseGraph);
    expect_header("LSC_DEC_IRQ_OPERATION", 1 << CauseOperation);
    expect_header("LSC_DEC_IRQ_ALL", 32'h1F);
    expect_field("LSC_DEC_GRAPH_ADDR_SLOT", 0, 10);
    expect_field("LSC_DEC_GRAPH_ADDR_BANK", 10, 1);
    expect_field("LSC_DEC_ENTRY_VALID", 0, 1);
    expect_field("LSC_DEC_ENTRY_FRESH", 1, 1);
    expect_field("LSC_DEC_ENTRY_BND", 2, 1);
    expect_field("LSC_DEC_ENTRY_SEAM", 3, 5);
    expect_field("LSC_DEC_ENTRY_BND_LABEL", 8, 5);
    expect_field("LSC_DEC_LABEL_OBS", 0, 4);
    expect_field("LSC_DEC_LABEL_PRESENT", 4, 1);
    expect_field("LSC_DEC_GRAPH_SWAP_ROUND", 0, 16);
    expect_field("LSC_DEC_GRAPH_SWAP_BANK", 16, 1);
    expect_field("LSC_DEC_GRAPH_SWAP_PENDING", 31, 1);
    expect_field("LSC_DEC_OP_ADDR_ID", 0, 8);
    expect_field("LSC_DEC_OP_DATA_SEAM", 0, 5);
    expect_field("LSC_DEC_OP_DATA_OPENS", 8, 1);

    // Sizes and limits
    expect_header("LSC_DEC_NUM_SLOTS", NumSlots);
    expect_header("LSC_DEC_NUM_BANKS", NumBanks);
    expect_header("LSC_DEC_NUM_SEAMS", NumSeams);
    expect_header("LSC_DEC_NUM_OP_IDS", NumOps);
    expect_header("LSC_DEC_NUM_NEIGHBORS", NumNeighbors);
    expect_header("LSC_DEC_COMMIT_MIN", 1);
    expect_header("LSC_DEC_COMMIT_MAX", MaxCommit);
    expect_header("LSC_DEC_BUFFER_MIN", 1);
    expect_header("LSC_DEC_BUFFER_MAX", MaxBuffer);
    expect_header("LSC_DEC_WINDOW_MAX", MaxWindow);
    expect_header("LSC_DEC_STORE_LAYERS", StoreLayers);
    expect_header("LSC_DEC_SWAP_CHECK_CYCLES", SwapCheckCycles);
    expect_header("LSC_DEC_SWAP_AHEAD_ROUNDS", 81);
    note($sformatf("%0d header values checked", header_checks));
  end
endtask

`LSC_DEC_TEST("regs_header",
              begin
  check_header();
end)

// An APB write and read in the first cycle after reset ends, with pprot set
`LSC_DEC_TEST("regs_first_cycle",
              begin
  logic [31:0] data;
  apb.pprot = 3'($urandom_range(7));
  for (int hold = 1; hold <= 3; hold++) begin
    set_ctrl(9, 3);
    note($sformatf("reset for %0d cycles, CTRL written in the first cycle after it", hold));
    @(negedge clk);
    rst_n = 1'b0;
    model_reset();
    repeat (hold - 1) @(negedge clk);
    #1;
    fork
      reg_write(RegCtrl, 32'h0000_0207);
      begin
        @(negedge clk);
        rst_n = 1'b1;
      end
    join
    reg_check(RegCtrl, 32'h0000_0207);
    reset_dut(hold);
    #1;
    reg_read(RegCtrl, data);
    if (data !== 32'h0000_0404) fail($sformatf("CTRL reads %08h in the first cycle after reset", data));
  end
  check_reset_values();
end)
