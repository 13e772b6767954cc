// Compute ticket, one a group phase, in order through the compute units.
interface gxa_ticket_if;
  import gxa_pkg::*;

  logic    valid;
  logic    ready;
  ticket_t ticket;

  modport source(output valid, output ticket, input ready);
  modport sink(input valid, input ticket, output ready);
  modport monitor(input valid, input ticket, input ready);
endinterface
