// Tag layouts and widths private to the gather and the query buffer.
package gxa_gather_pkg;
  import gxa_pkg::*;

  // neighbor list bursts: list beat of the burst's first beat [1:0]
  localparam int unsigned InfoListBeat = 0;  // 2 bits

  // query bursts: query of the head [7:2], segment of that query [1:0],
  // both for the burst's first beat
  localparam int unsigned InfoQuerySegment = 0;  // 2 bits
  localparam int unsigned InfoQueryIndex = 2;  // 6 bits

  localparam int unsigned QueryIndexW = $clog2(MaxQueries);
  localparam int unsigned ListBeats = (MaxNeighbors + NbrPerBeat - 1) / NbrPerBeat;
  localparam int unsigned GroupBeatW = 6;  // beats of one group, up to 32
  localparam int unsigned ScaleEntryW = $clog2(ScaleEntries);
  localparam int unsigned StreamW = 16;  // tokens of one head's stream
  localparam int unsigned TileCountW = 12;  // tiles of one job, every head
  localparam int unsigned HeadTileW = 8;  // tiles of one head, up to 128

  // position of a query beat after a number of further beats
  function automatic logic [QueryIndexW+1:0] query_advance(
      logic [QueryIndexW-1:0] query, logic [1:0] segment, logic [2:0] beats_per_query,
      logic [2:0] steps);
    logic [QueryIndexW-1:0] next_query;
    logic [1:0] next_segment;
    next_query   = query;
    next_segment = segment;
    for (int step = 0; step < 4; step++) begin
      if (3'(step) < steps) begin
        if ({1'b0, next_segment} == beats_per_query - 3'd1) begin
          next_segment = 2'd0;
          next_query   = next_query + 1'b1;
        end else begin
          next_segment = next_segment + 2'd1;
        end
      end
    end
    return {next_query, next_segment};
  endfunction

endpackage
