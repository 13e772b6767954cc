// In-order beat stream out of a read port, one beat a cycle.
interface gxa_rd_beat_if;
  import gxa_pkg::*;

  logic     valid;
  logic     ready;
  rd_beat_t beat;

  modport port(output valid, output beat, input ready);
  modport client(input valid, input beat, output ready);
  modport monitor(input valid, input beat, input ready);
endinterface
