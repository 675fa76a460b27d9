// Register header check

import "DPI-C" function int regs_header_register_count();
import "DPI-C" function string regs_header_register(
  input int index,
  output int unsigned offset,
  output int unsigned reset_value
);
import "DPI-C" function int regs_header_field_count();
import "DPI-C" function string regs_header_field(
  input int index,
  output int unsigned offset,
  output int unsigned shift,
  output int unsigned mask,
  output string name
);
import "DPI-C" function int unsigned regs_header_map_entry(
  input int slot,
  input int context_index,
  output int unsigned offset
);
import "DPI-C" function int regs_header_constant_count();
import "DPI-C" function string regs_header_constant(
  input int index,
  output int unsigned value
);
import "DPI-C" function longint unsigned regs_header_instr_merge(
  input int op,
  input int patch_a,
  input int patch_b,
  input int context_index,
  input int id,
  input int target,
  input int pauli
);
import "DPI-C" function longint unsigned regs_header_instr_measure(
  input int patch,
  input int context_index,
  input int id,
  input int target,
  input int pauli,
  input int basis
);
import "DPI-C" function longint unsigned regs_header_instr_rotate(input int patch);
import "DPI-C" function longint unsigned regs_header_instr_idle(
  input int patch,
  input int rounds
);
import "DPI-C" function longint unsigned regs_header_instr_cond(
  input int patch,
  input int id0,
  input int id1,
  input int condition,
  input int kind,
  input int gate,
  input int tag
);
import "DPI-C" function int unsigned regs_header_instr_word(
  input longint unsigned instr,
  input int high
);
import "DPI-C" function int regs_header_instr_field(
  input int index,
  output int unsigned shift,
  output int unsigned mask,
  output string name
);

typedef struct {
  bit [11:0] offset;
  int shift;
  bit [31:0] mask;
} header_field_t;

header_field_t header_fields[string];
int unsigned header_constants[string];
bit [11:0] header_offsets[string];

// Field position in the register map, by register and field name
function automatic bit spec_field(string register, string field, output int shift,
                                  output int width);
  string base = register;
  int number = -1;
  for (int i = 0; i < register.len(); i++)
  if (register[i] == "[") begin
    base = register.substr(0, i - 1);
    break;
  end
  if (field.len() >= 2 && field.substr(
          0, field.len() - 2
      ) inside {"X", "Z", "T"} && field[field.len()-1] >= "0" && field[field.len()-1] <= "7")
    number = field[field.len()-1] - "0";
  if (field.len() >= 4 && field.substr(
          0, field.len() - 2
      ) inside {"CTX", "VALID"} && field[field.len()-1] >= "0" && field[field.len()-1] <= "7")
    number = field[field.len()-1] - "0";
  width = 1;
  shift = -1;

  case (base)
    "CTRL":
    case (field)
      "RUN": shift = 0;
      "SYNC_EN": shift = 1;
      "SESSION": {shift, width} = {32'd8, 32'd8};
      default: ;
    endcase
    "START_ROUND": if (field == "ROUND") {shift, width} = {32'd0, 32'd16};
    "DEADLINE": if (field == "D") {shift, width} = {32'd0, 32'd6};
    "LINK_TIMEOUT": if (field == "CYCLES") {shift, width} = {32'd0, 32'd8};
    "RECORD_TIMEOUT":
    case (field)
      "ROUNDS": {shift, width} = {32'd0, 32'd12};
      "CLEAR_OWED": shift = 31;
      default: ;
    endcase
    "STATUS":
    case (field)
      "ROUND": {shift, width} = {32'd0, 32'd16};
      "PHASE": {shift, width} = {32'd16, 32'd6};
      "RUNNING": shift = 24;
      "SWAP": shift = 25;
      default: ;
    endcase
    "QUEUE":
    case (field)
      "LEVEL":  {shift, width} = {32'd0, 32'd7};
      "COND":   {shift, width} = {32'd8, 32'd5};
      "REFUSE": {shift, width} = {32'd16, 32'd3};
      default:  ;
    endcase
    "MAP_CTRL":
    case (field)
      "SWAP": shift = 0;
      "CONFLICT": shift = 1;
      default: ;
    endcase
    "FRAME": if (number >= 0) shift = field[0] == "X" ? number : 8 + number;
    "XFORM": if (number >= 0) {shift, width} = {32'(4 * number), 32'd4};
    "LOG_DATA":
    case (field)
      "ID": {shift, width} = {32'd0, 32'd8};
      "OUTCOME": shift = 8;
      "UNRELIABLE": shift = 9;
      "VALID": shift = 15;
      "ROUND": {shift, width} = {32'd16, 32'd16};
      default: ;
    endcase
    "LOG_STATUS":
    case (field)
      "LEVEL": {shift, width} = {32'd0, 32'd6};
      "EMPTY": shift = 8;
      "OVERFLOW": shift = 9;
      default: ;
    endcase
    "IRQ_STATUS", "IRQ_ENABLE":
    case (field)
      "LATE_ROUND": shift = IrqLate;
      "MAP_CONFLICT": shift = IrqMapConflict;
      "QUEUE": shift = IrqQueue;
      "LOG_OVERFLOW": shift = IrqLogOverflow;
      "DECODER": shift = IrqDecoder;
      "LINK": shift = IrqLink;
      "SYNC": shift = IrqSync;
      default: ;
    endcase
    "PATCH_RANGE":
    case (field)
      "BASE":  {shift, width} = {32'd0, 32'd10};
      "COUNT": {shift, width} = {32'd16, 32'd11};
      default: ;
    endcase
    "PATCH_CFG":
    case (field)
      "DISTANCE": {shift, width} = {32'd0, 32'd4};
      "ENABLE": shift = 8;
      default: ;
    endcase
    "OUTCOME":
    case (field)
      "IN_FLIGHT": shift = 0;
      "COMMITTED": shift = 1;
      "OUTCOME": shift = 2;
      "UNRELIABLE": shift = 3;
      "OWED": shift = 4;
      default: ;
    endcase
    "MAP":
    if (number >= 0) begin
      if (field[0] == "C") {shift, width} = {32'(4 * number), 32'd2};
      else shift = 4 * number + 2;
    end
    default:
    if (base.len() > 4 && base.substr(0, 3) == "CNT_" && field == "COUNT")
      {shift, width} = {32'd0, 32'd16};
  endcase
  return shift >= 0;
