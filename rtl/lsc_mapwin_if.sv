// Register window into the shadow map

interface lsc_mapwin_if;
  import lsc_pkg::*;

  localparam int unsigned WinWords = NumSlots / 8;
  localparam int unsigned WinW = $clog2(WinWords);

  logic            wr_valid;
  logic [WinW-1:0] wr_addr;
  logic [    31:0] wr_data;
  logic [     3:0] wr_strb;
  logic [WinW-1:0] rd_addr;
  logic [    31:0] rd_data;
  logic            swap_req;
  logic            swap_pending;
  logic            conflict;

  modport regs(
      output wr_valid,
      output wr_addr,
      output wr_data,
      output wr_strb,
      output rd_addr,
      input rd_data,
      output swap_req,
      input swap_pending,
      input conflict
  );

  modport bmap(
      input wr_valid,
      input wr_addr,
      input wr_data,
      input wr_strb,
      input rd_addr,
      output rd_data,
      input swap_req,
      output swap_pending,
      output conflict
  );
endinterface
