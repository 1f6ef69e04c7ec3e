// Host port write side checker

module mbo_host_port_wr_sva
  import mbo_pkg::*;
  import mbo_host_port_pkg::*;
#(
    parameter int NUM_FUNCS = PF_FUNCS
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    settle_valid,
    input logic                    fate_in_ready,
    input logic    [MAX_FUNCS-1:0] cfg_bus_master_en,
    input logic    [  CLIENTS-1:0] client_aw_valid,
    input logic    [  CLIENTS-1:0] client_aw_ready,
    input mbo_ax_t [  CLIENTS-1:0] client_aw,
    input logic    [  CLIENTS-1:0] client_w_valid,
    input logic    [  CLIENTS-1:0] client_w_ready,
    input mbo_w_t  [  CLIENTS-1:0] client_w,
    input logic                    m_axi_awvalid,
    input logic                    m_axi_awready,
    input logic    [    HID_W-1:0] m_axi_awid,
    input logic    [  HADDR_W-1:0] m_axi_awaddr,
    input logic    [   HLEN_W-1:0] m_axi_awlen,
    input logic    [     FN_W-1:0] m_axi_awuser,
    input logic                    m_axi_wvalid,
    input logic                    m_axi_wready,
    input logic    [  HDATA_W-1:0] m_axi_wdata,
    input logic    [  HSTRB_W-1:0] m_axi_wstrb,
    input logic                    m_axi_wlast
);

  /* verilator lint_off SYNCASYNCNET */

  // Grants and sent bursts in flight, with room for the bursts that wait in the bus W register
  localparam int DEPTH = 2 * WSTEER_DEPTH;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int SIG_W = $bits(mbo_w_t);
  localparam int SKIP_MAX = 2;

  function automatic logic enabled_of(input logic [MAX_FUNCS-1:0] enables,
                                      input logic [FN_W-1:0] fn);
    return enables[(NUM_FUNCS>1)?fn : '0];
  endfunction

  function automatic logic [SIG_W-1:0] sig_step(input logic [SIG_W-1:0] sig, input mbo_w_t beat);
    return {sig[SIG_W-2:0], sig[SIG_W-1]} ^ beat;
  endfunction

  logic    [ CLIENTS-1:0] aw_taken;
  logic    [CLIENT_W-1:0] aw_index;
  mbo_ax_t                aw_ax;
  logic                   aw_push;
  logic                   aw_push_sent;
  logic    [ CLIENTS-1:0] w_taken;
  mbo_w_t                 w_beat;
  logic                   w_burst_end;
  logic                   offer_new;
  mbo_ax_t                offered_ax;
  logic    [   PTR_W-1:0] offer_match;
  logic                   offer_found;
  logic                   skipped_disabled;
  mbo_w_t                 bus_beat;
  logic                   bus_take;
  mbo_w_t                 late_beat;
  logic                   late_take;
  logic                   late_end;
  logic                   late_mid;
  logic                   lead_cancel;
  logic                   bus_target_issued;
  logic    [   SIG_W-1:0] bus_sig_end;
  logic    [ COUNT_W-1:0] fate_pop;

  // Grants in grant order, with whether each was sent or blocked at its grant
  logic    [CLIENT_W-1:0] grant_client      [DEPTH];
  logic                   grant_sent        [DEPTH];
  logic    [   PTR_W-1:0] grant_head;
  logic    [ COUNT_W-1:0] grant_count;
  logic    [   SIG_W-1:0] client_sig;

  // Sent grants whose AW has not yet gone on offer
  mbo_ax_t                wait_ax           [DEPTH];
  logic                   wait_disabled     [DEPTH];
  logic    [   PTR_W-1:0] wait_head;
  logic    [ COUNT_W-1:0] wait_count;

  // Fates of settled sent grants and signatures of their client bursts, both in grant order
  logic                   fate_issued       [DEPTH];
  logic    [   PTR_W-1:0] fate_head;
  logic    [ COUNT_W-1:0] fate_count;
  logic    [   SIG_W-1:0] burst_sig         [DEPTH];
  logic    [ COUNT_W-1:0] burst_count;

  // Bus side
  // Bursts are compared a cycle late, so the fate that an offer settles in the cycle of a
  // burst's end is recorded by then.
  logic                   axvalid_q;
  logic                   axready_q;
  logic    [ COUNT_W-1:0] aw_open;
  logic                   bus_mid;
  logic    [   SIG_W-1:0] bus_sig;

  // Decode the client handshakes
  always_comb begin
    aw_taken = client_aw_valid & client_aw_ready;
    aw_index = '0;
    for (int c = 0; c < CLIENTS; c++) begin
      if (aw_taken[c]) begin
        aw_index = CLIENT_W'(c);
      end
    end
  end

  assign aw_ax        = client_aw[aw_index];
  assign aw_push      = aw_taken != '0;
  assign aw_push_sent = aw_push && enabled_of(cfg_bus_master_en, aw_ax.fn);

  assign w_taken      = client_w_valid & client_w_ready;
  assign w_beat       = client_w[grant_client[grant_head]];
  assign w_burst_end  = (w_taken != '0) && w_beat.last;

  // Match a new AW offer to the oldest waiting grants
  // Grants passed over on the way were cancelled, so their function must have been disabled
  // at some cycle since the grant. Up to two cancels in a row are resolved in one offer.
  assign offer_new    = m_axi_awvalid && (!axvalid_q || axready_q);
  assign offered_ax   = '{id: m_axi_awid, addr: m_axi_awaddr, len: m_axi_awlen, fn: m_axi_awuser};

  always_comb begin
    offer_found      = 1'b0;
    offer_match      = '0;
    skipped_disabled = 1'b1;
    for (int s = 0; s <= SKIP_MAX; s++) begin
      if (!offer_found && COUNT_W'(s) < wait_count) begin
        if (wait_ax[wait_head+PTR_W'(s)] == offered_ax) begin
          offer_found = 1'b1;
          offer_match = PTR_W'(s);
        end else begin
          skipped_disabled = skipped_disabled && wait_disabled[wait_head+PTR_W'(s)];
        end
      end
    end
  end

  // Follow the bus W channel
  assign bus_beat          = '{data: m_axi_wdata, strb: m_axi_wstrb, last: m_axi_wlast};
  assign bus_take          = m_axi_wvalid && m_axi_wready;
  assign late_end          = late_take && late_beat.last;
  assign bus_sig_end       = sig_step(late_mid ? bus_sig : '0, late_beat);

  // Retire one cancelled head a cycle, and a second behind it when a bus burst ends
  assign lead_cancel       = fate_count != '0 && burst_count != '0 && !fate_issued[fate_head];
  assign bus_target_issued = fate_issued[fate_head+PTR_W'(lead_cancel)];
  assign fate_pop          = COUNT_W'(lead_cancel) + COUNT_W'(late_end);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_head  <= '0;
      grant_count <= '0;
      client_sig  <= '0;
      wait_head   <= '0;
      wait_count  <= '0;
      fate_head   <= '0;
      fate_count  <= '0;
      burst_count <= '0;
      axvalid_q   <= 1'b0;
      axready_q   <= 1'b0;
      aw_open     <= '0;
      bus_mid     <= 1'b0;
      bus_sig     <= '0;
      late_take   <= 1'b0;
      late_beat   <= '0;
      late_mid    <= 1'b0;
    end else begin
      axvalid_q   <= m_axi_awvalid;
      axready_q   <= m_axi_awready;

      // Record grants and follow their client bursts
      grant_count <= grant_count + COUNT_W'(aw_push) - COUNT_W'(w_burst_end);
      if (w_burst_end) begin
        grant_head <= grant_head + 1'b1;
        client_sig <= '0;
      end else if (w_taken != '0) begin
        client_sig <= sig_step(client_sig, w_beat);
      end

      // Resolve the fates of waiting grants at each new offer
      if (offer_new && offer_found) begin
        wait_head  <= wait_head + offer_match + 1'b1;
        wait_count <= wait_count + COUNT_W'(aw_push_sent) - COUNT_W'(offer_match) - 1'b1;
        fate_count <= fate_count + COUNT_W'(offer_match) + 1'b1 - fate_pop;
      end else begin
        wait_count <= wait_count + COUNT_W'(aw_push_sent);
        fate_count <= fate_count - fate_pop;
      end
      fate_head   <= fate_head + PTR_W'(fate_pop);
      burst_count <= burst_count + COUNT_W'(w_burst_end && grant_sent[grant_head]) - fate_pop;

      // Count AWs offered on the bus against bursts started there
      aw_open     <= aw_open + COUNT_W'(offer_new) - COUNT_W'(bus_take && !bus_mid);
      if (bus_take) begin
        bus_mid <= !m_axi_wlast;
      end

      // Follow the bus bursts a cycle late
      late_take <= bus_take;
      late_beat <= bus_beat;
      if (late_take) begin
        late_mid <= !late_beat.last;
        bus_sig  <= bus_sig_end;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_push) begin
      grant_client[grant_head+PTR_W'(grant_count)] <= aw_index;
      grant_sent[grant_head+PTR_W'(grant_count)]   <= aw_push_sent;
    end
    if (w_burst_end && grant_sent[grant_head]) begin
      burst_sig[fate_head+PTR_W'(burst_count)] <= sig_step(client_sig, w_beat);
    end
    for (int e = 0; e < DEPTH; e++) begin
      if (!enabled_of(cfg_bus_master_en, wait_ax[e].fn)) begin
        wait_disabled[e] <= 1'b1;
      end
    end
    if (aw_push_sent) begin
      wait_ax[wait_head+PTR_W'(wait_count)]       <= aw_ax;
      wait_disabled[wait_head+PTR_W'(wait_count)] <= 1'b0;
    end
    if (offer_new && offer_found) begin
      for (int s = 0; s <= SKIP_MAX; s++) begin
        if (PTR_W'(s) <= offer_match) begin
          fate_issued[fate_head+PTR_W'(fate_count)+PTR_W'(s)] <= PTR_W'(s) == offer_match;
        end
      end
    end
  end

  // The settle queue never fills, since it holds at most the steering FIFO's entries
  a_fate_room :
  assert property (@(posedge clk) disable iff (!rst_n) settle_valid |-> fate_in_ready)
  else $error("settle queue full");

  a_checker_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_count < COUNT_W'(DEPTH) && wait_count < COUNT_W'(DEPTH) &&
      fate_count < COUNT_W'(DEPTH))
  else $error("more write bursts in flight than the checker follows");

  // W beats are taken from the client of the oldest unfinished grant only
  a_w_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_taken != '0 |-> grant_count != '0 && w_taken == CLIENTS'(1) << grant_client[grant_head])
  else $error("W beat taken out of grant order");

  // Every new AW offer belongs to a waiting grant, and any grant passed over lost its enable
  a_aw_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      offer_new |-> offer_found && skipped_disabled)
  else $error("AW of ID %0d at %h matches no waiting grant", m_axi_awid, m_axi_awaddr);

  // A burst reaches the bus only once its AW is on offer and can no longer be cancelled
  a_fate_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !bus_mid |-> aw_open != '0 || offer_new)
  else $error("W beat on the bus ahead of its AW offer");

  // Bus bursts carry the client bursts of issued AWs, in grant order
  a_w_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
      late_end |-> fate_count > COUNT_W'(lead_cancel) && burst_count > COUNT_W'(lead_cancel) &&
      bus_target_issued && bus_sig_end == burst_sig[fate_head+PTR_W'(lead_cancel)])
  else $error("W burst on the bus is not the next issued client burst");

  /* verilator lint_on SYNCASYNCNET */

endmodule