endfunction

// Constant values from the specification
function automatic bit spec_constant(string name, output int unsigned value);
  case (name)
    "NUM_PATCHES": value = 8;
    "NUM_SLOTS": value = 1024;
    "NUM_CONTEXTS": value = 4;
    "NUM_OP_IDS": value = 256;
    "NUM_MAP_WORDS": value = 128;
    "QUEUE_DEPTH": value = 64;
    "COND_DEPTH": value = 16;
    "LOG_DEPTH": value = 32;
    "DEADLINE_MIN": value = 1;
    "DEADLINE_MAX": value = 60;
    "LINK_TIMEOUT_MIN": value = 8;
    "RECORD_TIMEOUT_MIN": value = 1;
    "RECORD_TIMEOUT_MAX": value = RecordTimeoutMax;
    "DISTANCE_MIN": value = 3;
    "DISTANCE_MAX": value = 15;
    "COUNTER_MAX": value = 65535;
    "XFORM_IDENTITY": value = XformIdentity;
    "XFORM_H": value = XformH;
    "XFORM_S": value = XformS;
    "REFUSE_NONE": value = 0;
    "REFUSE_QUEUE_FULL": value = RefuseQueueFull;
    "REFUSE_COND_FULL": value = RefuseCondsFull;
    "REFUSE_ID_BUSY": value = RefuseIdBusy;
    "REFUSE_ID_UNKNOWN": value = RefuseIdUnknown;
    "REFUSE_BAD_FIELD": value = RefuseBadField;
    "REFUSE_SEQUENCE": value = RefuseSequence;
    "REFUSE_NOT_BUILT": value = RefuseNotBuilt;
    "IRQ_ALL": value = 32'h7F;
    "OP_IDLE": value = 0;
    "OP_MERGE_ZZ": value = 1;
    "OP_MERGE_XX": value = 2;
    "OP_SPLIT": value = 3;
    "OP_MEASURE": value = 4;
    "OP_ROTATE": value = 5;
    "OP_COND": value = 6;
    "PAULI_I": value = 0;
    "PAULI_Z": value = 1;
    "PAULI_X": value = 2;
    "PAULI_Y": value = 3;
    "ROLE_LOCAL": value = 0;
    "ROLE_OWNER": value = 1;
    "ROLE_PARTNER": value = 2;
    "LINK_EAST": value = 0;
    "LINK_WEST": value = 1;
    "BASIS_Z": value = 0;
    "BASIS_X": value = 1;
    "COND_IF_ONE": value = 0;
    "COND_IF_ZERO": value = 1;
    "COND_IF_XOR": value = 2;
    "COND_IF_XNOR": value = 3;
    "COND_IF_AND": value = 4;
    "COND_IF_OR": value = 5;
    "COND_ALWAYS": value = 6;
    "COND_KIND_GATE": value = 0;
    "COND_KIND_PAULI": value = 1;
    "GATE_S": value = 1;
    "GATE_SDG": value = 2;
    default: return 0;
  endcase
  return 1;
