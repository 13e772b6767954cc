// Online softmax: tile max, integer running max, exp2 lanes and the running sum.
module gxa_softmax
  import gxa_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic  job_start,
    input  desc_t job_desc,
    input  logic  flush,
    output logic  idle,

    gxa_score_if.sink  score_in,
    gxa_prob_if.source prob_out
);

  localparam int unsigned ShiftW = prob_out.ShiftW;
  localparam int unsigned SumFracW = 26;  // fraction bits of the fixed-point sums
  localparam int unsigned TileSumW = SumFracW + TokenW + 1;
  localparam int unsigned RunSumW = SumFracW + 14;  // up to 8,192 tokens a head
  localparam int unsigned BankW = QueryLanes * 32;
  // Three banks let the next phase fill while one bank waits for its
  // preparation and another drains, so the stream keeps one token a cycle.
  localparam int unsigned Banks = 3;
  localparam int unsigned BankSelW = 2;
  localparam fp32_t Log2E = 32'h3fb8_aa3b;
  localparam fp32_t ScoreLimit = 32'h7f31_7217;  // largest score whose y rounds to a finite value
  localparam int unsigned MulStages = 1;  // gxa_fp32_mul
  localparam int unsigned AddStages = 2;  // gxa_fp32_add
  localparam int unsigned Exp2Stages = 6;
  localparam int unsigned PrepStages = MulStages + 1 + AddStages;  // y_max, ceil, k_new - k_old
  localparam int unsigned DrainStages = MulStages + AddStages + Exp2Stages;
  localparam int unsigned MaxShift = 255;

  logic attention;
  logic flush_or_reset;

  assign attention = job_desc.mode == ModeAttention;
  assign flush_or_reset = !rst_n || flush;

  // ---------------------------------------------------------------------------
  // FLOATING-POINT HELPERS
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] order_key(fp32_t value);
    return value[31] ? ~value : {1'b1, value[30:0]};
  endfunction

  function automatic logic is_nan(logic [30:0] value);
    return value[30:23] == 8'hff && value[22:0] != '0;
  endfunction

  // A finite score is held within +-ScoreLimit before it is scaled by
  // log2(e), so y never overflows and y - k of the largest token stays 0
  // instead of NaN. Unmasked scores beyond the limit share one weight.
  function automatic fp32_t clamp_score(fp32_t value);
    if (value[30:23] != 8'hff && value[30:0] > ScoreLimit[30:0])
      return {value[31], ScoreLimit[30:0]};
    return value;
  endfunction

  // ceil of a non-NaN FP32 value; the result is an integer in FP32
  function automatic fp32_t fp32_ceil(fp32_t value);
    logic [22:0] fraction_mask;
    fp32_t truncated;
    if (value[30:23] >= 8'd150) return value;
    if (value[30:0] == '0) return '0;
    if (value[30:23] < 8'd127) return value[31] ? 32'h0000_0000 : Fp32One;
    fraction_mask = 23'h7f_ffff >> (value[30:23] - 8'd127);
    truncated = {value[31:23], value[22:0] & ~fraction_mask};
    if ((value[22:0] & fraction_mask) == '0 || value[31]) return truncated;
    return {1'b0, truncated[30:0] + {8'd0, fraction_mask} + 31'd1};
  endfunction

  // ---------------------------------------------------------------------------
  // SCORE BANKS
  // ---------------------------------------------------------------------------
  function automatic logic [BankSelW-1:0] next_bank(logic [BankSelW-1:0] bank);
    return (bank == BankSelW'(Banks - 1)) ? '0 : bank + 1'b1;
  endfunction

  // per-bank phase results for the drain
  typedef struct packed {
    ticket_t                           ticket;
    logic [QueryLanes-1:0][ShiftW-1:0] shift;
    logic [QueryLanes-1:0]             shift_flush;
    fp32_t [QueryLanes-1:0]            k;
    logic [QueryLanes-1:0]             qflag_input;
    logic [QueryLanes-1:0]             qflag_result;
    logic                              attention;
  } phase_t;

  typedef struct packed {
    ticket_t                ticket;
    logic                   any_unmasked;
    fp32_t [QueryLanes-1:0] score_max;
    logic [QueryLanes-1:0]  qflag_input;
    logic [QueryLanes-1:0]  qflag_result;
  } bank_meta_t;

  logic [Banks-1:0] bank_full;
  logic [Banks-1:0] bank_ready;  // prepared, waiting for or in drain
  bank_meta_t bank_meta[Banks];
  logic [TileTokens-1:0] bank_mask[Banks];
  logic [BankSelW-1:0] fill_bank;
  logic [BankSelW-1:0] drain_bank;
  logic [BankSelW-1:0] prep_bank;

  logic [TokenCountW-1:0] bank_count[Banks];  // token beats in the bank
  logic [BankW-1:0] bank_rdata[Banks];
  phase_t bank_phase[Banks];
  logic fill_accept;
  logic [TokenCountW-1:0] fill_count;
  logic fill_any_unmasked;
  fp32_t [QueryLanes-1:0] fill_score_max;

  // BANK SELECTION
  // The bank pointers count 0 to 2, so each read is a three-way mux and no
  // index can run past the arrays.
  logic fill_full;
  logic prep_full;
  logic prep_ready;
  bank_meta_t prep_bank_meta;
  logic drain_ready;
  logic [TokenCountW-1:0] drain_count;
  phase_t drain_phase;
  logic [TileTokens-1:0] drain_mask;

  always_comb begin
    fill_full = bank_full[0];
    prep_full = bank_full[0];
    prep_ready = bank_ready[0];
    prep_bank_meta = bank_meta[0];
    drain_ready = bank_ready[0];
    drain_count = bank_count[0];
    drain_phase = bank_phase[0];
    drain_mask = bank_mask[0];
    for (int bank = 1; bank < Banks; bank++) begin
      if (fill_bank == BankSelW'(bank)) fill_full = bank_full[bank];
      if (prep_bank == BankSelW'(bank)) begin
        prep_full = bank_full[bank];
        prep_ready = bank_ready[bank];
        prep_bank_meta = bank_meta[bank];
      end
      if (drain_bank == BankSelW'(bank)) begin
        drain_ready = bank_ready[bank];
        drain_count = bank_count[bank];
        drain_phase = bank_phase[bank];
        drain_mask  = bank_mask[bank];
      end
    end
  end

  assign score_in.ready = rst_n && !flush && !fill_full;
  assign fill_accept = score_in.valid && score_in.ready;

  // running tile max and counts of the bank being filled
  always_ff @(posedge clk) begin
    if (flush_or_reset) begin
      fill_bank <= '0;
      fill_count <= '0;
      fill_any_unmasked <= 1'b0;
      for (int lane = 0; lane < QueryLanes; lane++) fill_score_max[lane] <= Fp32NegInf;
    end else if (fill_accept) begin
      if (score_in.last) begin
        fill_bank <= next_bank(fill_bank);
        fill_count <= '0;
        fill_any_unmasked <= 1'b0;
        for (int lane = 0; lane < QueryLanes; lane++) fill_score_max[lane] <= Fp32NegInf;
      end else begin
        fill_count <= fill_count + TokenCountW'(score_in.token_valid);
        if (score_in.token_valid && !score_in.mask) fill_any_unmasked <= 1'b1;
        for (int lane = 0; lane < QueryLanes; lane++) begin
          if (score_in.token_valid && !score_in.mask && !is_nan(
                  score_in.score[lane][30:0]
              ) && order_key(
                  score_in.score[lane]
              ) > order_key(
                  fill_score_max[lane]
              )) begin
            fill_score_max[lane] <= score_in.score[lane];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fill_accept && score_in.token_valid) bank_mask[fill_bank][score_in.token] <= score_in.mask;
    if (fill_accept && score_in.last) begin
      bank_meta[fill_bank].ticket <= score_in.ticket;
      bank_count[fill_bank] <= fill_count + TokenCountW'(score_in.token_valid);
      bank_meta[fill_bank].any_unmasked <= fill_any_unmasked ||
          (score_in.token_valid && !score_in.mask);
      bank_meta[fill_bank].qflag_input <= score_in.qflag_input;
      bank_meta[fill_bank].qflag_result <= score_in.qflag_result;
      for (int lane = 0; lane < QueryLanes; lane++) begin
        bank_meta[fill_bank].score_max[lane] <= fill_score_max[lane];
        if (score_in.token_valid && !score_in.mask && !is_nan(
                score_in.score[lane][30:0]
            ) && order_key(
                score_in.score[lane]
            ) > order_key(
                fill_score_max[lane]
            )) begin
          bank_meta[fill_bank].score_max[lane] <= score_in.score[lane];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PHASE PREPARATION
  // ---------------------------------------------------------------------------
  // Per group and query: running max k as an FP32 integer, a flag that a
  // token has been seen, the running sum l and the query flags of the head.
  fp32_t k_state[MaxGroups][QueryLanes];
  logic [QueryLanes-1:0] seen_state[MaxGroups];
  logic [RunSumW-1:0] sum_state[MaxGroups][QueryLanes];
  logic [QueryLanes-1:0] flag_input_state[MaxGroups];
  logic [QueryLanes-1:0] flag_result_state[MaxGroups];

  logic prep_busy;
  logic [$clog2(PrepStages+1)-1:0] prep_step;
  bank_meta_t prep_meta;
  logic prep_start;
  logic prep_done;
  logic prep_owns_state;
  fp32_t [QueryLanes-1:0] y_max;
  fp32_t [QueryLanes-1:0] k_new;
  fp32_t [QueryLanes-1:0] k_new_held;
  fp32_t [QueryLanes-1:0] shift_value;
  logic [QueryLanes-1:0] seen_old;

  assign prep_start = !prep_busy && prep_full && !prep_ready;
  assign prep_done = prep_busy && prep_step == PrepStages[$bits(prep_step)-1:0];
  assign prep_owns_state = attention && !prep_meta.ticket.drain_only;

  always_comb begin
    for (int lane = 0; lane < QueryLanes; lane++) begin
      seen_old[lane] = !prep_meta.ticket.first_tile && seen_state[prep_meta.ticket.group][lane];
    end
  end

  for (genvar lane = 0; lane < QueryLanes; lane++) begin : g_prep
    fp32_t k_tile;
    fp32_t k_old;

    gxa_fp32_mul u_scale (
        .clk    (clk),
        .en     (1'b1),
        .a      (clamp_score(prep_meta.score_max[lane])),
        .b      (Log2E),
        .product(y_max[lane])
    );

    assign k_tile = fp32_ceil(y_max[lane]);
    assign k_old = k_state[prep_meta.ticket.group][lane];
    assign k_new[lane] = !prep_meta.any_unmasked ? k_old : (!seen_old[lane] || order_key(
        k_tile
    ) > order_key(
        k_old
    )) ? k_tile : k_old;

    gxa_fp32_add u_shift (
        .clk(clk),
        .en (1'b1),
        .a  (k_new_held[lane]),
        .b  ({!k_old[31], k_old[30:0]}),
        .sum(shift_value[lane])
    );
  end

  always_ff @(posedge clk) begin
    if (flush_or_reset) begin
      prep_busy <= 1'b0;
      prep_step <= '0;
      prep_bank <= '0;
    end else if (prep_start) begin
      prep_busy <= 1'b1;
      prep_step <= '0;
    end else if (prep_done) begin
      prep_busy <= 1'b0;
      prep_bank <= next_bank(prep_bank);
    end else if (prep_busy) begin
      prep_step <= prep_step + 1'b1;
    end
  end

  // k_new settles MulStages cycles after the start and feeds the subtraction.
  always_ff @(posedge clk) begin
    if (prep_start) prep_meta <= prep_bank_meta;
    if (prep_busy && prep_step == MulStages[$bits(prep_step)-1:0]) k_new_held <= k_new;
  end

  phase_t prep_phase;
  logic [QueryLanes-1:0] sticky_input;
  logic [QueryLanes-1:0] no_finite_max;

  always_comb begin
    prep_phase.ticket = prep_meta.ticket;
    prep_phase.attention = attention;
    prep_phase.k = k_new_held;
    for (int lane = 0; lane < QueryLanes; lane++) begin
      logic [7:0] exponent;
      exponent = shift_value[lane][30:23];
      prep_phase.shift[lane] = '0;
      prep_phase.shift_flush[lane] = 1'b0;
      if (!seen_old[lane]) prep_phase.shift_flush[lane] = 1'b1;
      else if (exponent >= 8'd135)
        prep_phase.shift_flush[lane] = 1'b1;  // 256 or more, or not finite
      else if (exponent >= 8'd127) begin
        prep_phase.shift[lane] = ShiftW'({1'b1, shift_value[lane][22:0]} >> (8'd150 - exponent));
      end
      if (prep_phase.shift[lane] > ShiftW'(MaxShift)) prep_phase.shift_flush[lane] = 1'b1;
      if (!attention) begin
        prep_phase.shift[lane] = '0;
        prep_phase.shift_flush[lane] = 1'b0;
      end
    end
    sticky_input = prep_meta.qflag_input |
        (prep_meta.ticket.first_tile ? '0 : flag_input_state[prep_meta.ticket.group]);
    // A query whose every unmasked score was -Inf (a key element passed on
    // under the NaN policy) keeps k at -Inf and gets NaN for p. It is flagged
    // at the head's last phase, because a later finite score flushes the NaN.
    for (int lane = 0; lane < QueryLanes; lane++) begin
      no_finite_max[lane] = attention && prep_meta.ticket.last_tile &&
          (seen_old[lane] || prep_meta.any_unmasked) && k_new_held[lane] == Fp32NegInf;
    end
    prep_phase.qflag_input = sticky_input | no_finite_max;
    prep_phase.qflag_result = prep_meta.qflag_result |
        (prep_meta.ticket.first_tile ? '0 : flag_result_state[prep_meta.ticket.group]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || job_start) begin
      for (int group = 0; group < MaxGroups; group++) seen_state[group] <= '0;
    end
    if (prep_done) bank_phase[prep_bank] <= prep_phase;
    if (prep_done && !prep_meta.ticket.drain_only) begin
      flag_input_state[prep_meta.ticket.group]  <= sticky_input;
      flag_result_state[prep_meta.ticket.group] <= prep_phase.qflag_result;
    end
    if (prep_done && prep_owns_state) begin
      for (int lane = 0; lane < QueryLanes; lane++) begin
        k_state[prep_meta.ticket.group][lane] <= k_new_held[lane];
      end
      seen_state[prep_meta.ticket.group] <= seen_old | {QueryLanes{prep_meta.any_unmasked}};
    end
  end

  // ---------------------------------------------------------------------------
  // DRAIN: READ, SCALE, SUBTRACT, EXP2
  // ---------------------------------------------------------------------------
  logic advance;
  logic drain_active;
  logic [TokenCountW-1:0] drain_token;
  logic drain_empty;
  logic drain_issue;
  logic drain_last;
  logic returned_valid;
  logic returned_read;
  logic held;
  logic [BankW-1:0] held_scores;
  logic [BankW-1:0] scores_now;
  logic [BankSelW-1:0] returned_bank;

  typedef struct packed {
    logic              valid;
    phase_t            phase;
    logic              token_valid;
    logic [TokenW-1:0] token;
    logic              last;
    logic              mask;
  } drain_meta_t;

  drain_meta_t returned_meta;
  drain_meta_t meta[DrainStages];

  assign drain_active = drain_ready;
  assign drain_empty  = drain_count == '0;
  assign drain_issue  = drain_active && advance;
  assign drain_last   = drain_empty || (drain_token + 1'b1 == drain_count);

  always_ff @(posedge clk) begin
    if (flush_or_reset) begin
      bank_full   <= '0;
      bank_ready  <= '0;
      drain_bank  <= '0;
      drain_token <= '0;
    end else begin
      if (fill_accept && score_in.last) bank_full[fill_bank] <= 1'b1;
      if (prep_done) bank_ready[prep_bank] <= 1'b1;
      if (drain_issue && drain_last) begin
        bank_full[drain_bank] <= 1'b0;
        bank_ready[drain_bank] <= 1'b0;
        drain_bank <= next_bank(drain_bank);
        drain_token <= '0;
      end else if (drain_issue) begin
        drain_token <= drain_token + 1'b1;
      end
    end
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    logic ram_en;
    logic ram_we;
    logic [TokenW-1:0] ram_addr;

    assign ram_we   = fill_accept && score_in.token_valid && fill_bank == BankSelW'(bank);
    assign ram_en   = ram_we || (drain_issue && !drain_empty && drain_bank == BankSelW'(bank));
    assign ram_addr = ram_we ? score_in.token : TokenW'(drain_token);

    gxa_ram_1rw #(
        .Depth(TileTokens),
        .Width(BankW)
    ) u_bank (
        .clk  (clk),
        .en   (ram_en),
        .we   (ram_we),
        .addr (ram_addr),
        .wdata(score_in.score),
        .rdata(bank_rdata[bank])
    );
  end

  always_ff @(posedge clk) begin
    if (flush_or_reset) begin
      returned_valid <= 1'b0;
      returned_read <= 1'b0;
      held <= 1'b0;
    end else begin
      if (drain_issue) begin
        returned_valid <= 1'b1;
        returned_read  <= !drain_empty;
      end else if (advance) begin
        returned_valid <= 1'b0;
        returned_read  <= 1'b0;
      end
      if (advance) held <= 1'b0;
      else if (returned_valid && returned_read && !held) held <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (drain_issue) begin
      returned_meta.phase <= drain_phase;
      returned_meta.token_valid <= !drain_empty;
      returned_meta.token <= TokenW'(drain_token);
      returned_meta.last <= drain_last;
      returned_meta.mask <= drain_empty || drain_mask[TokenW'(drain_token)];
      returned_meta.valid <= 1'b1;
    end
    if (flush_or_reset) begin
      returned_meta.token_valid <= 1'b0;
      returned_meta.token <= '0;
      returned_meta.last <= 1'b0;
      returned_meta.mask <= 1'b0;
    end
    if (!advance && returned_valid && returned_read && !held) held_scores <= scores_now;
  end

  always_ff @(posedge clk) if (drain_issue) returned_bank <= drain_bank;

  always_comb begin
    scores_now = bank_rdata[0];
    for (int bank = 1; bank < Banks; bank++)
    if (returned_bank == BankSelW'(bank)) scores_now = bank_rdata[bank];
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      meta[0] <= returned_meta;
      meta[0].valid <= returned_valid;
      for (int stage = 1; stage < DrainStages; stage++) meta[stage] <= meta[stage-1];
    end
    if (flush_or_reset) begin
      for (int stage = 0; stage < DrainStages; stage++) begin
        meta[stage].valid <= 1'b0;
        meta[stage].token_valid <= 1'b0;
        meta[stage].token <= '0;
        meta[stage].last <= 1'b0;
        meta[stage].mask <= 1'b0;
      end
    end
  end

  logic [BankW-1:0] scores;
  fp32_t [QueryLanes-1:0] y;
  fp32_t [QueryLanes-1:0] d;
  fp32_t [QueryLanes-1:0] p_raw;

  assign scores = held ? held_scores : scores_now;

  for (genvar lane = 0; lane < QueryLanes; lane++) begin : g_exp
    fp32_t neg_k;
    assign neg_k = {!meta[MulStages-1].phase.k[lane][31], meta[MulStages-1].phase.k[lane][30:0]};

    gxa_fp32_mul u_scale (
        .clk    (clk),
        .en     (advance),
        .a      (clamp_score(scores[lane*32+:32])),
        .b      (Log2E),
        .product(y[lane])
    );

    gxa_fp32_add u_subtract (
        .clk(clk),
        .en (advance),
        .a  (y[lane]),
        .b  (neg_k),
        .sum(d[lane])
    );

    gxa_exp2 u_exp2 (
        .clk(clk),
        .en (advance),
        .x  (d[lane]),
        .p  (p_raw[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // TILE SUM, RUNNING SUM AND OUTPUT
  // ---------------------------------------------------------------------------
  drain_meta_t tail;
  fp32_t [QueryLanes-1:0] prob;
  logic [TileSumW-1:0] tile_sum[QueryLanes];
  logic [TileSumW-1:0] tile_sum_next[QueryLanes];
  logic [RunSumW-1:0] run_sum_next[QueryLanes];
  logic tail_updates_state;

  assign tail = meta[DrainStages-1];
  assign tail_updates_state = tail.valid && !tail.phase.ticket.drain_only;

  function automatic logic [SumFracW:0] prob_fixed(logic [30:0] value);
    logic [SumFracW+24:0] wide;
    if (value[30:23] < 8'd100 || value[30:23] > 8'd127) return '0;
    wide = {{(SumFracW + 1) {1'b0}}, 1'b1, value[22:0]} << (value[30:23] - 8'd100);
    // rounded to SumFracW fraction bits
    return (SumFracW + 1)'((wide + (1 << 23)) >> 24);
  endfunction

  always_comb begin
    for (int lane = 0; lane < QueryLanes; lane++) begin
      logic [RunSumW-1:0] rescaled;
      if (!tail.token_valid || tail.mask) prob[lane] = '0;
      else if (!tail.phase.attention) prob[lane] = Fp32One;
      else prob[lane] = p_raw[lane];
      tile_sum_next[lane] = (tail.token == '0 ? '0 : tile_sum[lane]) +
          TileSumW'(prob_fixed(prob[lane][30:0]));
      if (!tail.token_valid) tile_sum_next[lane] = '0;
      if (tail.phase.ticket.first_tile || (tail.phase.attention && tail.phase.shift_flush[lane]))
        rescaled = '0;
      else rescaled = sum_state[tail.phase.ticket.group][lane] >> tail.phase.shift[lane];
      run_sum_next[lane] = rescaled + RunSumW'(tile_sum_next[lane]);
    end
  end

  always_ff @(posedge clk) begin
    if (advance && tail.valid) begin
      tile_sum <= tile_sum_next;
      if (tail.last && tail_updates_state) begin
        for (int lane = 0; lane < QueryLanes; lane++) begin
          sum_state[tail.phase.ticket.group][lane] <= run_sum_next[lane];
        end
      end
    end
  end

  // output register, then the sum converted to FP32
  typedef struct packed {
    phase_t                 phase;
    logic                   token_valid;
    logic [TokenW-1:0]      token;
    logic                   last;
    logic                   mask;
    fp32_t [QueryLanes-1:0] prob;
  } out_stage_t;

  out_stage_t out_stage;
  logic out_valid;
  logic [RunSumW-1:0] out_sum[QueryLanes];
  logic skid_in_ready;
  logic skid_rst_n;

  // The last four fields are cleared by the skid at reset.
  typedef struct packed {
    ticket_t                           ticket;
    fp32_t [QueryLanes-1:0]            prob;
    logic [QueryLanes-1:0][ShiftW-1:0] shift;
    logic [QueryLanes-1:0]             shift_flush;
    fp32_t [QueryLanes-1:0]            total;
    logic [QueryLanes-1:0]             qflag_input;
    logic [QueryLanes-1:0]             qflag_result;
    logic                              token_valid;
    logic [TokenW-1:0]                 token;
    logic                              last;
    logic                              mask;
  } beat_t;

  beat_t beat_in;
  beat_t beat_out;

  assign advance = skid_in_ready;

  always_ff @(posedge clk) begin
    if (flush_or_reset) out_valid <= 1'b0;
    else if (advance) out_valid <= tail.valid;
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      out_stage.phase <= tail.phase;
      out_stage.token_valid <= tail.token_valid;
      out_stage.token <= tail.token;
      out_stage.last <= tail.last;
      out_stage.mask <= tail.mask;
      out_stage.prob <= prob;
      out_sum <= run_sum_next;
    end
    if (flush_or_reset) begin
      out_stage.token_valid <= 1'b0;
      out_stage.token <= '0;
      out_stage.last <= 1'b0;
      out_stage.mask <= 1'b0;
    end
  end

  function automatic fp32_t fixed_to_fp32(logic [RunSumW-1:0] value);
    logic [RunSumW-1:0] normalized;
    int lead;
    logic [22:0] fraction;
    logic guard, sticky;
    logic [23:0] rounded;
    logic [ 7:0] exponent;
    lead = 0;
    for (int bit_index = 0; bit_index < RunSumW; bit_index++) begin
      if (value[bit_index]) lead = RunSumW - 1 - bit_index;
    end
    if (value == '0) return '0;
    normalized = value << lead;
    fraction = normalized[RunSumW-2-:23];
    guard = normalized[RunSumW-25];
    sticky = |normalized[RunSumW-26:0];
    rounded = {1'b0, fraction} + 24'(guard && (sticky || fraction[0]));
    exponent = 8'(127 + RunSumW - 1 - SumFracW - lead) + 8'(rounded[23]);
    return {1'b0, exponent, rounded[22:0]};
  endfunction

  always_comb begin
    beat_in.ticket = out_stage.phase.ticket;
    beat_in.token_valid = out_stage.token_valid;
    beat_in.token = out_stage.token;
    beat_in.last = out_stage.last;
    beat_in.mask = out_stage.mask;
    beat_in.prob = out_stage.prob;
    beat_in.shift = out_stage.phase.shift;
    beat_in.shift_flush = out_stage.phase.shift_flush;
    beat_in.qflag_input = out_stage.phase.qflag_input;
    beat_in.qflag_result = out_stage.phase.qflag_result;
    for (int lane = 0; lane < QueryLanes; lane++) begin
      beat_in.total[lane] = '0;
      if (out_stage.last && out_stage.phase.ticket.last_tile && !out_stage.phase.ticket.drain_only) begin
        if (out_stage.phase.attention || job_desc.mode == ModePoolMean) begin
          beat_in.total[lane] = fixed_to_fp32(out_sum[lane]);
        end else begin
          beat_in.total[lane] = (out_sum[lane] != '0) ? Fp32One : '0;
        end
      end
    end
  end

  assign skid_rst_n = rst_n && !flush;

  gxa_skid #(
      .Width     ($bits(beat_t)),
      .ResetWidth(TokenW + 3)
  ) u_out_skid (
      .clk      (clk),
      .rst_n    (skid_rst_n),
      .in_valid (out_valid && advance),
      .in_ready (skid_in_ready),
      .in_data  (beat_in),
      .out_valid(prob_out.valid),
      .out_ready(prob_out.ready),
      .out_data (beat_out)
  );

  assign prob_out.ticket = beat_out.ticket;
  assign prob_out.token_valid = beat_out.token_valid;
  assign prob_out.token = beat_out.token;
  assign prob_out.last = beat_out.last;
  assign prob_out.mask = beat_out.mask;
  assign prob_out.prob = beat_out.prob;
  assign prob_out.shift = beat_out.shift;
  assign prob_out.shift_flush = beat_out.shift_flush;
  assign prob_out.sum = beat_out.total;
  assign prob_out.qflag_input = beat_out.qflag_input;
  assign prob_out.qflag_result = beat_out.qflag_result;

  logic [DrainStages-1:0] drain_valids;

  always_comb begin
    for (int stage = 0; stage < DrainStages; stage++) drain_valids[stage] = meta[stage].valid;
  end

  assign idle = bank_full == '0 && !prep_busy && !returned_valid && !out_valid &&
      !prob_out.valid && !(|drain_valids);

endmodule
