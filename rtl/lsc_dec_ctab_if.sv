// Cluster table port inside the engine

interface lsc_dec_ctab_if;
  import lsc_dec_engine_pkg::*;

  // Data one cycle after a read
  logic           en;
  logic           we;
  cluster_t       addr;
  cluster_entry_t wdata;
  cluster_entry_t rdata;

  modport client(output en, output we, output addr, output wdata, input rdata);
  modport ram(input en, input we, input addr, input wdata, output rdata);
endinterface
