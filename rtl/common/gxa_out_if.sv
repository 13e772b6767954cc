// Full output beats from the normalizer to the write master.
interface gxa_out_if;
  import gxa_pkg::*;

  logic                valid;
  logic                ready;
  logic [JobSlotW-1:0] slot;
  logic [AxiAddrW-1:0] addr;
  logic [AxiDataW-1:0] data;
  logic                job_last;  // final data beat of the job

  modport source(output valid, output slot, output addr, output data, output job_last, input ready);
  modport sink(input valid, input slot, input addr, input data, input job_last, output ready);
endinterface
