// Random fills, writes, reads and releases of both tile buffer halves against a fill queue model.
module tile_half_agent
  import gxa_pkg::*;
#(
    parameter bit HasSideReader = 1'b0
) (
    input logic clk,
    input logic rst_n,
    gxa_fill_if.gather fill,
    gxa_tile_wr_if.dequant wr,
    gxa_tile_rd_if.reader rd,
    gxa_tile_rd_if.reader side_rd
);

  localparam int unsigned MaxFills = 40;
  localparam int unsigned Segments = DimLanes / 32;
  localparam int unsigned RowW = DimLanes * 16;

  typedef struct packed {
    logic                 mask;
    logic                 nbr_masked;
    logic                 nonfinite;
    logic [NeighborW-1:0] nbr;
    fp32_t                scale;
  } side_t;

  // MODEL
  int unsigned fill_tokens[MaxFills];
  logic [RowW-1:0] exp_data[MaxFills][TileTokens];
  logic [Segments-1:0] exp_seg_known[MaxFills][TileTokens];
  side_t exp_side[MaxFills][TileTokens];
  bit side_done[MaxFills][TileTokens];
  bit released[MaxFills][TileTokens];
  int unsigned side_count[MaxFills];
  int unsigned release_count[MaxFills];
  int fill_queue[2][$];  // per buffer, oldest is current
  int unsigned fills_retired[2];  // per buffer, since reset or flush
  int unsigned announced;
  int unsigned wr_fill;  // fill that the writer is on
  int unsigned fills_done;
  int unsigned errors;
  int unsigned conflicts;  // write refused because of a read
  int unsigned busy_waits;  // write refused because the row is held
  int unsigned reads_checked;
  int unsigned padding_checked;
  int unsigned side_checked;
  int unsigned late_announcements;
  bit flushing;

  // read tracking, one cycle of latency
  bit rd_pending;
  int rd_fill_q;
  int unsigned rd_token_q;
  bit side_pending;
  int side_fill_q;
  int unsigned side_token_q;

  function automatic bit model_landed(int b);
    if (fill_queue[b].size() == 0) return 1'b0;
    return side_count[fill_queue[b][0]] == fill_tokens[fill_queue[b][0]];
  endfunction

  // The generation flips as each fill becomes current.
  function automatic bit model_gen(int b);
    return 1'((fills_retired[b] + ((fill_queue[b].size() != 0) ? 1 : 0)) % 2);
  endfunction

  function automatic bit row_free(int b, int fill_index, int unsigned token);
    int current;
    current = fill_queue[b][0];
    if (current == fill_index) return 1'b1;
    return token >= fill_tokens[current] || released[current][token];
  endfunction

  task automatic clear_model();
    for (int i = 0; i < MaxFills; i++) begin
      side_count[i] = 0;
      release_count[i] = 0;
      for (int r = 0; r < TileTokens; r++) begin
        side_done[i][r] = 1'b0;
        released[i][r] = 1'b0;
        exp_seg_known[i][r] = '0;
      end
    end
    fill_queue[0].delete();
    fill_queue[1].delete();
    fills_retired = '{0, 0};
    announced = 0;
    wr_fill = 0;
    fills_done = 0;
    rd_pending = 1'b0;
    side_pending = 1'b0;
    final_release[0] = 1'b0;
    final_release[1] = 1'b0;
  endtask

  task automatic check_row(string port, int fill_index, int unsigned token, bit with_data,
                           logic [RowW-1:0] data, side_t side);
    if (token >= fill_tokens[fill_index]) begin
      padding_checked++;
      if (side.mask !== 1'b1 || side.nonfinite !== 1'b0) begin
        $error("%s: padding row %0d of fill %0d not masked", port, token, fill_index);
        errors++;
      end
      return;
    end
    if (side !== exp_side[fill_index][token]) begin
      $error("%s: side band of fill %0d row %0d is %h, expected %h", port, fill_index, token, side,
             exp_side[fill_index][token]);
      errors++;
    end
    for (int s = 0; s < Segments; s++) begin
      if (with_data && exp_seg_known[fill_index][token][s] && data[s*512+:512] !== exp_data[fill_index][token][s*512+:512]) begin
        $error("%s: data of fill %0d row %0d segment %0d differs", port, fill_index, token, s);
        errors++;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // MONITOR AND MODEL UPDATE
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n && !flushing) begin
      // landed before this edge's events
      for (int b = 0; b < 2; b++) begin
        if (rd.landed[b] !== model_landed(b)) begin
          $error("landed[%0d] is %b, model %b", b, rd.landed[b], model_landed(b));
          errors++;
        end
        if (rd.fill_gen[b] !== model_gen(b)) begin
          $error("fill_gen[%0d] is %b, model %b", b, rd.fill_gen[b], model_gen(b));
          errors++;
        end
        if (HasSideReader && side_rd.fill_gen[b] !== rd.fill_gen[b]) begin
          $error("side band port fill_gen[%0d] differs from the row port", b);
          errors++;
        end
      end

      // read data of the previous edge
      if (rd_pending) begin
        check_row("rows", rd_fill_q, rd_token_q, 1'b1, rd.rd_data,
                  '{rd.rd_mask, rd.rd_nbr_masked, rd.rd_nonfinite, rd.rd_nbr, rd.rd_scale});
        reads_checked++;
      end
      if (side_pending) begin
        check_row("side", side_fill_q, side_token_q, 1'b0, '0,
                  '{
                      side_rd.rd_mask,
                      side_rd.rd_nbr_masked,
                      side_rd.rd_nonfinite,
                      side_rd.rd_nbr,
                      side_rd.rd_scale
                  });
        side_checked++;
      end
      rd_pending = rd.rd_en;
      if (rd.rd_en) begin
        rd_fill_q  = fill_queue[rd.rd_buf][0];
        rd_token_q = rd.rd_token;
      end
      side_pending = HasSideReader && side_rd.rd_en;
      if (side_pending) begin
        side_fill_q  = fill_queue[side_rd.rd_buf][0];
        side_token_q = side_rd.rd_token;
      end

      // write: legal when taken, refused only for a cause
      if (wr.valid) begin
        bit conflict;
        bit free;
        conflict = rd.rd_en && rd.rd_buf == wr.buf_sel && (wr.data_write || wr.upper_write);
        free = row_free(wr.buf_sel, wr_fill, wr.token);
        if (wr.ready) begin
          if (conflict || !free) begin
            $error("write of fill %0d row %0d taken while %s", wr_fill, wr.token,
                   conflict ? "the buffer is read" : "the row is held");
            errors++;
          end
          if (wr.data_write) begin
            exp_data[wr_fill][wr.token][wr.segment*512+:512] = wr.data;
            exp_seg_known[wr_fill][wr.token][wr.segment] = 1'b1;
          end
          if (wr.upper_write) begin
            exp_data[wr_fill][wr.token][(wr.segment+1)*512+:512] = wr.upper_data;
            exp_seg_known[wr_fill][wr.token][wr.segment+1] = 1'b1;
          end
          if (wr.side_write) begin
            exp_side[wr_fill][wr.token] = '{
                wr.side_mask,
                wr.side_nbr_masked,
                wr.side_nonfinite,
                wr.side_nbr,
                wr.side_scale
            };
            side_done[wr_fill][wr.token] = 1'b1;
            side_count[wr_fill]++;
          end
        end else begin
          if (conflict) conflicts++;
          else if (!free) busy_waits++;
          else begin
            $error("write of fill %0d row %0d refused without cause", wr_fill, wr.token);
            errors++;
          end
        end
      end

      // release, the current fill ends at its last row
      if (rd.release_en) begin
        int current;
        current = fill_queue[rd.release_buf][0];
        released[current][rd.release_token] = 1'b1;
        release_count[current]++;
        if (release_count[current] == fill_tokens[current]) begin
          void'(fill_queue[rd.release_buf].pop_front());
          fills_retired[rd.release_buf]++;
          fills_done++;
        end
      end

      // announcement
      if (fill.valid && fill.ready) begin
        fill_queue[fill.buf_sel].push_back(announced);
        announced++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DRIVERS
  // ---------------------------------------------------------------------------
  task automatic idle_drivers();
    fill.valid = 1'b0;
    fill.buf_sel = 1'b0;
    fill.tokens = '0;
    fill.slot = '0;
    wr.valid = 1'b0;
    wr.buf_sel = 1'b0;
    wr.token = '0;
    wr.segment = '0;
    wr.data_write = 1'b0;
    wr.data = '0;
    wr.upper_write = 1'b0;
    wr.upper_data = '0;
    wr.side_write = 1'b0;
    wr.side_mask = 1'b0;
    wr.side_nbr_masked = 1'b0;
    wr.side_nonfinite = 1'b0;
    wr.side_nbr = '0;
    wr.side_scale = '0;
    rd.rd_en = 1'b0;
    rd.rd_buf = 1'b0;
    rd.rd_token = '0;
    rd.release_en = 1'b0;
    rd.release_buf = 1'b0;
    rd.release_token = '0;
    side_rd.rd_en = 1'b0;
    side_rd.rd_buf = 1'b0;
    side_rd.rd_token = '0;
    side_rd.release_en = 1'b0;
    side_rd.release_buf = 1'b0;
    side_rd.release_token = '0;
  endtask

  // In late mode some fills are announced in the very cycle that releases the
  // last row of the buffer's current fill.
  bit final_release[2];

  task automatic gather(int unsigned fills, bit late);
    for (int i = 0; i < fills; i++) begin
      int unsigned tokens;
      tokens = ($urandom_range(0, 1) == 0) ? TileTokens : $urandom_range(1, TileTokens);
      fill_tokens[i] = tokens;
      if (late && i >= 2 && $urandom_range(0, 1) == 0) begin
        wait (final_release[i%2] && fill_queue[i%2].size() != 0 && fill_queue[i%2][0] == i - 2);
        late_announcements++;
      end else begin
        @(negedge clk);
        while ($urandom_range(0, 3) == 0) @(negedge clk);
      end
      fill.valid = 1'b1;
      fill.buf_sel = 1'(i % 2);
      fill.tokens = TokenCountW'(tokens);
      fill.slot = JobSlotW'(i);
      do @(posedge clk); while (!fill.ready);
      #0;
      @(negedge clk);
      fill.valid = 1'b0;
    end
  endtask

  // one write of a row: segment, upper pair and side band flags
  typedef struct {
    int unsigned segment;
    bit upper;
    bit data;
    bit side;
  } write_t;

  task automatic writer(int unsigned fills, int unsigned segments);
    for (int i = 0; i < fills; i++) begin
      int unsigned order[];
      while (announced <= i) @(negedge clk);
      wr_fill = i;
      order   = new[fill_tokens[i]];
      foreach (order[k]) order[k] = k;
      order.shuffle();
      foreach (order[k]) begin
        write_t writes[$];
        if ($urandom_range(0, 9) == 0) begin
          writes.push_back('{0, 1'b0, 1'b0, 1'b1});
        end else begin
          int unsigned segs[$];
          for (int s = 0; s < segments; s++) segs.push_back(s);
          segs.shuffle();
          while (segs.size() != 0) begin
            int unsigned s;
            s = segs.pop_front();
            if (s + 1 < segments && s % 2 == 0 && $urandom_range(0, 1) == 0) begin
              foreach (segs[j]) if (segs[j] == s + 1) segs.delete(j);
              writes.push_back('{s, 1'b1, 1'b1, 1'b0});
            end else begin
              writes.push_back('{s, 1'b0, 1'b1, 1'b0});
            end
          end
          writes[writes.size()-1].side = 1'b1;
        end
        foreach (writes[w]) begin
          @(negedge clk);
          while ($urandom_range(0, 4) == 0) @(negedge clk);
          wr.valid = 1'b1;
          wr.buf_sel = 1'(i % 2);
          wr.token = TokenW'(order[k]);
          wr.segment = 2'(writes[w].segment);
          wr.data_write = writes[w].data;
          wr.upper_write = writes[w].upper;
          wr.data = {16{$urandom}};
          wr.upper_data = {16{$urandom}};
          wr.side_write = writes[w].side;
          wr.side_mask = $urandom_range(0, 3) == 0;
          wr.side_nbr_masked = $urandom_range(0, 7) == 0;
          wr.side_nonfinite = $urandom_range(0, 7) == 0;
          wr.side_nbr = NeighborW'($urandom);
          wr.side_scale = $urandom;
          do @(posedge clk); while (!wr.ready);
          #0;
          @(negedge clk);
          wr.valid = 1'b0;
        end
      end
    end
  endtask

  // Reads every row of a landed fill in each group pass and releases rows in
  // the last pass, sometimes in the cycle of their read.
  task automatic reader(int unsigned fills);
    for (int i = 0; i < fills; i++) begin
      int b;
      int unsigned groups;
      b = i % 2;
      while (!(fill_queue[b].size() != 0 && fill_queue[b][0] == i && rd.landed[b])) @(negedge clk);
      groups = $urandom_range(1, 3);
      for (int g = 0; g < groups; g++) begin
        bit last;
        int unsigned rows[$];
        last = g == groups - 1;
        rows.delete();
        // The last pass reads some padding rows first, because the fill ends
        // at its last release.
        if (last) begin
          for (int r = fill_tokens[i]; r < TileTokens; r++) begin
            if ($urandom_range(0, 3) == 0) rows.push_back(r);
          end
          for (int r = 0; r < fill_tokens[i]; r++) rows.push_back(r);
        end else begin
          for (int r = 0; r < TileTokens; r++) rows.push_back(r);
        end
        foreach (rows[k]) begin
          int unsigned r;
          r = rows[k];
          @(negedge clk);
          while ($urandom_range(0, 5) == 0) @(negedge clk);
          rd.rd_en = 1'b1;
          rd.rd_buf = 1'(b);
          rd.rd_token = TokenW'(r);
          if (HasSideReader && !last && $urandom_range(0, 1) == 0) begin
            side_rd.rd_en = 1'b1;
            side_rd.rd_buf = 1'(b);
            side_rd.rd_token = TokenW'($urandom_range(0, TileTokens - 1));
          end
          if (last && r < fill_tokens[i] && $urandom_range(0, 1) == 0) begin
            rd.release_en = 1'b1;
            rd.release_buf = 1'(b);
            rd.release_token = TokenW'(r);
            final_release[b] = r == fill_tokens[i] - 1;
            @(negedge clk);
            final_release[b] = 1'b0;
            rd.rd_en = 1'b0;
            rd.release_en = 1'b0;
            side_rd.rd_en = 1'b0;
          end else begin
            @(negedge clk);
            rd.rd_en = 1'b0;
            side_rd.rd_en = 1'b0;
            if (last && r < fill_tokens[i]) begin
              while ($urandom_range(0, 3) == 0) @(negedge clk);
              rd.release_en = 1'b1;
              rd.release_buf = 1'(b);
              rd.release_token = TokenW'(r);
              final_release[b] = r == fill_tokens[i] - 1;
              @(negedge clk);
              final_release[b] = 1'b0;
              rd.release_en = 1'b0;
            end
          end
        end
      end
    end
  endtask

  task automatic run(int unsigned fills, int unsigned segments, bit late);
    fork
      gather(fills, late);
      writer(fills, segments);
      reader(fills);
    join
  endtask

