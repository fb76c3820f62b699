interface dpq_dsa_dma_if;
  import dpq_dsa_pkg::*;

  // read segments
  logic                          rd_valid;
  logic                          rd_ready;
  logic     [    DSA_ADDR_W-1:0] rd_addr;
  logic     [ DSA_MSG_LEN_W-1:0] rd_len;
  logic                          rd_prefix;
  logic     [              15:0] rd_prefix_data;
  logic                          rd_last;

  // sigma write
  logic                          wr_valid;
  logic                          wr_ready;
  logic     [    DSA_ADDR_W-1:0] wr_addr;
  logic     [              15:0] wr_len;
  logic                          wr_done;

  // job-wide
  logic     [DSA_AXI_USER_W-1:0] stream_id;
  logic                          abort;
  logic                          idle;
  logic                          err;
  dsa_bus_e                      err_code;

  modport seq(
      output rd_valid,
      output rd_addr,
      output rd_len,
      output rd_prefix,
      output rd_prefix_data,
      output rd_last,
      input rd_ready,
      output wr_valid,
      output wr_addr,
      output wr_len,
      input wr_ready,
      input wr_done,
      output stream_id,
      output abort,
      input idle,
      input err,
      input err_code
  );
  modport dma(
      input rd_valid,
      input rd_addr,
      input rd_len,
      input rd_prefix,
      input rd_prefix_data,
      input rd_last,
      output rd_ready,
      input wr_valid,
      input wr_addr,
      input wr_len,
      output wr_ready,
      output wr_done,
      input stream_id,
      input abort,
      output idle,
      output err,
      output err_code
  );
  modport mon(
      input rd_valid,
      input rd_addr,
      input rd_len,
      input rd_prefix,
      input rd_prefix_data,
      input rd_last,
      input rd_ready,
      input wr_valid,
      input wr_addr,
      input wr_len,
      input wr_ready,
      input wr_done,
      input stream_id,
      input abort,
      input idle,
      input err,
      input err_code
  );
endinterface
