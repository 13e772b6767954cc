// Row read port of one tile buffer half, with landing status and release.
//
// Read data and side band follow rd_en by ReadLatency cycles. Rows are
// released one at a time by the last group that reads them. landed[b] is set
// once every row of buffer b's current fill, padding included, has its side
// band written. A fill announced while b still holds rows of the previous
// fill waits as pending, and becomes current when the previous fill's last
// row is released. fill_gen[b] flips each time a fill of buffer b becomes
// current, so a reader can tell its own tile's fill from an older one that
// still reads as landed.
interface gxa_tile_rd_if;
  import gxa_pkg::*;

  localparam int unsigned ReadLatency = 1;

  logic                        rd_en;
  logic                        rd_buf;
  logic [TokenW-1:0]           rd_token;
  logic [DimLanes-1:0][15:0]   rd_data;  // BF16 elements
  logic                        rd_mask;
  logic                        rd_nbr_masked;
  logic                        rd_nonfinite;
  logic [NeighborW-1:0]        rd_nbr;
  fp32_t                       rd_scale;

  logic                        release_en;
  logic                        release_buf;
  logic [TokenW-1:0]           release_token;

  logic [1:0]                  landed;  // per buffer
  logic [1:0]                  fill_gen;  // per buffer, reset to 0

  modport reader(
      output rd_en, output rd_buf, output rd_token, input rd_data, input rd_mask, input rd_nbr_masked,
      input rd_nonfinite, input rd_nbr, input rd_scale, output release_en,
      output release_buf, output release_token, input landed, input fill_gen
  );
  modport tile(
      input rd_en, input rd_buf, input rd_token, output rd_data, output rd_mask, output rd_nbr_masked,
      output rd_nonfinite, output rd_nbr, output rd_scale, input release_en,
      input release_buf, input release_token, output landed, output fill_gen
  );
endinterface
