module dpq_dsa_dma_pack
  import dpq_pkg::STREAM_W;
  import dpq_pkg::STREAM_BYTES_W;
#(
    parameter  int unsigned AXI_DATA_WIDTH = 128,
    localparam int unsigned BEAT_BYTES     = AXI_DATA_WIDTH / 8,
    localparam int unsigned BYTE_COUNT_W   = $clog2(BEAT_BYTES) + 1
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      flush,
    input  logic                      stop,
    input  logic                      item_valid,
    output logic                      item_ready,
    input  logic [AXI_DATA_WIDTH-1:0] item_data,
    input  logic [  BYTE_COUNT_W-1:0] item_bytes,
    input  logic                      item_last,
    output logic                      out_valid,
    input  logic                      out_ready,
    output logic [      STREAM_W-1:0] out_data,
    output logic [STREAM_BYTES_W-1:0] out_nbytes,
    output logic                      out_last,
    output logic                      idle
);

  // the hold takes a piece while at most one output beat is in it
  localparam int unsigned OUT_BYTES = STREAM_W / 8;
  localparam int unsigned HOLD_BYTES = OUT_BYTES + BEAT_BYTES;
  localparam int unsigned HOLD_W = 8 * HOLD_BYTES;
  localparam int unsigned COUNT_W = $clog2(HOLD_BYTES + 1);
  localparam int unsigned PLACE_W = $clog2(OUT_BYTES + 1);
  localparam logic [COUNT_W-1:0] OUT_COUNT = COUNT_W'(OUT_BYTES);

  // bytes above the count are always zero
  logic [ HOLD_W-1:0] hold;
  logic [COUNT_W-1:0] count;
  logic               last_pending;

  logic               full_beat;
  logic               out_fire;
  logic [ HOLD_W-1:0] kept;
  logic [COUNT_W-1:0] kept_count;
  logic               take;
  logic [PLACE_W-1:0] place;
  logic [ HOLD_W-1:0] placed;

  // a full beat leaves only when a byte follows it or the stream has ended, so that the last
  // beat of a stream is never an empty one unless the stream holds no byte
  assign full_beat = count > OUT_COUNT;

  // after a bus error a beat already offered stays until taken, and nothing follows it; an
  // abort withdraws it
  logic offered;
  logic drop;

  assign drop = flush || (stop && !offered);
  assign out_valid = rst_n && !flush && (stop ? offered : (full_beat || last_pending));
  assign out_data = hold[STREAM_W-1:0];
  assign out_nbytes = full_beat ? STREAM_BYTES_W'(OUT_BYTES) : STREAM_BYTES_W'(count);
  assign out_last = last_pending && !full_beat;
  assign out_fire = out_valid && out_ready;

  assign kept = out_fire ? (hold >> STREAM_W) : hold;
  assign kept_count = !out_fire ? count : full_beat ? count - OUT_COUNT : '0;

  assign item_ready = rst_n && !flush && !stop && !last_pending && kept_count <= OUT_COUNT;
  assign take = item_valid && item_ready;
  assign place = PLACE_W'(kept_count);
  assign placed = HOLD_W'(item_data) << {place, 3'b000};

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      offered <= 1'b0;
    end else begin
      offered <= out_valid && !out_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || drop) begin
      hold <= '0;
      count <= '0;
      last_pending <= 1'b0;
    end else begin
      hold  <= take ? (kept | placed) : kept;
      count <= kept_count + (take ? COUNT_W'(item_bytes) : '0);
      if (take && item_last) begin
        last_pending <= 1'b1;
      end else if (out_fire && out_last) begin
        last_pending <= 1'b0;
      end
    end
  end

  assign idle = count == '0 && !last_pending;

endmodule