endfunction

// Instruction field positions from the specification
function automatic bit spec_instr_field(string name, output int shift, output int width);
  case (name)
    "OP": {shift, width} = {32'd60, 32'd4};
    "PATCH_A": {shift, width} = {32'd57, 32'd3};
    "PATCH_B": {shift, width} = {32'd54, 32'd3};
    "CTX": {shift, width} = {32'd52, 32'd2};
    "OP_ID": {shift, width} = {32'd44, 32'd8};
    "TARGET": {shift, width} = {32'd41, 32'd3};
    "PAULI": {shift, width} = {32'd39, 32'd2};
    "ROLE": {shift, width} = {32'd37, 32'd2};
    "LINK": {shift, width} = {32'd36, 32'd1};
    "LINK_TAG": {shift, width} = {32'd34, 32'd2};
    "BASIS": {shift, width} = {32'd33, 32'd1};
    "COUNT": {shift, width} = {32'd0, 32'd16};
    "ID0": {shift, width} = {32'd44, 32'd8};
    "ID1": {shift, width} = {32'd36, 32'd8};
    "COND": {shift, width} = {32'd33, 32'd3};
    "KIND": {shift, width} = {32'd32, 32'd1};
    "GATE": {shift, width} = {32'd28, 32'd4};
    "TAG": {shift, width} = {32'd0, 32'd8};
    default: return 0;
  endcase
  return 1;
endfunction

// Field of the header, by register and field name
function automatic header_field_t hdr(string register, string field);
  string key = {register, ".", field};
  if (!header_fields.exists(key)) begin
    header_field_t none;
    none.offset = 12'hFFF;
    none.shift  = 0;
    none.mask   = 0;
    return none;
  end
  return header_fields[key];
endfunction

function automatic bit [31:0] hdr_get(bit [31:0] value, string register, string field);
  header_field_t f = hdr(register, field);
  return (value & f.mask) >> f.shift;
endfunction

function automatic bit [31:0] hdr_put(bit [31:0] value, string register, string field,
                                      bit [31:0] data);
  header_field_t f = hdr(register, field);
  return (value & ~f.mask) | ((data << f.shift) & f.mask);
endfunction

function automatic int unsigned hdr_const(string name);
  return header_constants.exists(name) ? header_constants[name] : 32'hDEAD_BEEF;
endfunction

// Read a header field of a register at the header's offset
task automatic hdr_read(int inst, string register, string field, output bit [31:0] value);
  bit [31:0] word;
  regs_get(inst, hdr(register, field).offset, word);
  value = hdr_get(word, register, field);
endtask

task automatic hdr_expect(int inst, string register, string field, bit [31:0] expected,
                          string what);
  bit [31:0] value;
  hdr_read(inst, register, field, value);
  if (value !== expected)
    regs_fail($sformatf(
              "%s: %s.%s read through the header is 0x%0h, expected 0x%0h",
              what,
              register,
              field,
              value,
              expected
              ));
endtask

