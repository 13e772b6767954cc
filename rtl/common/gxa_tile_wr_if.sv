// Write of one 32-element segment of a token row into a tile buffer half.
//
// The side band of the row (mask, neighbor slot, scale) is written with the
// row's final segment (side_write). A row that arrives masked as a whole may
// be written as a single side band write. An FP8 or INT8 beat carries 64
// elements, so it writes segment and segment+1 at once (upper_write).
interface gxa_tile_wr_if;
  import gxa_pkg::*;

  localparam int unsigned SegmentElems = AxiDataW / 16;
  localparam int unsigned SegmentW = (DimLanes / SegmentElems > 1) ? $clog2(DimLanes / SegmentElems) : 1;

  logic                     valid;
  logic                     ready;
  logic                     buf_sel;
  logic [TokenW-1:0]        token;
  logic [SegmentW-1:0]      segment;  // dimensions segment*32 and up
  logic                     data_write;  // write data of this segment
  logic [AxiDataW-1:0]      data;  // 32 BF16 elements
  logic                     upper_write;  // also write segment+1 from upper_data
  logic [AxiDataW-1:0]      upper_data;
  logic                     side_write;  // row complete, write its side band
  logic                     side_mask;  // row masked
  logic                     side_nbr_masked;  // whole neighbor masked for this head
  logic                     side_nonfinite;  // passed on under the NaN policy
  logic [NeighborW-1:0]     side_nbr;
  fp32_t                    side_scale;  // INT8 row scale, 1.0 otherwise

  modport dequant(
      output valid, output buf_sel, output token, output segment, output data_write,
      output data, output upper_write, output upper_data, output side_write, output side_mask,
      output side_nbr_masked, output side_nonfinite,
      output side_nbr, output side_scale, input ready
  );
  modport tile(
      input valid, input buf_sel, input token, input segment, input data_write,
      input data, input upper_write, input upper_data, input side_write, input side_mask,
      input side_nbr_masked, input side_nonfinite,
      input side_nbr, input side_scale, output ready
  );
endinterface
