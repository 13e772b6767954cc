// Online softmax against a two-pass real-valued softmax, over several tiles and the corner cases.
module tb_softmax;
  import gxa_pkg::*;
  import gxa_fp32_real_pkg::*;

  localparam int unsigned Tiles = 4;
  localparam int unsigned Groups = 2;
  localparam int unsigned WatchdogCycles = 100000;
  localparam real WeightTolerance = 2.0 ** -16;
  localparam int unsigned Scenarios = 8;

  logic clk = 1'b0;
  always #1 clk = ~clk;
  logic  rst_n;
  logic  job_start;
  desc_t job_desc;
  logic  flush;
  logic  idle;

  gxa_score_if score_bus ();
  gxa_prob_if prob_bus ();

  gxa_softmax u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .job_start(job_start),
      .job_desc (job_desc),
      .flush    (flush),
      .idle     (idle),
      .score_in (score_bus.sink),
      .prob_out (prob_bus.source)
  );

  function automatic real fp32_value(fp32_t x);
    real magnitude;
    int exponent;
    if (x[30:23] == 8'd0) return 0.0;
    // The exponent goes through a variable because a cast inside ** stops Verilator.
    exponent = int'(x[30:23]) - 127;
    magnitude = (1.0 + real'(x[22:0]) / 8388608.0) * (2.0 ** exponent);
    return x[31] ? -magnitude : magnitude;
  endfunction

  string scenario_names[Scenarios] = '{
      "random scores",
      "one score far above the rest",
      "scores rising every tile",
      "-60 then +60",
      "+60 then -60",
      "all-masked tiles",
      "pooled mean",
      "every score far below zero"
  };

  // scores and masks of the job being run, [group][lane][stream token]
  real scores[Groups][QueryLanes][Tiles*TileTokens];
  bit masks[Tiles*TileTokens];
  int tile_tokens[Tiles];

  // model state of the hardware stream: weights of past tokens as they stand
  real weights[Groups][QueryLanes][Tiles*TileTokens];
  int unsigned errors;
  int unsigned beats_seen;
  int unsigned finals_checked;
  real worst_error;
  int scenario;

  function automatic real power2(int exponent);
    return 2.0 ** exponent;
  endfunction

  task automatic check_final(int group, fp32_t [QueryLanes-1:0] sum);
    for (int lane = 0; lane < QueryLanes; lane++) begin
      real max_score, total, l;
      int stream_length;
      stream_length = 0;
      for (int tile = 0; tile < Tiles; tile++) stream_length += tile_tokens[tile];
      l = fp32_value(sum[lane]);
      if (scenario == 6) begin
        real count;
        count = 0.0;
        for (int token = 0; token < stream_length; token++) if (!masks[token]) count += 1.0;
        if (l != count) begin
          errors++;
          $error("pooled mean: sum %g, expected %g", l, count);
        end
        continue;
      end
      max_score = -1e300;
      for (int token = 0; token < stream_length; token++)
      if (!masks[token] && scores[group][lane][token] > max_score)
        max_score = scores[group][lane][token];
      total = 0.0;
      for (int token = 0; token < stream_length; token++)
      if (!masks[token]) total += $exp(scores[group][lane][token] - max_score);
      for (int token = 0; token < stream_length; token++) begin
        real exact, seen, error;
        exact = masks[token] ? 0.0 : $exp(scores[group][lane][token] - max_score) / total;
        seen  = (l == 0.0) ? 0.0 : weights[group][lane][token] / l;
        error = (seen > exact) ? seen - exact : exact - seen;
        if (error > worst_error) worst_error = error;
        if (error > WeightTolerance) begin
          errors++;
          if (errors < 10)
            $error(
                "%s group %0d lane %0d token %0d: weight %g, exact %g",
                scenario_names[scenario],
                group,
                lane,
                token,
                seen,
                exact
            );
        end
      end
      finals_checked++;
    end
  endtask

  int stream_base[Groups];

  always @(posedge clk) begin
    if (rst_n && prob_bus.valid && prob_bus.ready) begin
      int group;
      int position;
      group = int'(prob_bus.ticket.group);
      beats_seen++;
      if (prob_bus.token_valid) begin
        position = stream_base[group] + int'(prob_bus.token);
        // the rescale comes with the first beat of a phase
        if (prob_bus.token == '0) begin
          for (int lane = 0; lane < QueryLanes; lane++) begin
            for (int past = 0; past < position; past++) begin
              if (prob_bus.shift_flush[lane] && scenario != 6) weights[group][lane][past] = 0.0;
              else weights[group][lane][past] *= power2(-int'(prob_bus.shift[lane]));
            end
          end
        end
        for (int lane = 0; lane < QueryLanes; lane++) begin
          weights[group][lane][position] = fp32_value(prob_bus.prob[lane]);
          if (masks[position] && prob_bus.prob[lane] != '0) begin
            errors++;
            $error("masked token %0d has p %h", position, prob_bus.prob[lane]);
          end
          if (scenario == 6 && !masks[position] && prob_bus.prob[lane] != Fp32One) begin
            errors++;
            $error("pooled token %0d has p %h", position, prob_bus.prob[lane]);
          end
        end
        if (prob_bus.mask !== masks[position]) begin
          errors++;
          $error("mask of token %0d differs", position);
        end
      end
      if (prob_bus.last && !prob_bus.ticket.drain_only) begin
        stream_base[group] += tile_tokens[prob_bus.ticket.tile];
        if (prob_bus.ticket.last_tile) check_final(group, prob_bus.sum);
      end
    end
  end

  always @(negedge clk) prob_bus.ready = ($urandom_range(9, 0) != 0);

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  function automatic real scenario_score(int tile, int token, int lane);
    case (scenario)
      1: return (tile == 1 && token == 5) ? 80.0 : $urandom_range(2000, 0) / 100.0 - 10.0;
      2: return tile * 15.0 + $urandom_range(1000, 0) / 100.0;
      3:
      return (tile == 0) ? -60.0 + $urandom_range(
          100, 0
      ) / 100.0 : 60.0 - $urandom_range(
          100, 0
      ) / 100.0;
      4:
      return (tile == 0) ? 60.0 - $urandom_range(
          100, 0
      ) / 100.0 : -60.0 + $urandom_range(
          100, 0
      ) / 100.0;
      // The running max stays negative with a fraction, where its ceiling
      // rounds toward zero. A wrong k underflows every p of the head.
      7: return -20.0 - $urandom_range(2000, 0) / 100.0;
      default: return ($urandom_range(12000, 0) / 100.0 - 60.0) * (lane + 1) / 8.0;
    endcase
  endfunction

  task automatic run_job(int scenario_index);
    scenario = scenario_index;
    job_desc = '0;
    job_desc.mode = (scenario == 6) ? ModePoolMean : ModeAttention;
    job_desc = with_pass_shape(job_desc);
    for (int tile = 0; tile < Tiles; tile++)
      tile_tokens[tile] = (tile == Tiles - 1) ? $urandom_range(TileTokens, 1) : TileTokens;
    for (int position = 0; position < Tiles * TileTokens; position++) begin
      int tile;
      tile = position / TileTokens;
      masks[position] = ($urandom_range(9, 0) == 0) || (scenario == 5 && (tile == 0 || tile == 2));
      for (int group = 0; group < Groups; group++)
      for (int lane = 0; lane < QueryLanes; lane++)
      scores[group][lane][position] = (scenario == 6) ? 0.0 :
          scenario_score(tile, position % TileTokens, lane);
    end
    for (int group = 0; group < Groups; group++) stream_base[group] = 0;
    @(negedge clk);
    job_start = 1'b1;
    @(negedge clk);
    job_start = 1'b0;
    for (int tile = 0; tile < Tiles; tile++) begin
      for (int group = 0; group < Groups; group++) begin
        ticket_t ticket;
        ticket = '0;
        ticket.tile = TileW'(tile);
        ticket.group = GroupW'(group);
        ticket.tokens = TokenCountW'(tile_tokens[tile]);
        ticket.first_tile = tile == 0;
        ticket.last_tile = tile == Tiles - 1;
        ticket.last_group = group == Groups - 1;
        ticket.tile_buf = tile[0];
        for (int token = 0; token < tile_tokens[tile]; token++) begin
          score_bus.valid = 1'b1;
          score_bus.ticket = ticket;
          score_bus.token_valid = 1'b1;
          score_bus.token = TokenW'(token);
          score_bus.last = token == tile_tokens[tile] - 1;
          score_bus.mask = masks[tile*TileTokens+token];
          for (int lane = 0; lane < QueryLanes; lane++)
          score_bus.score[lane] =
              real_to_fp32_bits(scores[group][lane][tile*TileTokens+token]);
          score_bus.qflag_input  = '0;
          score_bus.qflag_result = '0;
          do @(posedge clk); while (!score_bus.ready);
          #0.1;
          score_bus.valid = 1'b0;
        end
      end
    end
    begin
      ticket_t ticket;
      ticket = '0;
      ticket.drain_only = 1'b1;
      score_bus.valid = 1'b1;
      score_bus.ticket = ticket;
      score_bus.token_valid = 1'b0;
      score_bus.last = 1'b1;
      score_bus.mask = 1'b1;
      do @(posedge clk); while (!score_bus.ready);
      #0.1;
      score_bus.valid = 1'b0;
    end
    wait (idle);
    repeat (5) @(negedge clk);
  endtask

  initial begin
    errors = 0;
    beats_seen = 0;
    finals_checked = 0;
    worst_error = 0.0;
    rst_n = 1'b0;
    flush = 1'b0;
    job_start = 1'b0;
    job_desc = '0;
    score_bus.valid = 1'b0;
    score_bus.ticket = '0;
    score_bus.token_valid = 1'b0;
    score_bus.token = '0;
    score_bus.last = 1'b0;
    score_bus.mask = 1'b0;
    score_bus.score = '0;
    score_bus.qflag_input = '0;
    score_bus.qflag_result = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    fork
      begin
        for (int index = 0; index < Scenarios; index++) run_job(index);
      end
      begin
        repeat (WatchdogCycles) @(posedge clk);
        $error("watchdog: %0d cycles", WatchdogCycles);
        errors++;
      end
    join_any
    $display("probability beats: %0d, final sums checked: %0d", beats_seen, finals_checked);
    $display("largest weight error against the two-pass softmax: %e (limit %e)", worst_error,
             WeightTolerance);
    if (errors == 0 && finals_checked > 0) $display("TEST PASSED");
    else $display("TEST FAILED errors=%0d", errors);
    $finish;
  end

endmodule
