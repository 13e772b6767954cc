// Query bursts of the groups of one parity, pass by pass, each once its group is free.
module gxa_gather_query
  import gxa_pkg::*;
  import gxa_gather_pkg::*;
#(
    parameter int unsigned Parity = 0
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     start,
    input  logic                     flush,
    input  desc_t                    job_desc,
    input  logic    [  JobSlotW-1:0] job_slot,
    input  logic    [ MaxGroups-1:0] group_free,
    output logic                     reserve_valid,
    output logic    [    GroupW-1:0] reserve_group,
    output logic    [GroupBeatW-1:0] reserve_beats,
    output logic                     req_valid,
    input  logic                     req_ready,
    output rd_req_t                  req,
    output logic                     busy,
    output logic    [       HeadW:0] heads_issued    // passes with every burst of this parity issued
);

  typedef enum logic [1:0] {
    StateIdle  = 2'd0,
    StateWait  = 2'd1,
    StateIssue = 2'd2
  } state_e;

  state_e state;
  logic [HeadW:0] head;
  logic [GroupW:0] group;
  logic [AxiAddrW-1:0] head_addr;
  logic [AxiAddrW-1:0] group_addr;
  logic [AxiAddrW-1:0] burst_addr;
  logic [GroupBeatW-1:0] beats_left;
  logic [QueryIndexW-1:0] query;
  logic [1:0] segment;

  // JOB SHAPE
  logic [2:0] beats_per_query;
  logic [GroupW:0] groups;
  logic [15:0] query_bytes;
  logic [15:0] group_bytes;
  logic [15:0] head_bytes;
  logic [7:0] queries_left;
  logic [QueryLaneW:0] group_queries;

  assign beats_per_query = 3'(job_desc.head_dim >> 5);
  assign groups = (GroupW + 1)'((job_desc.pass_rows + 8'(QueryLanes - 1)) >> QueryLaneW);
  assign query_bytes = {7'd0, job_desc.head_dim, 1'b0};
  assign group_bytes = query_bytes << QueryLaneW;
  assign head_bytes = 16'(job_desc.pass_rows) * query_bytes;
  assign queries_left = job_desc.pass_rows - (8'(group) << QueryLaneW);
  assign group_queries = (queries_left >= 8'(QueryLanes)) ? (QueryLaneW + 1)'(QueryLanes) :
      (QueryLaneW + 1)'(queries_left);

  // RESERVATION
  assign reserve_valid = state == StateWait && group_free[GroupW'(group)];
  assign reserve_group = GroupW'(group);
  assign reserve_beats = GroupBeatW'(group_queries) * GroupBeatW'(beats_per_query);

  // BURST
  logic [6:0] beats_to_page;
  logic [2:0] burst_beats;
  logic [QueryIndexW+1:0] next_position;

  assign beats_to_page = 7'd64 - {1'b0, burst_addr[11:6]};
  always_comb begin
    burst_beats = 3'd4;
    if (beats_left < GroupBeatW'(burst_beats)) burst_beats = 3'(beats_left);
    if (beats_to_page < 7'(burst_beats)) burst_beats = 3'(beats_to_page);
  end
  assign next_position = query_advance(query, segment, beats_per_query, burst_beats);

  assign req_valid = state == StateIssue;
  always_comb begin
    req = '0;
    req.addr = burst_addr;
    req.len = 2'(burst_beats - 3'd1);
    req.tag.slot = job_slot;
    req.tag.client = ClientQuery;
    req.tag.info[InfoQueryIndex+:QueryIndexW] = query;
    req.tag.info[InfoQuerySegment+:2] = segment;
  end

  // WALK
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state <= StateIdle;
      head <= '0;
      group <= '0;
      head_addr <= '0;
      group_addr <= '0;
      burst_addr <= '0;
      beats_left <= '0;
      query <= '0;
      segment <= '0;
      heads_issued <= '0;
    end else begin
      case (state)
        StateIdle: begin
          if (start) begin
            heads_issued <= (groups > (GroupW + 1)'(Parity)) ? '0 :
                (HeadW + 1)'(job_desc.pass_count);
          end
          if (start && groups > (GroupW + 1)'(Parity)) begin
            state <= StateWait;
            head <= '0;
            group <= (GroupW + 1)'(Parity);
            head_addr <= job_desc.query_base;
            group_addr <= job_desc.query_base + (Parity != 0 ? AxiAddrW'(group_bytes) : '0);
          end
        end

        StateWait: begin
          if (reserve_valid) begin
            state <= StateIssue;
            burst_addr <= group_addr;
            beats_left <= reserve_beats;
            query <= QueryIndexW'(group << QueryLaneW);
            segment <= '0;
          end
        end

        StateIssue: begin
          if (req_ready) begin
            burst_addr <= burst_addr + AxiAddrW'({burst_beats, 6'd0});
            beats_left <= beats_left - GroupBeatW'(burst_beats);
            {query, segment} <= next_position;
            if (beats_left == GroupBeatW'(burst_beats)) begin
              if (group + 2 >= groups) heads_issued <= heads_issued + 1'b1;
              if (group + 2 < groups) begin
                state <= StateWait;
                group <= group + 2;
                group_addr <= group_addr + AxiAddrW'({group_bytes, 1'b0});
              end else if (head + 1'b1 < (HeadW + 1)'(job_desc.pass_count)) begin
                state <= StateWait;
                head <= head + 1'b1;
                group <= (GroupW + 1)'(Parity);
                head_addr <= head_addr + AxiAddrW'(head_bytes);
                group_addr <= head_addr + AxiAddrW'(head_bytes) +
                    (Parity != 0 ? AxiAddrW'(group_bytes) : '0);
              end else begin
                state <= StateIdle;
              end
            end
          end
        end

        default: state <= StateIdle;
      endcase
    end
  end

  assign busy = state != StateIdle;

endmodule
