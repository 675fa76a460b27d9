// Decoder configuration

interface lsc_dec_cfg_if;
  import lsc_dec_pkg::*;

  win_count_t commit_layers;
  win_count_t buffer_layers;
  logic       flush;

  modport regs(output commit_layers, output buffer_layers, output flush);
  modport unit(input commit_layers, input buffer_layers, input flush);
endinterface
