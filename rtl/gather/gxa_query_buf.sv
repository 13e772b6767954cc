// Query block of one head in banked single-port RAMs, reserved and released per query group.
module gxa_query_buf
  import gxa_pkg::*;
  import gxa_gather_pkg::*;
(
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic                  [          7:0]                 head_dim,
    input  logic                  [          7:0]                 query_count,
    input  logic                  [ JobSlotW-1:0]                 job_slot,
    input  logic                                                  flush,
    output logic                                                  idle,
           gxa_rd_beat_if.client                                  query_beat0,
           gxa_rd_beat_if.client                                  query_beat1,
    input  logic                  [          1:0]                 reserve_valid,
    input  logic                  [          1:0][    GroupW-1:0] reserve_group,
    input  logic                  [          1:0][GroupBeatW-1:0] reserve_beats,
    output logic                  [MaxGroups-1:0]                 group_free,
           gxa_query_rd_if.buffer                                 query_rd,
    output logic                                                  query_error,
    output logic                  [          7:0]                 query_error_detail
);

  localparam int unsigned Segments = (DimLanes * 16) / AxiDataW;
  localparam int unsigned SegmentW = (Segments > 1) ? $clog2(Segments) : 1;
  localparam int unsigned Rows = MaxQueries * Segments;
  localparam int unsigned Banks = (MaxGroups < 4) ? MaxGroups : 4;
  localparam int unsigned BankW = (Banks > 1) ? $clog2(Banks) : 1;
  localparam int unsigned BankDepth = Rows / Banks;
  localparam int unsigned BankAddrW = (BankDepth > 1) ? $clog2(BankDepth) : 1;
  localparam int unsigned GroupRows = QueryLanes * Segments;
  localparam int unsigned ElemsPerBeat = AxiDataW / 16;

  // the read data below comes straight off the RAM register
  if (query_rd.ReadLatency != 1) begin : g_latency_check
    $error("query buffer supports a read latency of one cycle only");
  end

  typedef enum logic [1:0] {
    GroupFree    = 2'd0,
    GroupLoading = 2'd1,
    GroupLoaded  = 2'd2
  } group_state_e;

  typedef struct packed {
    logic [BankW-1:0]       bank;
    logic [BankAddrW-1:0]   addr;
    logic [GroupW-1:0]      group;
    logic [QueryIndexW-1:0] query;
    logic                   nonfinite;
    logic [AxiDataW-1:0]    data;
  } write_t;

  localparam int unsigned WriteW = $bits(write_t);

  group_state_e group_state[MaxGroups];
  logic [GroupBeatW-1:0] group_expected[MaxGroups];
  logic [GroupBeatW-1:0] group_landed[MaxGroups];
  logic [MaxQueries-1:0] query_nonfinite;

  logic [2:0] beats_per_query;
  assign beats_per_query = 3'(head_dim >> 5);

  // BANK AND ROW OF A QUERY SEGMENT
  // Groups interleave over the banks, so a load waits only for a read of a
  // group in the same bank (four groups apart in the full build).
  function automatic logic [BankW+BankAddrW-1:0] locate(logic [QueryIndexW-1:0] query,
                                                        logic [SegmentW-1:0] segment);
    logic [GroupW-1:0] group;
    logic [QueryLaneW-1:0] lane;
    logic [BankAddrW-1:0] row;
    group = GroupW'(query >> QueryLaneW);
    lane  = QueryLaneW'(query);
    row   = BankAddrW'((32'(group) >> BankW) * GroupRows + 32'(lane) * Segments + 32'(segment));
    return {BankW'(group), row};
  endfunction

  // INCOMING BEATS
  logic [1:0] beat_valid;
  logic [1:0] beat_ready;
  rd_beat_t beat[2];
  logic [1:0] fifo_in_ready;
  logic [1:0][1:0] fifo_count;
  logic [1:0] fifo_out_valid;
  logic [1:0] fifo_out_ready;
  write_t fifo_in[2];
  write_t fifo_out[2];
  logic [1:0] beat_take;
  logic [1:0] beat_keep;
  logic [1:0] beat_bad;

  assign beat_valid = {query_beat1.valid, query_beat0.valid};
  assign beat[0] = query_beat0.beat;
  assign beat[1] = query_beat1.beat;
  assign query_beat0.ready = beat_ready[0];
  assign query_beat1.ready = beat_ready[1];

  for (genvar port = 0; port < 2; port++) begin : g_port
    logic [QueryIndexW+1:0] position;
    logic [QueryIndexW-1:0] first_query;
    logic [1:0] first_segment;
    logic [ElemsPerBeat-1:0] elem_bad;

    assign first_query = beat[port].tag.info[InfoQueryIndex+:QueryIndexW];
    assign first_segment = beat[port].tag.info[InfoQuerySegment+:2];
    assign position = query_advance(
        first_query, first_segment, beats_per_query, {1'b0, beat[port].beat}
    );

    for (genvar elem = 0; elem < ElemsPerBeat; elem++) begin : g_elem
      assign elem_bad[elem] = !bf16_is_finite(beat[port].data[elem*16+:16]);
    end

    // beats of an older slot are taken and dropped
    assign beat_keep[port] = beat[port].tag.slot == job_slot;
    assign beat_ready[port] = fifo_in_ready[port] || !beat_keep[port];
    assign beat_take[port] = beat_valid[port] && beat_ready[port];
    assign beat_bad[port] = beat_take[port] && beat_keep[port] &&
        (beat[port].resp[1] || beat[port].poison);

    always_comb begin
      fifo_in[port].query = position[QueryIndexW+1:2];
      {fifo_in[port].bank, fifo_in[port].addr} =
          locate(position[QueryIndexW+1:2], SegmentW'(position[1:0]));
      fifo_in[port].group = GroupW'(position[QueryIndexW+1:2] >> QueryLaneW);
      fifo_in[port].nonfinite = |elem_bad;
      fifo_in[port].data = beat[port].data;
    end

    gxa_fifo #(
        .Width(WriteW),
        .Depth(2)
    ) u_write_fifo (
        .clk      (clk),
        .rst_n    (rst_n && !flush),
        .in_valid (beat_valid[port] && beat_keep[port]),
        .in_ready (fifo_in_ready[port]),
        .in_data  (fifo_in[port]),
        .out_valid(fifo_out_valid[port]),
        .out_ready(fifo_out_ready[port]),
        .out_data (fifo_out[port]),
        .count    (fifo_count[port])
    );
  end

  // ERROR ON A QUERY BEAT
  // A beat with both an error response and poison reports the response.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      query_error <= 1'b0;
      query_error_detail <= '0;
    end else begin
      query_error <= 1'b0;
      if (!flush && |beat_bad) begin
        query_error <= 1'b1;
        if (beat_bad[0]) begin
          query_error_detail <= beat[0].resp == RespDecerr ? DetailReadDecerr :
              beat[0].resp == RespSlverr ? DetailReadSlverr : DetailReadPoison;
        end else begin
          query_error_detail <= beat[1].resp == RespDecerr ? DetailReadDecerr :
              beat[1].resp == RespSlverr ? DetailReadSlverr : DetailReadPoison;
        end
      end
    end
  end

  // BANK ARBITRATION
  // The score array reads with fixed latency, so a read owns its bank and a
  // write to that bank waits in its FIFO. Port 0 wins a bank over port 1.
  logic [BankW-1:0] read_bank;
  logic [BankAddrW-1:0] read_addr;
  logic [QueryIndexW-1:0] read_query;
  logic [1:0] write_go;

  assign read_query = QueryIndexW'({query_rd.rd_group, query_rd.rd_lane});
  assign {read_bank, read_addr} = locate(read_query, query_rd.rd_segment);

  assign write_go[0] = fifo_out_valid[0] && !(query_rd.rd_en && read_bank == fifo_out[0].bank);
  assign write_go[1] = fifo_out_valid[1] && !(query_rd.rd_en && read_bank == fifo_out[1].bank) &&
      !(write_go[0] && fifo_out[0].bank == fifo_out[1].bank);
  assign fifo_out_ready = write_go;

  // RAM BANKS
  logic [AxiDataW-1:0] bank_rdata[Banks];

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    logic bank_read;
    logic bank_write0;
    logic bank_write1;
    logic [BankAddrW-1:0] bank_addr;
    logic [AxiDataW-1:0] bank_wdata;

    assign bank_read   = query_rd.rd_en && read_bank == BankW'(bank);
    assign bank_write0 = write_go[0] && fifo_out[0].bank == BankW'(bank);
    assign bank_write1 = write_go[1] && fifo_out[1].bank == BankW'(bank);
    assign bank_addr   = bank_read ? read_addr : bank_write0 ? fifo_out[0].addr : fifo_out[1].addr;
    assign bank_wdata  = bank_write0 ? fifo_out[0].data : fifo_out[1].data;

    gxa_ram_1rw #(
        .Depth(BankDepth),
        .Width(AxiDataW)
    ) u_ram (
        .clk  (clk),
        .en   (bank_read || bank_write0 || bank_write1),
        .we   (!bank_read),
        .addr (bank_addr),
        .wdata(bank_wdata),
        .rdata(bank_rdata[bank])
    );
  end

  // READ DATA
  // Segments at or above head_dim and queries at or above query_count read
  // as zero, so stale contents of an earlier job never reach the products.
  logic [BankW-1:0] read_bank_q;
  logic read_zero_q;
  logic read_nonfinite_q;
  logic read_beyond;

  assign read_beyond = (8'(query_rd.rd_segment) >= 8'(beats_per_query)) ||
      (8'(read_query) >= query_count);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_bank_q <= '0;
      read_zero_q <= 1'b1;
      read_nonfinite_q <= 1'b0;
    end else if (query_rd.rd_en) begin
      read_bank_q <= read_bank;
      read_zero_q <= read_beyond;
      read_nonfinite_q <= query_nonfinite[read_query] && !read_beyond;
    end
  end

  assign query_rd.rd_data = read_zero_q ? '0 : bank_rdata[read_bank_q];
  assign query_rd.rd_nonfinite = read_nonfinite_q;

  // GROUP STATE
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      for (int group = 0; group < MaxGroups; group++) begin
        group_state[group] <= GroupFree;
        group_expected[group] <= '0;
        group_landed[group] <= '0;
      end
      query_nonfinite <= '0;
    end else begin
      for (int group = 0; group < MaxGroups; group++) begin
        logic [GroupBeatW-1:0] landed;
        landed = group_landed[group];
        for (int port = 0; port < 2; port++) begin
          if (write_go[port] && fifo_out[port].group == GroupW'(group)) landed = landed + 1'b1;
        end
        group_landed[group] <= landed;
        if (group_state[group] == GroupLoading && landed == group_expected[group]) begin
          group_state[group] <= GroupLoaded;
        end
        if (query_rd.release_en && query_rd.release_group == GroupW'(group)) begin
          group_state[group] <= GroupFree;
        end
        for (int port = 0; port < 2; port++) begin
          if (reserve_valid[port] && reserve_group[port] == GroupW'(group)) begin
            group_state[group] <= GroupLoading;
            group_expected[group] <= reserve_beats[port];
            group_landed[group] <= '0;
          end
        end
      end
      for (int port = 0; port < 2; port++) begin
        if (write_go[port] && fifo_out[port].nonfinite)
          query_nonfinite[fifo_out[port].query] <= 1'b1;
      end
      for (int port = 0; port < 2; port++) begin
        if (reserve_valid[port]) begin
          for (int lane = 0; lane < QueryLanes; lane++) begin
            query_nonfinite[QueryIndexW'({reserve_group[port], QueryLaneW'(lane)})] <= 1'b0;
          end
        end
      end
    end
  end

  for (genvar group = 0; group < MaxGroups; group++) begin : g_status
    assign group_free[group] = group_state[group] == GroupFree;
    assign query_rd.loaded[group] = group_state[group] == GroupLoaded;
  end

  assign idle = &group_free && fifo_count == '0;

endmodule
