// Host port address grant checker

module mbo_host_port_grant_sva
  import mbo_pkg::*;
  import mbo_host_port_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic    [ CLIENTS-1:0] client_valid,
    input mbo_ax_t [ CLIENTS-1:0] client_ax,
    input logic    [ CLIENTS-1:0] client_ready,
    input logic    [ CLIENTS-1:0] grant,
    input logic                   take,
    input logic    [CLIENT_W-1:0] grant_index
);

  /* verilator lint_off SYNCASYNCNET */

  // The address select must name the client whose ready is high
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(client_ready))
  else $error("more than one client granted");

  a_take_granted :
  assert property (@(posedge clk) disable iff (!rst_n) take == (client_ready != '0))
  else $error("take differs from the grant");

  a_index_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> grant_index < CLIENT_W'(CLIENTS) && client_ready[grant_index])
  else $error("address select %0d differs from the grant %b", grant_index, client_ready);

  // The ready copy grants as the arbiter does
  a_ready_copy :
  assert property (@(posedge clk) disable iff (!rst_n) client_ready == grant)
  else $error("ready %b differs from the grant %b", client_ready, grant);

  // The registered enables rely on every client holding its address until it is taken
  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    a_address_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        client_valid[c] && !client_ready[c] |=> !client_valid[c] || $stable(
        client_ax[c]
    ))
    else $error("client %0d changed its address before it was taken", c);
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule
