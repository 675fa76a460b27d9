// Neighbor link beats

package lsc_link_pkg;
  import lsc_tb_pkg::*;

  localparam int LinkQuietCycles = 16;
  localparam int LinkTimeoutMin = 8;

  // Control kinds
  localparam int KindReady = 0;
  localparam int KindGo = 1;
  localparam int KindSplitGo = 2;
  localparam int KindHello = 3;

  typedef struct packed {
    logic erased;
    logic parity;
    logic partial;
    logic split;
    logic epoch;
    logic valid;
  } report_t;

  typedef struct {
    bit control;
    int kind;
    int tag;
    bit epoch;
    int value;
    report_t reports[NumLinkTags];
    bit well_formed;
    string problem;
  } link_beat_t;

  function automatic logic [31:0] control_beat(int kind, int tag, bit epoch, int value);
    logic [31:0] beat;
    beat = '0;
    beat[31] = 1'b1;
    beat[30:28] = 3'(kind);
    beat[27:26] = 2'(tag);
    beat[25] = epoch;
    beat[3:0] = 4'(value);
    return beat;
  endfunction

  function automatic logic [31:0] ready_beat(int tag, bit epoch, int distance);
    return control_beat(KindReady, tag, epoch, distance);
  endfunction

  function automatic logic [31:0] go_beat(int tag, bit epoch, int length);
    return control_beat(KindGo, tag, epoch, length);
  endfunction

  function automatic logic [31:0] split_go_beat(int tag, bit epoch);
    return control_beat(KindSplitGo, tag, epoch, 0);
  endfunction

  function automatic logic [31:0] hello_beat();
    return control_beat(KindHello, 0, 1'b0, 0);
  endfunction

  function automatic report_t report_field(bit epoch, bit split, bit partial, bit parity,
                                           bit erased);
    report_t field;
    field.valid   = 1'b1;
    field.epoch   = epoch;
    field.split   = split;
    field.partial = partial;
    field.parity  = parity;
    field.erased  = erased;
    return field;
  endfunction

  // Report beat carrying one field
  function automatic logic [31:0] report_beat(int tag, report_t field);
    logic [31:0] beat;
    beat = '0;
    beat[6*tag+:6] = field;
    return beat;
  endfunction

  function automatic string kind_name(int kind);
    case (kind)
      KindReady: return "READY";
      KindGo: return "GO";
      KindSplitGo: return "SPLIT-GO";
      KindHello: return "HELLO";
      default: return $sformatf("kind %0d", kind);
    endcase
  endfunction

  // Split a beat into its fields and check its format
  function automatic link_beat_t decode_beat(logic [31:0] beat);
    link_beat_t d;
    d.control = beat[31];
    d.kind = int'(beat[30:28]);
    d.tag = int'(beat[27:26]);
    d.epoch = beat[25];
    d.value = int'(beat[3:0]);
    for (int t = 0; t < NumLinkTags; t++) d.reports[t] = beat[6*t+:6];
    d.well_formed = 1'b1;
    d.problem = "";
    if ($isunknown(beat)) begin
      d.well_formed = 1'b0;
      d.problem = "unknown bits";
    end else if (!d.control) begin
      if (beat[30:24] != 0) begin
        d.well_formed = 1'b0;
        d.problem = "nonzero bits 30:24 in a report beat";
      end
    end else if (d.kind > KindHello) begin
      d.well_formed = 1'b0;
      d.problem = "reserved control kind";
    end else if (beat[24:4] != 0) begin
      d.well_formed = 1'b0;
      d.problem = "nonzero bits 24:4 in a control beat";
    end else if (d.kind == KindHello && beat[27:0] != 0) begin
      d.well_formed = 1'b0;
      d.problem = "HELLO with a nonzero tag, epoch or value";
    end else if (d.kind == KindSplitGo && d.value != 0) begin
      d.well_formed = 1'b0;
      d.problem = "SPLIT-GO with a nonzero value";
    end else if ((d.kind == KindReady || d.kind == KindGo) && (d.value < 3 || d.value > 15)) begin
      d.well_formed = 1'b0;
      d.problem = "distance or merge length outside 3 to 15";
    end
    return d;
  endfunction

  function automatic string beat_text(logic [31:0] beat);
    link_beat_t d;
    string text;
    d = decode_beat(beat);
    if (d.control) begin
      if (d.kind == KindHello) return "HELLO";
      return $sformatf(
          "%s tag %0d epoch %0d value %0d", kind_name(d.kind), d.tag, d.epoch, d.value
      );
    end
    text = "report";
    for (int t = 0; t < NumLinkTags; t++)
    if (d.reports[t].valid)
      text = {
        text,
        $sformatf(
            " [tag %0d epoch %0d%s%s parity %0d%s]",
            t,
            d.reports[t].epoch,
            d.reports[t].split ? " split" : "",
            d.reports[t].partial ? " partial" : "",
            d.reports[t].parity,
            d.reports[t].erased ? " erased" : ""
        )
      };
    return text;
  endfunction

endpackage
