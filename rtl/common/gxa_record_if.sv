// Completion record write from the completion queue to the write master.
// done pulses once the record's B response has arrived.
interface gxa_record_if;
  import gxa_pkg::*;

  logic                valid;
  logic                ready;
  logic [AxiAddrW-1:0] addr;
  logic [AxiDataW-1:0] data;
  logic                done;
  logic [1:0]          done_resp;

  modport source(output valid, output addr, output data, input ready, input done, input done_resp);
  modport sink(input valid, input addr, input data, output ready, output done, output done_resp);
endinterface
