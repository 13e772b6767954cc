// Group reservation, read and flush rules of gxa_query_buf, bound into every instance.
module gxa_query_buf_chk
  import gxa_pkg::*;
  import gxa_gather_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              flush,
    input logic                              idle,
    input logic [ MaxGroups-1:0]             group_free,
    input logic [ MaxGroups-1:0]             loaded,
    input logic [           1:0]             reserve_valid,
    input logic [           1:0][GroupW-1:0] reserve_group,
    input logic                              rd_en,
    input logic [    GroupW-1:0]             rd_group,
    input logic                              release_en,
    input logic [    GroupW-1:0]             release_group,
    input logic [GroupBeatW-1:0]             landed       [MaxGroups],
    input logic [GroupBeatW-1:0]             expected     [MaxGroups]
);

  for (genvar port = 0; port < 2; port++) begin : g_reserve
    a_reserve_free :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
        reserve_valid[port] |-> group_free[reserve_group[port]])
    else $error("query group %0d reserved while not free", reserve_group[port]);
  end

  a_read_loaded :
  assert property (@(posedge clk) disable iff (!rst_n || flush) rd_en |-> loaded[rd_group])
  else $error("read of query group %0d, which is not loaded", rd_group);

  a_release_loaded :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      release_en |-> loaded[release_group])
  else $error("release of query group %0d, which is not loaded", release_group);

  for (genvar group = 0; group < MaxGroups; group++) begin : g_group
    a_free_or_loaded :
    assert property (@(posedge clk) disable iff (!rst_n) !(group_free[group] && loaded[group]))
    else $error("query group %0d both free and loaded", group);

    a_no_extra_beat :
    assert property (@(posedge clk) disable iff (!rst_n)
        !group_free[group] |-> landed[group] <= expected[group])
    else $error("query group %0d took more beats than reserved", group);
  end

  a_flush_idle :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> idle)
  else $error("query buffer not idle after flush");

endmodule

bind gxa_query_buf gxa_query_buf_chk u_query_buf_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .idle         (idle),
    .group_free   (group_free),
    .loaded       (query_rd.loaded),
    .reserve_valid(reserve_valid),
    .reserve_group(reserve_group),
    .rd_en        (query_rd.rd_en),
    .rd_group     (query_rd.rd_group),
    .release_en   (query_rd.release_en),
    .release_group(query_rd.release_group),
    .landed       (group_landed),
    .expected     (group_expected)
);
