// Fill announcement from the gather to one tile buffer half.
//
// The gather announces a fill of tile buffer buf with the number of token
// rows it will write before it issues the fill's first read. Rows at or above
// tokens are padding and count as landed and masked.
interface gxa_fill_if;
  import gxa_pkg::*;

  logic                   valid;
  logic                   ready;
  logic                   buf_sel;
  logic [TokenCountW-1:0] tokens;
  logic [JobSlotW-1:0]    slot;

  modport gather(output valid, output buf_sel, output tokens, output slot, input ready);
  modport tile(input valid, input buf_sel, input tokens, input slot, output ready);
endinterface
