// Probability stream from the softmax to the value accumulator.
//
// shift is the rescale of the group's accumulator for this phase,
// 2^-shift, applied to the addend of the phase's first multiply-accumulate.
// shift_flush means the old accumulator is dropped outright (shift at or
// beyond the exponent range, or no token seen yet). On the last beat of a
// head's last tile, sum carries the final running sum l of each query
// (for pooled mean, the count of unmasked rows; for sum and max, 1.0, or 0
// when no row was unmasked).
interface gxa_prob_if;
  import gxa_pkg::*;

  localparam int unsigned ShiftW = 9;

  logic                               valid;
  logic                               ready;
  ticket_t                            ticket;
  logic                               token_valid;
  logic [TokenW-1:0]                  token;
  logic                               last;
  logic                               mask;
  fp32_t [QueryLanes-1:0]             prob;
  logic [QueryLanes-1:0][ShiftW-1:0]  shift;
  logic [QueryLanes-1:0]              shift_flush;
  fp32_t [QueryLanes-1:0]             sum;
  logic [QueryLanes-1:0]              qflag_input;
  logic [QueryLanes-1:0]              qflag_result;

  modport source(
      output valid, output ticket, output token_valid, output token, output last,
      output mask, output prob, output shift, output shift_flush, output sum,
      output qflag_input, output qflag_result, input ready
  );
  modport sink(
      input valid, input ticket, input token_valid, input token, input last,
      input mask, input prob, input shift, input shift_flush, input sum,
      input qflag_input, input qflag_result, output ready
  );
endinterface
