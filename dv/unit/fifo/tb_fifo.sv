// Random push and pop against a queue model for the FIFO and the skid buffer.
module tb_fifo;
  localparam int unsigned Width = 16;
  localparam int unsigned Depth = 5;
  localparam int unsigned Pushes = 4000;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  logic fifo_in_valid;
  logic fifo_in_ready;
  logic [Width-1:0] fifo_in_data;
  logic fifo_out_valid;
  logic fifo_out_ready;
  logic [Width-1:0] fifo_out_data;
  logic [$clog2(Depth+1)-1:0] fifo_count;
  logic skid_out_valid;
  logic skid_out_ready;
  logic [Width-1:0] skid_out_data;

  // fifo feeds the skid buffer
  gxa_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fifo_in_valid),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in_data),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_out_ready),
      .out_data (fifo_out_data),
      .count    (fifo_count)
  );

  gxa_skid #(
      .Width(Width)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fifo_out_valid),
      .in_ready (fifo_out_ready),
      .in_data  (fifo_out_data),
      .out_valid(skid_out_valid),
      .out_ready(skid_out_ready),
      .out_data (skid_out_data)
  );

  gxa_handshake_chk #(
      .Width(Width)
  ) u_out_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (skid_out_valid),
      .ready  (skid_out_ready),
      .payload(skid_out_data)
  );

  logic [Width-1:0] expected[$];
  int unsigned sent;
  int unsigned received;
  int unsigned errors;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (fifo_in_valid && fifo_in_ready) begin
        expected.push_back(fifo_in_data);
        sent <= sent + 1;
      end
      if (skid_out_valid && skid_out_ready) begin
        if (expected.size() == 0 || expected[0] !== skid_out_data) begin
          $error("data mismatch: seen %h", skid_out_data);
          errors <= errors + 1;
        end
        if (expected.size() != 0) void'(expected.pop_front());
        received <= received + 1;
      end
    end
  end

  initial begin
    rst_n = 1'b0;
    sent = 0;
    received = 0;
    errors = 0;
    fifo_in_valid = 1'b0;
    fifo_in_data = '0;
    skid_out_ready = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    while (received < Pushes) begin
      @(negedge clk);
      if (!fifo_in_valid || fifo_in_ready) begin
        fifo_in_valid = (sent < Pushes) && ($urandom_range(0, 3) != 0);
        fifo_in_data = Width'($urandom);
      end
      skid_out_ready = $urandom_range(0, 2) != 0;
    end
    if (errors == 0 && sent == received) $display("TEST PASSED");
    else $display("TEST FAILED errors=%0d sent=%0d received=%0d", errors, sent, received);
    $finish;
  end
endmodule
