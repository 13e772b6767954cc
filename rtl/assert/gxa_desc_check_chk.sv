// Output rules of the descriptor check, bound into gxa_desc_check.
module gxa_desc_check_chk
  import gxa_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           job_valid,
    input logic           job_ready,
    input logic    [31:0] job_seq,
    input logic           reject_valid,
    input logic           reject_ready,
    input logic    [31:0] reject_seq,
    input status_e        reject_status,
    input logic    [ 7:0] reject_detail
);

  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) !(job_valid && reject_valid))
  else $error("descriptor both passed and rejected");

  a_job_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && !job_ready |=> job_valid && $stable(
      job_seq
  ))
  else $error("job hand-over dropped or changed before ready");

  a_reject_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      reject_valid && !reject_ready |=> reject_valid && $stable(
      reject_seq
  ))
  else $error("reject dropped or changed before ready");

  a_reject_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      reject_valid |-> (reject_status == StatusDescInvalid && reject_detail inside {[8'd1 : 8'd14]}) ||
                       (reject_status == StatusDescReadError && reject_detail inside {[8'd1 : 8'd4]}))
  else $error("reject with a status or detail outside its codes");

endmodule

bind gxa_desc_check gxa_desc_check_chk u_desc_check_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .job_valid    (job.valid),
    .job_ready    (job.ready),
    .job_seq      (job.seq),
    .reject_valid (reject.valid),
    .reject_ready (reject.ready),
    .reject_seq   (reject.result.seq),
    .reject_status(reject.result.status),
    .reject_detail(reject.result.detail)
);