endmodule

module tb_tile_buf;
  import gxa_pkg::*;

  localparam int unsigned MaxCycles = 400000;
  localparam int unsigned Banks = DimLanes / 16;

  logic clk = 1'b0;
  logic rst_n;
  logic flush;
  int unsigned cycle;
  always #1 clk = ~clk;

  gxa_fill_if fill_key ();
  gxa_fill_if fill_value ();
  gxa_tile_wr_if wr_key ();
  gxa_tile_wr_if wr_value ();
  gxa_tile_rd_if rd_key ();
  gxa_tile_rd_if rd_value_side ();
  gxa_tile_rd_if rd_value ();
  gxa_tile_rd_if key_side_unused ();

  gxa_tile_buf u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .fill_key     (fill_key),
      .fill_value   (fill_value),
      .wr_key       (wr_key),
      .wr_value     (wr_value),
      .rd_key       (rd_key),
      .rd_value_side(rd_value_side),
      .rd_value     (rd_value)
  );

  tile_half_agent #(
      .HasSideReader(1'b0)
  ) u_key_agent (
      .clk    (clk),
      .rst_n  (rst_n),
      .fill   (fill_key),
      .wr     (wr_key),
      .rd     (rd_key),
      .side_rd(key_side_unused)
  );

  tile_half_agent #(
      .HasSideReader(1'b1)
  ) u_value_agent (
      .clk    (clk),
      .rst_n  (rst_n),
      .fill   (fill_value),
      .wr     (wr_value),
      .rd     (rd_value),
      .side_rd(rd_value_side)
  );

  // WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == MaxCycles) begin
      $display("TEST FAILED watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  // Random RAM and side band contents before reset, so stale data shows up.
  task automatic scramble();
    for (int b = 0; b < 2; b++) begin
      for (int r = 0; r < TileTokens; r++) begin
        u_dut.u_key.side_mask[b][r] = $urandom;
        u_dut.u_key.side_nonfinite[b][r] = $urandom;
        u_dut.u_key.side_scale[b][r] = $urandom;
        u_dut.u_value.side_mask[b][r] = $urandom;
        u_dut.u_value.side_nonfinite[b][r] = $urandom;
        u_dut.u_value.side_scale[b][r] = $urandom;
      end
    end
  endtask

  for (genvar b = 0; b < 2; b++) begin : g_scramble_buf
    for (genvar k = 0; k < Banks; k++) begin : g_scramble_bank
      initial begin
        for (int r = 0; r < TileTokens; r++) begin
          u_dut.u_key.g_buf[b].g_bank[k].u_ram.g_model.mem[r]   = {8{$urandom}};
          u_dut.u_value.g_buf[b].g_bank[k].u_ram.g_model.mem[r] = {8{$urandom}};
        end
      end
    end
  end

  task automatic episode(int unsigned fills, int unsigned segments, bit late);
    u_key_agent.clear_model();
    u_value_agent.clear_model();
    fork
      u_key_agent.run(fills, segments, late);
      u_value_agent.run(fills, segments, late);
    join
    $display("episode of %0d fills, %0d segments a row: done", fills, segments);
  endtask

  int unsigned errors;

  initial begin
    cycle = 0;
    rst_n = 1'b0;
    flush = 1'b0;
    u_key_agent.flushing = 1'b0;
    u_value_agent.flushing = 1'b0;
    u_key_agent.errors = 0;
    u_key_agent.late_announcements = 0;
    u_value_agent.late_announcements = 0;
    u_value_agent.errors = 0;
    u_key_agent.idle_drivers();
    u_value_agent.idle_drivers();
    scramble();
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // NORMAL FILLS
    episode(24, 4, 1'b0);
    episode(16, 2, 1'b0);
    episode(12, 1, 1'b0);

    // ANNOUNCEMENT IN THE CYCLE OF THE LAST RELEASE
    episode(16, 4, 1'b1);

    // FLUSH IN MID-FILL
    u_key_agent.clear_model();
    u_value_agent.clear_model();
    fork
      begin
        fork
          u_key_agent.run(20, 4, 1'b0);
          u_value_agent.run(20, 4, 1'b0);
        join
      end
      repeat (700) @(posedge clk);
    join_any
    disable fork;
    @(negedge clk);
    u_key_agent.flushing   = 1'b1;
    u_value_agent.flushing = 1'b1;
    u_key_agent.idle_drivers();
    u_value_agent.idle_drivers();
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    if (rd_key.landed !== 2'b00 || rd_value.landed !== 2'b00 || !fill_key.ready || !fill_value.ready)
    begin
      $error("tile buffer not empty after flush");
      errors++;
    end
    u_key_agent.flushing   = 1'b0;
    u_value_agent.flushing = 1'b0;
    episode(10, 4, 1'b0);

    errors += u_key_agent.errors + u_value_agent.errors;
    $display(
        "key: %0d row reads, %0d padding reads, %0d conflicts, %0d held-row waits, %0d late fills",
        u_key_agent.reads_checked, u_key_agent.padding_checked, u_key_agent.conflicts,
        u_key_agent.busy_waits, u_key_agent.late_announcements);
    $display(
        "value: %0d row reads, %0d padding reads, %0d side reads, %0d conflicts, %0d held-row waits, %0d late fills",
        u_value_agent.reads_checked, u_value_agent.padding_checked, u_value_agent.side_checked,
        u_value_agent.conflicts, u_value_agent.busy_waits, u_value_agent.late_announcements);
    if (u_key_agent.conflicts == 0 || u_value_agent.conflicts == 0 || u_key_agent.busy_waits == 0
        || u_key_agent.padding_checked == 0 || u_value_agent.side_checked == 0
        || u_key_agent.late_announcements == 0 || u_value_agent.late_announcements == 0) begin
      $error("a case was not reached");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED errors=%0d", errors);
    $finish;
  end

endmodule
