// Hand-over of a checked descriptor from the descriptor check to the sequencer.
interface gxa_job_if;
  import gxa_pkg::*;

  logic                valid;
  logic                ready;
  desc_t               desc;
  logic [31:0]         seq;
  logic [JobSlotW-1:0] slot;
  logic [15:0]         ring_index;

  modport source(output valid, output desc, output seq, output slot, output ring_index, input ready);
  modport sink(input valid, input desc, input seq, input slot, input ring_index, output ready);
endinterface
