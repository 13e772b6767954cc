// Burst, reservation and flush rules of gxa_gather, bound into every instance.
module gxa_gather_chk
  import gxa_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                flush,
    input logic                                idle,
    input logic    [ JobSlotW-1:0]             job_slot,
    input mode_e                               mode,
    input logic    [          1:0]             req_valid,
    input logic    [          1:0]             req_ready,
    input rd_req_t                             req0,
    input rd_req_t                             req1,
    input logic                                key_fill_valid,
    input logic                                stream_valid,
    input logic    [MaxGroups-1:0]             group_free,
    input logic    [          1:0]             reserve_valid,
    input logic    [          1:0][GroupW-1:0] reserve_group
);

  rd_req_t [1:0] req;
  assign req[0] = req0;
  assign req[1] = req1;

  for (genvar port = 0; port < 2; port++) begin : g_port
    a_beat_aligned :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[port] |-> req[port].addr[5:0] == '0)
    else $error("port %0d burst not beat aligned", port);

    a_page :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[port] |-> 7'(req[port].addr[11:6]) + 7'(req[port].len) < 7'd64)
    else $error("port %0d burst crosses 4 KiB", port);

    a_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[port] |-> req[port].tag.slot == job_slot)
    else $error("port %0d burst of another slot", port);

    // a flush may withdraw a request the port has not taken
    a_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[port] && !req_ready[port] && !flush |=> req_valid[port] && $stable(
        req[port]
    ))
    else $error("port %0d request dropped or changed before ready", port);
  end

  a_port0_clients :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid[0] |-> req0.tag.client inside {ClientNbr, ClientQuery, ClientKscale, ClientKey})
  else $error("port 0 carries a port 1 client");

  a_port1_clients :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid[1] |-> req1.tag.client inside {ClientQuery, ClientVscale, ClientValue})
  else $error("port 1 carries a port 0 client");

  a_no_key_fill_pooled :
  assert property (@(posedge clk) disable iff (!rst_n) key_fill_valid |-> mode == ModeAttention)
  else $error("key fill announced in a pooled job");

  a_stream_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) stream_valid |=> !stream_valid)
  else $error("stream_valid longer than one cycle");

  for (genvar port = 0; port < 2; port++) begin : g_reserve
    a_reserve_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        reserve_valid[port] |-> group_free[reserve_group[port]])
    else $error("query group %0d reserved while not free", reserve_group[port]);
  end

  a_reserve_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      &reserve_valid |-> reserve_group[0] != reserve_group[1])
  else $error("one query group reserved twice in a cycle");

  a_flush_idle :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> idle)
  else $error("gather not idle after flush");

endmodule

bind gxa_gather gxa_gather_chk u_gather_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .flush         (flush),
    .idle          (idle),
    .job_slot      (job_slot),
    .mode          (job_desc.mode),
    .req_valid     ({req1.valid, req0.valid}),
    .req_ready     ({req1.ready, req0.ready}),
    .req0          (req0.req),
    .req1          (req1.req),
    .key_fill_valid(key_fill.valid),
    .stream_valid  (stream_valid),
    .group_free    (group_free),
    .reserve_valid (query_reserve_valid),
    .reserve_group (query_reserve_group)
);