// Compare the header with the register map of the specification
task automatic header_static_check();
  int spec_index[string];
  int matched = 0;
  int instr_fields;

  regs_note("comparing the header's registers, fields and constants with the register map");
  for (int index = 0; index < RegCount; index++) spec_index[reg_info(index).name] = index;

  for (int index = 0; index < regs_header_register_count(); index++) begin
    int unsigned offset;
    int unsigned reset_value;
    string name = regs_header_register(index, offset, reset_value);
    if (!spec_index.exists(name)) begin
      regs_fail($sformatf("header register %s is not in the register map", name));
      continue;
    end
    matched++;
    header_offsets[name] = 12'(offset);
    if (offset != reg_info(spec_index[name]).addr)
      regs_fail($sformatf(
                "header offset of %s is 0x%03h, the register map has 0x%03h",
                name,
                offset,
                reg_info(
                    spec_index[name]
                ).addr
                ));
    if (reset_value != reg_info(spec_index[name]).reset_value)
      regs_fail($sformatf(
                "header reset value of %s is 0x%08h, the register map has 0x%08h",
                name,
                reset_value,
                reg_info(
                    spec_index[name]
                ).reset_value
                ));
  end
  if (matched != RegCount)
    regs_fail($sformatf("the header names %0d of the %0d registers", matched, RegCount));

  for (int index = 0; index < regs_header_field_count(); index++) begin
    int unsigned offset;
    int unsigned shift;
    int unsigned mask;
    string field;
    string register = regs_header_field(index, offset, shift, mask, field);
    int spec_shift;
    int spec_width;
    header_field_t entry;
    entry.offset = 12'(offset);
    entry.shift = shift;
    entry.mask = mask;
    header_fields[{register, ".", field}] = entry;
    if (!spec_field(register, field, spec_shift, spec_width)) begin
      regs_fail($sformatf("header field %s.%s is not in the register map", register, field));
      continue;
    end
    if (shift != spec_shift || mask != (((33'h1 << spec_width) - 1) << spec_shift))
      regs_fail($sformatf(
                "header field %s.%s has shift %0d mask 0x%08h, the map has bits %0d:%0d",
                register,
                field,
                shift,
                mask,
                spec_shift + spec_width - 1,
                spec_shift
                ));
    if (spec_index.exists(register) && offset != reg_info(spec_index[register]).addr)
      regs_fail($sformatf(
                "header field %s.%s sits at 0x%03h, its register at 0x%03h",
                register,
                field,
                offset,
                reg_info(
                    spec_index[register]
                ).addr
                ));
  end

  for (int index = 0; index < regs_header_constant_count(); index++) begin
    int unsigned value;
    int unsigned spec_value;
    string name = regs_header_constant(index, value);
    header_constants[name] = value;
    if (!spec_constant(name, spec_value))
      regs_fail($sformatf("header constant %s has no counterpart in the specification", name));
    else if (value != spec_value)
      regs_fail($sformatf(
                "header constant %s is %0d, the specification gives %0d", name, value, spec_value));
  end

  begin
    int unsigned shift;
    int unsigned mask;
    string name;
    instr_fields = regs_header_instr_field(-1, shift, mask, name);
  end
  for (int index = 0; index < instr_fields; index++) begin
    int unsigned shift;
    int unsigned mask;
    string name;
    int spec_shift;
    int spec_width;
    void'(regs_header_instr_field(index, shift, mask, name));
    if (!spec_instr_field(name, spec_shift, spec_width))
      regs_fail($sformatf("header instruction field %s is not in the encoding", name));
    else if (shift != spec_shift || mask != (33'h1 << spec_width) - 1)
      regs_fail($sformatf(
                "header instruction field %s has shift %0d mask 0x%0h, expected %0d, 0x%0h",
                name,
                shift,
                mask,
                spec_shift,
                (33'h1 << spec_width) - 1
                ));
  end
endtask

// Compare the header's instruction builders with the encoding
task automatic header_instr_check();
  regs_note("comparing the header's instruction builders with the encoding");
  for (int trial = 0; trial < 64; trial++) begin
    int op = $urandom_range(3, 1);
    int a = $urandom_range(7, 0);
    int b = $urandom_range(7, 0);
    int ctx = $urandom_range(3, 0);
    int id = $urandom_range(255, 0);
    int target = $urandom_range(7, 0);
    int pauli = $urandom_range(3, 0);
    int basis = $urandom_range(1, 0);
    int id1 = $urandom_range(255, 0);
    int condition = $urandom_range(6, 0);
    int gate = $urandom_range(15, 0);
    int tag = $urandom_range(255, 0);
    int count = $urandom_range(65535, 0);
    logic [63:0] word;
    logic [63:0] expected;

    word = regs_header_instr_merge(op, a, b, ctx, id, target, pauli);
    expected = instr_merge(op, a, b, ctx, id, target, 2'(pauli));
    if (word !== expected)
      regs_fail($sformatf("header merge word 0x%016h, the encoding gives 0x%016h", word, expected));
    word = regs_header_instr_measure(a, ctx, id, target, pauli, basis);
    expected = instr_measure(a, basis, ctx, id, target, 2'(pauli));
    if (word !== expected)
      regs_fail($sformatf("header measure word 0x%016h, the encoding gives 0x%016h", word, expected
                ));
    word = regs_header_instr_rotate(a);
    if (word !== instr_rotate(a))
      regs_fail($sformatf(
                "header rotate word 0x%016h, the encoding gives 0x%016h", word, instr_rotate(a)));
    word = regs_header_instr_idle(a, count);
    if (word !== instr_idle(a, count))
      regs_fail($sformatf(
                "header idle word 0x%016h, the encoding gives 0x%016h", word, instr_idle(a, count)
                ));
    word = regs_header_instr_cond(a, id, id1, condition, 0, gate, tag);
    expected = instr_cond_gate(a, id, id1, condition, gate, tag);
    if (word !== expected)
      regs_fail($sformatf(
                "header conditional word 0x%016h, the encoding gives 0x%016h", word, expected));
    word = regs_header_instr_cond(a, id, id1, condition, 1, pauli, tag);
    expected = instr_cond_pauli(a, id, id1, condition, 2'(pauli), tag);
    if (word !== expected)
      regs_fail($sformatf(
                "header Pauli conditional word 0x%016h, the encoding gives 0x%016h", word, expected
                ));
    if (regs_header_instr_word(
            word, 0
        ) !== word[31:0] || regs_header_instr_word(
            word, 1
        ) !== word[63:32])
      regs_fail("the header splits an instruction into the wrong words");
  end
endtask

// Push an instruction built by the header
task automatic hdr_push(int inst, longint unsigned instr, output bit err);
  regs_write_check(inst, header_offsets["INSTR_LO"], regs_header_instr_word(instr, 0), 4'hF, 0,
                   "header instruction low word");
  regs_write(inst, header_offsets["INSTR_HI"], regs_header_instr_word(instr, 1), 4'hF, err);
endtask

// Write read-write fields through the header and read them back from the map
task automatic header_field_writes(int inst);
  string registers[$];
  string fields[$];
  bit [31:0] values[$];

  regs_note("writing read-write fields through the header's shifts and masks");
  registers = '{
      "CTRL",
      "CTRL",
      "START_ROUND",
      "START_ROUND",
      "DEADLINE",
      "DEADLINE",
      "LINK_TIMEOUT",
      "LINK_TIMEOUT",
      "RECORD_TIMEOUT",
      "RECORD_TIMEOUT"
  };
  fields = '{
      "SYNC_EN",
      "SESSION",
      "ROUND",
      "ROUND",
      "D",
      "D",
      "CYCLES",
      "CYCLES",
      "ROUNDS",
      "ROUNDS"
  };
  values = '{32'h1, 32'hA5, 32'hFFFF, 32'h1234, 32'd60, 32'd37, 32'd255, 32'd8, 32'd4095, 32'd1};
  for (int cause = 0; cause < 7; cause++) begin
    string names[7] = '{
        "LATE_ROUND",
        "MAP_CONFLICT",
        "QUEUE",
        "LOG_OVERFLOW",
        "DECODER",
        "LINK",
        "SYNC"
    };
    registers.push_back("IRQ_ENABLE");
    fields.push_back(names[cause]);
    values.push_back(32'h1);
  end
  for (int patch = 0; patch < RegPatches; patch++) begin
    string range_name = $sformatf("PATCH_RANGE[%0d]", patch);
    string cfg_name = $sformatf("PATCH_CFG[%0d]", patch);
    registers.push_back(range_name);
    fields.push_back("BASE");
    values.push_back(32'd1023);
    registers.push_back(range_name);
    fields.push_back("BASE");
    values.push_back(32'd0);
    registers.push_back(range_name);
    fields.push_back("COUNT");
    values.push_back(32'd1024);
    registers.push_back(cfg_name);
    fields.push_back("DISTANCE");
    values.push_back(32'd15);
    registers.push_back(cfg_name);
    fields.push_back("ENABLE");
    values.push_back(32'd1);
  end
  for (int word = 0; word < RegMapWords; word += 9) begin
    for (int entry = 0; entry < 8; entry++) begin
      registers.push_back($sformatf("MAP[%0d]", word));
      fields.push_back($sformatf("CTX%0d", entry));
      values.push_back(32'((word + entry) % 4));
      registers.push_back($sformatf("MAP[%0d]", word));
      fields.push_back($sformatf("VALID%0d", entry));
      values.push_back(32'((word + entry) % 2));
    end
  end

  foreach (registers[k]) begin
    header_field_t f = hdr(registers[k], fields[k]);
    int spec_shift;
    int spec_width;
    bit [31:0] old_value;
    bit [31:0] expected;
    if (f.offset == 12'hFFF) begin
      regs_fail($sformatf("the header has no field %s.%s", registers[k], fields[k]));
      continue;
    end
    void'(spec_field(registers[k], fields[k], spec_shift, spec_width));
    regs_get(inst, f.offset, old_value);
    regs_write_check(inst, f.offset, hdr_put(old_value, registers[k], fields[k], values[k]), 4'hF,
                     0, {registers[k], ".", fields[k], " through the header"});
    expected = old_value;
    expected &= ~(((33'h1 << spec_width) - 1) << spec_shift);
    expected |= values[k] << spec_shift;
    regs_expect(inst, f.offset, expected, 32'hFFFF_FFFF, $sformatf(
                "%s.%s written as %0d through the header", registers[k], fields[k], values[k]));
  end

  // Write map entries built by the header
  for (int slot = 3; slot < NumSlots; slot += 97) begin
    int unsigned offset;
    int unsigned entry = regs_header_map_entry(slot, slot % 4, offset);
    bit [31:0] word;
    regs_set(inst, 12'(offset), entry);
    regs_get(inst, RegAddrMap + 12'(4 * (slot / 8)), word);
    if (offset != RegAddrMap + 4 * (slot / 8) || word !== 32'({1'b0, 1'b1, 2'(slot % 4)} << (4 * (slot % 8))))
      regs_fail($sformatf(
                "header map entry of slot %0d is 0x%08h at 0x%03h, the map reads 0x%08h",
                slot,
                entry,
                offset,
                word
                ));
  end
endtask

// Check read-only fields through behaviour that sets them
task automatic header_behaviour(int inst);
  bit err;
  bit [31:0] value;
  bit [31:0] status;
  longint accepted;
  int refused = 0;

  regs_note("checking QUEUE and the refusal codes through the header");
  reset_a(4);
  hdr_push(inst, regs_header_instr_measure(
           0, 0, 8'h21, 0, hdr_const("PAULI_I"), hdr_const("BASIS_Z")), err);
  hdr_expect(inst, "OUTCOME[33]", "IN_FLIGHT", 1, "pushed measure");
  for (int k = 0; k < 2; k++)
    hdr_push(inst, regs_header_instr_cond(
             1, 8'h21, 0, hdr_const("COND_IF_ONE"), hdr_const("COND_KIND_GATE"), 3, k), err);
  hdr_expect(inst, "QUEUE", "LEVEL", 3, "three pushes");
  hdr_expect(inst, "QUEUE", "COND", 2, "two conditionals");

  hdr_push(inst, regs_header_instr_idle(2, 0), err);
  hdr_expect(inst, "QUEUE", "REFUSE", hdr_const("REFUSE_BAD_FIELD"), "idle with count 0");
  hdr_push(inst, regs_header_instr_merge(hdr_const("OP_MERGE_ZZ"), 2, 3, 0, 8'h21, 2, 0
           ) | (64'(hdr_const("ROLE_OWNER")) << 37), err);
  hdr_expect(inst, "QUEUE", "REFUSE", hdr_const("REFUSE_ID_BUSY"), "owner merge with a busy ID");
  hdr_push(inst, regs_header_instr_merge(hdr_const("OP_SPLIT"), 2, 3, 0, 1, 2, 0), err);
  hdr_expect(inst, "QUEUE", "REFUSE", hdr_const("REFUSE_SEQUENCE"), "split with no merge");
  hdr_push(inst, regs_header_instr_measure(4, 1, 8'h21, 4, 0, 0), err);
  hdr_expect(inst, "QUEUE", "REFUSE", hdr_const("REFUSE_ID_BUSY"), "measure with a busy ID");
  hdr_push(inst, regs_header_instr_cond(1, 8'h99, 0, hdr_const("COND_IF_ONE"), 0, 3, 9), err);
  hdr_expect(inst, "QUEUE", "REFUSE", hdr_const("REFUSE_ID_UNKNOWN"),
             "conditional on an unknown ID");
  refused = 5;
  for (int k = 2; k < 16; k++)
    hdr_push(inst, regs_header_instr_cond(5, 8'h21, 0, hdr_const("COND_IF_ONE"), 0, 4, k), err);
  hdr_push(inst, regs_header_instr_cond(5, 8'h21, 0, hdr_const("COND_IF_ONE"), 0, 4, 16), err);
  hdr_expect(inst, "QUEUE", "REFUSE", hdr_const("REFUSE_COND_FULL"), "seventeenth conditional");
  for (int k = 17; k < 64; k++) hdr_push(inst, regs_header_instr_idle(6, 1), err);
  hdr_expect(inst, "QUEUE", "LEVEL", 64, "full queue");
  hdr_push(inst, regs_header_instr_idle(6, 1), err);
  hdr_expect(inst, "QUEUE", "REFUSE", hdr_const("REFUSE_QUEUE_FULL"), "push into a full queue");
  refused += 2;
  hdr_expect(inst, "CNT_PUSH_REFUSED", "COUNT", refused, "refused pushes");
  hdr_expect(inst, "IRQ_STATUS", "QUEUE", 1, "queue cause");

  // Run Pauli conditionals, a rotation and a measure
  regs_note("checking STATUS, FRAME, XFORM, the log and OUTCOME through the header");
  reset_a(4);
  for (int patch = 0; patch < RegPatches; patch++) begin
    regs_set(inst, hdr($sformatf("PATCH_CFG[%0d]", patch), "ENABLE").offset, hdr_put(
             hdr_put(
                 0, $sformatf("PATCH_CFG[%0d]", patch), "ENABLE", 1
             ),
             $sformatf(
                 "PATCH_CFG[%0d]", patch
             ),
             "DISTANCE",
             3
             ));
  end
  begin
    int unsigned offset;
    int unsigned entry = regs_header_map_entry(5, 0, offset);
    regs_set(inst, 12'(offset), entry);
  end
  regs_set(inst, hdr("MAP_CTRL", "SWAP").offset, hdr_put(0, "MAP_CTRL", "SWAP", 1));
  wait_cycles(10);
  hdr_push(inst, regs_header_instr_cond(
           2, 0, 0, hdr_const("COND_ALWAYS"), hdr_const("COND_KIND_PAULI"), hdr_const("PAULI_X"), 1
           ), err);
  hdr_push(inst, regs_header_instr_cond(
           5, 0, 0, hdr_const("COND_ALWAYS"), hdr_const("COND_KIND_PAULI"), hdr_const("PAULI_Z"), 2
           ), err);
  hdr_push(inst, regs_header_instr_rotate(3), err);
  hdr_push(inst, regs_header_instr_measure(0, 0, 8'h30, 0, 0, 0), err);
  regs_start(inst, 700, 8'h44, 12);
  hdr_expect(inst, "CTRL", "RUN", 1, "running");
  hdr_expect(inst, "CTRL", "SESSION", 8'h44, "session");
  hdr_expect(inst, "STATUS", "RUNNING", 1, "running");
  regs_get(inst, hdr("STATUS", "ROUND").offset, status);
  if (hdr_get(
          status, "STATUS", "ROUND"
      ) != 32'(regs_round_number(
          inst, regs_round_index(inst, regs_bus_cycle[inst])
      )) || (hdr_get(
          status, "STATUS", "PHASE"
      ) != 32'(regs_phase(
          inst, regs_bus_cycle[inst]
      )) && hdr_get(
          status, "STATUS", "PHASE"
      ) != 32'(regs_phase(
          inst, regs_bus_cycle[inst] - 1
      ))))
    regs_fail($sformatf(
              "STATUS 0x%08h through the header gives round %0d phase %0d in cycle %0d",
              status,
              hdr_get(
                  status, "STATUS", "ROUND"
              ),
              hdr_get(
                  status, "STATUS", "PHASE"
              ),
              regs_bus_cycle[inst]
              ));

  regs_wait_phase(inst, 2, 20);
  hdr_expect(inst, "FRAME", "X2", 1, "Pauli X conditional on patch 2");
  hdr_expect(inst, "FRAME", "Z2", 0, "Pauli X conditional on patch 2");
  hdr_expect(inst, "FRAME", "Z5", 1, "Pauli Z conditional on patch 5");
  regs_expect(inst, RegAddrFrame, 32'h0000_2004, 32'hFFFF_FFFF, "FRAME by the map");
  hdr_expect(inst, "XFORM", "T3", hdr_const("XFORM_H"), "rotation of patch 3");
  hdr_expect(inst, "XFORM", "T0", hdr_const("XFORM_IDENTITY"), "patch 0");
  regs_expect(inst, RegAddrXform, 32'h9999_6999, 32'hFFFF_FFFF, "XFORM by the map");

  regs_set(inst, hdr("MAP_CTRL", "SWAP").offset, hdr_put(0, "MAP_CTRL", "SWAP", 1));
  hdr_expect(inst, "MAP_CTRL", "SWAP", 1, "swap requested while running");
  hdr_expect(inst, "STATUS", "SWAP", 1, "swap requested while running");

  regs_send_record(inst, correction(8'h66, 1'b1, 1'b0, 1'b0, 1'b0, 8'h44), accepted);
  wait_cycles(4);
  hdr_expect(inst, "IRQ_STATUS", "DECODER", 1, "record with no entry");
  hdr_expect(inst, "CNT_DECODER_ERR", "COUNT", 1, "record with no entry");
  regs_wait_phase(inst, 3, 5);
  timebase.pulse_at_phase(30);
  regs_wait_phase(inst, 3, 40);
  hdr_expect(inst, "IRQ_STATUS", "SYNC", 1, "misplaced pulse");
  regs_beat_at(inst, 0, readout_beat(regs_round_number(inst, 3) & 8'hFF, 1, 16'h1), regs_cycle_at(
               inst, 4, 50));
  wait_cycles(4);
  hdr_expect(inst, "IRQ_STATUS", "LATE_ROUND", 1, "late beat");
  regs_expect(inst, RegAddrIrqStatus, 32'h51, 32'hFFFF_FFFF, "IRQ_STATUS by the map");

  regs_send_record(inst, correction(8'h30, 1'b1, 1'b1, 1'b0, 1'b0, 8'h44), accepted);
  wait_cycles(4);
  hdr_expect(inst, "LOG_STATUS", "LEVEL", 1, "one commit");
  hdr_expect(inst, "LOG_STATUS", "EMPTY", 0, "one commit");
  hdr_expect(inst, "OUTCOME[48]", "COMMITTED", 1, "committed measure");
  hdr_expect(inst, "OUTCOME[48]", "IN_FLIGHT", 0, "committed measure");
  hdr_expect(inst, "OUTCOME[48]", "OUTCOME", 1, "committed measure");
  hdr_expect(inst, "OUTCOME[48]", "UNRELIABLE", 1, "committed measure");
  regs_get(inst, hdr("LOG_DATA", "ID").offset, value);
  if (hdr_get(
          value, "LOG_DATA", "ID"
      ) != 8'h30 || hdr_get(
          value, "LOG_DATA", "OUTCOME"
      ) != 1 || hdr_get(
          value, "LOG_DATA", "UNRELIABLE"
      ) != 1 || hdr_get(
          value, "LOG_DATA", "VALID"
      ) != 1 || hdr_get(
          value, "LOG_DATA", "ROUND"
      ) != 32'(regs_round_number(
          inst, 1
      )))
    regs_fail($sformatf(
              "LOG_DATA 0x%08h read through the header, expected id 0x30, outcome 1, %s",
              value,
              $sformatf(
                  "unreliable, valid, round %0d", regs_round_number(inst, 1)
              )
              ));
  hdr_expect(inst, "LOG_STATUS", "EMPTY", 1, "log read");
endtask

task automatic regs_header_test();
  header_static_check();
  header_instr_check();
  regs_note("resetting instance a");
  reset_a(4);
  regs_note("reading every register at the header's offset");
  for (int index = 0; index < regs_header_register_count(); index++) begin
    int unsigned offset;
    int unsigned reset_value;
    string name = regs_header_register(index, offset, reset_value);
    regs_expect(0, 12'(offset), reset_value, 32'hFFFF_FFFF, {"header reset value of ", name});
  end
  header_field_writes(0);
  header_behaviour(0);
endtask
