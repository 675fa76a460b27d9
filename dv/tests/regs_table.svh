// Register map

localparam bit [11:0] RegAddrId = 12'h000;
localparam bit [11:0] RegAddrCtrl = 12'h004;
localparam bit [11:0] RegAddrStartRound = 12'h008;
localparam bit [11:0] RegAddrDeadline = 12'h00C;
localparam bit [11:0] RegAddrLinkTimeout = 12'h010;
localparam bit [11:0] RegAddrStatus = 12'h014;
localparam bit [11:0] RegAddrInstrLo = 12'h018;
localparam bit [11:0] RegAddrInstrHi = 12'h01C;
localparam bit [11:0] RegAddrQueue = 12'h020;
localparam bit [11:0] RegAddrMapCtrl = 12'h024;
localparam bit [11:0] RegAddrFrame = 12'h028;
localparam bit [11:0] RegAddrXform = 12'h02C;
localparam bit [11:0] RegAddrLogData = 12'h030;
localparam bit [11:0] RegAddrLogStatus = 12'h034;
localparam bit [11:0] RegAddrIrqStatus = 12'h038;
localparam bit [11:0] RegAddrIrqEnable = 12'h03C;
localparam bit [11:0] RegAddrCntMaskLate = 12'h040;
localparam bit [11:0] RegAddrCntBeatLate = 12'h044;
localparam bit [11:0] RegAddrCntBeatDup = 12'h048;
localparam bit [11:0] RegAddrCntBeatTag = 12'h04C;
localparam bit [11:0] RegAddrCntRoundLost = 12'h050;
localparam bit [11:0] RegAddrCntDecoderErr = 12'h054;
localparam bit [11:0] RegAddrCntSyncErr = 12'h058;
localparam bit [11:0] RegAddrCntPushRefused = 12'h05C;
localparam bit [11:0] RegAddrCntMapConflict = 12'h060;
localparam bit [11:0] RegAddrCntLinkErr = 12'h064;
localparam bit [11:0] RegAddrCntRecordTimeout = 12'h068;
localparam bit [11:0] RegAddrRecordTimeout = 12'h06C;
localparam bit [11:0] RegAddrPatchRange = 12'h080;
localparam bit [11:0] RegAddrPatchCfg = 12'h084;
localparam bit [11:0] RegAddrOutcome = 12'h400;
localparam bit [11:0] RegAddrMap = 12'h800;

localparam int RegCounters = 11;
localparam int RegPatches = 8;
localparam int RegIds = 256;
localparam int RegMapWords = 128;
localparam int RegCount = 17 + RegCounters + 2 * RegPatches + RegIds + RegMapWords;

localparam bit [31:0] RegIrqMask = 32'h7F;

typedef enum int {
  RegKindPlain,
  RegKindReadOnly,
  RegKindCtrl,
  RegKindPush,
  RegKindMapCtrl,
  RegKindLogData,
  RegKindLogStatus,
  RegKindIrqStatus,
  RegKindCounter
} reg_kind_e;

typedef enum int {
  RangeNone,
  RangeDeadline,
  RangeLinkTimeout,
  RangePatchRange,
  RangePatchCfg,
  RangeRecordTimeout
} reg_range_e;

typedef struct {
  string      name;
  bit [11:0]  addr;
  bit [31:0]  reset_value;
  bit [31:0]  write_mask;
  reg_kind_e  kind;
  reg_range_e range;
} reg_info_t;

