// Score stream from the score array to the softmax, one token a beat.
//
// Every phase ends with a beat that has last set. A phase with no tokens
// (drain-only or empty head) sends one beat with token_valid clear.
// qflag is sticky over the phase: the query held a non-finite element or
// produced a non-finite score for an unmasked token.
interface gxa_score_if;
  import gxa_pkg::*;

  logic                        valid;
  logic                        ready;
  ticket_t                     ticket;
  logic                        token_valid;
  logic [TokenW-1:0]           token;
  logic                        last;
  logic                        mask;  // key or value row masked, or padding
  fp32_t [QueryLanes-1:0]      score;
  logic [QueryLanes-1:0]       qflag_input;  // non-finite query element
  logic [QueryLanes-1:0]       qflag_result;  // non-finite score, finite operands

  modport source(
      output valid, output ticket, output token_valid, output token, output last,
      output mask, output score, output qflag_input, output qflag_result, input ready
  );
  modport sink(
      input valid, input ticket, input token_valid, input token, input last,
      input mask, input score, input qflag_input, input qflag_result, output ready
  );
endinterface
