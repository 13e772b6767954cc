// Query buffer read port for the score array.
//
// The buffer keeps one reservation a query group. loaded[g] is set once
// every query of group g for the current head has landed. The score array
// reads the group's queries one 512-bit segment at a time, ReadLatency cycles
// after rd_en, and frees the group with release_en once it has taken the
// group for a head's last tile. nonfinite[lane] flags a query of the group
// being read that holds a non-finite element.
interface gxa_query_rd_if;
  import gxa_pkg::*;

  localparam int unsigned ReadLatency = 1;
  localparam int unsigned SegmentsPerQuery = (DimLanes * 16) / AxiDataW;
  localparam int unsigned SegmentW = (SegmentsPerQuery > 1) ? $clog2(SegmentsPerQuery) : 1;

  logic [MaxGroups-1:0]  loaded;
  logic                  rd_en;
  logic [GroupW-1:0]     rd_group;
  logic [QueryLaneW-1:0] rd_lane;
  logic [SegmentW-1:0]   rd_segment;
  logic [AxiDataW-1:0]   rd_data;
  logic                  rd_nonfinite;  // the query being read
  logic                  release_en;
  logic [GroupW-1:0]     release_group;

  modport reader(
      input loaded, output rd_en, output rd_group, output rd_lane, output rd_segment,
      input rd_data, input rd_nonfinite, output release_en, output release_group
  );
  modport buffer(
      output loaded, input rd_en, input rd_group, input rd_lane, input rd_segment,
      output rd_data, output rd_nonfinite, input release_en, input release_group
  );
endinterface
