interface dpq_spad_if;
  import dpq_pkg::*;

  logic                           wr_valid;
  logic                           wr_ready;
  logic                           wr_part;
  logic [SLOT_W-1:0]              wr_slot;
  logic [ LANES-1:0]              wr_en;
  logic [ LANES-1:0][SADDR_W-1:0] wr_addr;
  logic [ LANES-1:0][ COEF_W-1:0] wr_data;

  logic                           rd_valid;
  logic                           rd_ready;
  logic                           rd_part;
  logic [SLOT_W-1:0]              rd_slot;
  logic [ LANES-1:0][SADDR_W-1:0] rd_addr;

  logic                           rsp_valid;
  logic [ LANES-1:0][ COEF_W-1:0] rsp_data;

  modport client(
      output wr_valid,
      output wr_part,
      output wr_slot,
      output wr_en,
      output wr_addr,
      output wr_data,
      input wr_ready,
      output rd_valid,
      output rd_part,
      output rd_slot,
      output rd_addr,
      input rd_ready,
      input rsp_valid,
      input rsp_data
  );
  modport spad(
      input wr_valid,
      input wr_part,
      input wr_slot,
      input wr_en,
      input wr_addr,
      input wr_data,
      output wr_ready,
      input rd_valid,
      input rd_part,
      input rd_slot,
      input rd_addr,
      output rd_ready,
      output rsp_valid,
      output rsp_data
  );
  modport mon(
      input wr_valid,
      input wr_part,
      input wr_slot,
      input wr_en,
      input wr_addr,
      input wr_data,
      input wr_ready,
      input rd_valid,
      input rd_part,
      input rd_slot,
      input rd_addr,
      input rd_ready,
      input rsp_valid,
      input rsp_data
  );
endinterface
