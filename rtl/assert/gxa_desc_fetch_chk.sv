// Queue bounds and beat matching of the descriptor fetch, bound into gxa_desc_fetch.
module gxa_desc_fetch_chk (
    input logic clk,
    input logic rst_n,
    input logic fetch_go,
    input logic pending_in_ready,
    input logic finish,
    input logic out_in_ready,
    input logic stray,
    input logic req_valid,
    input logic req_ready,
    input logic [63:0] req_addr
);

  a_pending_room :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_go |-> pending_in_ready)
  else $error("descriptor pending queue overflow");

  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) finish |-> out_in_ready)
  else $error("descriptor output queue overflow");

  a_no_stray :
  assert property (@(posedge clk) disable iff (!rst_n) !stray)
  else $error("descriptor beat with no matching fetch");

  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && $stable(
      req_addr
  ))
  else $error("descriptor read request dropped or changed before ready");

  a_req_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> req_addr[6:0] == '0)
  else $error("descriptor read not 128-byte aligned");

endmodule

bind gxa_desc_fetch gxa_desc_fetch_chk u_desc_fetch_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .fetch_go        (fetch_go),
    .pending_in_ready(pending_in_ready),
    .finish          (finish),
    .out_in_ready    (out_in_ready),
    .stray           (stray),
    .req_valid       (rd_req.valid),
    .req_ready       (rd_req.ready),
    .req_addr        (rd_req.req.addr)
);
