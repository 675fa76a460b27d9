// Register access and stimulus helpers

// Register offsets
localparam logic [11:0] RegId = 12'h000;
localparam logic [11:0] RegCtrl = 12'h004;
localparam logic [11:0] RegStatus = 12'h008;
localparam logic [11:0] RegIrqStatus = 12'h00C;
localparam logic [11:0] RegIrqEnable = 12'h010;
localparam logic [11:0] RegGraphAddr = 12'h014;
localparam logic [11:0] RegGraphData0 = 12'h018;
localparam logic [11:0] RegGraphData1 = 12'h01C;
localparam logic [11:0] RegGraphData2 = 12'h020;
localparam logic [11:0] RegGraphSwap = 12'h024;
localparam logic [11:0] RegOpAddr = 12'h028;
localparam logic [11:0] RegOpData = 12'h02C;
localparam logic [11:0] RegCntLayers = 12'h040;
localparam logic [11:0] RegCntWindows = 12'h044;
localparam logic [11:0] RegCntMaskDrop = 12'h048;
localparam logic [11:0] RegCntNoMask = 12'h04C;
localparam logic [11:0] RegCntMalformed = 12'h050;
localparam logic [11:0] RegCntFlush = 12'h054;
localparam logic [11:0] RegCntOverflow = 12'h058;
localparam logic [11:0] RegCntGraphRefused = 12'h05C;
localparam logic [11:0] RegCntNoSeam = 12'h060;
localparam logic [11:0] RegCntAsym = 12'h064;
localparam logic [11:0] RegMaxDecode = 12'h068;

// Register table of the specification: offset, name, read-only, reset value
// and the bits that a read can return
typedef struct {
  logic [11:0] offset;
  string name;
  bit read_only;
  logic [31:0] reset;
  logic [31:0] readable;
} reg_info_t;

reg_info_t reg_table[$];

task automatic add_reg(logic [11:0] offset, string name, bit read_only, logic [31:0] reset,
                       logic [31:0] readable);
  reg_info_t info;
  info.offset = offset;
  info.name = name;
  info.read_only = read_only;
  info.reset = reset;
  info.readable = readable;
  reg_table.push_back(info);
endtask

