// Gather jobs checked burst by burst against lists built from the memory layouts.
module tb_gather;
  import gxa_pkg::*;
  import gxa_gather_pkg::*;

  localparam int unsigned Watchdog = 3_000_000;
  localparam int unsigned JobCycles = 400_000;
  localparam int unsigned PortHeld = 2;  // requests the gather holds at each port

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  // DUT
  logic job_start;
  desc_t job_desc;
  logic [JobSlotW-1:0] job_slot;
  logic flush;
  logic idle;
  logic [1:0] scale_release_valid;
  logic [1:0][ScaleEntryW-1:0] scale_release_entry;
  logic [MaxGroups-1:0] group_free;
  logic [1:0] query_reserve_valid;
  logic [1:0][GroupW-1:0] query_reserve_group;
  logic [1:0][GroupBeatW-1:0] query_reserve_beats;
  logic stream_valid;
  logic [StreamW-1:0] stream_tokens;
  logic [15:0] masked_neighbors;
  fp32_t nbr_bias[MaxNeighbors];

  gxa_rd_req_if req_port[2] ();
  gxa_rd_beat_if nbr_beat ();
  gxa_fill_if fill_side[2] ();

  gxa_gather u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .job_start          (job_start),
      .job_desc           (job_desc),
      .job_slot           (job_slot),
      .flush              (flush),
      .idle               (idle),
      .req0               (req_port[0]),
      .req1               (req_port[1]),
      .nbr_beat           (nbr_beat),
      .key_fill           (fill_side[0]),
      .value_fill         (fill_side[1]),
      .scale_release_valid(scale_release_valid),
      .scale_release_entry(scale_release_entry),
      .group_free         (group_free),
      .query_reserve_valid(query_reserve_valid),
      .query_reserve_group(query_reserve_group),
      .query_reserve_beats(query_reserve_beats),
      .stream_valid       (stream_valid),
      .stream_tokens      (stream_tokens),
      .masked_neighbors   (masked_neighbors),
      .nbr_bias           (nbr_bias)
  );

  logic [1:0] port_valid;
  logic [1:0] port_ready;
  rd_req_t port_req[2];
  logic [1:0] fill_valid;
  logic [1:0] fill_ready;
  logic [1:0] fill_buf;
  logic [TokenCountW-1:0] fill_tokens[2];
  logic [JobSlotW-1:0] fill_slot[2];

  for (genvar port = 0; port < 2; port++) begin : g_bridge
    assign port_valid[port] = req_port[port].valid;
    assign port_req[port] = req_port[port].req;
    assign req_port[port].ready = port_ready[port];
    assign fill_valid[port] = fill_side[port].valid;
    assign fill_buf[port] = fill_side[port].buf_sel;
    assign fill_tokens[port] = fill_side[port].tokens;
    assign fill_slot[port] = fill_side[port].slot;
    assign fill_side[port].ready = fill_ready[port];
  end

  for (genvar port = 0; port < 2; port++) begin : g_port_chk
    gxa_handshake_chk #(
        .Width($bits(rd_req_t))
    ) u_req_chk (
        .clk    (clk),
        .rst_n  (rst_n && !flush),
        .valid  (req_port[port].valid),
        .ready  (req_port[port].ready),
        .payload(req_port[port].req)
    );
    gxa_handshake_chk #(
        .Width(1 + TokenCountW)
    ) u_fill_chk (
        .clk    (clk),
        .rst_n  (rst_n && !flush),
        .valid  (fill_side[port].valid),
        .ready  (fill_side[port].ready),
        .payload({fill_side[port].buf_sel, fill_side[port].tokens})
    );
  end

  // EXPECTED BURSTS
  typedef struct {
    logic [63:0] addr;
    int          len;
    rd_client_e  client;
    logic [23:0] info;
    logic [23:0] info_mask;
    int          tile;
    int          nbr;
    int          head;
    int          rows;
  } burst_t;

  // streams: 0 list, 1 queries port 0, 2 queries port 1, 3 key side, 4 value side
  burst_t expected[5][$];
  int unsigned stream_bursts[5];
  int query_left[2][MaxHeads];  // query bursts of each port and head not yet issued

  // JOB UNDER TEST
  logic [31:0] list_index[MaxNeighbors];
  logic [31:0] list_bias[MaxNeighbors];
  int list_error[ListBeats];  // 0 none, 1 SLVERR, 2 DECERR, 3 poison
  bit nbr_active[MaxNeighbors];
  int exp_stream_tokens;
  int exp_masked;
  int exp_tiles;
  int exp_last_tokens;
  bit full_rate;
  int errors;
  int unsigned cycle;
  int d_chunk_len;
  assign d_chunk_len = int'(job_desc.chunk_len);

  function automatic int ceil_div(int a, int b);
    return (a + b - 1) / b;
  endfunction

  function automatic int row_bytes_of(desc_t d);
    return (d.kv_fmt == KvBf16) ? 2 * d.head_dim : d.head_dim;
  endfunction

  function automatic int footprint_of(desc_t d);
    int bytes = row_bytes_of(d);
    return bytes <= 64 ? 64 : bytes <= 128 ? 128 : 256;
  endfunction

  function automatic bit finite32(logic [31:0] value);
    return value[30:23] != 8'hff;
  endfunction

  // split a run of beats at 4 beats and 4 KiB pages
  function automatic void push_beats(int stream, logic [63:0] addr, int beats, rd_client_e client,
                                     logic [23:0] info, logic [23:0] mask, int nbr, int head,
                                     int first_index, int step_shift);
    int done = 0;
    while (done < beats) begin
      burst_t b;
      int page_left = (4096 - int'(addr[11:0])) / 64;
      int n = beats - done;
      if (n > 4) n = 4;
      if (n > page_left) n = page_left;
      b.addr = addr;
      b.len = n - 1;
      b.client = client;
      b.info = info | (24'(first_index + done) << step_shift);
      b.info_mask = mask;
      b.tile = -1;
      b.nbr = nbr;
      b.head = head;
      b.rows = 0;
      expected[stream].push_back(b);
      addr += 64 * n;
      done += n;
    end
  endfunction

  task automatic build_expected(desc_t d);
    int active = 0;
    int groups;
    int beats_per_query;
    int rb;
    int fp;
    int row_beat_count;
    bit packed_rows;
    for (int s = 0; s < 5; s++) expected[s].delete();
    for (int h = 0; h < MaxHeads; h++) query_left[0][h] = 0;
    for (int h = 0; h < MaxHeads; h++) query_left[1][h] = 0;

    // neighbor list
    push_beats(0, d.nbr_base, ceil_div(d.nbr_count, 8), ClientNbr, 24'd0, 24'h000003, -1, -1, 0, 0);

    for (int n = 0; n < MaxNeighbors; n++) begin
      nbr_active[n] = 0;
      if (n < d.nbr_count) begin
        nbr_active[n] = list_error[n/8] == 0 && list_index[n] < d.table_bound &&
            !(d.bias_en && !finite32(list_bias[n]));
        if (nbr_active[n]) active++;
      end
    end
    exp_stream_tokens = active * d.chunk_len;
    exp_masked = (d.nbr_count - active) * d.head_count;
    exp_tiles = ceil_div(exp_stream_tokens, TileTokens);
    exp_last_tokens = exp_stream_tokens - (exp_tiles - 1) * TileTokens;

    // queries, [head][query][dim] read pass by pass, none for an empty stream
    if (d.mode == ModeAttention && exp_stream_tokens != 0) begin
      groups = ceil_div(d.pass_rows, QueryLanes);
      beats_per_query = d.head_dim / 32;
      for (int h = 0; h < d.pass_count; h++) begin
        for (int g = 0; g < groups; g++) begin
          int queries = d.pass_rows - g * QueryLanes;
          int beats;
          logic [63:0] addr;
          int done = 0;
          if (queries > QueryLanes) queries = QueryLanes;
          beats = queries * beats_per_query;
          addr  = d.query_base + 64'((h * d.pass_rows + g * QueryLanes) * beats_per_query * 64);
          while (done < beats) begin
            burst_t b;
            int page_left = (4096 - int'(addr[11:0])) / 64;
            int n = beats - done;
            int beat_index = g * QueryLanes * beats_per_query + done;
            if (n > 4) n = 4;
            if (n > page_left) n = page_left;
            b.addr = addr;
            b.len = n - 1;
            b.client = ClientQuery;
            b.info = 24'((beat_index / beats_per_query) << InfoQueryIndex) |
                24'((beat_index % beats_per_query) << InfoQuerySegment);
            b.info_mask = 24'hffffff;
            b.tile = -1;
            b.nbr = g;
            b.head = h;
            b.rows = n;
            expected[1+g%2].push_back(b);
            query_left[g%2][h]++;
            addr += 64 * n;
            done += n;
          end
        end
      end
    end

    // scale vectors and rows, both halves, pass h on key/value head h / group_passes
    rb = row_bytes_of(d);
    fp = footprint_of(d);
    row_beat_count = ceil_div(rb, 64);
    packed_rows = d.row_stride == 64 * row_beat_count && row_beat_count != 3;
    for (int side = 0; side < 2; side++) begin
      if (side == 0 && d.mode != ModeAttention) continue;
      for (int h = 0; h < d.pass_count; h++) begin
        int token = 0;
        for (int n = 0; n < d.nbr_count; n++) begin
          logic [63:0] chunk_head;
          int r = 0;
          if (!nbr_active[n]) continue;
          chunk_head = d.table_base + 64'(list_index[n]) * 64'(d.chunk_stride) +
              64'(h / d.group_passes) * 64'(d.head_stride);
          if (d.kv_fmt == KvInt8) begin
            logic [63:0] scale_addr;
            scale_addr = chunk_head + 64'(side == 0 ? d.kscale_offset : d.vscale_offset);
            push_beats(3 + side, scale_addr, ceil_div(d.chunk_len * 4, 64),
                       side == 0 ? ClientKscale : ClientVscale,
                       24'((n << InfoScaleNbr) | (h << InfoScaleHead)), 24'h3fffff, n, h, 0,
                       InfoScaleBeat);
          end
          while (r < d.chunk_len) begin
            burst_t b;
            int rows = 1;
            int position = token % TileTokens;
            logic [63:0] addr;
            addr = chunk_head + 64'(side == 1 ? d.value_offset : 0) + 64'(r) * 64'(d.row_stride);
            if (packed_rows) begin
              rows = 4 / row_beat_count;
              if (rows > d.chunk_len - r) rows = d.chunk_len - r;
              if (rows > TileTokens - position) rows = TileTokens - position;
              if (rows > (4096 - int'(addr[11:0])) / d.row_stride) begin
                rows = (4096 - int'(addr[11:0])) / d.row_stride;
              end
            end
            b.addr = addr;
            b.len = rows * row_beat_count - 1;
            b.client = side == 0 ? ClientKey : ClientValue;
            b.tile = h * exp_tiles + token / TileTokens;
            b.info = 24'((b.tile % 2) << InfoRowBuf) | 24'(position << InfoRowToken) |
                24'(n << InfoRowNbr) | 24'(r << InfoRowChunkRow);
            b.info_mask = 24'hfff3ff;  // scale entry checked against its vector
            b.nbr = n;
            b.head = h;
            b.rows = rows;
            expected[3+side].push_back(b);
            r += rows;
            token += rows;
          end
        end
      end
    end
    for (int s = 0; s < 5; s++) stream_bursts[s] = expected[s].size();
  endtask

  // READ PORTS
  int port_stall[2];  // ready held low one cycle in this many
  int fill_count[2];
  bit fill_pending[2][2];
  int fill_rows_left[2][2];
  int fill_release_at[2][2];
  int scale_owner[2][ScaleEntries];  // nbr * 64 + head, or -1
  int scale_rows_left[2][ScaleEntries];
  int scale_release_at[2][ScaleEntries];
  int vector_entry[2][int];  // (nbr, head) to entry
  typedef enum int {
    QFree,
    QLoading,
    QLoaded
  } qstate_e;
  qstate_e group_state[MaxGroups];
  int group_beats_left[MaxGroups];
  int group_free_at[MaxGroups];
  bit query_seen;
  int first_row_cycle[2];
  int last_row_cycle[2];
  int gaps[2];

  typedef struct {
    rd_tag_t tag;
    int beat;
    bit last;
    int ready_at;
    logic [63:0] addr;
  } list_beat_t;
  list_beat_t list_queue[$];

  for (genvar port = 0; port < 2; port++) begin : g_ready
    always @(negedge clk) begin
      port_ready[port] <= rst_n &&
          (port_stall[port] == 0 || $urandom_range(0, port_stall[port] - 1) != 0);
    end
  end

  function automatic void check_burst(int port, rd_req_t req);
    int stream;
    burst_t b;
    int side;
    if (req.addr[5:0] != 0) begin
      $error("port %0d: address %h not beat aligned", port, req.addr);
      errors++;
    end
    if (int'(req.addr[11:0]) + (int'(req.len) + 1) * 64 > 4096) begin
      $error("port %0d: burst at %h of %0d beats crosses 4 KiB", port, req.addr, req.len + 1);
      errors++;
    end
    if (req.tag.slot != job_slot) begin
      $error("port %0d: tag slot %0d, job slot %0d", port, req.tag.slot, job_slot);
      errors++;
    end
    case (req.tag.client)
      ClientNbr: stream = 0;
      ClientQuery: stream = 1 + port;
      ClientKscale, ClientKey: stream = 3;
      ClientVscale, ClientValue: stream = 4;
      default: stream = -1;
    endcase
    if (stream < 0 || (port == 1 && (stream == 0 || stream == 3)) || (port == 0 && stream == 4))
        begin
      $error("port %0d: client %s on the wrong port", port, req.tag.client.name());
      errors++;
      return;
    end
    if (expected[stream].size() == 0) begin
      $error("port %0d: unexpected %s burst at %h", port, req.tag.client.name(), req.addr);
      errors++;
      return;
    end
    b = expected[stream].pop_front();
    if (req.addr !== b.addr || int'(req.len) != b.len || req.tag.client != b.client ||
        (req.tag.info & b.info_mask) !== (b.info & b.info_mask)) begin
      $error("port %0d %s: got addr %h len %0d info %h, expected addr %h len %0d info %h", port,
             req.tag.client.name(), req.addr, req.len, req.tag.info, b.addr, b.len, b.info);
      errors++;
    end

    // list responses
    if (stream == 0) begin
      for (int beat = 0; beat <= int'(req.len); beat++) begin
        list_beat_t lb;
        lb.tag = req.tag;
        lb.beat = beat;
        lb.last = beat == int'(req.len);
        lb.ready_at = int'(cycle) + $urandom_range(3, 40);
        lb.addr = req.addr + 64'(beat * 64);
        list_queue.push_back(lb);
      end
    end

    // query groups must be reserved, and group 0 of the first head leads
    if (stream == 1 || stream == 2) begin
      int group = int'(req.tag.info[InfoQueryIndex+:6]) / QueryLanes;
      if (!query_seen && group != 0) begin
        $error("first query burst is for group %0d", group);
        errors++;
      end
      query_seen = 1;
      query_left[port][b.head]--;
      if (group_state[group] != QLoading) begin
        $error("query burst for group %0d, which is not reserved", group);
        errors++;
      end else begin
        group_beats_left[group] -= int'(req.len) + 1;
        if (group_beats_left[group] == 0) begin
          group_state[group]   = QLoaded;
          group_free_at[group] = int'(cycle) + (full_rate ? 1 : $urandom_range(1, 200));
        end
      end
    end

    // scale entries and tile fills
    if (stream == 3 || stream == 4) begin
      side = stream - 3;
      if (req.tag.client == ClientKscale || req.tag.client == ClientVscale) begin
        int entry = int'(req.tag.info[InfoScaleEntry+:ScaleEntryW]);
        int owner = b.nbr * 64 + b.head;
        if (req.tag.info[InfoScaleBeat+:4] == 0) begin
          if (scale_owner[side][entry] != -1) begin
            $error("side %0d: scale entry %0d taken while in use", side, entry);
            errors++;
          end
          scale_owner[side][entry] = owner;
          scale_rows_left[side][entry] = d_chunk_len;
          scale_release_at[side][entry] = -1;
          vector_entry[side][owner] = entry;
        end else if (scale_owner[side][entry] != owner) begin
          $error("side %0d: scale burst on entry %0d of another vector", side, entry);
          errors++;
        end
      end else begin
        int buffer = b.tile % 2;
        int head = (b.tile - 2) / exp_tiles;
        // Tile t lands only once tile t-2 has been scored, which needs the
        // queries of its head. Beats return in issue order on each port, so
        // the queries on this port must have left before the rows. Those on
        // the other port need only have entered its output register, because
        // the two ports drain on their own.
        if (job_desc.mode == ModeAttention && b.tile >= 2 &&
            (query_left[port][head] != 0 || query_left[1 - port][head] > PortHeld)) begin
          $error("side %0d: row burst of tile %0d before the queries of head %0d, %0d and %0d left",
                 side, b.tile, head, query_left[port][head], query_left[1 - port][head]);
          errors++;
        end
        if (fill_count[side] <= b.tile) begin
          $error("side %0d: row burst of tile %0d before its fill", side, b.tile);
          errors++;
        end else if (!fill_pending[side][buffer]) begin
          $error("side %0d: row burst into buffer %0d without a fill", side, buffer);
          errors++;
        end else begin
          fill_rows_left[side][buffer] -= b.rows;
          if (fill_rows_left[side][buffer] == 0) begin
            fill_release_at[side][buffer] = int'(cycle) + (full_rate ? 0 : $urandom_range(0, 60));
          end
        end
        if (job_desc.kv_fmt == KvInt8) begin
          int owner = b.nbr * 64 + b.head;
          int entry = int'(req.tag.info[InfoRowScale+:ScaleEntryW]);
          if (!vector_entry[side].exists(
                  owner
              ) || vector_entry[side][owner] != entry || scale_owner[side][entry] != owner) begin
            $error("side %0d: row of neighbor %0d head %0d on scale entry %0d", side, b.nbr,
                   b.head, entry);
            errors++;
          end else begin
            scale_rows_left[side][entry] -= b.rows;
            if (scale_rows_left[side][entry] == 0) begin
              scale_release_at[side][entry] = int'(cycle) + $urandom_range(0, 30);
            end
          end
        end
        if (first_row_cycle[side] < 0) first_row_cycle[side] = int'(cycle);
        last_row_cycle[side] = int'(cycle);
      end
    end
  endfunction

  // MONITORS AND MODELS
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && !flush) begin
      for (int port = 0; port < 2; port++) begin
        if (port_valid[port] && port_ready[port]) check_burst(port, port_req[port]);
      end

      // fills
      for (int side = 0; side < 2; side++) begin
        if (fill_valid[side] && fill_ready[side]) begin
          automatic int buffer = fill_count[side] % 2;
          automatic
          int
          tokens = (exp_tiles > 0 && fill_count[side] % exp_tiles == exp_tiles - 1) ?
              exp_last_tokens : TileTokens;
          if (side == 0 && job_desc.mode != ModeAttention) begin
            $error("key fill in a pooled job");
            errors++;
          end
          if (int'(fill_buf[side]) != buffer || int'(fill_tokens[side]) != tokens ||
              fill_slot[side] != job_slot) begin
            $error("side %0d fill %0d: buffer %0d tokens %0d, expected %0d and %0d", side,
                   fill_count[side], fill_buf[side], fill_tokens[side], buffer, tokens);
            errors++;
          end
          if (fill_count[side] >= exp_tiles * job_desc.pass_count) begin
            $error("side %0d: fill beyond the last tile", side);
            errors++;
          end
          fill_pending[side][buffer] = 1;
          fill_rows_left[side][buffer] = tokens;
          fill_release_at[side][buffer] = -1;
          fill_count[side]++;
        end
        for (int buffer = 0; buffer < 2; buffer++) begin
          if (fill_pending[side][buffer] && fill_release_at[side][buffer] >= 0 &&
              fill_release_at[side][buffer] <= int'(cycle)) begin
            fill_pending[side][buffer] = 0;
          end
        end
      end

      // query reservations
      for (int port = 0; port < 2; port++) begin
        if (query_reserve_valid[port]) begin
          automatic int group = int'(query_reserve_group[port]);
          automatic int queries = int'(job_desc.pass_rows) - group * QueryLanes;
          if (queries > QueryLanes) queries = QueryLanes;
          if (group_state[group] != QFree) begin
            $error("group %0d reserved while not free", group);
            errors++;
          end
          if (group % 2 != port) begin
            $error("group %0d reserved by port %0d", group, port);
            errors++;
          end
          if (int'(query_reserve_beats[port]) != queries * int'(job_desc.head_dim) / 32) begin
            $error("group %0d reserved for %0d beats", group, query_reserve_beats[port]);
            errors++;
          end
          group_state[group] = QLoading;
          group_beats_left[group] = int'(query_reserve_beats[port]);
        end
      end
      for (int group = 0; group < MaxGroups; group++) begin
        if (group_state[group] == QLoaded && group_free_at[group] <= int'(cycle)) begin
          group_state[group] = QFree;
        end
      end

      // full rate: no idle cycle between the first and last row burst
      for (int port = 0; port < 2; port++) begin
        if (full_rate && first_row_cycle[port] >= 0 && !port_valid[port] &&
            (expected[3+port].size() != 0)) begin
          gaps[port]++;
        end
      end
    end
  end

  // scale releases, one a cycle a side
  always @(negedge clk) begin
    scale_release_valid <= '0;
    for (int side = 0; side < 2; side++) begin
      for (int entry = 0; entry < ScaleEntries; entry++) begin
        if (rst_n && !scale_release_valid[side] && scale_owner[side][entry] != -1 &&
            scale_release_at[side][entry] >= 0 && scale_release_at[side][entry] < int'(cycle)) begin
          scale_release_valid[side] <= 1'b1;
          scale_release_entry[side] <= ScaleEntryW'(entry);
          vector_entry[side].delete(scale_owner[side][entry]);
          scale_owner[side][entry] = -1;
          break;
        end
      end
    end
  end

  for (genvar side = 0; side < 2; side++) begin : g_fill_ready
    always @(negedge clk) begin
      fill_ready[side] <= rst_n && !fill_pending[side][fill_buf[side]] &&
          (full_rate || $urandom_range(0, 4) != 0);
    end
  end

  // Driven at the falling edge, because the model frees groups at the rising
  // edge and the query walk must not see that in the same edge.
  for (genvar group = 0; group < MaxGroups; group++) begin : g_group_free
    always @(negedge clk) group_free[group] <= group_state[group] == QFree;
  end

  // list beats in order, with gaps
  always @(negedge clk) begin
    nbr_beat.valid <= 1'b0;
    if (rst_n && list_queue.size() != 0 && list_queue[0].ready_at <= int'(cycle) && $urandom_range(
            0, 3
        ) != 0) begin
      list_beat_t lb;
      int beat_index;
      lb = list_queue.pop_front();
      beat_index = int'((lb.addr - job_desc.nbr_base) >> 6);
      nbr_beat.valid <= 1'b1;
      nbr_beat.beat.tag <= lb.tag;
      nbr_beat.beat.beat <= 2'(lb.beat);
      nbr_beat.beat.last <= lb.last;
      nbr_beat.beat.resp <= list_error[beat_index] == 1 ? RespSlverr :
          list_error[beat_index] == 2 ? RespDecerr : RespOkay;
      nbr_beat.beat.poison <= list_error[beat_index] == 3;
      for (int entry = 0; entry < 8; entry++) begin
        nbr_beat.beat.data[entry*64+:64] <= {
          list_bias[beat_index*8+entry], list_index[beat_index*8+entry]
        };
      end
    end
  end

  // SEQUENCER OUTPUTS
  int stream_seen;
  always @(posedge clk) begin
    if (rst_n && stream_valid) begin
      stream_seen++;
      if (int'(stream_tokens) != exp_stream_tokens || int'(masked_neighbors) != exp_masked) begin
        $error("stream tokens %0d masked %0d, expected %0d and %0d", stream_tokens,
               masked_neighbors, exp_stream_tokens, exp_masked);
        errors++;
      end
      for (int n = 0; n < MaxNeighbors; n++) begin
        if ((!job_desc.bias_en && nbr_bias[n] != 0) ||
            (job_desc.bias_en && nbr_active[n] && nbr_bias[n] != list_bias[n])) begin
          $error("bias of neighbor %0d is %h", n, nbr_bias[n]);
          errors++;
        end
      end
    end
  end

  // JOBS
  int jobs_run;
  int dims[4] = '{32, 64, 96, 128};
  kv_fmt_e fmts[4] = '{KvBf16, KvFp8E4m3, KvFp8E5m2, KvInt8};
  int lens[5] = '{1, 63, 64, 65, 256};

  function automatic desc_t base_desc(int head_dim, kv_fmt_e fmt, int chunk_len, int nbr_count,
                                      int stride_factor);
    desc_t d;
    int fp;
    d = '0;
    d.head_dim = 8'(head_dim);
    d.kv_fmt = fmt;
    d.chunk_len = 9'(chunk_len);
    d.nbr_count = 8'(nbr_count);
    d.query_count = 8'($urandom_range(1, MaxQueries));
    d.head_count = 8'($urandom_range(1, 3));
    d.mode = ModeAttention;
    fp = footprint_of(d);
    d.row_stride = 32'(fp * stride_factor);
    d.head_stride = 32'(fp * stride_factor * chunk_len + fp * $urandom_range(0, 3));
    d.chunk_stride = d.head_stride * 32'(d.head_count) + 32'(fp * $urandom_range(0, 5));
    d.value_offset = d.chunk_stride * 32'(4096);
    d.kscale_offset = 32'h4000_0000 + 32'(64 * $urandom_range(0, 200));
    d.vscale_offset = 32'h6000_0000 + 32'(64 * $urandom_range(0, 200));
    d.table_base = 64'h0000_0010_0000_0000 + 64'(fp * $urandom_range(0, 4096));
    d.query_base = 64'h0000_0020_0000_0000 + 64'(64 * $urandom_range(0, 4096));
    d.nbr_base = 64'h0000_0030_0000_0000 + 64'(64 * $urandom_range(0, 4096));
    d.table_bound = 32'd2000;
    d.score_scale = Fp32One;
    return d;
  endfunction

  task automatic fill_list(desc_t d, int percent_out);
    for (int n = 0; n < MaxNeighbors; n++) begin
      list_index[n] = ($urandom_range(0, 99) < percent_out) ?
          d.table_bound + 32'($urandom_range(0, 3)) : 32'($urandom_range(0, d.table_bound - 1));
      list_bias[n] = {1'b0, 8'($urandom_range(100, 140)), 23'($urandom)};
    end
    for (int beat = 0; beat < ListBeats; beat++) list_error[beat] = 0;
  endtask

  task automatic reset_models();
    for (int side = 0; side < 2; side++) begin
      fill_count[side] = 0;
      first_row_cycle[side] = -1;
      last_row_cycle[side] = -1;
      gaps[side] = 0;
      vector_entry[side].delete();
      for (int buffer = 0; buffer < 2; buffer++) begin
        fill_pending[side][buffer] = 0;
        fill_release_at[side][buffer] = -1;
      end
      for (int entry = 0; entry < ScaleEntries; entry++) begin
        scale_owner[side][entry] = -1;
        scale_release_at[side][entry] = -1;
      end
    end
    for (int group = 0; group < MaxGroups; group++) group_state[group] = QFree;
    list_queue.delete();
    query_seen  = 0;
    stream_seen = 0;
  endtask

  function automatic bit models_quiet();
    for (int side = 0; side < 2; side++) begin
      if (fill_pending[side][0] || fill_pending[side][1]) return 0;
      for (int entry = 0; entry < ScaleEntries; entry++) begin
        if (scale_owner[side][entry] != -1) return 0;
      end
    end
    for (int group = 0; group < MaxGroups; group++) if (group_state[group] != QFree) return 0;
    return 1;
  endfunction

  // a grouped job, once its pass shape matches the expected one
  task automatic run_grouped(desc_t d, string name, int heads, int rows, int passes,
                             int group_passes);
    desc_t shaped;
    shaped = with_pass_shape(d);
    if (shaped.pass_heads != 5'(heads) || shaped.pass_rows != 8'(rows) ||
        shaped.pass_count != 5'(passes) || shaped.group_passes != 5'(group_passes)) begin
      $error("%s: pass shape %0d heads %0d rows %0d passes %0d a key/value head", name,
             shaped.pass_heads, shaped.pass_rows, shaped.pass_count, shaped.group_passes);
      errors++;
    end
    run_job(d, {"grouped ", name});
  endtask

  // run one job, optionally flushed after flush_after cycles
  task automatic run_job(desc_t d, string name, int flush_after = 0);
    int waited = 0;
    int left;
    d = with_pass_shape(d);
    @(negedge clk);
    reset_models();
    job_desc = d;
    job_slot = JobSlotW'(jobs_run % JobSlots);
    build_expected(d);
    job_start = 1'b1;
    @(negedge clk);
    job_start = 1'b0;
    if (flush_after > 0) begin
      repeat (flush_after) @(negedge clk);
      flush = 1'b1;
      @(negedge clk);
      flush = 1'b0;
      reset_models();
      for (int s = 0; s < 5; s++) expected[s].delete();
      repeat (4) @(negedge clk);
      if (!idle) begin
        $error("%s: not idle 4 cycles after flush", name);
        errors++;
      end
      repeat (20) @(negedge clk);
      jobs_run++;
      $display("job %0d %s: flushed after %0d cycles", jobs_run, name, flush_after);
      return;
    end
    forever begin
      left = 0;
      for (int s = 0; s < 5; s++) left += expected[s].size();
      if (left == 0 && idle && stream_seen == 1 && models_quiet() &&
          fill_count[1] == (exp_stream_tokens == 0 ? 0 : exp_tiles * int'(d.pass_count)) &&
          fill_count[0] == (d.mode == ModeAttention ? fill_count[1] : 0)) begin
        break;
      end
      if (waited++ > JobCycles) begin
        $error("%s: job did not finish, %0d bursts left, fills %0d %0d", name, left, fill_count[0],
               fill_count[1]);
        errors++;
        break;
      end
      @(negedge clk);
    end
    repeat (8) @(negedge clk);
    if (full_rate && (gaps[0] != 0 || gaps[1] != 0)) begin
      $error("%s: %0d and %0d idle cycles between row bursts", name, gaps[0], gaps[1]);
      errors++;
    end
    jobs_run++;
    $display("job %0d %s: %0d list, %0d+%0d query, %0d key, %0d value bursts, tokens %0d",
             jobs_run, name, stream_bursts[0], stream_bursts[1], stream_bursts[2],
             stream_bursts[3], stream_bursts[4], exp_stream_tokens);
  endtask

  initial begin
    desc_t d;
    rst_n = 1'b0;
    job_start = 1'b0;
    flush = 1'b0;
    job_desc = '0;
    job_slot = '0;
    errors = 0;
    cycle = 0;
    jobs_run = 0;
    full_rate = 0;
    port_stall = '{4, 4};
    scale_release_valid = '0;
    scale_release_entry = '0;
    nbr_beat.valid = 1'b0;
    nbr_beat.beat = '0;
    reset_models();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // bound: below, exactly at and beyond
    d = base_desc(64, KvBf16, 16, 12, 1);
    fill_list(d, 0);
    list_index[0] = d.table_bound;
    list_index[1] = d.table_bound - 1;
    list_index[2] = d.table_bound + 1;
    list_index[3] = 32'hffff_ffff;
    list_index[4] = 32'd0;
    run_job(d, "bound");

    // biases, enabled and disabled
    d = base_desc(32, KvFp8E4m3, 20, 9, 1);
    d.bias_en = 1'b1;
    fill_list(d, 0);
    list_bias[1] = 32'h7fc0_0000;
    list_bias[4] = 32'h7f80_0000;
    list_bias[8] = 32'hff80_0000;
    run_job(d, "bias on");
    d.bias_en = 1'b0;
    run_job(d, "bias off");

    // list beat errors, each masking eight entries
    d = base_desc(128, KvBf16, 8, 32, 1);
    d.bias_en = 1'b1;
    fill_list(d, 10);
    list_error[1] = 1;
    list_error[3] = 3;
    d.nbr_base = 64'h0000_0030_0000_0fc0;  // list split 1 + 3 at the page
    run_job(d, "list slverr and poison");
    fill_list(d, 0);
    list_error[0] = 2;
    run_job(d, "list decerr");

    // every neighbor masked
    d = base_desc(64, KvBf16, 32, 5, 1);
    fill_list(d, 100);
    run_job(d, "all masked");
    d.mode = ModePoolMean;
    run_job(d, "all masked pooled");

    // one tile a head: rows of head h wait for the queries of head h-2
    d = base_desc(32, KvFp8E4m3, 2, 8, 1);
    d.head_count = 8'(MaxHeads);
    d.query_count = 8'd3;
    d.bias_en = 1'b1;
    fill_list(d, 0);
    run_job(d, "one tile a head");
    d = base_desc(64, KvBf16, 40, 5, 1);
    d.head_count = 8'(MaxHeads);
    d.query_count = 8'(MaxQueries);
    fill_list(d, 0);
    run_job(d, "several tiles a head");

    // grouped heads, pass shape against the worked examples
    d = base_desc(64, KvBf16, 40, 5, 1);
    d.head_count = 8'd16;
    d.query_count = 8'd8;
    d.group_size_m1 = 4'd7;
    fill_list(d, 0);
    run_grouped(d, "H16 G8 Nq8", 8, 64, 2, 1);
    d.group_size_m1 = 4'd15;
    run_grouped(d, "H16 G16 Nq8", 8, 64, 2, 2);
    d = base_desc(32, KvInt8, 24, 4, 1);
    d.head_count = 8'd16;
    d.query_count = 8'd9;
    d.group_size_m1 = 4'd7;
    fill_list(d, 10);
    run_grouped(d, "H16 G8 Nq9 int8", 4, 36, 4, 2);
    d = base_desc(64, KvFp8E4m3, 16, 3, 1);
    d.head_count = 8'd12;
    d.query_count = 8'd5;
    d.group_size_m1 = 4'd2;
    d.bias_en = 1'b1;
    fill_list(d, 0);
    run_grouped(d, "H12 G3 Nq5", 3, 15, 4, 1);
    d = base_desc(32, KvBf16, 8, 3, 2);
    d.head_count = 8'd10;
    d.query_count = 8'd20;
    d.group_size_m1 = 4'd4;
    fill_list(d, 0);
    run_grouped(d, "H10 G5 Nq20", 1, 20, 10, 5);
    d = base_desc(128, KvInt8, 64, 2, 1);
    d.head_count = 8'd8;
    d.query_count = 8'd20;
    d.group_size_m1 = 4'd3;
    fill_list(d, 0);
    run_grouped(d, "H8 G4 Nq20 int8", 2, 40, 4, 2);
    d = base_desc(32, KvBf16, 4, 2, 1);
    d.head_count = 8'd16;
    d.query_count = 8'd1;
    d.group_size_m1 = 4'd15;
    fill_list(d, 0);
    run_grouped(d, "H16 G16 Nq1", 16, 16, 1, 1);

    // large chunk index, 64-bit row addresses
    d = base_desc(128, KvBf16, 4, 3, 1);
    d.table_bound = 32'hffff_fff0;
    d.chunk_stride = 32'h0010_0000;
    fill_list(d, 0);
    list_index[0] = 32'hffff_ffef;
    list_index[1] = 32'h8000_0001;
    run_job(d, "wide offsets");

    // shapes: dimensions, formats, chunk lengths and strides
    foreach (fmts[f]) begin
      foreach (dims[i]) begin
        for (int stride = 1; stride <= 2; stride++) begin
          automatic int chunk_len = lens[$urandom_range(0, 4)];
          automatic int nbr_count = $urandom_range(1, chunk_len > 64 ? 6 : 20);
          d = base_desc(dims[i], fmts[f], chunk_len, nbr_count, stride);
          d.bias_en = $urandom_range(0, 1);
          d.mode = ($urandom_range(0, 3) == 0) ? mode_e'($urandom_range(1, 3)) : ModeAttention;
          fill_list(d, 10);
          run_job(d, $sformatf(
                  "%s d%0d len %0d stride x%0d", fmts[f].name(), dims[i], chunk_len, stride));
        end
      end
    end
    foreach (lens[i]) begin
      d = base_desc(dims[$urandom_range(0, 3)], fmts[$urandom_range(0, 3)], lens[i],
                    lens[i] > 64 ? 3 : 12, 1);
      fill_list(d, 5);
      run_job(d, $sformatf("%s d%0d len %0d", d.kv_fmt.name(), d.head_dim, lens[i]));
    end

    // flush in the middle of a job, then a clean job
    d = base_desc(128, KvInt8, 64, 8, 1);
    fill_list(d, 0);
    run_job(d, "flush early", 5);
    run_job(d, "flush late", 400);
    run_job(d, "after flush");

    // full rate: ports and tile buffer never stall
    full_rate = 1;
    port_stall = '{0, 0};
    d = base_desc(128, KvBf16, 128, 4, 1);
    d.query_count = 8'd64;
    d.head_count = 8'd2;
    fill_list(d, 0);
    run_job(d, "full rate d128 bf16");
    d = base_desc(32, KvFp8E4m3, 65, 6, 1);
    fill_list(d, 0);
    run_job(d, "full rate d32 fp8");
    d = base_desc(64, KvBf16, 1, 32, 1);
    fill_list(d, 20);
    run_job(d, "full rate len 1");

    if (errors == 0) $display("TEST PASSED (%0d jobs)", jobs_run);
    else $display("TEST FAILED: %0d errors in %0d jobs", errors, jobs_run);
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", Watchdog);
    $fatal(1, "watchdog");
  end

endmodule
