// Score array: eight queries against one key row a cycle, scaled, biased and masked.
module gxa_score_array
  import gxa_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic  job_start,
    input  desc_t job_desc,
    input  logic  flush,
    output logic  idle,

    input fp32_t [MaxNeighbors-1:0] nbr_bias,

    gxa_ticket_if.sink     ticket_in,
    gxa_query_rd_if.reader query_rd,
    gxa_tile_rd_if.reader  key_rd,
    gxa_tile_rd_if.reader  value_rd,
    gxa_score_if.source    score_out,

    output logic [        31:0] masked_rows,
    output logic [        15:0] masked_neighbors,  // neighbors masked by INT8 scales, per query head
    output logic [MaxHeads-1:0] no_context_mask,
    output logic                nonfinite_used     // unmasked token with a non-finite key or value
);

  localparam int unsigned Segments = (DimLanes * 16) / AxiDataW;  // as in gxa_query_rd_if
  localparam int unsigned SegmentW = (Segments > 1) ? $clog2(Segments) : 1;
  localparam int unsigned SegmentShift = $clog2(Segments);
  localparam int unsigned SegmentElems = AxiDataW / 16;
  localparam int unsigned LoadReads = QueryLanes * Segments;
  localparam int unsigned LoadCountW = $clog2(LoadReads + 1);
  localparam int unsigned TreeStages = SumTreeStages;
  localparam int unsigned MulStages = 2;  // gxa_fp32_mul, both multiplies
  localparam int unsigned AddStages = 2;  // gxa_fp32_add
  localparam int unsigned Depth = TreeStages + MulStages + AddStages;
  localparam int unsigned FactorTap = TreeStages - MulStages - 1;  // feeds scale x kscale
  localparam int unsigned BiasTap = TreeStages + MulStages - 1;

  // The hold register and the release timing assume one cycle of read latency.
  if (key_rd.ReadLatency != 1 || value_rd.ReadLatency != 1 || query_rd.ReadLatency != 1 ||
      query_rd.SegmentsPerQuery != Segments) begin : g_bad_reader
    $error("gxa_score_array: reader latency or query segments differ from the design");
  end

  logic attention;
  logic advance;
  logic flush_or_reset;

  assign attention = job_desc.mode == ModeAttention;
  assign flush_or_reset = !rst_n || flush;

  // ---------------------------------------------------------------------------
  // QUERY LOAD STAGE
  // ---------------------------------------------------------------------------
  logic load_valid;
  ticket_t load_ticket;
  logic load_needs_queries;
  logic [LoadCountW-1:0] load_issued;
  logic [LoadCountW-1:0] load_returned;
  logic load_done;
  logic load_bank;
  logic load_read_pending;
  logic [QueryLaneW-1:0] load_read_lane;
  logic [SegmentW-1:0] load_read_segment;
  logic load_blocked;
  logic transfer;

  // Packed, so synthesis builds the two query banks from flops; they are read
  // whole every cycle and are no candidate for a RAM.
  bf16_t [1:0][QueryLanes-1:0][DimLanes-1:0] query_bank;
  logic [QueryLanes-1:0] query_nonfinite[2];

  // Only an attention ticket with tokens loads its group's queries. The
  // gather loads a pass's query groups only when the pass has tokens, so a
  // zero-token or drain-only ticket must neither wait for loaded, read nor
  // release a group. A group is released once a pass, when it is taken for
  // the pass's last tile.
  assign ticket_in.ready = rst_n && !flush && !load_valid;
  assign load_needs_queries = attention && !load_ticket.drain_only && load_ticket.tokens != '0;
  assign load_done = !load_needs_queries || (load_returned == LoadCountW'(LoadReads));

  // The bank under load may still feed the last token of the previous phase
  // for a cycle after the hand-over, so reads wait until that token has gone.
  logic returned_valid;
  logic returned_bank;
  assign load_blocked = returned_valid && returned_bank == load_bank;

  assign query_rd.rd_en = load_valid && load_needs_queries && query_rd.loaded[load_ticket.group] &&
      (load_issued != LoadCountW'(LoadReads)) && !load_blocked;
  assign query_rd.rd_group = load_ticket.group;
  assign query_rd.rd_lane = QueryLaneW'(load_issued >> SegmentShift);
  assign query_rd.rd_segment = SegmentW'(load_issued & LoadCountW'(Segments - 1));

  always_ff @(posedge clk) begin
    if (flush_or_reset) begin
      load_valid <= 1'b0;
      load_issued <= '0;
      load_returned <= '0;
      load_read_pending <= 1'b0;
      load_bank <= 1'b0;
      load_ticket <= '0;
      load_read_lane <= '0;
      load_read_segment <= '0;
      query_rd.release_en <= 1'b0;
      query_rd.release_group <= '0;
      query_nonfinite <= '{default: '0};
    end else begin
      query_rd.release_en <= 1'b0;
      query_rd.release_group <= load_ticket.group;
      load_read_lane <= query_rd.rd_lane;
      load_read_segment <= query_rd.rd_segment;
      if (ticket_in.valid && ticket_in.ready) begin
        load_valid <= 1'b1;
        load_ticket <= ticket_in.ticket;
        load_issued <= '0;
        load_returned <= '0;
      end else if (transfer) begin
        load_valid <= 1'b0;
        load_bank  <= !load_bank;
        if (load_needs_queries && load_ticket.last_tile) query_rd.release_en <= 1'b1;
      end
      if (query_rd.rd_en) load_issued <= load_issued + 1'b1;
      load_read_pending <= query_rd.rd_en;
      if (load_read_pending) begin
        load_returned <= load_returned + 1'b1;
        query_nonfinite[load_bank][load_read_lane] <= query_rd.rd_nonfinite ||
            (load_read_segment != '0 && query_nonfinite[load_bank][load_read_lane]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_read_pending) begin
      query_bank[load_bank][load_read_lane][load_read_segment*SegmentElems+:SegmentElems] <=
          query_rd.rd_data;
    end
  end

  // ---------------------------------------------------------------------------
  // TOKEN ISSUE
  // ---------------------------------------------------------------------------
  logic compute_valid;
  ticket_t compute_ticket;
  logic compute_bank;
  logic [TokenCountW-1:0] compute_token;
  logic compute_empty;  // drain-only or no tokens: one beat without a read
  logic tile_landed;
  logic issue;
  logic issue_last;
  logic tile_done;
  logic [1:0] key_gen_expected;
  logic [1:0] value_gen_expected;

  // The value accumulator releases the value half and can lag two or more
  // phases behind, so landed alone may still describe the previous fill of
  // this buffer. Each half must also show the generation of this tile's fill.
  assign compute_empty = compute_ticket.drain_only || compute_ticket.tokens == '0;
  assign tile_landed = value_rd.landed[compute_ticket.tile_buf] &&
      value_rd.fill_gen[compute_ticket.tile_buf] == value_gen_expected[compute_ticket.tile_buf] &&
      (!attention || (key_rd.landed[compute_ticket.tile_buf] &&
       key_rd.fill_gen[compute_ticket.tile_buf] == key_gen_expected[compute_ticket.tile_buf]));
  assign issue = compute_valid && advance && (compute_empty || tile_landed);
  assign issue_last = compute_empty || (compute_token + 1'b1 == compute_ticket.tokens);
  assign transfer = load_valid && load_done && (!compute_valid || (issue && issue_last));
  assign tile_done = issue && issue_last && !compute_empty && compute_ticket.last_group;

  // FILL GENERATIONS
  // The first fill of a buffer after reset or a flush shows generation 1.
  // Key fills exist in attention mode only.
  always_ff @(posedge clk) begin
    if (flush_or_reset) begin
      key_gen_expected   <= 2'b11;
      value_gen_expected <= 2'b11;
    end else if (tile_done) begin
      value_gen_expected[compute_ticket.tile_buf] <= !value_gen_expected[compute_ticket.tile_buf];
      if (attention)
        key_gen_expected[compute_ticket.tile_buf] <= !key_gen_expected[compute_ticket.tile_buf];
    end
  end

  always_ff @(posedge clk) begin
    if (flush_or_reset) begin
      compute_valid  <= 1'b0;
      compute_ticket <= '0;
      compute_token  <= '0;
      compute_bank   <= 1'b0;
    end else begin
      if (transfer) begin
        compute_valid  <= 1'b1;
        compute_ticket <= load_ticket;
        compute_bank   <= load_bank;
        compute_token  <= '0;
      end else if (issue && issue_last) begin
        compute_valid <= 1'b0;
      end else if (issue) begin
        compute_token <= compute_token + 1'b1;
      end
    end
  end

  assign key_rd.rd_en = issue && !compute_empty && attention;
  assign key_rd.rd_buf = compute_ticket.tile_buf;
  assign key_rd.rd_token = TokenW'(compute_token);
  assign value_rd.rd_en = issue && !compute_empty;
  assign value_rd.rd_buf = compute_ticket.tile_buf;
  assign value_rd.rd_token = TokenW'(compute_token);
  assign value_rd.release_en = 1'b0;
  assign value_rd.release_buf = 1'b0;
  assign value_rd.release_token = '0;

  // ---------------------------------------------------------------------------
  // READ RETURN AND HOLD
  // ---------------------------------------------------------------------------
  typedef struct packed {
    ticket_t           ticket;
    logic              token_valid;
    logic [TokenW-1:0] token;
    logic              last;
    logic              bank;
    logic              attention;
  } issue_meta_t;

  typedef struct packed {
    logic                 key_mask;
    logic                 key_nbr_masked;
    logic                 key_nonfinite;
    logic [NeighborW-1:0] key_nbr;
    fp32_t                key_scale;
    logic                 value_mask;
    logic                 value_nbr_masked;
    logic                 value_nonfinite;
    logic [NeighborW-1:0] value_nbr;
  } side_t;

  issue_meta_t returned_meta;
  logic returned_read;
  logic held;
  side_t held_side;
  bf16_t [DimLanes-1:0] held_key;
  side_t side_now;
  side_t side;
  bf16_t [DimLanes-1:0] key_row;

  always_comb begin
    side_now.key_mask = returned_meta.attention && key_rd.rd_mask;
    side_now.key_nbr_masked = returned_meta.attention && key_rd.rd_nbr_masked;
    side_now.key_nonfinite = returned_meta.attention && key_rd.rd_nonfinite;
    side_now.key_nbr = key_rd.rd_nbr;
    side_now.key_scale = key_rd.rd_scale;
    side_now.value_mask = value_rd.rd_mask;
    side_now.value_nbr_masked = value_rd.rd_nbr_masked;
    side_now.value_nonfinite = value_rd.rd_nonfinite;
    side_now.value_nbr = value_rd.rd_nbr;
    side = held ? held_side : side_now;
    key_row = held ? held_key : key_rd.rd_data;
  end

  assign returned_bank = returned_meta.bank;

  always_ff @(posedge clk) begin
    if (flush_or_reset) begin
      returned_valid <= 1'b0;
      returned_read <= 1'b0;
      returned_meta <= '0;
      held <= 1'b0;
      held_side <= '0;
    end else begin
      if (issue) begin
        returned_valid <= 1'b1;
        returned_read <= !compute_empty;
        returned_meta.ticket <= compute_ticket;
        returned_meta.token_valid <= !compute_empty;
        returned_meta.token <= TokenW'(compute_token);
        returned_meta.last <= issue_last;
        returned_meta.bank <= compute_bank;
        returned_meta.attention <= attention;
      end else if (advance) begin
        returned_valid <= 1'b0;
        returned_read  <= 1'b0;
      end
      if (advance) held <= 1'b0;
      else if (returned_valid && returned_read && !held) held <= 1'b1;
      if (!advance && returned_valid && returned_read && !held) held_side <= side_now;
    end
  end

  always_ff @(posedge clk) begin
    if (!advance && returned_valid && returned_read && !held) held_key <= key_rd.rd_data;
  end

  // Key rows are freed in the tile's last group as soon as they are read.
  // The tile buffer ends a fill after exactly its token count of releases and
  // never writes the padding rows above it, so only the ticket's tokens are
  // released. A partial last tile then frees its buffer for the next fill.
  always_ff @(posedge clk) begin
    if (flush_or_reset) begin
      key_rd.release_en <= 1'b0;
      key_rd.release_buf <= 1'b0;
      key_rd.release_token <= '0;
    end else begin
      key_rd.release_en <= key_rd.rd_en && compute_ticket.last_group;
      key_rd.release_buf <= key_rd.rd_buf;
      key_rd.release_token <= key_rd.rd_token;
    end
  end

  // ---------------------------------------------------------------------------
  // TOKEN PIPELINE
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                  valid;
    ticket_t               ticket;
    logic                  token_valid;
    logic [TokenW-1:0]     token;
    logic                  last;
    logic                  mask;
    logic                  key_nonfinite;
    logic                  attention;
    fp32_t                 key_scale;
    fp32_t                 bias;
    logic [QueryLanes-1:0] qflag_input;
  } token_meta_t;

  token_meta_t entry;
  token_meta_t meta[Depth];
  logic [DimLanes-1:0] dim_enable;
  logic combined_mask;

  always_comb begin
    for (int dim = 0; dim < DimLanes; dim++) begin
      dim_enable[dim] = returned_meta.attention && (dim < int'(job_desc.head_dim));
    end
    combined_mask = side.key_mask || side.value_mask || side.key_nbr_masked ||
        side.value_nbr_masked;

    entry.valid = returned_valid;
    entry.ticket = returned_meta.ticket;
    entry.token_valid = returned_meta.token_valid;
    entry.token = returned_meta.token;
    entry.last = returned_meta.last;
    entry.mask = !returned_meta.token_valid || combined_mask;
    entry.key_nonfinite = side.key_nonfinite;
    entry.attention = returned_meta.attention;
    entry.key_scale = side.key_scale;
    entry.bias = job_desc.bias_en ? nbr_bias[side.key_nbr] : '0;
    entry.qflag_input = (returned_meta.attention && returned_meta.token_valid) ?
        query_nonfinite[returned_meta.bank] : '0;
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      meta[0] <= entry;
      for (int stage = 1; stage < Depth; stage++) meta[stage] <= meta[stage-1];
    end
    if (flush_or_reset) begin
      for (int stage = 0; stage < Depth; stage++) begin
        meta[stage].valid <= 1'b0;
        meta[stage].ticket <= '0;
        meta[stage].token_valid <= 1'b0;
        meta[stage].token <= '0;
        meta[stage].last <= 1'b0;
        meta[stage].mask <= 1'b0;
        meta[stage].key_nonfinite <= 1'b0;
        meta[stage].attention <= 1'b0;
        meta[stage].qflag_input <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DOT PRODUCTS, SCALE AND BIAS
  // ---------------------------------------------------------------------------
  fp32_t score_scale;
  fp32_t factor;
  fp32_t dot[QueryLanes];
  fp32_t scaled[QueryLanes];
  fp32_t score[QueryLanes];

  // The scale is held for the whole job, so a register here keeps the input
  // delay of the descriptor out of the multiply at no cost in latency.
  always_ff @(posedge clk) score_scale <= job_desc.score_scale;

  // The factor feeds all eight lanes, and both multiplies register the
  // mantissa product before rounding to meet the clock. The factor latency
  // hides behind the sum tree, and dot x factor adds one cycle to the array.
  gxa_fp32_mul #(
      .Stages(MulStages)
  ) u_factor (
      .clk    (clk),
      .en     (advance),
      .a      (score_scale),
      .b      (meta[FactorTap].key_scale),
      .product(factor)
  );

  for (genvar lane = 0; lane < QueryLanes; lane++) begin : g_lane
    gxa_sum_tree #(
        .Inputs(DimLanes)
    ) u_tree (
        .clk    (clk),
        .en     (advance),
        .a      (query_bank[returned_meta.bank][lane]),
        .b      (key_row),
        .lane_en(dim_enable),
        .sum    (dot[lane])
    );

    gxa_fp32_mul #(
        .Stages(MulStages)
    ) u_scale (
        .clk    (clk),
        .en     (advance),
        .a      (dot[lane]),
        .b      (factor),
        .product(scaled[lane])
    );

    gxa_fp32_add u_bias (
        .clk(clk),
        .en (advance),
        .a  (scaled[lane]),
        .b  (meta[BiasTap].bias),
        .sum(score[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // OUTPUT
  // ---------------------------------------------------------------------------
  // The scores sit above the fields that the skid clears at reset.
  typedef struct packed {
    fp32_t [QueryLanes-1:0] score;
    ticket_t                ticket;
    logic                   token_valid;
    logic [TokenW-1:0]      token;
    logic                   last;
    logic                   mask;
    logic [QueryLanes-1:0]  qflag_input;
    logic [QueryLanes-1:0]  qflag_result;
  } beat_t;

  beat_t beat_in;
  beat_t beat_out;
  logic [QueryLanes-1:0] phase_input_flags;
  logic [QueryLanes-1:0] phase_result_flags;
  logic [QueryLanes-1:0] input_flags;
  logic [QueryLanes-1:0] result_flags;
  logic scored_token;  // unmasked attention token at the output
  logic skid_in_ready;
  logic skid_rst_n;

  assign scored_token = meta[Depth-1].attention && meta[Depth-1].token_valid && !meta[Depth-1].mask;

  // A NaN or +Inf score from a key element passed on under the NaN policy
  // flags the query as non-finite input. Its p would be NaN and the softmax
  // would drop it with the next rescale, so the query is written as NaN.
  always_comb begin
    for (int lane = 0; lane < QueryLanes; lane++) begin
      logic nonfinite_score;
      nonfinite_score = score[lane][30:23] == 8'hff;
      input_flags[lane] = phase_input_flags[lane] || meta[Depth-1].qflag_input[lane] ||
          (scored_token && meta[Depth-1].key_nonfinite && nonfinite_score &&
           (!score[lane][31] || score[lane][22:0] != '0));
      result_flags[lane] = phase_result_flags[lane] ||
          (scored_token && !meta[Depth-1].key_nonfinite && !meta[Depth-1].qflag_input[lane] && nonfinite_score);
      beat_in.score[lane] = (meta[Depth-1].attention && meta[Depth-1].token_valid) ? score[lane] : '0;
    end
    beat_in.ticket = meta[Depth-1].ticket;
    beat_in.token_valid = meta[Depth-1].token_valid;
    beat_in.token = meta[Depth-1].token;
    beat_in.last = meta[Depth-1].last;
    beat_in.mask = meta[Depth-1].mask;
    beat_in.qflag_input = input_flags;
    beat_in.qflag_result = result_flags;
  end

  always_ff @(posedge clk) begin
    if (flush_or_reset) begin
      phase_input_flags  <= '0;
      phase_result_flags <= '0;
    end else if (advance && meta[Depth-1].valid) begin
      phase_input_flags  <= meta[Depth-1].last ? '0 : input_flags;
      phase_result_flags <= meta[Depth-1].last ? '0 : result_flags;
    end
  end

  assign advance = skid_in_ready;
  assign skid_rst_n = rst_n && !flush;

  gxa_skid #(
      .Width     ($bits(beat_t)),
      .ResetWidth($bits(beat_t) - QueryLanes * 32)
  ) u_out_skid (
      .clk      (clk),
      .rst_n    (skid_rst_n),
      .in_valid (meta[Depth-1].valid && advance),
      .in_ready (skid_in_ready),
      .in_data  (beat_in),
      .out_valid(score_out.valid),
      .out_ready(score_out.ready),
      .out_data (beat_out)
  );

  assign score_out.ticket = beat_out.ticket;
  assign score_out.token_valid = beat_out.token_valid;
  assign score_out.token = beat_out.token;
  assign score_out.last = beat_out.last;
  assign score_out.mask = beat_out.mask;
  assign score_out.score = beat_out.score;
  assign score_out.qflag_input = beat_out.qflag_input;
  assign score_out.qflag_result = beat_out.qflag_result;

  // ---------------------------------------------------------------------------
  // COUNTS FOR THE JOB RESULT
  // ---------------------------------------------------------------------------
  // Rows are counted in group 0 only, once a pass, as they enter the pipeline.
  // A masked row or neighbor counts once for each query head of the pass.
  logic count_token;
  logic head_first_token;
  logic nbr_masked_any;
  logic [NeighborW-1:0] previous_nbr;
  logic head_has_token;
  logic head_has_token_next;
  logic [HeadW+4:0] pass_first_head;  // first query head of the pass

  assign pass_first_head = (HeadW + 5)'(returned_meta.ticket.head) *
      (HeadW + 5)'(job_desc.pass_heads);
  assign count_token = advance && returned_valid && returned_meta.ticket.group == '0 &&
      !returned_meta.ticket.drain_only;
  assign head_first_token = returned_meta.ticket.first_tile && returned_meta.token == '0;
  assign nbr_masked_any = side.key_nbr_masked || side.value_nbr_masked;
  assign head_has_token_next = (returned_meta.token_valid && !combined_mask) ||
      (!head_first_token && returned_meta.token_valid && head_has_token);

  // A non-finite element passed on under the NaN policy counts as used only
  // when neither half masks its token.
  always_ff @(posedge clk) begin
    if (!rst_n || job_start) begin
      masked_rows <= '0;
      masked_neighbors <= '0;
      no_context_mask <= '0;
      nonfinite_used <= 1'b0;
      head_has_token <= 1'b0;
      previous_nbr <= '0;
    end else if (count_token) begin
      if (returned_meta.token_valid) begin
        if ((side.key_mask || side.value_mask) && !nbr_masked_any)
          masked_rows <= masked_rows + 32'(job_desc.pass_heads);
        if (!combined_mask && (side.key_nonfinite || side.value_nonfinite)) nonfinite_used <= 1'b1;
        if (nbr_masked_any && (head_first_token || side.value_nbr != previous_nbr)) begin
          masked_neighbors <= masked_neighbors + 16'(job_desc.pass_heads);
        end
        previous_nbr   <= side.value_nbr;
        head_has_token <= head_has_token_next;
      end
      if (returned_meta.last && returned_meta.ticket.last_tile) begin
        for (int head = 0; head < MaxHeads; head++) begin
          if ((HeadW + 5)'(head) >= pass_first_head &&
              (HeadW + 5)'(head) < pass_first_head + (HeadW + 5)'(job_desc.pass_heads)) begin
            no_context_mask[head] <= !head_has_token_next;
          end
        end
      end
    end
  end

  logic [Depth-1:0] meta_valids;

  always_comb begin
    for (int stage = 0; stage < Depth; stage++) meta_valids[stage] = meta[stage].valid;
  end

  assign idle = !load_valid && !compute_valid && !returned_valid && !score_out.valid &&
      !(|meta_valids);

endmodule
