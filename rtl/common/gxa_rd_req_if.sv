// Burst request from a client to a read port.
interface gxa_rd_req_if;
  import gxa_pkg::*;

  logic    valid;
  logic    ready;
  rd_req_t req;

  modport client(output valid, output req, input ready);
  modport port(input valid, input req, output ready);
  modport monitor(input valid, input req, input ready);
endinterface
