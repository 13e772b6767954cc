// Query groups loaded over both ports and read back segment by segment against a memory image.
module tb_query_buf;
  import gxa_pkg::*;
  import gxa_gather_pkg::*;

  localparam int unsigned Watchdog = 2_000_000;
  localparam int unsigned Segments = (DimLanes * 16) / AxiDataW;
  localparam int unsigned MaxTestHeads = 4;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  // DUT
  logic [7:0] head_dim;
  logic [7:0] query_count;
  logic [JobSlotW-1:0] job_slot;
  logic flush;
  logic idle;
  logic [1:0] reserve_valid;
  logic [1:0][GroupW-1:0] reserve_group;
  logic [1:0][GroupBeatW-1:0] reserve_beats;
  logic [MaxGroups-1:0] group_free;
  logic query_error;
  logic [7:0] query_error_detail;

  gxa_rd_beat_if beat0 ();
  gxa_rd_beat_if beat1 ();
  gxa_query_rd_if query_rd ();

  gxa_query_buf u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .head_dim          (head_dim),
      .query_count       (query_count),
      .job_slot          (job_slot),
      .flush             (flush),
      .idle              (idle),
      .query_beat0       (beat0),
      .query_beat1       (beat1),
      .reserve_valid     (reserve_valid),
      .reserve_group     (reserve_group),
      .reserve_beats     (reserve_beats),
      .group_free        (group_free),
      .query_rd          (query_rd),
      .query_error       (query_error),
      .query_error_detail(query_error_detail)
  );

  // bridge the interfaces to plain arrays
  logic [1:0] beat_valid;
  logic [1:0] beat_ready;
  rd_beat_t beat_data[2];
  assign beat0.valid = beat_valid[0];
  assign beat1.valid = beat_valid[1];
  assign beat0.beat  = beat_data[0];
  assign beat1.beat  = beat_data[1];
  assign beat_ready  = {beat1.ready, beat0.ready};

  logic rd_en;
  logic [GroupW-1:0] rd_group;
  logic [QueryLaneW-1:0] rd_lane;
  logic [1:0] rd_segment;
  logic release_en;
  logic [GroupW-1:0] release_group;
  assign query_rd.rd_en = rd_en;
  assign query_rd.rd_group = rd_group;
  assign query_rd.rd_lane = rd_lane;
  assign query_rd.rd_segment = rd_segment;
  assign query_rd.release_en = release_en;
  assign query_rd.release_group = release_group;

  gxa_handshake_chk #(
      .Width($bits(rd_beat_t))
  ) u_beat0_chk (
      .clk    (clk),
      .rst_n  (rst_n && !flush),
      .valid  (beat_valid[0]),
      .ready  (beat_ready[0]),
      .payload(beat_data[0])
  );

  // MEMORY IMAGE
  logic [AxiDataW-1:0] image[MaxTestHeads][MaxQueries][Segments];
  bit image_nonfinite[MaxTestHeads][MaxQueries];
  int heads;
  int groups;
  int beats_per_query;
  int errors;
  int unsigned cycle;

  function automatic int group_queries(int group);
    int queries = int'(query_count) - group * QueryLanes;
    return queries > QueryLanes ? QueryLanes : queries;
  endfunction

  task automatic make_image(int nonfinite_percent);
    for (int h = 0; h < MaxTestHeads; h++) begin
      for (int q = 0; q < MaxQueries; q++) begin
        image_nonfinite[h][q] = 0;
        for (int s = 0; s < Segments; s++) begin
          for (int word = 0; word < AxiDataW / 32; word++) begin
            // finite BF16 pairs: exponent kept below all ones
            image[h][q][s][word*32+:32] = $urandom & 32'hbfff_bfff;
          end
        end
        if ($urandom_range(0, 99) < nonfinite_percent) begin
          int s = $urandom_range(0, beats_per_query - 1);
          int elem = $urandom_range(0, AxiDataW / 16 - 1);
          image[h][q][s][elem*16+:16] = $urandom_range(0, 1) ? 16'h7f80 : 16'hffc1;
          image_nonfinite[h][q] = 1;
        end
      end
    end
  endtask

  // GATHER SIDE
  typedef struct {
    rd_beat_t beat;
    int group;
    bit bad;
  } beat_t;
  beat_t port_queue[2][$];
  int group_head[MaxGroups];  // head being loaded or held
  int group_sent[MaxGroups];  // beats accepted by the buffer
  int group_expect[MaxGroups];
  bit group_busy[MaxGroups];  // reserved and not yet released
  int bad_beats;  // error or poison beats of the job
  int error_pulses;
  int error_percent;
  int stale_percent;
  int ready_percent;

  // one reservation a cycle on a random port, bursts on random ports
  task automatic reserve(int group);
    int port = $urandom_range(0, 1);
    int beats = group_queries(group) * beats_per_query;
    int first = group * QueryLanes * beats_per_query;
    int done = 0;
    reserve_valid[port] = 1'b1;
    reserve_group[port] = GroupW'(group);
    reserve_beats[port] = GroupBeatW'(beats);
    group_busy[group]   = 1;
    group_expect[group] = beats;
    group_sent[group]   = 0;
    while (done < beats) begin
      int len = $urandom_range(1, 4);
      int burst_port = $urandom_range(0, 1);
      int index = first + done;
      if (len > beats - done) len = beats - done;
      for (int k = 0; k < len; k++) begin
        beat_t b;
        int q = (index + k) / beats_per_query;
        int s = (index + k) % beats_per_query;
        b.beat = '0;
        b.beat.tag.slot = job_slot;
        b.beat.tag.client = ClientQuery;
        b.beat.tag.info[InfoQueryIndex+:6] = 6'(index / beats_per_query);
        b.beat.tag.info[InfoQuerySegment+:2] = 2'(index % beats_per_query);
        b.beat.beat = 2'(k);
        b.beat.last = k == len - 1;
        b.beat.data = image[group_head[group]][q][s];
        b.group = group;
        b.bad = 0;
        if ($urandom_range(0, 999) < error_percent) begin
          case ($urandom_range(
              0, 2
          ))
            0: b.beat.resp = RespSlverr;
            1: b.beat.resp = RespDecerr;
            default: b.beat.poison = 1'b1;
          endcase
          b.bad = 1;
        end
        port_queue[burst_port].push_back(b);
        // a stale beat of another slot, which must leave no trace
        if ($urandom_range(0, 99) < stale_percent) begin
          beat_t stale;
          stale = b;
          stale.beat.tag.slot = job_slot + 1'b1;
          stale.beat.data = '1;
          stale.beat.resp = RespSlverr;
          stale.group = -1;
          stale.bad = 0;
          port_queue[burst_port].push_back(stale);
        end
      end
      done += len;
    end
  endtask

  // SCORE ARRAY SIDE
  int read_group;  // group being read, or -1
  int read_order[$];
  int reads_done;
  bit pending_check;
  int pending_group;
  int pending_lane;
  int pending_segment;
  int pending_head;
  int heads_done[MaxGroups];
  int reads_total;
  bit check_next;
  int check_group;
  int check_lane;
  int check_segment;
  int check_head;
  bit busy_prev[MaxGroups];
  bit beat_taken[2];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && !flush) begin
      // accepted beats
      for (int port = 0; port < 2; port++) begin
        if (beat_valid[port] && beat_ready[port]) begin
          beat_t b;
          b = port_queue[port].pop_front();
          beat_taken[port] = 1;
          if (b.group >= 0) group_sent[b.group]++;
          if (b.bad) bad_beats++;
        end
      end
      if (query_error) error_pulses++;

      // read data, one cycle after the read
      if (check_next) begin
        automatic int q = check_group * QueryLanes + check_lane;
        logic [AxiDataW-1:0] want;
        bit want_nonfinite;
        want = '0;
        want_nonfinite = 0;
        if (q < int'(query_count) && check_segment < beats_per_query) begin
          want = image[check_head][q][check_segment];
          want_nonfinite = image_nonfinite[check_head][q];
        end
        if (query_rd.rd_data !== want || query_rd.rd_nonfinite !== want_nonfinite) begin
          $error("head %0d group %0d lane %0d segment %0d: data or flag wrong (flag %b, want %b)",
                 check_head, check_group, check_lane, check_segment, query_rd.rd_nonfinite,
                 want_nonfinite);
          errors++;
        end
      end

      // loaded only once every beat has landed
      for (int group = 0; group < MaxGroups; group++) begin
        if (query_rd.loaded[group] && (!busy_prev[group] ||
                                       group_sent[group] != group_expect[group])) begin
          $error("group %0d loaded with %0d of %0d beats", group, group_sent[group],
                 group_expect[group]);
          errors++;
        end
        if (group_free[group] == busy_prev[group]) begin
          $error("group %0d free flag %b while %s", group, group_free[group],
                 busy_prev[group] ? "reserved" : "released");
          errors++;
        end
      end
    end
    check_next <= rst_n && !flush && pending_check;
    check_group <= pending_group;
    check_lane <= pending_lane;
    check_segment <= pending_segment;
    check_head <= pending_head;
    for (int group = 0; group < MaxGroups; group++) busy_prev[group] <= group_busy[group];
  end

  // drive one cycle of traffic: beats, reservations, reads and releases
  task automatic step();
    reserve_valid = '0;
    rd_en = 1'b0;
    release_en = 1'b0;
    pending_check = 0;

    for (int port = 0; port < 2; port++) begin
      if (beat_taken[port]) beat_valid[port] = 1'b0;
      beat_taken[port] = 0;
    end
    // beats already offered stay until taken; the head of the queue is offered
    for (int port = 0; port < 2; port++) begin
      if (!beat_valid[port] && port_queue[port].size() != 0 && $urandom_range(0, 99) < 70) begin
        beat_valid[port] = 1'b1;
        beat_data[port]  = port_queue[port][0].beat;
      end
    end

    // reserve a released group for its next head
    begin
      int group = $urandom_range(0, groups - 1);
      if (!group_busy[group] && group_head[group] + 1 < heads && $urandom_range(0, 3) == 0) begin
        group_head[group]++;
        reserve(group);
      end
    end

    // score array: read a loaded group completely, then release it
    if (read_group < 0) begin
      for (int group = 0; group < groups; group++) begin
        if (query_rd.loaded[group] && heads_done[group] == group_head[group] &&
            read_group < 0 && $urandom_range(
                0, 1
            ) == 0) begin
          read_group = group;
          read_order.delete();
          for (int lane = 0; lane < QueryLanes; lane++) begin
            for (int s = 0; s < Segments; s++) read_order.push_back(lane * Segments + s);
          end
          read_order.shuffle();
          reads_done = 0;
        end
      end
    end else if (read_order.size() != 0) begin
      if ($urandom_range(0, 3) != 0) begin
        int item = read_order.pop_front();
        rd_en = 1'b1;
        rd_group = GroupW'(read_group);
        rd_lane = QueryLaneW'(item / Segments);
        rd_segment = 2'(item % Segments);
        pending_check = 1;
        pending_group = read_group;
        pending_lane = item / Segments;
        pending_segment = item % Segments;
        pending_head = group_head[read_group];
        reads_total++;
      end
    end else if ($urandom_range(0, 2) == 0) begin
      release_en = 1'b1;
      release_group = GroupW'(read_group);
      group_busy[read_group] = 0;
      heads_done[read_group]++;
      read_group = -1;
    end
  endtask

  task automatic run_job(string name, int dim, int count, int head_count, int flush_after = 0);
    int waited = 0;
    bit done;
    head_dim = 8'(dim);
    query_count = 8'(count);
    beats_per_query = dim / 32;
    heads = head_count;
    groups = (count + QueryLanes - 1) / QueryLanes;
    job_slot = job_slot + 1'b1;
    make_image(6);
    bad_beats = 0;
    error_pulses = 0;
    reads_total = 0;
    read_group = -1;
    for (int group = 0; group < MaxGroups; group++) begin
      group_head[group]   = -1;
      group_busy[group]   = 0;
      heads_done[group]   = 0;
      group_sent[group]   = 0;
      group_expect[group] = 0;
    end
    forever begin
      @(negedge clk);
      step();
      done = 1;
      for (int group = 0; group < groups; group++) done &= heads_done[group] == heads;
      if (done) break;
      if (flush_after > 0 && waited == flush_after) begin
        @(negedge clk);
        reserve_valid = '0;
        rd_en = 1'b0;
        release_en = 1'b0;
        pending_check = 0;
        beat_valid = '0;
        beat_taken = '{0, 0};
        flush = 1'b1;
        port_queue[0].delete();
        port_queue[1].delete();
        for (int group = 0; group < MaxGroups; group++) group_busy[group] = 0;
        @(negedge clk);
        flush = 1'b0;
        if (!idle || group_free != '1) begin
          $error("%s: not idle and free after flush", name);
          errors++;
        end
        $display("%s: flushed after %0d cycles", name, flush_after);
        return;
      end
      if (waited++ > 200_000) begin
        $error("%s: did not finish", name);
        errors++;
        return;
      end
    end
    @(negedge clk);
    step();
    repeat (4) @(negedge clk);
    if (!idle) begin
      $error("%s: not idle at the end", name);
      errors++;
    end
    if (error_pulses != 0 && bad_beats == 0) begin
      $error("%s: query_error without a bad beat", name);
      errors++;
    end
    if (bad_beats != 0 && error_pulses == 0) begin
      $error("%s: %0d bad beats but no query_error", name, bad_beats);
      errors++;
    end
    $display("%s: d%0d, %0d queries, %0d heads, %0d reads, %0d bad beats, %0d error pulses", name,
             dim, count, head_count, reads_total, bad_beats, error_pulses);
  endtask

  // error detail follows the first bad beat of a cycle, port 0 first
  logic [7:0] detail_expected;
  bit detail_armed;
  always @(posedge clk) begin
    if (rst_n && !flush) begin
      if (detail_armed && (!query_error || query_error_detail != detail_expected)) begin
        $error("query_error %b detail %0d, expected detail %0d", query_error, query_error_detail,
               detail_expected);
        errors++;
      end
      if (query_error && !detail_armed) begin
        $error("query_error without a bad beat");
        errors++;
      end
      detail_armed <= 0;
      for (int port = 1; port >= 0; port--) begin
        rd_beat_t b;
        b = beat_data[port];
        if (beat_valid[port] && beat_ready[port] && b.tag.slot == job_slot &&
            (b.resp[1] || b.poison)) begin
          detail_armed <= 1;
          detail_expected <= b.resp == RespDecerr ? DetailReadDecerr :
              b.resp == RespSlverr ? DetailReadSlverr : DetailReadPoison;
        end
      end
    end else begin
      detail_armed <= 0;
    end
  end

  initial begin
    rst_n = 1'b0;
    flush = 1'b0;
    job_slot = '0;
    head_dim = 8'd128;
    query_count = 8'd64;
    errors = 0;
    cycle = 0;
    reads_total = 0;
    beat_valid = '0;
    beat_data[0] = '0;
    beat_data[1] = '0;
    reserve_valid = '0;
    reserve_group = '0;
    reserve_beats = '0;
    rd_en = 1'b0;
    rd_group = '0;
    rd_lane = '0;
    rd_segment = '0;
    release_en = 1'b0;
    release_group = '0;
    error_percent = 0;
    stale_percent = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    run_job("full block d128", 128, 64, 3);
    run_job("d32", 32, 64, 2);
    run_job("d64 partial group", 64, 21, 3);
    run_job("d96 partial group", 96, 37, 2);
    run_job("one query", 32, 1, 2);
    run_job("d128 two groups", 128, 16, 4);
    stale_percent = 10;
    run_job("stale beats", 64, 40, 2);
    stale_percent = 0;
    run_job("flush", 128, 64, 3, 300);
    run_job("after flush", 96, 50, 2);
    error_percent = 40;
    run_job("errors and poison", 128, 64, 1);
    error_percent = 0;
    run_job("clean again", 32, 9, 2);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", Watchdog);
    $fatal(1, "watchdog");
  end

endmodule
