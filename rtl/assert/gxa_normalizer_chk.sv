// Output beat rules of gxa_normalizer, bound into every instance.
module gxa_normalizer_chk
  import gxa_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                job_start,
    input logic                flush,
    input logic                idle,
    input logic                out_valid,
    input logic                out_ready,
    input logic [AxiAddrW-1:0] out_addr,
    input logic                out_job_last
);

  logic last_seen;

  always_ff @(posedge clk) begin
    if (!rst_n || job_start) last_seen <= 1'b0;
    else if (out_valid && out_ready && out_job_last) last_seen <= 1'b1;
  end

  a_beat_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_addr[5:0] == '0)
  else $error("output beat not 64-byte aligned");

  // disable iff sees only the cycle of the check, so a flush under a stalled
  // beat is excluded in the antecedent
  a_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      out_valid && !out_ready && !flush |=> out_valid && $stable(
      out_addr
  ) && $stable(
      out_job_last
  ))
  else $error("output beat changed before it was taken");

  a_one_job_last :
  assert property (@(posedge clk) disable iff (!rst_n || job_start)
      out_valid && out_ready |-> !last_seen)
  else $error("output beat after the job's last beat");

  // the job description changes at job_start, so no beat may be in flight
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> idle)
  else $error("job started while the normalizer held beats");

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> !out_valid)
  else $error("normalizer idle with a beat pending");

endmodule

bind gxa_normalizer gxa_normalizer_chk u_normalizer_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .job_start   (job_start),
    .flush       (flush),
    .idle        (idle),
    .out_valid   (out.valid),
    .out_ready   (out.ready),
    .out_addr    (out.addr),
    .out_job_last(out.job_last)
);
