// Neighbor list check and read address generation for queries, scales and tile rows.
module gxa_gather
  import gxa_pkg::*;
  import gxa_gather_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic job_start,
    input desc_t job_desc,
    input logic [JobSlotW-1:0] job_slot,
    input logic flush,
    output logic idle,
    gxa_rd_req_if.client req0,
    gxa_rd_req_if.client req1,
    gxa_rd_beat_if.client nbr_beat,
    gxa_fill_if.gather key_fill,
    gxa_fill_if.gather value_fill,
    input logic [1:0] scale_release_valid,  // key, value
    input logic [1:0][ScaleEntryW-1:0] scale_release_entry,
    input logic [MaxGroups-1:0] group_free,
    output logic [1:0] query_reserve_valid,  // by port
    output logic [1:0][GroupW-1:0] query_reserve_group,
    output logic [1:0][GroupBeatW-1:0] query_reserve_beats,
    output logic stream_valid,
    output logic [StreamW-1:0] stream_tokens,
    output logic [15:0] masked_neighbors,
    output fp32_t nbr_bias[MaxNeighbors]
);

  localparam int unsigned ListBeatW = (ListBeats > 1) ? $clog2(ListBeats) : 1;

  typedef enum logic [2:0] {
    StateIdle   = 3'd0,
    StateList   = 3'd1,
    StateOffset = 3'd2,
    StateCount  = 3'd3,
    StateReport = 3'd4,
    StateBursts = 3'd5
  } state_e;

  state_e state;
  logic attention;
  logic [2:0] list_beats;

  assign attention  = job_desc.mode == ModeAttention;
  assign list_beats = 3'((job_desc.nbr_count + 8'(NbrPerBeat - 1)) >> $clog2(NbrPerBeat));

  // LIST BURSTS
  logic list_req_valid;
  logic list_req_ready;
  rd_req_t list_req;
  logic [AxiAddrW-1:0] list_addr;
  logic [2:0] list_issue_left;
  logic [2:0] list_issued;
  logic [6:0] list_to_page;
  logic [2:0] list_burst;

  assign list_to_page = 7'd64 - {1'b0, list_addr[11:6]};
  always_comb begin
    list_burst = (list_issue_left > 3'd4) ? 3'd4 : list_issue_left;
    if (list_to_page < 7'(list_burst)) list_burst = 3'(list_to_page);
  end
  assign list_req_valid = state == StateList && list_issue_left != '0;
  always_comb begin
    list_req = '0;
    list_req.addr = list_addr;
    list_req.len = 2'(list_burst - 3'd1);
    list_req.tag.slot = job_slot;
    list_req.tag.client = ClientNbr;
    list_req.tag.info[InfoListBeat+:2] = 2'(list_issued);
  end

  // LIST BEATS
  logic [AxiDataW-1:0] list_data[ListBeats];
  logic [MaxNeighbors-1:0] nbr_masked;
  logic [2:0] list_landed;
  logic list_take;
  logic [ListBeatW-1:0] list_beat;
  logic list_beat_bad;

  assign nbr_beat.ready = 1'b1;
  assign list_take = nbr_beat.valid && state == StateList && nbr_beat.beat.tag.slot == job_slot;
  assign list_beat = ListBeatW'(nbr_beat.beat.tag.info[InfoListBeat+:2] + 2'(nbr_beat.beat.beat));
  assign list_beat_bad = nbr_beat.beat.resp[1] || nbr_beat.beat.poison;

  always_ff @(posedge clk) begin
    if (list_take) list_data[list_beat] <= nbr_beat.beat.data;
  end

  // An entry is masked by a list error, an index at or beyond the bound, or
  // a non-finite bias while bias is enabled.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nbr_masked <= '0;
    end else if (job_start) begin
      nbr_masked <= '0;
    end else if (list_take) begin
      for (int entry = 0; entry < NbrPerBeat; entry++) begin
        logic [63:0] field;
        int unsigned nbr;
        field = nbr_beat.beat.data[entry*64+:64];
        nbr   = int'(list_beat) * NbrPerBeat + entry;
        if (nbr < MaxNeighbors) begin
          nbr_masked[nbr] <= list_beat_bad || field[31:0] >= job_desc.table_bound ||
              (job_desc.bias_en && !fp32_is_finite(field[63:32]));
        end
      end
    end
  end

  // CHUNK OFFSETS
  // index x chunk stride for every entry, one a cycle through a two-stage
  // multiplier, so the row walk needs no multiplier of its own.
  logic [AxiAddrW-1:0] chunk_offset[MaxNeighbors];
  logic [NeighborW:0] offset_next;
  logic offset_valid0;
  logic [NeighborW-1:0] offset_nbr0;
  logic [31:0] offset_index0;
  logic offset_valid1;
  logic [NeighborW-1:0] offset_nbr1;
  logic [31:0] partial_low;
  logic [31:0] partial_mid0;
  logic [31:0] partial_mid1;
  logic [31:0] partial_high;
  logic [31:0] list_index[MaxNeighbors];

  for (genvar nbr = 0; nbr < MaxNeighbors; nbr++) begin : g_index
    assign list_index[nbr] = list_data[nbr/NbrPerBeat][(nbr%NbrPerBeat)*64+:32];
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      offset_valid0 <= 1'b0;
      offset_valid1 <= 1'b0;
    end else begin
      offset_valid0 <= state == StateOffset && offset_next < (NeighborW + 1)'(job_desc.nbr_count);
      offset_valid1 <= offset_valid0;
    end
  end

  always_ff @(posedge clk) begin
    offset_nbr0   <= NeighborW'(offset_next);
    offset_index0 <= list_index[NeighborW'(offset_next)];
    offset_nbr1   <= offset_nbr0;
    partial_low   <= offset_index0[15:0] * job_desc.chunk_stride[15:0];
    partial_mid0  <= offset_index0[15:0] * job_desc.chunk_stride[31:16];
    partial_mid1  <= offset_index0[31:16] * job_desc.chunk_stride[15:0];
    partial_high  <= offset_index0[31:16] * job_desc.chunk_stride[31:16];
    if (offset_valid1) begin
      chunk_offset[offset_nbr1] <= {32'd0, partial_low} + {16'd0, partial_mid0, 16'd0} +
          {16'd0, partial_mid1, 16'd0} + {partial_high, 32'd0};
    end
  end

  // STREAM LENGTH AND MASKED COUNT
  logic [MaxNeighbors-1:0] nbr_in_list;
  logic [MaxNeighbors-1:0] nbr_active;
  logic [NeighborW:0] active_count;
  logic [HeadTileW-1:0] head_tiles;
  logic [TokenCountW-1:0] last_tile_tokens;

  for (genvar nbr = 0; nbr < MaxNeighbors; nbr++) begin : g_in_list
    assign nbr_in_list[nbr] = 8'(nbr) < job_desc.nbr_count;
  end
  assign nbr_active = nbr_in_list & ~nbr_masked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_count <= '0;
      stream_tokens <= '0;
      masked_neighbors <= '0;
      head_tiles <= '0;
    end else if (job_start) begin
      active_count <= '0;
      stream_tokens <= '0;
      masked_neighbors <= '0;
      head_tiles <= '0;
    end else if (state == StateCount) begin
      active_count <= ($bits(active_count))'($countones(nbr_active));
    end else if (state == StateReport) begin
      stream_tokens <= StreamW'(active_count) * StreamW'(job_desc.chunk_len);
      masked_neighbors <= (16'(job_desc.nbr_count) - 16'(active_count)) * 16'(job_desc.head_count);
      head_tiles <= HeadTileW'((StreamW'(active_count) * StreamW'(job_desc.chunk_len) +
                                StreamW'(TileTokens - 1)) >> TokenW);
    end
  end

  assign last_tile_tokens = (stream_tokens[TokenW-1:0] == '0) ? TokenCountW'(TileTokens) :
      TokenCountW'(stream_tokens[TokenW-1:0]);

  // bias of a masked or unused slot reads as zero
  for (genvar nbr = 0; nbr < MaxNeighbors; nbr++) begin : g_bias
    assign nbr_bias[nbr] = (job_desc.bias_en && nbr_active[nbr]) ?
        list_data[nbr/NbrPerBeat][(nbr%NbrPerBeat)*64+32+:32] : '0;
  end

  // JOB SEQUENCE
  logic rows_start;
  logic key_start;
  logic value_start;
  logic key_busy;
  logic value_busy;

  assign rows_start  = state == StateBursts && stream_valid;
  assign key_start   = rows_start && attention && stream_tokens != '0;
  assign value_start = rows_start && stream_tokens != '0;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state <= StateIdle;
      list_addr <= '0;
      list_issue_left <= '0;
      list_issued <= '0;
      list_landed <= '0;
      offset_next <= '0;
      stream_valid <= 1'b0;
    end else begin
      stream_valid <= 1'b0;
      case (state)
        StateIdle: begin
          if (job_start) begin
            state <= StateList;
            list_addr <= job_desc.nbr_base;
            list_issue_left <= list_beats;
            list_issued <= '0;
            list_landed <= '0;
          end
        end

        StateList: begin
          if (list_req_valid && list_req_ready) begin
            list_addr <= list_addr + AxiAddrW'({list_burst, 6'd0});
            list_issue_left <= list_issue_left - list_burst;
            list_issued <= list_issued + list_burst;
          end
          if (list_take) list_landed <= list_landed + 1'b1;
          if (list_landed == list_beats) begin
            state <= StateOffset;
            offset_next <= '0;
          end
        end

        StateOffset: begin
          if (offset_next < (NeighborW + 1)'(job_desc.nbr_count)) begin
            offset_next <= offset_next + 1'b1;
          end else if (!offset_valid0 && !offset_valid1) begin
            state <= StateCount;
          end
        end

        StateCount: state <= StateReport;

        StateReport: begin
          state <= StateBursts;
          stream_valid <= 1'b1;
        end

        StateBursts: begin
          if (!rows_start && !key_busy && !value_busy) state <= StateIdle;
        end

        default: state <= StateIdle;
      endcase
    end
  end

  // QUERY BURSTS
  // Even query groups load over port 0 and odd groups over port 1.
  logic [1:0] query_req_valid;
  logic [1:0] query_req_ready;
  rd_req_t query_req[2];
  logic [1:0] query_busy;
  logic [1:0][HeadW:0] query_heads_issued;
  logic [HeadW:0] query_heads;

  // Queries load only once the stream is known to hold tokens. An empty
  // stream gets zero-token tickets, which take no query group, so a loaded
  // group would never be released. The odd groups start once port 0 has
  // handed out the first burst of group 0, so the first pass loads group 0
  // first.
  logic odd_wait;
  logic even_out;
  logic [1:0] query_start;

  assign even_out = req0.valid && req0.ready && req0.req.tag.client == ClientQuery;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) odd_wait <= 1'b0;
    else if (key_start) odd_wait <= 1'b1;
    else if (even_out) odd_wait <= 1'b0;
  end

  assign query_start[0] = key_start;
  assign query_start[1] = odd_wait && even_out;

  for (genvar port = 0; port < 2; port++) begin : g_query
    gxa_gather_query #(
        .Parity(port)
    ) u_query (
        .clk          (clk),
        .rst_n        (rst_n),
        .start        (query_start[port]),
        .flush        (flush),
        .job_desc     (job_desc),
        .job_slot     (job_slot),
        .group_free   (group_free),
        .reserve_valid(query_reserve_valid[port]),
        .reserve_group(query_reserve_group[port]),
        .reserve_beats(query_reserve_beats[port]),
        .req_valid    (query_req_valid[port]),
        .req_ready    (query_req_ready[port]),
        .req          (query_req[port]),
        .busy         (query_busy[port]),
        .heads_issued (query_heads_issued[port])
    );
  end

  // Passes whose query bursts have all left, on both ports. Port 1 still holds
  // the count of the previous job until its walk starts.
  always_comb begin
    query_heads = (query_heads_issued[0] < query_heads_issued[1]) ? query_heads_issued[0] :
        query_heads_issued[1];
    if (odd_wait) query_heads = '0;
  end

  // ROW BURSTS
  logic key_req_valid;
  logic key_req_ready;
  rd_req_t key_req;
  logic value_req_valid;
  logic value_req_ready;
  rd_req_t value_req;

  gxa_gather_rows #(
      .ValueSide(1'b0)
  ) u_key_rows (
      .clk                (clk),
      .rst_n              (rst_n),
      .start              (key_start),
      .flush              (flush),
      .job_desc           (job_desc),
      .job_slot           (job_slot),
      .nbr_active         (nbr_active),
      .chunk_offset       (chunk_offset),
      .last_tile_tokens   (last_tile_tokens),
      .head_tiles         (head_tiles),
      .query_heads        (query_heads),
      .fill               (key_fill),
      .scale_release_valid(scale_release_valid[0]),
      .scale_release_entry(scale_release_entry[0]),
      .req_valid          (key_req_valid),
      .req_ready          (key_req_ready),
      .req                (key_req),
      .busy               (key_busy)
  );

  gxa_gather_rows #(
      .ValueSide(1'b1)
  ) u_value_rows (
      .clk                (clk),
      .rst_n              (rst_n),
      .start              (value_start),
      .flush              (flush),
      .job_desc           (job_desc),
      .job_slot           (job_slot),
      .nbr_active         (nbr_active),
      .chunk_offset       (chunk_offset),
      .last_tile_tokens   (last_tile_tokens),
      .head_tiles         (head_tiles),
      .query_heads        (query_heads),
      .fill               (value_fill),
      .scale_release_valid(scale_release_valid[1]),
      .scale_release_entry(scale_release_entry[1]),
      .req_valid          (value_req_valid),
      .req_ready          (value_req_ready),
      .req                (value_req),
      .busy               (value_busy)
  );

  // PORT 0: list, then queries, then key scales and rows
  logic port0_ready;
  logic port0_valid;
  rd_req_t port0_req;
  logic port0_empty;

  assign port0_valid = list_req_valid || query_req_valid[0] || key_req_valid;
  assign port0_req = list_req_valid ? list_req : query_req_valid[0] ? query_req[0] : key_req;
  assign list_req_ready = port0_ready;
  assign query_req_ready[0] = port0_ready && !list_req_valid;
  assign key_req_ready = port0_ready && !list_req_valid && !query_req_valid[0];

  gxa_gather_skid u_port0 (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (port0_valid),
      .in_ready (port0_ready),
      .in_req   (port0_req),
      .out_valid(req0.valid),
      .out_ready(req0.ready),
      .out_req  (req0.req),
      .empty    (port0_empty)
  );

  // PORT 1: queries, then value scales and rows
  logic port1_ready;
  logic port1_valid;
  rd_req_t port1_req;
  logic port1_empty;

  assign port1_valid = query_req_valid[1] || value_req_valid;
  assign port1_req = query_req_valid[1] ? query_req[1] : value_req;
  assign query_req_ready[1] = port1_ready;
  assign value_req_ready = port1_ready && !query_req_valid[1];

  gxa_gather_skid u_port1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (port1_valid),
      .in_ready (port1_ready),
      .in_req   (port1_req),
      .out_valid(req1.valid),
      .out_ready(req1.ready),
      .out_req  (req1.req),
      .empty    (port1_empty)
  );

  assign idle = state == StateIdle && !odd_wait && !(|query_busy) && port0_empty && port1_empty;

endmodule
