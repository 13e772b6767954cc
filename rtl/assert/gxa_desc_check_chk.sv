// Output rules of the descriptor check, bound into gxa_desc_check.
module gxa_desc_check_chk
  import gxa_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           job_valid,
    input logic           job_ready,
    input logic    [31:0] job_seq,
    input desc_t          job_desc,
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
      reject_valid |-> (reject_status == StatusDescInvalid && reject_detail inside {[8'd1 : 8'd16]}) ||
                       (reject_status == StatusDescReadError && reject_detail inside {[8'd1 : 8'd4]}))
  else $error("reject with a status or detail outside its codes");

  // ---------------------------------------------------------------------------
  // PASS SHAPE OF AN ACCEPTED JOB
  // ---------------------------------------------------------------------------
  logic [4:0] group_size;
  logic       pass_heads_legal;
  logic       larger_fits;

  assign group_size = 5'(job_desc.group_size_m1) + 5'd1;
  assign pass_heads_legal = job_desc.pass_heads inside {[5'd1 : 5'(MaxGroupSize)]};

  // a divisor of the group size above pass_heads whose rows would still fit
  always_comb begin
    larger_fits = 1'b0;
    for (int unsigned d = 1; d <= MaxGroupSize; d++) begin
      if (d > job_desc.pass_heads && d <= group_size && 32'(group_size) % d == 0 &&
          d * job_desc.query_count <= StateRows)
        larger_fits = 1'b1;
    end
  end

  a_pass_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid |-> 10'(job_desc.pass_heads) * 10'(job_desc.pass_count) == 10'(job_desc.head_count))
  else $error("pass heads times passes differ from the head count");

  a_group_passes :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid |-> 10'(job_desc.pass_heads) * 10'(job_desc.group_passes) == 10'(group_size))
  else $error("pass heads times passes of a key/value head differ from the group size");

  a_pass_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid |-> 13'(job_desc.pass_rows) == 13'(job_desc.pass_heads) * 13'(job_desc.query_count) &&
                    job_desc.pass_rows <= 8'(StateRows))
  else $error("pass rows wrong or above the rows of state");

  a_pass_heads_divide :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid |-> pass_heads_legal && GroupDivisors[job_desc.group_size_m1][4'(job_desc.pass_heads-5'd1)])
  else $error("pass heads do not divide the group size");

  a_pass_heads_largest :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> !larger_fits)
  else $error("a larger divisor of the group size fits the rows of state");

endmodule

bind gxa_desc_check gxa_desc_check_chk u_desc_check_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .job_valid    (job.valid),
    .job_ready    (job.ready),
    .job_seq      (job.seq),
    .job_desc     (job.desc),
    .reject_valid (reject.valid),
    .reject_ready (reject.ready),
    .reject_seq   (reject.result.seq),
    .reject_status(reject.result.status),
    .reject_detail(reject.result.detail)
);
