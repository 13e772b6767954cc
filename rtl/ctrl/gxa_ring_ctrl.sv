// Job ring and completion ring pointers, sequence counter and doorbells.
module gxa_ring_ctrl (
    input logic clk,
    input logic rst_n,

    // registers
    input logic        ctrl_enable,
    input logic        enable_set,
    input logic [63:0] job_base,
    input logic [ 4:0] job_size,
    input logic [15:0] job_tail,
    input logic [63:0] cpl_base,
    input logic [ 4:0] cpl_size,
    input logic [15:0] cpl_head,

    // descriptor fetch
    output logic        job_pending,     // enabled and JOB_HEAD != JOB_TAIL
    output logic [63:0] job_desc_addr,
    output logic [15:0] job_ring_index,
    output logic [31:0] next_seq,
    input  logic        job_fetch,       // a fetch was issued at job_ring_index

    // completion ring
    input  logic        cpl_advance,      // the record at CPL_TAIL has its B response
    output logic [63:0] cpl_record_addr,
    output logic        cpl_phase,
    output logic [ 2:0] cpl_free,         // free entries, saturated at 4

    // register views
    output logic [15:0] job_head,
    output logic [15:0] cpl_tail
);

  logic [15:0] job_mask;
  logic [15:0] cpl_mask;
  logic [15:0] cpl_space;

  assign job_mask = 16'((17'd1 << job_size) - 17'd1);
  assign cpl_mask = 16'((17'd1 << cpl_size) - 17'd1);

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_head  <= '0;
      cpl_tail  <= '0;
      next_seq  <= '0;
      cpl_phase <= 1'b1;
    end else if (enable_set) begin
      job_head  <= '0;
      cpl_tail  <= '0;
      next_seq  <= '0;
      cpl_phase <= 1'b1;
    end else begin
      if (job_fetch) begin
        job_head <= (job_head + 16'd1) & job_mask;
        next_seq <= next_seq + 32'd1;
      end
      if (cpl_advance) begin
        cpl_tail <= (cpl_tail + 16'd1) & cpl_mask;
        if (cpl_tail == cpl_mask) cpl_phase <= !cpl_phase;
      end
    end
  end

  // JOB RING
  // Nothing is fetched in the cycle of enable_set, which resets the sequence
  // number that the fetch would take.
  assign job_pending = ctrl_enable && !enable_set && (job_head != (job_tail & job_mask));
  assign job_ring_index = job_head;
  assign job_desc_addr = job_base + {41'b0, job_head, 7'b0};

  // COMPLETION RING
  // One entry stays empty, so the free count is (head - tail - 1) mod size.
  assign cpl_space = (cpl_head - cpl_tail - 16'd1) & cpl_mask;
  assign cpl_free = (cpl_space > 16'd4) ? 3'd4 : cpl_space[2:0];
  assign cpl_record_addr = cpl_base + {42'b0, cpl_tail, 6'b0};

endmodule
