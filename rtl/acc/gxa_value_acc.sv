// Value accumulator: query lanes x dimension lanes over the accumulator SRAM.
module gxa_value_acc
  import gxa_pkg::*;
  import gxa_fp_pkg::fp32_max;
#(
    localparam int unsigned RowElems = 32,  // FP32 values of one SRAM row
    localparam int unsigned RowsPerQuery = DimLanes / RowElems,
    localparam int unsigned RowsPerGroup = QueryLanes * RowsPerQuery,
    localparam int unsigned SramDepth = MaxGroups * RowsPerGroup,
    localparam int unsigned SramW = RowElems * 32,
    localparam int unsigned RowW = $clog2(RowsPerGroup + 1),
    localparam int unsigned SramAddrW = (SramDepth > 1) ? $clog2(SramDepth) : 1,
    localparam int unsigned ShiftW = 9
) (
    input logic clk,
    input logic rst_n,

    // JOB BROADCAST
    input  logic                job_start,
    input  desc_t               job_desc,
    input  logic [JobSlotW-1:0] job_slot,
    input  logic                flush,
    output logic                idle,

    gxa_prob_if.sink      prob_stream,
    gxa_tile_rd_if.reader tile,
    gxa_drain_if.source   drain
);

  localparam int unsigned Lanes = QueryLanes * DimLanes;
  localparam int unsigned FifoDepth = 3;  // rows of 1,024 bits, kept under 4,096 bits of flops
  localparam int unsigned SegmentElems = AxiDataW / 32;
  localparam int unsigned SegmentsPerRow = RowElems / SegmentElems;
  localparam int unsigned HalfW = (SegmentsPerRow > 1) ? $clog2(SegmentsPerRow) : 1;
  localparam int unsigned SegmentW = (DimLanes / SegmentElems > 1) ?
      $clog2(DimLanes / SegmentElems) : 1;
  localparam int unsigned DrainRowW = $clog2(MaxGroups * RowsPerGroup + 1);
  localparam fp32_t NegZero = 32'h8000_0000;
  localparam int unsigned RowElemW = $clog2(RowElems);
  localparam int unsigned RowsPerQueryW = $clog2(RowsPerQuery);
  localparam int unsigned RowsPerGroupW = $clog2(RowsPerGroup);
  localparam int unsigned RowInQueryMask = RowsPerQuery - 1;
  localparam int unsigned RowInGroupMask = RowsPerGroup - 1;

  // Rows are split into query lane and dimensions by shifts and masks.
  if (2 ** RowElemW != RowElems || 2 ** RowsPerQueryW != RowsPerQuery ||
      2 ** QueryLaneW != QueryLanes || RowsPerQuery * RowElems != DimLanes) begin : g_bad_shape
    $error("gxa_value_acc: row and lane counts must be powers of two");
  end

  typedef struct packed {
    ticket_t                ticket;
    fp32_t [QueryLanes-1:0] sum;
    logic [QueryLanes-1:0]  qflag_input;
    logic [QueryLanes-1:0]  qflag_result;
  } end_info_t;

  typedef struct packed {
    logic [SramW-1:0]      data;
    ticket_t               ticket;  // group replaced for an empty pass
    logic [QueryLaneW-1:0] lane;
    logic [$clog2(RowsPerQuery+1)-1:0] row_in_query;
    fp32_t                 sum;
    logic                  qflag_input;
    logic                  qflag_result;
    logic                  last;
  } row_entry_t;

  // ---------------------------------------------------------------------------
  // JOB SHAPE
  // ---------------------------------------------------------------------------
  logic pooled, max_mode;
  logic [GroupW:0] groups;  // groups a tile
  logic [$clog2(DimLanes+1)-1:0] head_dim;

  always_comb begin
    pooled = job_desc.mode != ModeAttention;
    groups = pooled ? (GroupW + 1)'(1) :
        (GroupW + 1)'((32'(job_desc.pass_rows) + QueryLanes - 1) >> QueryLaneW);
    head_dim = ($clog2(DimLanes + 1))'((job_desc.head_dim > 8'(DimLanes)) ? 8'(DimLanes) :
                                       job_desc.head_dim);
  end

  // The mode reaches every lane, so it leaves a flop. The descriptor holds
  // still over a job, so the cycle of delay is never seen.
  always_ff @(posedge clk) begin
    if (!rst_n) max_mode <= 1'b0;
    else max_mode <= job_desc.mode == ModePoolMax;
  end

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  logic phase_open;  // first beat taken, last not yet
  logic parity_slip;  // cycles since the first beat and beats taken differ in parity
  logic [GroupW-1:0] open_group;
  logic end_in_flight;  // last beat taken, partials not captured yet
  end_info_t end_info;

  logic hold_ready;
  logic [GroupW-1:0] hold_group;
  logic hold_first;  // holds the first-tile identity
  logic want_valid;
  logic [GroupW-1:0] want_group;
  logic want_first;
  logic reload_active;
  logic [RowW-1:0] reload_row;
  logic reload_data_valid;
  logic [RowW-1:0] reload_data_row;
  logic reload_done;  // last row read this cycle
  logic redirect;

  logic drain_active;
  logic [DrainRowW-1:0] drain_row;
  logic [DrainRowW-1:0] drain_rows;
  logic drain_to_sram;
  logic drain_empty_head;
  logic [GroupW-1:0] drain_group;
  logic fold_issue;
  logic fold_issue_q;
  logic [2:0] fold_valid;  // operand register, then the two adder stages
  logic [2:0][DrainRowW-1:0] fold_row;
  logic [2:0][GroupW-1:0] fold_group;
  logic [2:0] fold_to_sram;
  logic [2:0] fold_last;

  // ---------------------------------------------------------------------------
  // STAGE A: ACCEPT
  // ---------------------------------------------------------------------------
  logic beat_first, beat_last, beat_compute;
  logic hold_match;
  logic first_ok, last_ok;
  logic drain_done_in_time;
  logic take;
  logic stale;
  logic b_first_busy, c_first_busy, d_first_busy, e_first_busy;
  logic hold_busy;
  logic hold_landing;

  // beats of another job slot are taken and dropped
  assign stale = prob_stream.ticket.slot != job_slot;
  assign beat_compute = !prob_stream.ticket.drain_only && !stale;
  assign beat_first = beat_compute && !phase_open;
  assign beat_last = beat_compute && prob_stream.last;
  assign hold_match = (hold_ready && hold_group == prob_stream.ticket.group &&
                       hold_first == prob_stream.ticket.first_tile) ||
      (reload_done && want_group == prob_stream.ticket.group &&
       want_first == prob_stream.ticket.first_tile);
  assign first_ok = hold_match && !hold_busy &&
      (prob_stream.ticket.tokens == '0 || tile.landed[prob_stream.ticket.tile_buf]);
  assign last_ok = !end_in_flight && (!drain_active || drain_done_in_time);
  // A lane's partial sum is picked by cycle parity, so a beat that slips by an
  // odd number of cycles in mid-phase waits one more. Its token then lands in
  // the same partial whatever the stalls were, and the sum keeps its bits.
  assign prob_stream.ready = rst_n && (!beat_compute ||
      ((!beat_first || first_ok) && (!beat_last || last_ok) && !parity_slip));
  assign take = prob_stream.valid && prob_stream.ready && !flush;

  assign tile.rd_en = take && beat_compute && prob_stream.token_valid;
  assign tile.rd_buf = prob_stream.ticket.tile_buf;
  assign tile.rd_token = prob_stream.token;

  // ---------------------------------------------------------------------------
  // STAGE B: TILE ROW
  // ---------------------------------------------------------------------------
  logic b_valid, b_first, b_last, b_token_valid, b_mask, b_release;
  logic b_buf;
  logic [TokenW-1:0] b_token;
  fp32_t [QueryLanes-1:0] b_prob;
  logic [QueryLanes-1:0][ShiftW-1:0] b_shift;
  logic [QueryLanes-1:0] b_flush;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      b_valid <= 1'b0;
      b_first <= 1'b0;
      b_last <= 1'b0;
      b_token_valid <= 1'b0;
      b_release <= 1'b0;
    end else begin
      b_valid <= take && beat_compute;
      b_first <= take && beat_first;
      b_last <= take && beat_last;
      b_token_valid <= take && beat_compute && prob_stream.token_valid;
      b_release <= take && beat_compute && prob_stream.token_valid && prob_stream.ticket.last_group;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      b_mask  <= prob_stream.mask;
      b_buf   <= prob_stream.ticket.tile_buf;
      b_token <= prob_stream.token;
      b_prob  <= prob_stream.prob;
      b_shift <= prob_stream.shift;
      b_flush <= prob_stream.shift_flush;
    end
  end

  assign tile.release_en = b_release;
  assign tile.release_buf = b_buf;
  assign tile.release_token = b_token;

  // value x vscale, one two-stage multiplier a dimension
  fp32_t [DimLanes-1:0] scaled_value;
  logic [DimLanes-1:0] b_gate;

  for (genvar d = 0; d < DimLanes; d++) begin : g_scale
    gxa_fp32_mul #(
        .Stages(2)
    ) u_scale (
        .clk    (clk),
        .en     (1'b1),
        .a      ({tile.rd_data[d], 16'h0000}),
        .b      (tile.rd_scale),
        .product(scaled_value[d])
    );
    assign b_gate[d] = !b_token_valid || b_mask || tile.rd_mask ||
        (($clog2(DimLanes + 1))'(d) >= head_dim);
  end

  // ---------------------------------------------------------------------------
  // STAGE C: SCALE ROUNDING
  // ---------------------------------------------------------------------------
  logic c_valid, c_first, c_last;
  logic c_rescale;  // first beat of an attention phase
  logic [DimLanes-1:0] c_gate;
  fp32_t [QueryLanes-1:0] c_prob;
  logic [QueryLanes-1:0][ShiftW-1:0] c_shift;
  logic [QueryLanes-1:0] c_flush;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      c_valid <= 1'b0;
      c_first <= 1'b0;
      c_last <= 1'b0;
      c_rescale <= 1'b0;
    end else begin
      c_valid <= b_valid;
      c_first <= b_first;
      c_last <= b_last;
      c_rescale <= b_valid && b_first && !pooled;
    end
  end

  always_ff @(posedge clk) begin
    c_gate  <= b_gate;
    c_prob  <= b_prob;
    c_shift <= b_shift;
    c_flush <= b_flush;
  end

  // ---------------------------------------------------------------------------
  // STAGE D: PRODUCT
  // ---------------------------------------------------------------------------
  logic d_valid, d_first, d_last, d_rescale;
  logic [DimLanes-1:0] d_gate;
  fp32_t [QueryLanes-1:0] d_prob;
  logic [QueryLanes-1:0][ShiftW-1:0] d_shift;
  logic [QueryLanes-1:0] d_flush;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      d_valid <= 1'b0;
      d_first <= 1'b0;
      d_last <= 1'b0;
      d_rescale <= 1'b0;
    end else begin
      d_valid <= c_valid;
      d_first <= c_valid && c_first;
      d_last <= c_valid && c_last;
      d_rescale <= c_rescale;
    end
  end

  always_ff @(posedge clk) begin
    d_gate  <= c_gate;
    d_prob  <= c_prob;
    d_shift <= c_shift;
    d_flush <= c_flush;
  end

  // ---------------------------------------------------------------------------
  // STAGE E: PRODUCT ROUNDING AND RESCALE
  // ---------------------------------------------------------------------------
  logic e_valid, e_first, e_last;
  logic e_rescale;  // to every lane, one cycle before the first accumulate
  logic [QueryLanes-1:0][ShiftW-1:0] e_shift;
  logic [QueryLanes-1:0] e_flush;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      e_valid <= 1'b0;
      e_first <= 1'b0;
      e_last <= 1'b0;
      e_rescale <= 1'b0;
    end else begin
      e_valid <= d_valid;
      e_first <= d_first;
      e_last <= d_last;
      e_rescale <= d_rescale;
    end
  end

  always_ff @(posedge clk) begin
    e_shift <= d_shift;
    e_flush <= d_flush;
  end

  // ---------------------------------------------------------------------------
  // STAGE F: ACCUMULATE, THEN CAPTURE
  // ---------------------------------------------------------------------------
  logic f_first, f_last, f_single;
  logic capture_early, capture_late, early_empty;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      f_first <= 1'b0;
      f_last <= 1'b0;
      f_single <= 1'b0;
      capture_early <= 1'b0;
      capture_late <= 1'b0;
      early_empty <= 1'b0;
    end else begin
      f_first <= e_valid && e_first;
      f_last <= e_valid && e_last;
      f_single <= e_valid && e_first && e_last;
      capture_early <= f_last;
      early_empty <= f_single;
      capture_late <= capture_early;
    end
  end

  // first beat on its way to the hold register
  assign b_first_busy = b_valid && b_first;
  assign c_first_busy = c_valid && c_first;
  assign d_first_busy = d_first;
  assign e_first_busy = e_first;
  assign hold_busy = b_first_busy || c_first_busy || d_first_busy || e_first_busy;
  assign hold_landing = b_first_busy || c_first_busy;

  // ---------------------------------------------------------------------------
  // LANES
  // ---------------------------------------------------------------------------
  logic [Lanes-1:0] hold_load;
  fp32_t [Lanes-1:0] hold_value;
  fp32_t [Lanes-1:0] drain_early_value, drain_late_value;

  for (genvar q = 0; q < QueryLanes; q++) begin : g_query
    for (genvar d = 0; d < DimLanes; d++) begin : g_dim
      localparam int unsigned Index = q * DimLanes + d;
      gxa_value_lane u_lane (
          .clk           (clk),
          .rst_n         (rst_n),
          .max_mode_next (max_mode),
          .prob          (d_prob[q]),
          .value         (scaled_value[d]),
          .gate          (!d_valid || d_gate[d]),
          .hold_load     (hold_load[Index]),
          .hold_value    (hold_value[Index]),
          .rescale       (e_rescale),
          .shift         (e_shift[q]),
          .shift_flush   (e_flush[q]),
          .mac_first_next(e_valid && e_first && !flush),
          .capture_early (capture_early),
          .capture_late  (capture_late),
          .early_empty   (early_empty),
          .drain_early   (drain_early_value[Index]),
          .drain_late    (drain_late_value[Index])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // PHASE BOOKKEEPING
  // ---------------------------------------------------------------------------
  // next phase after the one whose first beat is taken: group order within a
  // tile, then group 0 of the next tile, or of the next pass after a last tile
  logic [GroupW-1:0] next_group;
  logic next_first;

  always_comb begin
    if ((GroupW + 1)'(prob_stream.ticket.group) + 1 < groups) begin
      next_group = prob_stream.ticket.group + 1'b1;
      next_first = prob_stream.ticket.first_tile;
    end else begin
      next_group = '0;
      next_first = prob_stream.ticket.last_tile;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush || job_start) begin
      phase_open <= 1'b0;
      open_group <= '0;
      end_in_flight <= 1'b0;
    end else begin
      if (take && beat_first && !beat_last) begin
        phase_open <= 1'b1;
        open_group <= prob_stream.ticket.group;
      end else if (take && beat_last) begin
        phase_open <= 1'b0;
      end
      if (take && beat_last) end_in_flight <= 1'b1;
      else if (capture_late) end_in_flight <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush || job_start || !phase_open || (take && beat_last)) parity_slip <= 1'b0;
    else if (!(take && beat_compute)) parity_slip <= !parity_slip;
  end

  always_ff @(posedge clk) begin
    if (take && beat_last) begin
      end_info.ticket <= prob_stream.ticket;
      end_info.sum <= prob_stream.sum;
      end_info.qflag_input <= prob_stream.qflag_input;
      end_info.qflag_result <= prob_stream.qflag_result;
    end
  end

  // ---------------------------------------------------------------------------
  // RELOAD
  // ---------------------------------------------------------------------------
  logic reload_blocked;
  logic reload_start;
  logic identity_load;
  logic [RowW-1:0] reload_rows;
  logic sram_write;
  logic reload_read;
  logic row_pending;
  logic [SramW-1:0] sram_rdata;

  assign reload_rows = pooled ? RowW'(RowsPerQuery) : RowW'(RowsPerGroup);

  // a phase of the wanted group still in the lanes must drain first
  assign reload_blocked = (phase_open && open_group == want_group) ||
      (end_in_flight && end_info.ticket.group == want_group) ||
      (take && beat_first && prob_stream.ticket.group == want_group);
  assign redirect = prob_stream.valid && beat_compute && !phase_open && !hold_match &&
      !reload_active && !flush &&
      !(want_valid && want_group == prob_stream.ticket.group && want_first == prob_stream.ticket.first_tile);
  // The previous phase's first beat rescales the hold register in stage E and
  // reads it for the last time in stage F. An SRAM reload lands its first row
  // two cycles after it starts, so it may start once that beat has reached
  // stage D. An identity load lands at once and waits for the beat to leave
  // stage E.
  assign reload_start = want_valid && !reload_active && !hold_ready &&
      !(take && beat_first) && !redirect &&
      (want_first ? !hold_busy : !reload_blocked && !hold_landing);
  assign identity_load = reload_start && want_first;

  // A row of the wanted group is read only once its drain has written it. The
  // next drain can start while the last rows of the previous one are still in
  // the fold, so the check looks at the drain being issued and at the first
  // two fold stages. The third stage is the write itself, which blocks the read.
  assign row_pending = (drain_active && drain_to_sram && drain_group == want_group &&
                        32'(drain_row) <= 32'(reload_row)) ||
      (fold_valid[0] && fold_to_sram[0] && fold_group[0] == want_group &&
       32'(fold_row[0]) == 32'(reload_row)) ||
      (fold_valid[1] && fold_to_sram[1] && fold_group[1] == want_group &&
       32'(fold_row[1]) == 32'(reload_row));

  assign reload_read = reload_active && reload_row < reload_rows && !sram_write && !row_pending;

  // A first beat may be taken as the last row is read. That row lands in the
  // next cycle, three cycles before the beat's rescale.
  assign reload_done = reload_read && reload_row + 1'b1 == reload_rows;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || job_start) begin
      hold_ready <= 1'b0;
      hold_group <= '0;
      hold_first <= 1'b0;
      want_valid <= 1'b0;
      want_group <= '0;
      want_first <= 1'b0;
      reload_active <= 1'b0;
      reload_row <= '0;
      reload_data_valid <= 1'b0;
      reload_data_row <= '0;
    end else begin
      reload_data_valid <= reload_read;
      reload_data_row <= reload_row;

      if (take && beat_first) begin
        hold_ready <= 1'b0;
        want_valid <= 1'b1;
        want_group <= next_group;
        want_first <= next_first;
      end else if (redirect) begin
        // wrong guess, or the first phase of a job: load what the beat needs
        hold_ready <= 1'b0;
        want_valid <= 1'b1;
        want_group <= prob_stream.ticket.group;
        want_first <= prob_stream.ticket.first_tile;
      end else if (identity_load) begin
        hold_ready <= 1'b1;
        hold_group <= want_group;
        hold_first <= 1'b1;
        want_valid <= 1'b0;
      end else if (reload_start) begin
        reload_active <= 1'b1;
        reload_row <= '0;
      end

      if (reload_read) reload_row <= reload_row + 1'b1;
      if (reload_done) reload_active <= 1'b0;
      if (reload_done && !(take && beat_first)) begin
        hold_ready <= 1'b1;
        hold_group <= want_group;
        hold_first <= 1'b0;
        want_valid <= 1'b0;
      end
    end
  end

  for (genvar q = 0; q < QueryLanes; q++) begin : g_load_query
    for (genvar d = 0; d < DimLanes; d++) begin : g_load_dim
      localparam int unsigned Index = q * DimLanes + d;
      localparam int unsigned Row = q * RowsPerQuery + d / RowElems;
      assign hold_load[Index] = identity_load ||
          (reload_data_valid && reload_data_row == RowW'(Row));
      assign hold_value[Index] = identity_load ? (max_mode ? Fp32NegInf : NegZero) :
          sram_rdata[(d%RowElems)*32+:32];
    end
  end

  // ---------------------------------------------------------------------------
  // DRAIN AND FOLD
  // ---------------------------------------------------------------------------
  logic drain_start;
  logic [RowW-1:0] row_in_group;
  fp32_t [RowElems-1:0] fold_a, fold_b, fold_sum;
  logic fifo_in_ready, fifo_out_valid, fifo_out_ready;
  logic [$clog2(FifoDepth+1)-1:0] fifo_count;
  row_entry_t fifo_in, fifo_out;
  end_info_t drain_info;

  logic [DrainRowW-1:0] rows_left;

  // The drain starts as the late partials are captured. A phase's last beat
  // is taken while the previous drain still runs, provided that drain reads
  // its last row no later than the cycle in which the new early partials are
  // captured (six cycles after the beat). SRAM drains issue every other
  // cycle, so that point is known; a drain to the normalizer can stall and
  // must be issuing its last row.
  assign drain_start = capture_late;
  assign rows_left = drain_rows - drain_row;
  assign drain_done_in_time = (rows_left == DrainRowW'(1) && fold_issue) ||
      (drain_to_sram && (rows_left <= DrainRowW'(3) || (rows_left == DrainRowW'(4) && fold_issue)));

  // writes to the SRAM never come in consecutive cycles, so reads interleave
  always_comb begin
    if (drain_to_sram) fold_issue = drain_active && !fold_issue_q;
    else fold_issue = drain_active &&
        (32'(fifo_count) + 32'(fold_valid[0]) + 32'(fold_valid[1]) + 32'(fold_valid[2]) <
         FifoDepth);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush || job_start) begin
      drain_active <= 1'b0;
      drain_row <= '0;
      drain_rows <= '0;
      drain_to_sram <= 1'b0;
      drain_empty_head <= 1'b0;
      drain_group <= '0;
      fold_issue_q <= 1'b0;
      fold_valid <= '0;
      fold_to_sram <= '0;
      fold_last <= '0;
    end else begin
      fold_issue_q <= fold_issue;
      fold_valid <= {fold_valid[1:0], fold_issue};
      fold_to_sram <= {fold_to_sram[1:0], drain_to_sram};
      fold_last <= {fold_last[1:0], fold_issue && drain_row + 1'b1 == drain_rows};

      if (drain_start) begin
        drain_active <= 1'b1;
        drain_row <= '0;
        drain_to_sram <= !end_info.ticket.last_tile;
        drain_empty_head <= end_info.ticket.first_tile && end_info.ticket.last_tile &&
            end_info.ticket.tokens == '0;
        drain_group <= end_info.ticket.group;
        if (pooled) drain_rows <= DrainRowW'(RowsPerQuery);
        else if (end_info.ticket.first_tile && end_info.ticket.last_tile &&
                 end_info.ticket.tokens == '0)
          drain_rows <= DrainRowW'(32'(groups) * RowsPerGroup);
        else drain_rows <= DrainRowW'(RowsPerGroup);
      end else if (fold_issue) begin
        drain_row <= drain_row + 1'b1;
        if (drain_row + 1'b1 == drain_rows) drain_active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    fold_row <= {fold_row[1:0], drain_row};
    fold_group <= {fold_group[1:0], drain_group};
    if (drain_start) drain_info <= end_info;
  end

  // row r of a group holds the lanes from r x RowElems up, query-major
  always_comb begin
    row_in_group = RowW'(32'(drain_row) & RowInGroupMask);
    for (int k = 0; k < RowElems; k++) begin
      int unsigned index;
      index = (32'(row_in_group) << RowElemW) + k;
      fold_a[k] = drain_empty_head ? NegZero : drain_early_value[index];
      fold_b[k] = drain_empty_head ? NegZero : drain_late_value[index];
    end
  end

  // The selected row is registered before the adder, because the row select
  // and the adder's first stage do not fit one cycle together.
  for (genvar k = 0; k < RowElems; k++) begin : g_fold
    fp32_t fold_in_a, fold_in_b;
    fp32_t operand_a, operand_b;
    assign fold_in_a = max_mode ? (fp32_max(fold_a[k], fold_b[k])) : fold_a[k];
    assign fold_in_b = max_mode ? NegZero : fold_b[k];

    always_ff @(posedge clk) begin
      if (fold_issue) begin
        operand_a <= fold_in_a;
        operand_b <= fold_in_b;
      end
    end

    gxa_fp32_add #(
        .Subnormals(1'b1)
    ) u_fold (
        .clk(clk),
        .en (1'b1),
        .a  (operand_a),
        .b  (operand_b),
        .sum(fold_sum[k])
    );
  end

  // ---------------------------------------------------------------------------
  // ACCUMULATOR SRAM
  // ---------------------------------------------------------------------------
  logic [SramAddrW-1:0] sram_addr;

  assign sram_write = fold_valid[2] && fold_to_sram[2];
  assign sram_addr = sram_write ?
      SramAddrW'(32'(fold_group[2]) * RowsPerGroup + 32'(fold_row[2])) :
      SramAddrW'(32'(want_group) * RowsPerGroup + 32'(reload_row));

  gxa_ram_1rw #(
      .Depth(SramDepth),
      .Width(SramW)
  ) u_sram (
      .clk  (clk),
      .en   (sram_write || reload_read),
      .we   (sram_write),
      .addr (sram_addr),
      .wdata(fold_sum),
      .rdata(sram_rdata)
  );

  // ---------------------------------------------------------------------------
  // DRAIN TO THE NORMALIZER
  // ---------------------------------------------------------------------------
  always_comb begin
    int unsigned group_index, row_index, lane_index;
    group_index = 32'(fold_row[2]) >> RowsPerGroupW;
    row_index = 32'(fold_row[2]) & RowInGroupMask;
    lane_index = row_index >> RowsPerQueryW;
    fifo_in = '0;
    fifo_in.data = fold_sum;
    fifo_in.ticket = drain_info.ticket;
    if (drain_empty_head) fifo_in.ticket.group = GroupW'(group_index);
    fifo_in.lane = QueryLaneW'(lane_index);
    fifo_in.row_in_query = ($clog2(RowsPerQuery + 1))'(row_index & RowInQueryMask);
    fifo_in.sum = drain_info.sum[lane_index];
    fifo_in.qflag_input = drain_info.qflag_input[lane_index] &&
        (!drain_empty_head || group_index == 0);
    fifo_in.qflag_result = drain_info.qflag_result[lane_index] &&
        (!drain_empty_head || group_index == 0);
    fifo_in.last = fold_last[2] || (drain_empty_head && row_index == RowsPerGroup - 1);
  end

  gxa_fifo #(
      .Width($bits(row_entry_t)),
      .Depth(FifoDepth)
  ) u_drain_fifo (
      .clk      (clk),
      .rst_n    (rst_n && !flush),
      .in_valid (fold_valid[2] && !fold_to_sram[2]),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_out_ready),
      .out_data (fifo_out),
      .count    (fifo_count)
  );

  logic [HalfW-1:0] segment_half;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) segment_half <= '0;
    else if (drain.valid && drain.ready) begin
      if (32'(segment_half) + 1 == SegmentsPerRow) segment_half <= '0;
      else segment_half <= segment_half + 1'b1;
    end
  end

  assign fifo_out_ready = drain.ready && 32'(segment_half) + 1 == SegmentsPerRow;
  assign drain.valid = fifo_out_valid;
  assign drain.ticket = fifo_out.ticket;
  assign drain.lane = fifo_out.lane;
  assign drain.segment = SegmentW'(32'(fifo_out.row_in_query) * SegmentsPerRow +
                                   32'(segment_half));
  assign drain.last = fifo_out.last && 32'(segment_half) + 1 == SegmentsPerRow;
  assign drain.acc = fifo_out.data[segment_half*SegmentElems*32+:SegmentElems*32];
  assign drain.sum = fifo_out.sum;
  assign drain.qflag_input = fifo_out.qflag_input;
  assign drain.qflag_result = fifo_out.qflag_result;

  // ---------------------------------------------------------------------------
  // IDLE
  // ---------------------------------------------------------------------------
  assign idle = !(b_valid || c_valid || d_valid || e_valid || f_first || f_last ||
                  capture_early || capture_late ||
                  phase_open || end_in_flight || drain_active || (|fold_valid) ||
                  fifo_out_valid || reload_active || reload_data_valid);

endmodule
