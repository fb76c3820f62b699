interface dpq_bank_if;
  import dpq_pkg::*;

  logic [NUM_CTX-1:0]             lock;
  logic                           rd_part;
  logic [  BANKS-1:0]             rd_en;
  logic [  BANKS-1:0][ ROW_W-1:0] rd_row;
  logic [  BANKS-1:0][COEF_W-1:0] rd_data;
  logic                           wr_part;
  logic [  BANKS-1:0]             wr_en;
  logic [  BANKS-1:0][ ROW_W-1:0] wr_row;
  logic [  BANKS-1:0][COEF_W-1:0] wr_data;

  modport poly(
      output lock,
      output rd_part,
      output rd_en,
      output rd_row,
      input rd_data,
      output wr_part,
      output wr_en,
      output wr_row,
      output wr_data
  );
  modport spad(
      input lock,
      input rd_part,
      input rd_en,
      input rd_row,
      output rd_data,
      input wr_part,
      input wr_en,
      input wr_row,
      input wr_data
  );
  modport mon(
      input lock,
      input rd_part,
      input rd_en,
      input rd_row,
      input rd_data,
      input wr_part,
      input wr_en,
      input wr_row,
      input wr_data
  );
endinterface
