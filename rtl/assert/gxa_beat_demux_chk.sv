// Routing rules of gxa_beat_demux, bound into every instance.
module gxa_beat_demux_chk (
    input logic valid,
    input logic target_served
);

  // The router has no clock, so the check is a deferred immediate one. From a
  // random start the read port holds a random beat until its first reset
  // edge, so the evaluation at time zero is skipped.
  always_comb begin
    if ($time != 0) begin
      a_client_served :
      assert final (valid !== 1'b1 || target_served)
      else $error("beat of a client this port does not serve");
    end
  end

endmodule

bind gxa_beat_demux gxa_beat_demux_chk u_beat_demux_chk (
    .valid        (beats.valid),
    .target_served(target_served)
);
