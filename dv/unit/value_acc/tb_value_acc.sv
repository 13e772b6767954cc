// Value accumulator jobs: groups, tiles, rescale, SRAM drain and reload, drains to the normalizer.
module tb_value_acc;
  import gxa_pkg::*;
  import gxa_fp32_real_pkg::*;

  localparam int unsigned SegmentElems = AxiDataW / 32;
  localparam int unsigned Segments = DimLanes / SegmentElems;
  localparam int unsigned WatchdogCycles = 2000000;
  localparam real Tolerance = 2.0 ** (-17);  // of the summed magnitudes
  localparam real StreamTarget = 0.85;  // the engine's utilization target

  `include "gxa_job_control.svh"

  gxa_prob_if prob ();
  gxa_tile_rd_if tile ();
  gxa_drain_if drain ();

  gxa_value_acc u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .job_start  (job_start),
      .job_desc   (job_desc),
      .job_slot   (job_slot),
      .flush      (flush),
      .idle       (idle),
      .prob_stream(prob.sink),
      .tile       (tile.reader),
      .drain      (drain.source)
  );

  // ---------------------------------------------------------------------------
  // JOB DATA
  // ---------------------------------------------------------------------------
  // value rows of every tile of every head, with masks, scales and probabilities
  typedef struct {
    bf16_t value[TileTokens][DimLanes];
    logic  mask[TileTokens];  // combined, as the probability stream carries it
    logic  value_mask[TileTokens];  // value side only, as the tile buffer holds it
    fp32_t scale[TileTokens];
  } tile_data_t;

  tile_data_t tiles[int][int];  // [head][tile]
  fp32_t probs[int][int][int][int];  // [head][tile][query][token]
  int shifts[int][int][int];  // [head][tile][query]
  fp32_t sums[int][int];  // [head][query]
  logic flags_input[int][int];
  logic flags_result[int][int];

  int job_heads, job_tiles, job_last_tokens, job_queries, job_dim;
  mode_e job_mode;
  int drain_beats = 0;
  int reads_unlanded = 0;
  bit steady = 0;  // no stream gaps, no drain stalls, tiles land at once
  bit keep_data = 0;  // the next job reuses the tiles and probabilities as they are
  fp32_t drained[int][int];  // [query][dimension] bits of the last job's head 0
  int stream_cycles;
  int token_beats;
  int phases[3];  // first tile, middle tiles, last tile
  int last_stalls[3];  // cycles a phase's last beat waited
  int other_stalls[3];

  function automatic int tile_tokens(int tile_index);
    if (job_tiles == 0) return 0;
    return (tile_index == job_tiles - 1) ? job_last_tokens : TileTokens;
  endfunction

  function automatic int groups();
    return (job_mode == ModeAttention) ? (job_queries + QueryLanes - 1) / QueryLanes : 1;
  endfunction

  function automatic bf16_t random_bf16(bit negative_only);
    bf16_t value;
    value = bf16_t'($urandom());
    value[14:7] = 8'($urandom_range(120, 132));
    if (negative_only) value[15] = 1'b1;
    return value;
  endfunction

  // non-finite stale contents
  function automatic bf16_t stale_bf16();
    return ($urandom_range(0, 1) == 1) ? Bf16QuietNan : 16'hff80;
  endfunction

  task automatic make_job(int heads, int tiles_count, int last_tokens, int queries, int dim,
                          mode_e mode, int big_shift_tile);
    job_heads = heads;
    job_tiles = tiles_count;
    job_last_tokens = last_tokens;
    job_queries = queries;
    job_dim = dim;
    job_mode = mode;
    if (keep_data) return;
    tiles.delete();
    probs.delete();
    shifts.delete();
    sums.delete();
    flags_input.delete();
    flags_result.delete();
    for (int head = 0; head < heads; head++) begin
      for (int t = 0; t < tiles_count; t++) begin
        tile_data_t data;
        for (int token = 0; token < TileTokens; token++) begin
          // masked on the key side alone, the value side alone, or both
          case ($urandom_range(0, 9))
            0: begin
              data.mask[token] = 1'b1;
              data.value_mask[token] = 1'b0;
            end
            1: begin
              data.mask[token] = 1'b1;
              data.value_mask[token] = 1'b1;
            end
            default: begin
              data.mask[token] = 1'b0;
              data.value_mask[token] = 1'b0;
            end
          endcase
          if (token >= tile_tokens(t)) begin
            data.mask[token] = 1'b1;
            data.value_mask[token] = 1'b1;
          end
          data.scale[token] = ($urandom_range(0, 3) == 0) ?
              real_to_fp32_bits($urandom_range(1, 64) / 16.0) : Fp32One;
          for (int d = 0; d < DimLanes; d++) begin
            if (data.mask[token] || d >= dim) data.value[token][d] = stale_bf16();
            else data.value[token][d] = random_bf16(mode == ModePoolMax);
          end
        end
        tiles[head][t] = data;
        for (int q = 0; q < QueryLanes * groups(); q++) begin
          shifts[head][t][q] = (t == big_shift_tile) ? 173 : $urandom_range(0, 3);
          for (int token = 0; token < TileTokens; token++) begin
            if (mode != ModeAttention) probs[head][t][q][token] = Fp32One;
            else if (data.mask[token]) probs[head][t][q][token] = '0;
            else probs[head][t][q][token] =
                real_to_fp32_bits($urandom_range(1, 1000) / 1000.0);
          end
        end
      end
      for (int q = 0; q < QueryLanes * groups(); q++) begin
        sums[head][q] = $urandom();
        flags_input[head][q] = $urandom_range(0, 9) == 0;
        flags_result[head][q] = $urandom_range(0, 9) == 0;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // REFERENCE: real arithmetic over the whole head
  // ---------------------------------------------------------------------------
  task automatic reference(int head, int query, int d, output real value, output real magnitude,
                           output bit any_row);
    value = 0.0;
    magnitude = 0.0;
    any_row = 0;
    if (job_mode == ModePoolMax) value = -1.0e300;
    for (int t = 0; t < job_tiles; t++) begin
      if (t != 0 && job_mode == ModeAttention) begin
        value = value * (2.0 ** (-shifts[head][t][query]));
        magnitude = magnitude * (2.0 ** (-shifts[head][t][query]));
        if ((value < 0 ? -value : value) < 2.0 ** (-126)) value = 0.0;
      end
      for (int token = 0; token < tile_tokens(t); token++) begin
        real term;
        if (tiles[head][t].mask[token] || d >= job_dim) continue;
        any_row = 1;
        term = fp32_bits_to_real({tiles[head][t].value[token][d], 16'h0}) *
            fp32_bits_to_real(tiles[head][t].scale[token]);
        if (job_mode == ModePoolMax) begin
          if (term > value) value = term;
          magnitude = (term < 0) ? -term : term;
        end else begin
          term = term * fp32_bits_to_real(probs[head][t][query][token]);
          value += term;
          magnitude += (term < 0) ? -term : term;
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // TILE BUFFER MODEL
  // ---------------------------------------------------------------------------
  // buffer b holds tile b, b + 2, ... of the running head order; a fill lands
  // once the previous fill of that buffer is released, after a random delay
  int buffer_fill[2];  // index into the flat tile order, or -1
  int next_fill;
  int released[2];
  int flat_tiles;

  function automatic int flat_head(int flat);
    return flat / job_tiles;
  endfunction

  function automatic int flat_tile(int flat);
    return flat % job_tiles;
  endfunction

  always @(posedge clk) begin
    tile.rd_data <= 'x;
    if (tile.rd_en) begin
      int flat;
      flat = buffer_fill[tile.rd_buf];
      if (!tile.landed[tile.rd_buf] || flat < 0) begin
        reads_unlanded++;
        errors++;
        $error("read of buffer %0d before it landed", tile.rd_buf);
      end else begin
        for (int d = 0; d < DimLanes; d++)
          tile.rd_data[d] <= tiles[flat_head(flat)][flat_tile(flat)].value[tile.rd_token][d];
        tile.rd_mask <= tiles[flat_head(flat)][flat_tile(flat)].value_mask[tile.rd_token];
        tile.rd_scale <= tiles[flat_head(flat)][flat_tile(flat)].scale[tile.rd_token];
      end
    end
    if (tile.release_en) begin
      int flat;
      flat = buffer_fill[tile.release_buf];
      if (flat < 0 || tile.release_token != released[tile.release_buf]) begin
        errors++;
        $error("release of buffer %0d token %0d out of order (expected %0d)", tile.release_buf,
               tile.release_token, released[tile.release_buf]);
      end
      released[tile.release_buf]++;
      if (released[tile.release_buf] == tile_tokens(flat_tile(flat))) begin
        tile.landed[tile.release_buf] <= 1'b0;
        buffer_fill[tile.release_buf] = -1;
      end
    end
  end

  // refill a free buffer with the next tile in order
  initial begin
    forever begin
      @(posedge clk);
      for (int b = 0; b < 2; b++) begin
        if (rst_n && buffer_fill[b] < 0 && next_fill < flat_tiles && (next_fill % 2) == b &&
            (steady || $urandom_range(0, 7) == 0)) begin
          buffer_fill[b] = next_fill;
          released[b] = 0;
          next_fill++;
          tile.landed[b] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PROBABILITY STREAM
  // ---------------------------------------------------------------------------
  task automatic send_beat(ticket_t ticket, int token, bit token_valid, bit last, int head,
                           int t);
    prob.valid <= 1'b1;
    prob.ticket <= ticket;
    prob.token_valid <= token_valid;
    prob.token <= TokenW'(token);
    prob.last <= last;
    prob.mask <= 1'b1;
    prob.shift_flush <= '0;
    prob.sum <= '0;
    prob.qflag_input <= '0;
    prob.qflag_result <= '0;
    if (!ticket.drain_only && job_tiles != 0) begin
      prob.mask <= tiles[head][t].mask[token];
      for (int lane = 0; lane < QueryLanes; lane++) begin
        int query;
        query = int'(ticket.group) * QueryLanes + lane;
        prob.prob[lane] <= probs[head][t][query][token];
        prob.shift[lane] <= prob.ShiftW'(shifts[head][t][query]);
        prob.shift_flush[lane] <= t == 0;
        if (last && ticket.last_tile) begin
          prob.sum[lane] <= sums[head][query];
          prob.qflag_input[lane] <= flags_input[head][query];
          prob.qflag_result[lane] <= flags_result[head][query];
        end
      end
    end
    @(posedge clk);
    while (!prob.ready) @(posedge clk);

    // Valid drops only for a gap and after the job. Verilator 5.052 can apply
    // a second nonblocking write of one time step ahead of the first in a task.
    if (!steady && $urandom_range(0, 15) == 0) begin
      prob.valid <= 1'b0;
      repeat ($urandom_range(1, 4)) @(posedge clk);
    end
  endtask

  task automatic stream_job();
    for (int head = 0; head < job_heads; head++) begin
      int tiles_in_head;
      tiles_in_head = (job_tiles == 0) ? 1 : job_tiles;
      for (int t = 0; t < tiles_in_head; t++) begin
        for (int group = 0; group < ((job_tiles == 0) ? 1 : groups()); group++) begin
          ticket_t ticket;
          ticket = '0;
          ticket.slot = job_slot;
          ticket.head = HeadW'(head);
          ticket.tile = TileW'(t);
          ticket.group = GroupW'(group);
          ticket.tokens = TokenCountW'(tile_tokens(t));
          ticket.first_tile = t == 0;
          ticket.last_tile = t == tiles_in_head - 1;
          ticket.last_head = head == job_heads - 1;
          ticket.last_group = (job_tiles == 0) || group == groups() - 1;
          ticket.tile_buf = (head * job_tiles + t) % 2 == 1;
          if (tile_tokens(t) == 0) send_beat(ticket, 0, 1'b0, 1'b1, head, t);
          else
            for (int token = 0; token < tile_tokens(t); token++)
              send_beat(ticket, token, 1'b1, token == tile_tokens(t) - 1, head, t);
        end
      end
      begin
        ticket_t ticket;
        ticket = '0;
        ticket.slot = job_slot;
        ticket.head = HeadW'(head);
        ticket.last_head = head == job_heads - 1;
        ticket.drain_only = 1'b1;
        send_beat(ticket, 0, 1'b0, 1'b1, head, 0);
      end
    end
    prob.valid <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // DRAIN CHECK
  // ---------------------------------------------------------------------------
  // stream occupancy while the job streams
  always @(posedge clk) begin
    if (rst_n && prob.valid && !prob.ticket.drain_only) stream_cycles++;
    if (rst_n && prob.valid && prob.ready && prob.token_valid) token_beats++;
    if (rst_n && prob.valid && !prob.ticket.drain_only) begin
      int kind;
      kind = prob.ticket.first_tile ? 0 : (prob.ticket.last_tile ? 2 : 1);
      if (prob.ready && prob.last) phases[kind]++;
      if (!prob.ready && prob.last) last_stalls[kind]++;
      if (!prob.ready && !prob.last) other_stalls[kind]++;
    end
  end

  int expect_head, expect_group, expect_lane, expect_segment;
  bit drain_done;

  always @(posedge clk) drain.ready <= steady || $urandom_range(0, 4) != 0;

  always @(posedge clk) begin
    if (rst_n && drain.valid && drain.ready) begin
      int query;
      bit beat_last;
      drain_beats++;
      query = expect_group * QueryLanes + expect_lane;
      beat_last = expect_lane == ((job_mode == ModeAttention) ? QueryLanes - 1 : 0) &&
          expect_segment == Segments - 1;
      if (int'(drain.ticket.head) != expect_head || int'(drain.ticket.group) != expect_group ||
          int'(drain.lane) != expect_lane || int'(drain.segment) != expect_segment ||
          drain.last != beat_last || drain.ticket.slot != job_slot) begin
        errors++;
        $error("drain beat head %0d group %0d lane %0d segment %0d last %b, expected %0d %0d %0d %0d %b",
               drain.ticket.head, drain.ticket.group, drain.lane, drain.segment, drain.last,
               expect_head, expect_group, expect_lane, expect_segment, beat_last);
      end
      if (job_tiles != 0 && (drain.sum !== sums[expect_head][query] ||
          drain.qflag_input !== flags_input[expect_head][query] ||
          drain.qflag_result !== flags_result[expect_head][query])) begin
        errors++;
        $error("drain sum or flags of head %0d query %0d", expect_head, query);
      end
      for (int k = 0; k < SegmentElems; k++) begin
        int d;
        real want, magnitude, got;
        bit any_row;
        d = expect_segment * SegmentElems + k;
        got = fp32_bits_to_real(drain.acc[k]);
        if (expect_head == 0) drained[query][d] = drain.acc[k];
        if (job_tiles == 0 || d >= job_dim) begin
          if (job_mode == ModePoolMax && job_tiles != 0 ? drain.acc[k] != Fp32NegInf :
              drain.acc[k][30:0] != 0) begin
            errors++;
            $error("unused dimension %0d of query %0d holds %h", d, query, drain.acc[k]);
          end
        end else begin
          reference(expect_head, query, d, want, magnitude, any_row);
          if (job_mode == ModePoolMax && !any_row) begin
            if (drain.acc[k] != Fp32NegInf) begin
              errors++;
              $error("pooled max of an empty column: %h", drain.acc[k]);
            end
          end else if (drain.acc[k][30:23] == 8'hff ||
                       ((got - want) < 0 ? want - got : got - want) >
                       Tolerance * magnitude + 2.0 ** (-120)) begin
            errors++;
            if (errors < 30)
              $error("head %0d query %0d dim %0d: %e expected %e (magnitude %e)", expect_head,
                     query, d, got, want, magnitude);
          end
        end
      end

      // next expected beat
      if (expect_segment == Segments - 1) begin
        expect_segment = 0;
        if (expect_lane == ((job_mode == ModeAttention) ? QueryLanes - 1 : 0)) begin
          expect_lane = 0;
          if (expect_group == groups() - 1) begin
            expect_group = 0;
            if (expect_head == job_heads - 1) drain_done = 1;
            else expect_head++;
          end else expect_group++;
        end else expect_lane++;
      end else expect_segment++;
    end
  end

  // ---------------------------------------------------------------------------
  // FLUSH AND RESET MONITORS
  // ---------------------------------------------------------------------------
  // After a flush or reset nothing of the ended job may come out until the
  // next job_start.
  always @(posedge clk) begin
    if (job_start) ended <= 1'b0;
    if (ended && (tile.rd_en || tile.release_en || drain.valid)) begin
      errors++;
      $error("work of an ended job after its flush or reset: rd_en %b release_en %b drain %b",
             tile.rd_en, tile.release_en, drain.valid);
    end
    if (!rst_n && prob.ready) begin
      errors++;
      $error("probability beat accepted in reset");
    end
  end

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  task automatic start_job(int heads, int tiles_count, int last_tokens, int queries, int dim,
                           mode_e mode, int big_shift_tile);
    make_job(heads, tiles_count, last_tokens, queries, dim, mode, big_shift_tile);
    job_desc = '0;
    job_desc.query_count = 8'(queries);
    job_desc.head_count = 8'(heads);
    job_desc.head_dim = 8'(dim);
    job_desc.mode = mode;
    job_desc = with_pass_shape(job_desc);
    job_slot = job_slot + 1'b1;
    drained.delete();
    expect_head = 0;
    expect_group = 0;
    expect_lane = 0;
    expect_segment = 0;
    drain_done = 0;
    flat_tiles = heads * tiles_count;
    next_fill = 0;
    buffer_fill[0] = -1;
    buffer_fill[1] = -1;
    tile.landed <= '0;
    pulse_job_start();
    stream_cycles = 0;
    token_beats = 0;
    phases = '{default: 0};
    last_stalls = '{default: 0};
    other_stalls = '{default: 0};
  endtask

  // chain: the next job starts in the cycle after this job's last drain beat
  task automatic run(string name, int heads, int tiles_count, int last_tokens, int queries,
                     int dim, mode_e mode, int big_shift_tile, bit chain = 0);
    int start_errors;
    start_errors = errors;
    start_job(heads, tiles_count, last_tokens, queries, dim, mode, big_shift_tile);
    stream_job();
    wait (drain_done);
    if (chain) begin
      chained = 1;
    end else begin
      repeat (4) @(posedge clk);
      if (!idle) begin
        errors++;
        $error("%s: not idle after the last drain", name);
      end
    end
    $display("%s: %s", name, errors == start_errors ? "ok" : "FAILED");
  endtask

  // A query row must drain the same bits at group 1 of a two-group head as at
  // group 0 of a one-group head. The last beat of group 1 waits for the drain
  // of group 0, which the one-group head never does.
  task automatic run_moved(string name, int tiles_count, int last_tokens, int dim);
    int start_errors;
    fp32_t moved[int][int];
    start_errors = errors;
    steady = 1;
    run({name, ", at group 1"}, 1, tiles_count, last_tokens, 2 * QueryLanes, dim, ModeAttention,
        -1);
    for (int q = 0; q < QueryLanes; q++) begin
      for (int d = 0; d < dim; d++) moved[q][d] = drained[QueryLanes+q][d];
      for (int t = 0; t < tiles_count; t++) begin
        shifts[0][t][q] = shifts[0][t][QueryLanes+q];
        for (int token = 0; token < TileTokens; token++)
          probs[0][t][q][token] = probs[0][t][QueryLanes+q][token];
      end
      sums[0][q] = sums[0][QueryLanes+q];
      flags_input[0][q] = flags_input[0][QueryLanes+q];
      flags_result[0][q] = flags_result[0][QueryLanes+q];
    end

    keep_data = 1;
    run({name, ", at group 0"}, 1, tiles_count, last_tokens, QueryLanes, dim, ModeAttention, -1);
    keep_data = 0;
    steady = 0;

    begin
      int differ;
      differ = 0;
      for (int q = 0; q < QueryLanes; q++) begin
        for (int d = 0; d < dim; d++) begin
          if (drained[q][d] !== moved[q][d]) begin
            differ++;
            if (differ <= 4)
              $error("%s: query %0d dim %0d is %h at group 0 and %h at group 1", name, q, d,
                     drained[q][d], moved[q][d]);
          end
        end
      end
      errors += differ;
      $display("%s: %0d of %0d words differ between the two positions", name, differ,
               QueryLanes * dim);
    end
    $display("%s: %s", name, errors == start_errors ? "ok" : "FAILED");
  endtask

  // Flush points, each a state of the accumulator that the flush must clear.
  typedef enum int {
    AfterStart,
    PhaseOpen,
    EndInFlight,
    SramDrainAndReload,
    DrainToNormalizer
  } end_point_e;

  task automatic wait_point(end_point_e point);
    case (point)
      AfterStart: ;
      PhaseOpen: @(posedge clk iff u_dut.phase_open);
      EndInFlight: @(posedge clk iff u_dut.end_in_flight);
      SramDrainAndReload:
      @(posedge clk iff (u_dut.drain_active && u_dut.drain_to_sram && u_dut.reload_active));
      DrainToNormalizer: @(posedge clk iff u_dut.fifo_out_valid);
      default: ;
    endcase
  endtask

  // Runs a job up to the point and ends it there.
  task automatic run_ended(string name, bit by_reset, end_point_e point, int heads,
                           int tiles_count, int queries, int dim);
    int start_errors;
    bit reached;
    start_errors = errors;
    reached = 0;
    start_job(heads, tiles_count, TileTokens, queries, dim, ModeAttention, -1);
    fork
      begin
        stream_job();
        wait (drain_done);
      end
      begin
        wait_point(point);
        reached = 1;
      end
    join_any
    disable fork;
    prob.valid <= 1'b0;

    // The shared FIFO checker compares the count across the one-cycle reset
    // that a flush gives the drain FIFO, so its count rule is off from the
    // flush edge until the engine is idle again.
    if (!by_reset) $assertoff(0, u_dut.u_drain_fifo.u_fifo_chk.a_count_step);
    end_job(name, by_reset, reached, start_errors);
  endtask

  task automatic clear_models();
    $asserton(0, u_dut.u_drain_fifo.u_fifo_chk.a_count_step);
    tile.landed <= '0;
    buffer_fill[0] = -1;
    buffer_fill[1] = -1;
  endtask

  initial begin
    init_job_inputs();
    prob.valid = 1'b0;
    tile.landed = '0;
    buffer_fill[0] = -1;
    buffer_fill[1] = -1;
    flat_tiles = 0;
    next_fill = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

`ifndef GXA_REDUCED
    run("four groups, three tiles", 1, 3, TileTokens, 32, 128, ModeAttention, -1);
    run("one group, lanes idle between phases", 1, 3, 40, 8, 64, ModeAttention, -1);
    run("two groups, two heads, partial tile", 2, 2, 17, 16, 96, ModeAttention, -1);
    run("eight groups, one tile", 1, 1, TileTokens, 64, 32, ModeAttention, -1);
    run("scores -60 then +60, shift 173", 1, 3, TileTokens, 24, 128, ModeAttention, 1);
    run("three groups, four tiles, stale dims", 2, 4, 5, 20, 32, ModeAttention, -1);
    run("empty heads", 2, 0, 0, 16, 64, ModeAttention, -1);
    run("pooled sum", 1, 3, 30, 8, 128, ModePoolSum, -1);
    run("pooled mean", 2, 2, 1, 8, 64, ModePoolMean, -1);
    run("pooled max, negative columns", 2, 3, 9, 8, 96, ModePoolMax, -1);

    // back to back, each job_start in the cycle after the last drain beat
    run("chained: four groups", 1, 2, 33, 32, 128, ModeAttention, -1, 1);
    run("chained: pooled max after attention", 1, 2, 7, 8, 64, ModePoolMax, -1, 1);
    run("chained: empty head after pooled", 1, 0, 0, 8, 32, ModeAttention, -1, 1);
    run("chained: one group after an empty head", 2, 2, 50, 8, 96, ModeAttention, -1);

    // flush and reset in mid-job, each followed by a job that must be correct
    run_ended("flush after job_start", 0, AfterStart, 1, 3, 32, 128);
    run("after flush 1", 1, 2, TileTokens, 32, 128, ModeAttention, -1);
    run_ended("flush in an open phase", 0, PhaseOpen, 1, 3, 32, 128);
    run("after flush 2", 1, 3, 20, 24, 64, ModeAttention, -1);
    run_ended("flush before capture", 0, EndInFlight, 1, 3, 32, 128);
    run("after flush 3", 2, 2, TileTokens, 64, 128, ModeAttention, -1);
    run_ended("flush in SRAM drain and reload", 0, SramDrainAndReload, 1, 3, 32, 128);
    run("after flush 4", 1, 3, TileTokens, 32, 128, ModeAttention, -1);
    run_ended("flush in the drain to the normalizer", 0, DrainToNormalizer, 1, 3, 32, 128);
    run("after flush 5", 1, 2, 11, 8, 128, ModePoolSum, -1);
    run_ended("reset in SRAM drain and reload", 1, SramDrainAndReload, 1, 3, 32, 128);
    run("first cycle after reset", 1, 3, TileTokens, 32, 128, ModeAttention, -1);
    run_ended("reset in the drain to the normalizer", 1, DrainToNormalizer, 1, 3, 32, 128);
    run("first cycle after reset, pooled max", 1, 2, 3, 8, 128, ModePoolMax, -1);

    // token beats taken per cycle of offered stream, eight groups, no stalls
    steady = 1;
    run("steady stream, eight groups", 1, 6, TileTokens, 64, 128, ModeAttention, -1);
    $display("steady stream: %0d token beats in %0d cycles, %.3f a cycle (target %.2f)",
             token_beats, stream_cycles, real'(token_beats) / stream_cycles, StreamTarget);
    if (real'(token_beats) / stream_cycles < StreamTarget) begin
      errors++;
      $error("steady stream below target");
    end
    foreach (phases[kind]) begin
      $display("steady stream, %s: %0d phases, %.2f cycles a phase on the last beat, %.2f on others",
               kind == 0 ? "first tile" : (kind == 1 ? "middle tiles" : "last tile"), phases[kind],
               real'(last_stalls[kind]) / phases[kind], real'(other_stalls[kind]) / phases[kind]);
    end
    if (last_stalls[1] + other_stalls[1] > 2 * phases[1]) begin
      errors++;
      $error("middle tiles stall more than two cycles a phase");
    end
    steady = 0;

    // the same row at another group, with and without stalls before its last beat
    run_moved("moved row, 3 tokens", 1, 3, 128);
    run_moved("moved row, 17 tokens", 1, 17, 128);
    run_moved("moved row, 40 tokens", 1, 40, 64);
    run_moved("moved row, 64 tokens", 1, TileTokens, 128);
    run_moved("moved row, two tiles", 2, 33, 128);
`else
    // two query lanes, 32 dimensions and 8-token tiles; head_dim is always 32
    run("two groups, three tiles", 1, 3, TileTokens, 4, 32, ModeAttention, -1);
    run("one group, partial tile", 1, 3, 5, 2, 32, ModeAttention, -1);
    run("two heads, three queries", 2, 2, 3, 3, 32, ModeAttention, -1);
    run("scores -60 then +60, shift 173", 1, 3, TileTokens, 4, 32, ModeAttention, 1);
    run("empty heads", 2, 0, 0, 4, 32, ModeAttention, -1);
    run("pooled sum", 1, 3, 6, 1, 32, ModePoolSum, -1);
    run("pooled mean", 2, 2, 1, 4, 32, ModePoolMean, -1);
    run("pooled max, negative columns", 2, 3, 2, 2, 32, ModePoolMax, -1);
    run("chained: two groups", 1, 4, 7, 4, 32, ModeAttention, -1, 1);
    run("chained: pooled max", 1, 2, 1, 4, 32, ModePoolMax, -1, 1);
    run("chained: empty head", 2, 0, 0, 3, 32, ModeAttention, -1, 1);
    run("chained: one group", 2, 3, TileTokens, 1, 32, ModeAttention, -1);
    run_ended("flush after job_start", 0, AfterStart, 1, 4, 4, 32);
    run("after flush 1", 1, 2, TileTokens, 4, 32, ModeAttention, -1);
    run_ended("flush in an open phase", 0, PhaseOpen, 1, 4, 4, 32);
    run("after flush 2", 2, 3, 4, 3, 32, ModeAttention, -1);
    run_ended("flush before capture", 0, EndInFlight, 1, 4, 4, 32);
    run("after flush 3", 1, 3, TileTokens, 4, 32, ModeAttention, -1);
    run_ended("flush in SRAM drain and reload", 0, SramDrainAndReload, 2, 4, 4, 32);
    run("after flush 4", 1, 2, TileTokens, 4, 32, ModePoolSum, -1);
    run_ended("flush in the drain to the normalizer", 0, DrainToNormalizer, 1, 4, 4, 32);
    run("after flush 5", 2, 2, 5, 4, 32, ModeAttention, -1);
    run_ended("reset in SRAM drain and reload", 1, SramDrainAndReload, 2, 4, 4, 32);
    run("first cycle after reset", 1, 3, TileTokens, 4, 32, ModeAttention, -1);
    run_ended("reset in the drain to the normalizer", 1, DrainToNormalizer, 1, 4, 4, 32);
    run("first cycle after reset, pooled max", 1, 2, 3, 2, 32, ModePoolMax, -1);
    run_moved("moved row, 3 tokens", 1, 3, 32);
    run_moved("moved row, full tile", 1, TileTokens, 32);
    run_moved("moved row, two tiles", 2, 5, 32);
`endif

    $display("value_acc: %0d drain beats", drain_beats);
    finish_test(drain_beats > 0);
  end

  initial watchdog();

endmodule
