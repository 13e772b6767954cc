// Beat routing of both read ports and the port 0 request merge under random stalls.
module tb_beat_demux;
  import gxa_pkg::*;

  localparam int unsigned Beats = 3000;
  localparam int unsigned Requests = 2000;
  localparam int unsigned WatchdogCycles = 200_000;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  int unsigned cycle;
  int unsigned errors;

  // ROUTERS
  gxa_rd_beat_if port_beats[2] ();
  gxa_rd_beat_if port0_clients[4] ();
  gxa_rd_beat_if port1_clients[2] ();

  gxa_beat_demux #(
      .Port(0)
  ) u_demux0 (
      .beats  (port_beats[0]),
      .clients(port0_clients)
  );

  gxa_beat_demux #(
      .Port(1)
  ) u_demux1 (
      .beats  (port_beats[1]),
      .clients(port1_clients)
  );

  // flat views of the client sides
  logic [1:0][3:0] client_valid;
  logic [1:0][3:0] client_ready;
  rd_beat_t [1:0][3:0] client_beat;
  logic [1:0] port_valid;
  logic [1:0] port_ready;
  rd_beat_t [1:0] port_beat;

  for (genvar i = 0; i < 4; i++) begin : g_port0
    assign client_valid[0][i] = port0_clients[i].valid;
    assign client_beat[0][i] = port0_clients[i].beat;
    assign port0_clients[i].ready = client_ready[0][i];
  end
  for (genvar i = 0; i < 2; i++) begin : g_port1
    assign client_valid[1][i] = port1_clients[i].valid;
    assign client_beat[1][i] = port1_clients[i].beat;
    assign port1_clients[i].ready = client_ready[1][i];
  end
  assign client_valid[1][3:2] = '0;
  assign client_beat[1][3:2]  = '0;
  for (genvar p = 0; p < 2; p++) begin : g_port
    assign port_beats[p].valid = port_valid[p];
    assign port_beats[p].beat = port_beat[p];
    assign port_ready[p] = port_beats[p].ready;
  end

  // expected output of each client, from the route table of the specification
  function automatic int unsigned client_of(int unsigned port, rd_client_e client);
    if (port == 0) begin
      case (client)
        ClientDesc: return 0;
        ClientNbr: return 1;
        ClientQuery: return 2;
        default: return 3;
      endcase
    end
    return (client == ClientQuery) ? 0 : 1;
  endfunction

  rd_client_e port0_list[5] = '{ClientDesc, ClientNbr, ClientQuery, ClientKscale, ClientKey};
  rd_client_e port1_list[3] = '{ClientQuery, ClientVscale, ClientValue};

  int unsigned per_client[2][4];
  int unsigned sent[2];
  int unsigned received[2];
  int unsigned stalled_heads;
  int unsigned blocked_client[2];  // a client held not ready for a while

  function automatic rd_beat_t random_beat(int unsigned port, int unsigned index);
    rd_beat_t beat;
    beat = '0;
    beat.data = {16{$urandom}};
    beat.data[31:0] = index;
    beat.tag.slot = JobSlotW'($urandom);
    beat.tag.client = (port == 0) ? port0_list[$urandom_range(0, 4)] :
        port1_list[$urandom_range(0, 2)];
    beat.tag.info = RdInfoW'($urandom);
    beat.beat = 2'($urandom);
    beat.last = 1'($urandom);
    beat.resp = 2'($urandom);
    beat.poison = 1'($urandom);
    return beat;
  endfunction

  // SOURCES AND SINKS
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      port_valid   <= '0;
      client_ready <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        int unsigned next_index;
        next_index = sent[p] + ((port_valid[p] && port_ready[p]) ? 1 : 0);
        if (!port_valid[p] || port_ready[p]) begin
          port_valid[p] <= (next_index < Beats) && ($urandom_range(0, 4) != 0);
          port_beat[p]  <= random_beat(p, next_index);
        end
        for (int i = 0; i < 4; i++) begin
          // one client at a time is held off for long stretches to build head-of-line stalls
          client_ready[p][i] <= (i != blocked_client[p]) ? ($urandom_range(
              0, 3
          ) != 0) : ($urandom_range(
              0, 15
          ) == 0);
        end
        if ($urandom_range(0, 63) == 0) blocked_client[p] <= $urandom_range(0, 3);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < 2; p++) begin
        int unsigned want;
        int unsigned offered;
        if (port_valid[p] && port_ready[p]) begin
          sent[p] <= sent[p] + 1;
        end
        offered = 0;
        for (int i = 0; i < 4; i++) begin
          if (client_valid[p][i]) begin
            offered++;
            if (!port_valid[p] || client_beat[p][i] !== port_beat[p]) begin
              $error("port %0d client %0d: beat not the head of the port", p, i);
              errors++;
            end
          end
          // a client takes a beat exactly when the port hands it over
          if (client_valid[p][i] && client_ready[p][i]) begin
            received[p] <= received[p] + 1;
            per_client[p][i]++;
            if (!(port_valid[p] && port_ready[p])) begin
              $error("port %0d client %0d: beat taken without the port", p, i);
              errors++;
            end
          end
        end
        if (port_valid[p]) begin
          want = client_of(p, port_beat[p].tag.client);
          if (offered != 1 || !client_valid[p][want]) begin
            $error("port %0d: beat for client %0d not offered to it alone", p, want);
            errors++;
          end
          if (port_ready[p] !== client_ready[p][want]) begin
            $error("port %0d: port ready does not follow client %0d", p, want);
            errors++;
          end
          if (!client_ready[p][want]) stalled_heads++;
        end else if (offered != 0) begin
          $error("port %0d: beat offered with no beat on the port", p);
          errors++;
        end
      end
    end
  end

  // REQUEST MERGE
  gxa_rd_req_if first_req ();
  gxa_rd_req_if second_req ();
  gxa_rd_req_if merged_req ();

  gxa_req_arb u_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .first (first_req),
      .second(second_req),
      .out   (merged_req)
  );

  gxa_handshake_chk #(
      .Width($bits(rd_req_t))
  ) u_merged_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (merged_req.valid),
      .ready  (merged_req.ready),
      .payload(merged_req.req)
  );

  int unsigned first_sent;
  int unsigned second_sent;
  int unsigned first_taken;
  int unsigned second_taken;
  int unsigned merged_taken;
  int unsigned priority_checks;
  logic held;

  function automatic rd_req_t make_request(bit second, int unsigned index);
    rd_req_t req;
    req = '0;
    req.addr = {second, 31'(index), 32'($urandom)};
    req.len = 2'($urandom);
    req.tag.client = second ? ClientNbr : ClientDesc;
    req.tag.slot = JobSlotW'($urandom);
    return req;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      first_req.valid <= 1'b0;
      second_req.valid <= 1'b0;
      merged_req.ready <= 1'b0;
      held <= 1'b0;
    end else begin
      if (first_req.valid && first_req.ready) first_sent <= first_sent + 1;
      if (second_req.valid && second_req.ready) second_sent <= second_sent + 1;
      if (!first_req.valid || first_req.ready) begin
        first_req.valid <= (first_sent + (first_req.valid ? 1 : 0) < Requests) && ($urandom_range(
            0, 5
        ) == 0);
        first_req.req <= make_request(1'b0, first_sent + (first_req.valid ? 1 : 0));
      end
      if (!second_req.valid || second_req.ready) begin
        second_req.valid <= (second_sent + (second_req.valid ? 1 : 0) < Requests)
            && ($urandom_range(
            0, 1
        ) == 0);
        second_req.req <= make_request(1'b1, second_sent + (second_req.valid ? 1 : 0));
      end
      merged_req.ready <= $urandom_range(0, 2) != 0;
      held <= merged_req.valid && !merged_req.ready;

      if (merged_req.valid && merged_req.ready) begin
        merged_taken <= merged_taken + 1;
        if (merged_req.req.addr[63]) begin
          if (merged_req.req.addr[62:32] != 31'(second_taken)) begin
            $error("second stream out of order: %0d", merged_req.req.addr[62:32]);
            errors++;
          end
          second_taken <= second_taken + 1;
        end else begin
          if (merged_req.req.addr[62:32] != 31'(first_taken)) begin
            $error("first stream out of order: %0d", merged_req.req.addr[62:32]);
            errors++;
          end
          first_taken <= first_taken + 1;
        end
      end
      // a fresh choice with both waiting goes to the first stream
      if (!held && first_req.valid && second_req.valid) begin
        priority_checks <= priority_checks + 1;
        if (merged_req.req !== first_req.req) begin
          $error("second stream won a fresh tie");
          errors++;
        end
      end
    end
  end

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    errors = 0;
    sent = '{0, 0};
    received = '{0, 0};
    stalled_heads = 0;
    blocked_client = '{0, 3};
    per_client = '{default: 0};
    first_sent = 0;
    second_sent = 0;
    first_taken = 0;
    second_taken = 0;
    merged_taken = 0;
    priority_checks = 0;
    port_beat = '0;
    first_req.req = '0;
    second_req.req = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait (received[0] == Beats && received[1] == Beats && first_taken == Requests
          && second_taken == Requests);
    repeat (4) @(posedge clk);
    $display("beats %0d and %0d, head-of-line stall cycles %0d, requests %0d, fresh ties %0d",
             received[0], received[1], stalled_heads, merged_taken, priority_checks);
    for (int p = 0; p < 2; p++) begin
      for (int i = 0; i < 4; i++)
      $display("port %0d client %0d: %0d beats", p, i, per_client[p][i]);
    end
    if (stalled_heads == 0 || priority_checks == 0) begin
      $error("no head-of-line stall or no tie was seen");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED errors=%0d", errors);
    $finish;
  end

  always @(posedge clk) begin
    if (cycle > WatchdogCycles) begin
      $error("watchdog: %0d cycles, beats %0d %0d, requests %0d %0d", cycle, received[0],
             received[1], first_taken, second_taken);
      $display("TEST FAILED watchdog");
      $finish;
    end
  end

endmodule
