interface dpq_stream_if;
  import dpq_pkg::*;

  logic                      valid;
  logic                      ready;
  logic [      STREAM_W-1:0] data;
  logic [STREAM_BYTES_W-1:0] nbytes;
  logic                      last;

  modport src(output valid, output data, output nbytes, output last, input ready);
  modport snk(input valid, input data, input nbytes, input last, output ready);
  modport mon(input valid, input data, input nbytes, input last, input ready);
endinterface
