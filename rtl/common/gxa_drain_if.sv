// Finished accumulator rows from the value accumulator to the normalizer.
//
// One beat carries 16 FP32 values of one query row, segment s holding
// dimensions 16*s and up. Beats of a group come query by query, segments in
// order, and the group's final beat has last set.
interface gxa_drain_if;
  import gxa_pkg::*;

  localparam int unsigned SegmentElems = AxiDataW / 32;
  localparam int unsigned SegmentW = (DimLanes / SegmentElems > 1) ? $clog2(DimLanes / SegmentElems) : 1;

  logic                  valid;
  logic                  ready;
  ticket_t               ticket;
  logic [QueryLaneW-1:0] lane;
  logic [SegmentW-1:0]   segment;
  logic                  last;
  fp32_t [SegmentElems-1:0] acc;
  fp32_t                 sum;  // running sum l of this query
  logic                  qflag_input;
  logic                  qflag_result;

  modport source(
      output valid, output ticket, output lane, output segment, output last, output acc,
      output sum, output qflag_input, output qflag_result, input ready
  );
  modport sink(
      input valid, input ticket, input lane, input segment, input last, input acc,
      input sum, input qflag_input, input qflag_result, output ready
  );
endinterface
