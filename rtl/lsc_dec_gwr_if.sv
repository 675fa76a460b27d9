// Graph writes and swaps from the registers

interface lsc_dec_gwr_if;
  import lsc_dec_pkg::*;

  // Entry write, refused by the register unit while its bank is in use
  logic                        wr_valid;
  logic                        wr_bank;
  slot_t                       wr_slot;
  graph_entry_t                wr_entry;
  logic         [NumBanks-1:0] bank_in_use;

  // Swap request and state
  logic                        swap_valid;
  logic                        swap_bank;
  round_t                      swap_round;
  logic                        swap_pending;
  logic                        active_valid;
  logic                        active_bank;

  // Listings found not to be edges by the check, one pulse each
  logic                        asym;

  modport regs(
      output wr_valid,
      output wr_bank,
      output wr_slot,
      output wr_entry,
      input bank_in_use,
      output swap_valid,
      output swap_bank,
      output swap_round,
      input swap_pending,
      input active_valid,
      input active_bank,
      input asym
  );
  modport graph(
      input wr_valid,
      input wr_bank,
      input wr_slot,
      input wr_entry,
      output bank_in_use,
      input swap_valid,
      input swap_bank,
      input swap_round,
      output swap_pending,
      output active_valid,
      output active_bank,
      output asym
  );
endinterface
