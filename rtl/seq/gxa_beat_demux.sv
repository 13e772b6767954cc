// Beat router of one read port, by the client field of each beat's tag.
module gxa_beat_demux
  import gxa_pkg::*;
#(
    parameter int unsigned Port = 0,
    localparam int unsigned Clients = (Port == 0) ? 4 : 2
) (
    gxa_rd_beat_if.client beats,
    gxa_rd_beat_if.port   clients[Clients]
);

  localparam int unsigned ClientW = $clog2(Clients);

  // ROUTE TABLE
  // port 0: descriptor fetch, gather, query buffer, key dequant
  // port 1: query buffer, value dequant
  function automatic logic served(rd_client_e client);
    if (Port == 0) begin
      return client inside {ClientDesc, ClientNbr, ClientQuery, ClientKscale, ClientKey};
    end
    return client inside {ClientQuery, ClientVscale, ClientValue};
  endfunction

  function automatic logic [ClientW-1:0] route(rd_client_e client);
    if (Port == 0) begin
      case (client)
        ClientDesc: return ClientW'(0);
        ClientNbr: return ClientW'(1);
        ClientQuery: return ClientW'(2);
        default: return ClientW'(3);
      endcase
    end
    return (client == ClientQuery) ? ClientW'(0) : ClientW'(1);
  endfunction

  logic               target_served;
  logic [ClientW-1:0] target;
  logic [Clients-1:0] client_ready;

  assign target_served = served(beats.beat.tag.client);
  assign target = route(beats.beat.tag.client);

  // FAN OUT
  for (genvar i = 0; i < Clients; i++) begin : g_client
    assign clients[i].valid = beats.valid && target_served && (target == ClientW'(i));
    assign clients[i].beat  = beats.beat;
    assign client_ready[i]  = clients[i].ready;
  end

  // A beat of a client that this port does not serve is taken and dropped, so
  // a bad tag cannot stall the port. The bound checker flags it.
  assign beats.ready = target_served ? client_ready[target] : 1'b1;

endmodule