// Describe register number index of the map
function automatic reg_info_t reg_info(int index);
  reg_info_t info;
  string counter_names[RegCounters] = '{
      "CNT_MASK_LATE",
      "CNT_BEAT_LATE",
      "CNT_BEAT_DUP",
      "CNT_BEAT_TAG",
      "CNT_ROUND_LOST",
      "CNT_DECODER_ERR",
      "CNT_SYNC_ERR",
      "CNT_PUSH_REFUSED",
      "CNT_MAP_CONFLICT",
      "CNT_LINK_ERR",
      "CNT_RECORD_TIMEOUT"
  };
  info.reset_value = 0;
  info.write_mask = 0;
  info.kind = RegKindReadOnly;
  info.range = RangeNone;

  case (index)
    0: begin
      info.name = "ID";
      info.addr = RegAddrId;
      info.reset_value = 32'h4C53_0001;
    end
    1: begin
      info.name = "CTRL";
      info.addr = RegAddrCtrl;
      info.write_mask = 32'h0000_FF02;
      info.kind = RegKindCtrl;
    end
    2: begin
      info.name = "START_ROUND";
      info.addr = RegAddrStartRound;
      info.write_mask = 32'h0000_FFFF;
      info.kind = RegKindPlain;
    end
    3: begin
      info.name = "DEADLINE";
      info.addr = RegAddrDeadline;
      info.reset_value = 48;
      info.write_mask = 32'h0000_003F;
      info.kind = RegKindPlain;
      info.range = RangeDeadline;
    end
    4: begin
      info.name = "LINK_TIMEOUT";
      info.addr = RegAddrLinkTimeout;
      info.reset_value = 16;
      info.write_mask = 32'h0000_00FF;
      info.kind = RegKindPlain;
      info.range = RangeLinkTimeout;
    end
    5: begin
      info.name = "STATUS";
      info.addr = RegAddrStatus;
    end
    6: begin
      info.name = "INSTR_LO";
      info.addr = RegAddrInstrLo;
      info.write_mask = 32'hFFFF_FFFF;
      info.kind = RegKindPlain;
    end
    7: begin
      info.name = "INSTR_HI";
      info.addr = RegAddrInstrHi;
      info.write_mask = 32'hFFFF_FFFF;
      info.kind = RegKindPush;
    end
    8: begin
      info.name = "QUEUE";
      info.addr = RegAddrQueue;
    end
    9: begin
      info.name = "MAP_CTRL";
      info.addr = RegAddrMapCtrl;
      info.kind = RegKindMapCtrl;
    end
    10: begin
      info.name = "FRAME";
      info.addr = RegAddrFrame;
    end
    11: begin
      info.name = "XFORM";
      info.addr = RegAddrXform;
      info.reset_value = 32'h9999_9999;
    end
    12: begin
      info.name = "LOG_DATA";
      info.addr = RegAddrLogData;
      info.kind = RegKindLogData;
    end
    13: begin
      info.name = "LOG_STATUS";
      info.addr = RegAddrLogStatus;
      info.reset_value = 32'h0000_0100;
      info.kind = RegKindLogStatus;
    end
    14: begin
      info.name = "IRQ_STATUS";
      info.addr = RegAddrIrqStatus;
      info.kind = RegKindIrqStatus;
    end
    15: begin
      info.name = "IRQ_ENABLE";
      info.addr = RegAddrIrqEnable;
      info.write_mask = RegIrqMask;
      info.kind = RegKindPlain;
    end
    16: begin
      info.name = "RECORD_TIMEOUT";
      info.addr = RegAddrRecordTimeout;
      info.reset_value = 256;
      info.write_mask = 32'h0000_0FFF;
      info.kind = RegKindPlain;
      info.range = RangeRecordTimeout;
    end
    default: begin
      int rest = index - 17;
      if (rest < RegCounters) begin
        info.name = counter_names[rest];
        info.addr = RegAddrCntMaskLate + 12'(4 * rest);
        info.kind = RegKindCounter;
      end else if (rest < RegCounters + 2 * RegPatches) begin
        int patch = (rest - RegCounters) / 2;
        info.kind = RegKindPlain;
        if ((rest - RegCounters) % 2 == 0) begin
          info.name = $sformatf("PATCH_RANGE[%0d]", patch);
          info.addr = RegAddrPatchRange + 12'(8 * patch);
          info.write_mask = 32'h07FF_03FF;
          info.range = RangePatchRange;
        end else begin
          info.name = $sformatf("PATCH_CFG[%0d]", patch);
          info.addr = RegAddrPatchCfg + 12'(8 * patch);
          info.reset_value = 32'h0000_0003;
          info.write_mask = 32'h0000_010F;
          info.range = RangePatchCfg;
        end
      end else if (rest < RegCounters + 2 * RegPatches + RegIds) begin
        int id = rest - RegCounters - 2 * RegPatches;
        info.name = $sformatf("OUTCOME[%0d]", id);
        info.addr = RegAddrOutcome + 12'(4 * id);
      end else begin
        int word = rest - RegCounters - 2 * RegPatches - RegIds;
        info.name = $sformatf("MAP[%0d]", word);
        info.addr = RegAddrMap + 12'(4 * word);
        info.write_mask = 32'h7777_7777;
        info.kind = RegKindPlain;
      end
    end
  endcase
  return info;
endfunction

// Tell whether a word address is in the map
function automatic bit reg_listed(bit [11:0] addr);
  bit [11:0] word = {addr[11:2], 2'b00};
  if (word <= RegAddrRecordTimeout) return 1;
  if (word >= RegAddrPatchRange && word < RegAddrPatchRange + 12'(8 * RegPatches)) return 1;
  if (word >= RegAddrOutcome && word < RegAddrMap) return 1;
  if (word >= RegAddrMap && word < RegAddrMap + 12'(4 * RegMapWords)) return 1;
  return 0;
endfunction

// Check a field value against its range rule
function automatic bit reg_range_ok(reg_range_e range, bit [31:0] value);
  case (range)
    RangeDeadline: return value[5:0] >= 1 && value[5:0] <= 60;
    RangeLinkTimeout: return value[7:0] >= 8;
    RangePatchRange: return 32'(value[9:0]) + 32'(value[26:16]) <= 1024;
    RangePatchCfg: return value[3:0] >= 3;
    RangeRecordTimeout: return value[11:0] >= 1;
    default: return 1;
  endcase
endfunction

// Draw a legal value for a range rule, reserved bits clear where a range applies
function automatic bit [31:0] reg_legal_value(reg_range_e range);
  bit [31:0] value = $urandom;
  case (range)
    RangeDeadline: value = 32'($urandom_range(60, 1));
    RangeLinkTimeout: value = 32'($urandom_range(255, 8));
    RangePatchRange: begin
      value[9:0]   = 10'($urandom_range(1023, 0));
      value[26:16] = 11'($urandom_range(1024 - value[9:0], 0));
      value &= 32'h07FF_03FF;
    end
    RangePatchCfg: value = {23'b0, value[8], 4'b0, 4'($urandom_range(15, 3))};
    RangeRecordTimeout: value = 32'($urandom_range(RecordTimeoutMax, 1));
    default: ;
  endcase
  return value;
endfunction

// Merge write data into a value under byte strobes
function automatic bit [31:0] reg_merge_strobes(bit [31:0] old_value, bit [31:0] data,
                                                bit [3:0] strb);
  bit [31:0] value = old_value;
  for (int b = 0; b < 4; b++) if (strb[b]) value[8*b+:8] = data[8*b+:8];
  return value;
endfunction

// Give a merge or split a cross-instance role
function automatic logic [63:0] regs_with_role(logic [63:0] word, int role);
  word[38:37] = 2'(role);
  return word;
endfunction