task automatic init_reg_table();
  add_reg(RegId, "ID", 1, 32'h4C44_0001, 32'hFFFF_FFFF);
  add_reg(RegCtrl, "CTRL", 0, 32'h0000_0404, 32'h0000_1F1F);
  add_reg(RegStatus, "STATUS", 1, 0, 32'h0000_1F7F);
  add_reg(RegIrqStatus, "IRQ_STATUS", 0, 0, 32'h0000_001F);
  add_reg(RegIrqEnable, "IRQ_ENABLE", 0, 0, 32'h0000_001F);
  add_reg(RegGraphAddr, "GRAPH_ADDR", 0, 0, 32'h0000_07FF);
  add_reg(RegGraphData0, "GRAPH_DATA0", 0, 0, 32'h0000_1FFF);
  add_reg(RegGraphData1, "GRAPH_DATA1", 0, 0, 32'hFFFF_FFFF);
  add_reg(RegGraphData2, "GRAPH_DATA2", 0, 0, 32'hFFFF_FFFF);
  add_reg(RegGraphSwap, "GRAPH_SWAP", 0, 0, 32'h8001_FFFF);
  add_reg(RegOpAddr, "OP_ADDR", 0, 0, 32'h0000_00FF);
  add_reg(RegOpData, "OP_DATA", 0, 0, 32'h0000_011F);
  add_reg(RegCntLayers, "CNT_LAYERS", 1, 0, 32'hFFFF_FFFF);
  add_reg(RegCntWindows, "CNT_WINDOWS", 1, 0, 32'hFFFF_FFFF);
  add_reg(RegCntMaskDrop, "CNT_MASK_DROP", 1, 0, 32'hFFFF_FFFF);
  add_reg(RegCntNoMask, "CNT_NO_MASK", 1, 0, 32'hFFFF_FFFF);
  add_reg(RegCntMalformed, "CNT_MALFORMED", 1, 0, 32'hFFFF_FFFF);
  add_reg(RegCntFlush, "CNT_FLUSH", 1, 0, 32'hFFFF_FFFF);
  add_reg(RegCntOverflow, "CNT_OVERFLOW", 1, 0, 32'hFFFF_FFFF);
  add_reg(RegCntGraphRefused, "CNT_GRAPH_REFUSED", 1, 0, 32'hFFFF_FFFF);
  add_reg(RegCntNoSeam, "CNT_NO_SEAM", 1, 0, 32'hFFFF_FFFF);
  add_reg(RegCntAsym, "CNT_ASYM", 1, 0, 32'hFFFF_FFFF);
  add_reg(RegMaxDecode, "MAX_DECODE", 1, 0, 32'hFFFF_FFFF);
endtask

function automatic string reg_name(logic [11:0] offset);
  foreach (reg_table[index]) if (reg_table[index].offset == offset) return reg_table[index].name;
  return $sformatf("0x%03h", offset);
endfunction

// Bus access timing, from the first access cycle to the one with pready
int apb_worst_wait;
int apb_worst_graph_wait;
int apb_cycle_in_access;

always @(posedge clk) begin
  if (rst_n !== 1'b1) apb_cycle_in_access <= 0;
  else if (psel && penable) begin
    if (pready === 1'b1) begin
      if (!pwrite && paddr inside {RegGraphData0, RegGraphData1, RegGraphData2}) begin
        if (apb_cycle_in_access + 1 > apb_worst_graph_wait)
          apb_worst_graph_wait = apb_cycle_in_access + 1;
        if (apb_cycle_in_access + 1 > 4)
          fail($sformatf(
               "a read of %s took %0d access cycles, more than 4",
               reg_name(
                   paddr
               ),
               apb_cycle_in_access + 1
               ));
      end else begin
        if (apb_cycle_in_access > apb_worst_wait) apb_worst_wait = apb_cycle_in_access;
        if (apb_cycle_in_access > 0)
          fail($sformatf(
               "an access to %s took %0d wait states", reg_name(paddr), apb_cycle_in_access));
      end
      apb_cycle_in_access <= 0;
    end else apb_cycle_in_access <= apb_cycle_in_access + 1;
  end
end

// Register access

task automatic reg_write_status(logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                                output bit err);
  logic error;
  apb.write(addr, data, strb, error);
  err = error === 1'b1;
  if (error === 1'bx) fail($sformatf("pslverr is unknown on a write of %s", reg_name(addr)));
  model_apb_write(addr, data, strb, err);
endtask

task automatic reg_write(logic [11:0] addr, logic [31:0] data);
  bit err;
  reg_write_status(addr, data, 4'hF, err);
  if (err) fail($sformatf("write of %08h to %s completed with pslverr", data, reg_name(addr)));
endtask

task automatic reg_write_expect(logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                                bit expect_err);
  bit err;
  reg_write_status(addr, data, strb, err);
  if (err != expect_err)
    fail($sformatf(
         "write of %08h with strobes %b to %s: pslverr %0d, expected %0d",
         data,
         strb,
         reg_name(
             addr
         ),
         err,
         expect_err
         ));
endtask

task automatic reg_read_status(logic [11:0] addr, output logic [31:0] data, output bit err);
  logic error;
  apb.read(addr, data, error);
  err = error === 1'b1;
  if (error === 1'bx) fail($sformatf("pslverr is unknown on a read of %s", reg_name(addr)));
endtask

task automatic reg_read(logic [11:0] addr, output logic [31:0] data);
  bit err;
  reg_read_status(addr, data, err);
  if (err) fail($sformatf("read of %s completed with pslverr", reg_name(addr)));
endtask

task automatic reg_check(logic [11:0] addr, logic [31:0] expected, logic [31:0] care = '1);
  logic [31:0] data;
  reg_read(addr, data);
  if ((data & care) !== (expected & care))
    fail($sformatf("%s reads %08h, expected %08h (bits %08h)", reg_name(addr), data, expected, care
         ));
endtask

task automatic reg_check_err(logic [11:0] addr, bit expect_err);
  logic [31:0] data;
  bit err;
  reg_read_status(addr, data, err);
  if (err != expect_err)
    fail($sformatf("read of %s: pslverr %0d, expected %0d", reg_name(addr), err, expect_err));
endtask

task automatic set_ctrl(int commit, int buffer);
  reg_write(RegCtrl, {19'h0, 5'(buffer), 3'h0, 5'(commit)});
endtask

task automatic set_op(int id, int seam, bit opens);
  reg_write(RegOpAddr, 32'(id));
  reg_write(RegOpData, {23'h0, opens, 3'h0, 5'(seam)});
endtask

// Reset the decoder alone for a number of cycles, leaving reset at a
// falling edge
task automatic reset_dut(input int cycles);
  @(negedge clk);
  rst_n = 1'b0;
  model_reset();
  repeat (cycles) @(negedge clk);
  rst_n = 1'b1;
endtask

task automatic wait_irq_settle();
  repeat (2) @(posedge clk);
endtask

task automatic init_stimulus();
  init_reg_table();
endtask
