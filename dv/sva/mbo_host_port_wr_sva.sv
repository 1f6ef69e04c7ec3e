// Host port write side checker

module mbo_host_port_wr_sva
  import mbo_pkg::*;
  import mbo_host_port_pkg::*;
#(
    parameter int NUM_FUNCS = PF_FUNCS
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    fate_in_valid,
    input logic                    fate_in_ready,
    input logic                    settle_valid,
    input logic                    settle_cancel,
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

  // Grants in flight, and sent grants from the grant to the end of their bus burst
  localparam int DEPTH = 2 * WSTEER_DEPTH;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int SIG_W = $bits(mbo_w_t);

  typedef enum logic [1:0] {
    FATE_OPEN,
    FATE_ISSUED,
    FATE_CANCELLED
  } fate_t;

  function automatic logic enabled_of(input logic [MAX_FUNCS-1:0] enables,
                                      input logic [FN_W-1:0] fn);
    return enables[(NUM_FUNCS>1)?fn : '0];
  endfunction

  function automatic logic [SIG_W-1:0] sig_step(input logic [SIG_W-1:0] sig, input mbo_w_t beat);
    return {sig[SIG_W-2:0], sig[SIG_W-1]} ^ beat;
  endfunction

  logic        [  CLIENTS-1:0] aw_taken;
  logic        [ CLIENT_W-1:0] aw_index;
  mbo_ax_t                     aw_ax;
  logic                        aw_push;
  logic                        aw_push_sent;
  logic        [  CLIENTS-1:0] w_taken;
  mbo_w_t                      w_beat;
  logic                        w_burst_end;
  logic                        w_head_sent;
  logic                        w_head_waits;
  logic                        offer_new;
  mbo_ax_t                     offered_ax;
  logic                        cancel_now;
  int unsigned                 cancel_seq;
  logic                        cancel_disabled;
  logic                        cancel_begun;
  mbo_w_t                      bus_beat;
  logic                        bus_take;
  logic                        bus_end;
  logic        [    SIG_W-1:0] bus_sig_end;
  int unsigned                 bus_target;
  logic                        bus_found;
  int unsigned                 oldest_seq;

  // Grants in grant order, with whether each was sent at its grant
  logic        [ CLIENT_W-1:0] grant_client    [DEPTH];
  logic                        grant_sent      [DEPTH];
  logic        [    PTR_W-1:0] grant_head;
  logic        [  COUNT_W-1:0] grant_count;
  logic        [    SIG_W-1:0] client_sig;

  // Sent grants by sequence number
  mbo_ax_t                     sent_ax         [DEPTH];
  logic                        sent_disabled   [DEPTH];
  logic                        sent_begun      [DEPTH];
  fate_t                       sent_fate       [DEPTH];
  logic        [    SIG_W-1:0] sent_sig        [DEPTH];
  logic                        sent_sig_done   [DEPTH];
  int unsigned                 sent_tail;
  int unsigned                 wait_seq;
  int unsigned                 client_seq;
  int unsigned                 bus_seq;

  // Bus side
  logic        [MAX_FUNCS-1:0] enables_q;
  logic                        axvalid_q;
  logic                        axready_q;
  logic                        bus_mid;
  logic        [    SIG_W-1:0] bus_sig;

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

  assign aw_ax = client_aw[aw_index];
  assign aw_push = aw_taken != '0;
  assign aw_push_sent = aw_push && enabled_of(cfg_bus_master_en, aw_ax.fn);

  assign w_taken = client_w_valid & client_w_ready;
  assign w_beat = client_w[grant_client[grant_head]];
  assign w_burst_end = (w_taken != '0) && w_beat.last;
  assign w_head_sent = grant_count != '0 && grant_sent[grant_head];
  assign w_head_waits = grant_count != '0 && client_w_valid[grant_client[grant_head]] &&
      w_taken == '0;

  // Spot new AW offers and cancels of waiting grants
  // An AW offered now left the held entries in the last cycle, so a cancel in this cycle takes
  // the grant behind it.
  assign offer_new = m_axi_awvalid && (!axvalid_q || axready_q);
  assign offered_ax = '{id: m_axi_awid, addr: m_axi_awaddr, len: m_axi_awlen, fn: m_axi_awuser};
  assign cancel_now = settle_valid && settle_cancel;
  assign cancel_seq = wait_seq + 32'(offer_new);
  assign cancel_disabled = sent_disabled[PTR_W'(cancel_seq)] || !enabled_of(
      cfg_bus_master_en, sent_ax[PTR_W'(cancel_seq)].fn
  );
  assign cancel_begun = sent_begun[PTR_W'(cancel_seq)] ||
      (client_seq == cancel_seq && w_head_sent && w_taken != '0);

  // Follow the bus W channel
  // The burst on the bus belongs to the oldest sent grant that was not cancelled.
  assign bus_beat = '{data: m_axi_wdata, strb: m_axi_wstrb, last: m_axi_wlast};
  assign bus_take = m_axi_wvalid && m_axi_wready;
  assign bus_end = bus_take && m_axi_wlast;
  assign bus_sig_end = sig_step(bus_mid ? bus_sig : '0, bus_beat);

  always_comb begin
    bus_target = bus_seq;
    bus_found  = 1'b0;
    for (int k = 0; k < DEPTH; k++) begin
      if (!bus_found && bus_seq + 32'(k) < sent_tail) begin
        if (sent_fate[PTR_W'(bus_seq+32'(k))] != FATE_CANCELLED) begin
          bus_target = bus_seq + 32'(k);
          bus_found  = 1'b1;
        end
      end
    end
  end

  always_comb begin
    oldest_seq = wait_seq;
    if (client_seq < oldest_seq) oldest_seq = client_seq;
    if (bus_seq < oldest_seq) oldest_seq = bus_seq;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_head  <= '0;
      grant_count <= '0;
      client_sig  <= '0;
      sent_tail   <= 0;
      wait_seq    <= 0;
      client_seq  <= 0;
      bus_seq     <= 0;
      enables_q   <= '0;
      axvalid_q   <= 1'b0;
      axready_q   <= 1'b0;
      bus_mid     <= 1'b0;
      bus_sig     <= '0;
    end else begin
      enables_q   <= cfg_bus_master_en;
      axvalid_q   <= m_axi_awvalid;
      axready_q   <= m_axi_awready;

      // Record grants and follow their client bursts
      grant_count <= grant_count + COUNT_W'(aw_push) - COUNT_W'(w_burst_end);
      sent_tail   <= sent_tail + 32'(aw_push_sent);
      if (w_burst_end) begin
        grant_head <= grant_head + 1'b1;
        client_sig <= '0;
        client_seq <= client_seq + 32'(grant_sent[grant_head]);
      end else if (w_taken != '0) begin
        client_sig <= sig_step(client_sig, w_beat);
      end

      // Settle waiting grants at offers and cancels
      wait_seq <= wait_seq + 32'(offer_new) + 32'(cancel_now);

      // Retire bus bursts
      if (bus_take) begin
        bus_mid <= !m_axi_wlast;
        bus_sig <= bus_sig_end;
      end
      if (bus_end) begin
        bus_seq <= bus_target + 1;
      end else if (bus_seq < sent_tail && sent_fate[PTR_W'(bus_seq)] == FATE_CANCELLED) begin
        bus_seq <= bus_seq + 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_push) begin
      grant_client[grant_head+PTR_W'(grant_count)] <= aw_index;
      grant_sent[grant_head+PTR_W'(grant_count)]   <= aw_push_sent;
    end
    for (int e = 0; e < DEPTH; e++) begin
      if (!enabled_of(cfg_bus_master_en, sent_ax[e].fn)) begin
        sent_disabled[e] <= 1'b1;
      end
    end
    if (w_taken != '0 && w_head_sent) begin
      sent_begun[PTR_W'(client_seq)] <= 1'b1;
    end
    if (w_burst_end && grant_sent[grant_head]) begin
      sent_sig[PTR_W'(client_seq)]      <= sig_step(client_sig, w_beat);
      sent_sig_done[PTR_W'(client_seq)] <= 1'b1;
    end
    if (offer_new) begin
      sent_fate[PTR_W'(wait_seq)] <= FATE_ISSUED;
    end
    if (cancel_now) begin
      sent_fate[PTR_W'(cancel_seq)] <= FATE_CANCELLED;
    end
    if (aw_push_sent) begin
      sent_ax[PTR_W'(sent_tail)]       <= aw_ax;
      sent_disabled[PTR_W'(sent_tail)] <= 1'b0;
      sent_begun[PTR_W'(sent_tail)]    <= 1'b0;
      sent_fate[PTR_W'(sent_tail)]     <= FATE_OPEN;
      sent_sig_done[PTR_W'(sent_tail)] <= 1'b0;
    end
  end

  // The settle queue never fills, since it holds at most the steering FIFO's entries
  a_fate_room :
  assert property (@(posedge clk) disable iff (!rst_n) fate_in_valid |-> fate_in_ready)
  else $error("settle queue full");

  a_checker_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_count < COUNT_W'(DEPTH) && sent_tail - oldest_seq < DEPTH)
  else $error("more write bursts in flight than the checker follows");

  // W beats are taken from the client of the oldest unfinished grant only
  a_w_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_taken != '0 |-> grant_count != '0 && w_taken == CLIENTS'(1) << grant_client[grant_head])
  else $error("W beat taken out of grant order");

  // A W beat never waits for an AW handshake, so with WREADY high it is taken a cycle later
  a_w_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n) w_head_waits && m_axi_wready |=> !w_head_waits)
  else $error("W beat of client %0d held while WREADY was high", grant_client[grant_head]);

  // Every new AW offer is the oldest waiting sent grant, and one of a disabled function has begun
  // its W beats
  a_aw_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      offer_new |-> wait_seq < sent_tail && sent_ax[PTR_W'(wait_seq)] == offered_ax)
  else $error("AW of ID %0d at %h is not the oldest waiting grant", m_axi_awid, m_axi_awaddr);

  a_offer_committed :
  assert property (@(posedge clk) disable iff (!rst_n) offer_new && !enabled_of(
      enables_q, m_axi_awuser
  ) |-> sent_begun[PTR_W'(wait_seq)])
  else $error("AW of ID %0d offered without its bus master enable or begun W beats", m_axi_awid);

  // Only a waiting grant whose function lost its enable and whose beats have not begun is
  // cancelled
  a_cancel_unbegun :
  assert property (@(posedge clk) disable iff (!rst_n)
      cancel_now |-> cancel_seq < sent_tail && cancel_disabled && !cancel_begun)
  else
    $error(
        "write of ID %0d cancelled after its W beats began or with its enable set",
        sent_ax[PTR_W'(cancel_seq)].id
    );

  // A burst reaches the bus only for a grant whose AW can no longer be cancelled
  a_fate_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !bus_mid |-> bus_found &&
      (sent_fate[PTR_W'(bus_target)] == FATE_ISSUED || sent_begun[PTR_W'(bus_target)]))
  else $error("W beat on the bus ahead of an AW that can still be cancelled");

  // Bus bursts carry the client bursts of uncancelled sent grants, in grant order
  a_w_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
      bus_end |-> bus_found && sent_sig_done[PTR_W'(bus_target)] &&
      bus_sig_end == sent_sig[PTR_W'(bus_target)])
  else $error("W burst on the bus is not the next issued client burst");

  /* verilator lint_on SYNCASYNCNET */

endmodule
