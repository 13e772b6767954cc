// Final outcome of one job, posted to the completion queue by its slot.
interface gxa_result_if;
  import gxa_pkg::*;

  logic                valid;
  logic                ready;
  logic [JobSlotW-1:0] slot;
  job_result_t         result;

  modport source(output valid, output slot, output result, input ready);
  modport sink(input valid, input slot, input result, output ready);
endinterface
