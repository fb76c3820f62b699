module dpq_spad
  import dpq_pkg::*;
#(
    localparam int unsigned CLIENTS = 2
) (
    input  logic                          clk,
    input  logic                          rst_n,
           dpq_bank_if.spad               poly,
           dpq_spad_if.spad               sampler,
           dpq_spad_if.spad               codec,
    input  logic            [NUM_CTX-1:0] scrub_req,
    output logic            [NUM_CTX-1:0] scrub_busy,
    output logic            [CLIENTS-1:0] stream_wr_idle
);

  localparam int unsigned CLIENT_SAMPLER = 0;
  localparam int unsigned CLIENT_CODEC = 1;
  localparam int unsigned MACRO_ROW_W = 7;

  logic [CLIENTS-1:0][BANKS-1:0] rd_head_valid;
  logic [CLIENTS-1:0][BANKS-1:0] rd_head_live;
  logic [CLIENTS-1:0][BANKS-1:0] rd_head_part;
  logic [CLIENTS-1:0][BANKS-1:0][ROW_W-1:0] rd_head_row;
  logic [CLIENTS-1:0][BANKS-1:0] rd_grant;
  logic [CLIENTS-1:0][BANKS-1:0][COEF_W-1:0] rd_return_data;
  logic [CLIENTS-1:0][BANKS-1:0] return_part_q;
  logic [CLIENTS-1:0][BANKS-1:0] return_zero_q;
  logic [CLIENTS-1:0][BANKS-1:0] wr_head_valid;
  logic [CLIENTS-1:0][BANKS-1:0] wr_head_live;
  logic [CLIENTS-1:0][BANKS-1:0] wr_head_part;
  logic [CLIENTS-1:0][BANKS-1:0][ROW_W-1:0] wr_head_row;
  logic [CLIENTS-1:0][BANKS-1:0][COEF_W-1:0] wr_head_data;
  logic [CLIENTS-1:0][BANKS-1:0] wr_head_write;
  logic [CLIENTS-1:0][BANKS-1:0] wr_grant;

  logic [NUM_CTX-1:0][MACRO_ROW_W-1:0] scrub_row;
  logic [NUM_CTX-1:0] stream_open;
  logic [NUM_CTX-1:0][BANKS-1:0] poly_rd_hit;
  logic [NUM_CTX-1:0][BANKS-1:0] poly_wr_hit;
  logic [NUM_CTX-1:0][BANKS-1:0][CLIENTS-1:0] stream_rd_grant;
  logic [NUM_CTX-1:0][BANKS-1:0][CLIENTS-1:0] stream_wr_grant;
  logic [NUM_CTX-1:0][BANKS-1:0][CLIENTS-1:0] stream_rd_done;
  logic [NUM_CTX-1:0][BANKS-1:0][CLIENTS-1:0] stream_wr_done;
  logic [NUM_CTX-1:0][BANKS-1:0] bank_rd_en;
  logic [NUM_CTX-1:0][BANKS-1:0][ROW_W-1:0] bank_rd_row;
  logic [NUM_CTX-1:0][BANKS-1:0][COEF_W-1:0] bank_rd_data;
  logic [NUM_CTX-1:0][BANKS-1:0] bank_wr_en;
  logic [NUM_CTX-1:0][BANKS-1:0][ROW_W-1:0] bank_wr_row;
  logic [NUM_CTX-1:0][BANKS-1:0][COEF_W-1:0] bank_wr_data;
  logic [BANKS-1:0] poly_rd_en_q;
  logic poly_rd_part_q;

  // stream clients, the sampler with uniform writes so that its timing does not follow its data
  dpq_spad_client #(
      .UNIFORM_WRITES(1'b1)
  ) u_sampler (
      .clk           (clk),
      .rst_n         (rst_n),
      .port          (sampler),
      .part_busy     (scrub_busy),
      .rd_head_valid (rd_head_valid[CLIENT_SAMPLER]),
      .rd_head_live  (rd_head_live[CLIENT_SAMPLER]),
      .rd_head_part  (rd_head_part[CLIENT_SAMPLER]),
      .rd_head_row   (rd_head_row[CLIENT_SAMPLER]),
      .rd_grant      (rd_grant[CLIENT_SAMPLER]),
      .rd_return_data(rd_return_data[CLIENT_SAMPLER]),
      .wr_head_valid (wr_head_valid[CLIENT_SAMPLER]),
      .wr_head_live  (wr_head_live[CLIENT_SAMPLER]),
      .wr_head_part  (wr_head_part[CLIENT_SAMPLER]),
      .wr_head_row   (wr_head_row[CLIENT_SAMPLER]),
      .wr_head_data  (wr_head_data[CLIENT_SAMPLER]),
      .wr_head_write (wr_head_write[CLIENT_SAMPLER]),
      .wr_grant      (wr_grant[CLIENT_SAMPLER]),
      .wr_idle       (stream_wr_idle[CLIENT_SAMPLER])
  );

  dpq_spad_client #(
      .UNIFORM_WRITES(1'b0)
  ) u_codec (
      .clk           (clk),
      .rst_n         (rst_n),
      .port          (codec),
      .part_busy     (scrub_busy),
      .rd_head_valid (rd_head_valid[CLIENT_CODEC]),
      .rd_head_live  (rd_head_live[CLIENT_CODEC]),
      .rd_head_part  (rd_head_part[CLIENT_CODEC]),
      .rd_head_row   (rd_head_row[CLIENT_CODEC]),
      .rd_grant      (rd_grant[CLIENT_CODEC]),
      .rd_return_data(rd_return_data[CLIENT_CODEC]),
      .wr_head_valid (wr_head_valid[CLIENT_CODEC]),
      .wr_head_live  (wr_head_live[CLIENT_CODEC]),
      .wr_head_part  (wr_head_part[CLIENT_CODEC]),
      .wr_head_row   (wr_head_row[CLIENT_CODEC]),
      .wr_head_data  (wr_head_data[CLIENT_CODEC]),
      .wr_head_write (wr_head_write[CLIENT_CODEC]),
      .wr_grant      (wr_grant[CLIENT_CODEC]),
      .wr_idle       (stream_wr_idle[CLIENT_CODEC])
  );

  // scrub, one macro row of every bank a cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub_busy <= '1;
      scrub_row  <= '0;
    end else begin
      for (int part = 0; part < NUM_CTX; part++) begin
        if (scrub_req[part]) begin
          scrub_busy[part] <= 1'b1;
          scrub_row[part]  <= '0;
        end else if (scrub_busy[part]) begin
          scrub_row[part] <= scrub_row[part] + 1'b1;
          if (scrub_row[part] == '1) begin
            scrub_busy[part] <= 1'b0;
          end
        end
      end
    end
  end

  assign stream_open = ~poly.lock & ~scrub_busy;

  // bank ports: polynomial unit first, then the stream queues
  for (genvar part = 0; part < NUM_CTX; part++) begin : g_part
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic [CLIENTS-1:0] rd_want;
      logic [CLIENTS-1:0] wr_want;
      logic [CLIENTS-1:0] rd_retire;
      logic [CLIENTS-1:0] wr_retire;
      logic rd_priority;
      logic wr_priority;

      assign poly_rd_hit[part][bank] = poly.rd_en[bank] && (poly.rd_part == 1'(part));
      assign poly_wr_hit[part][bank] = poly.wr_en[bank] && (poly.wr_part == 1'(part));

      // requests queued when their partition was scrubbed retire without a port
      for (genvar client = 0; client < CLIENTS; client++) begin : g_client
        assign rd_want[client] = rd_head_valid[client][bank] && rd_head_live[client][bank]
            && (rd_head_part[client][bank] == 1'(part)) && stream_open[part]
            && !poly_rd_hit[part][bank];
        assign wr_want[client] = wr_head_valid[client][bank] && wr_head_live[client][bank]
            && (wr_head_part[client][bank] == 1'(part)) && stream_open[part]
            && !poly_wr_hit[part][bank];
        assign rd_retire[client] = rd_head_valid[client][bank]
            && (rd_head_part[client][bank] == 1'(part))
            && (scrub_busy[part] || !rd_head_live[client][bank]);
        assign wr_retire[client] = wr_head_valid[client][bank]
            && (wr_head_part[client][bank] == 1'(part))
            && (scrub_busy[part] || !wr_head_live[client][bank]);
      end

      assign stream_rd_grant[part][bank][0] = rd_want[0] && (!rd_want[1] || !rd_priority);
      assign stream_rd_grant[part][bank][1] = rd_want[1] && (!rd_want[0] || rd_priority);
      assign stream_wr_grant[part][bank][0] = wr_want[0] && (!wr_want[1] || !wr_priority);
      assign stream_wr_grant[part][bank][1] = wr_want[1] && (!wr_want[0] || wr_priority);
      assign stream_rd_done[part][bank] = stream_rd_grant[part][bank] | rd_retire;
      assign stream_wr_done[part][bank] = stream_wr_grant[part][bank] | wr_retire;

      // the client that lost a tie wins the next one
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          rd_priority <= 1'b0;
          wr_priority <= 1'b0;
        end else begin
          if (&rd_want) begin
            rd_priority <= !rd_priority;
          end
          if (&wr_want) begin
            wr_priority <= !wr_priority;
          end
        end
      end

      assign bank_rd_en[part][bank] = poly_rd_hit[part][bank] || (|stream_rd_grant[part][bank]);
      assign bank_wr_en[part][bank] = poly_wr_hit[part][bank]
          || (stream_wr_grant[part][bank][CLIENT_SAMPLER] && wr_head_write[CLIENT_SAMPLER][bank])
          || (stream_wr_grant[part][bank][CLIENT_CODEC] && wr_head_write[CLIENT_CODEC][bank]);

      always_comb begin
        if (poly_rd_hit[part][bank]) begin
          bank_rd_row[part][bank] = poly.rd_row[bank];
        end else if (stream_rd_grant[part][bank][CLIENT_SAMPLER]) begin
          bank_rd_row[part][bank] = rd_head_row[CLIENT_SAMPLER][bank];
        end else begin
          bank_rd_row[part][bank] = rd_head_row[CLIENT_CODEC][bank];
        end

        if (poly_wr_hit[part][bank]) begin
          bank_wr_row[part][bank]  = poly.wr_row[bank];
          bank_wr_data[part][bank] = poly.wr_data[bank];
        end else if (stream_wr_grant[part][bank][CLIENT_SAMPLER]) begin
          bank_wr_row[part][bank]  = wr_head_row[CLIENT_SAMPLER][bank];
          bank_wr_data[part][bank] = wr_head_data[CLIENT_SAMPLER][bank];
        end else begin
          bank_wr_row[part][bank]  = wr_head_row[CLIENT_CODEC][bank];
          bank_wr_data[part][bank] = wr_head_data[CLIENT_CODEC][bank];
        end
      end

      dpq_spad_bank u_bank (
          .clk      (clk),
          .rd_en    (bank_rd_en[part][bank]),
          .rd_row   (bank_rd_row[part][bank]),
          .rd_data  (bank_rd_data[part][bank]),
          .wr_en    (bank_wr_en[part][bank]),
          .wr_row   (bank_wr_row[part][bank]),
          .wr_data  (bank_wr_data[part][bank]),
          .scrub_en (scrub_busy[part]),
          .scrub_row(scrub_row[part])
      );
    end
  end

  // grants seen by each client
  for (genvar client = 0; client < CLIENTS; client++) begin : g_grant
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      assign rd_grant[client][bank] = stream_rd_done[0][bank][client]
          || stream_rd_done[1][bank][client];
      assign wr_grant[client][bank] = stream_wr_done[0][bank][client]
          || stream_wr_done[1][bank][client];

      always_ff @(posedge clk) begin
        if (rd_grant[client][bank]) begin
          return_part_q[client][bank] <= rd_head_part[client][bank];
          return_zero_q[client][bank] <= scrub_busy[rd_head_part[client][bank]]
              || !rd_head_live[client][bank];
        end
      end

      assign rd_return_data[client][bank] = return_zero_q[client][bank] ? '0
          : bank_rd_data[return_part_q[client][bank]][bank];
    end
  end

  // polynomial unit read data, registered after the macro
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      poly_rd_en_q <= '0;
    end else begin
      poly_rd_en_q <= poly.rd_en;
    end
  end

  always_ff @(posedge clk) begin
    poly_rd_part_q <= poly.rd_part;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (poly_rd_en_q[bank]) begin
        poly.rd_data[bank] <= bank_rd_data[poly_rd_part_q][bank];
      end
    end
  end

endmodule
