// Host port checker

module mbo_host_port_sva
  import mbo_pkg::*;
  import mbo_host_port_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic    [CLIENTS-1:0] client_ar_valid,
    input mbo_ax_t [CLIENTS-1:0] client_ar,
    input logic    [CLIENTS-1:0] client_aw_valid,
    input logic    [CLIENTS-1:0] client_aw_ready,
    input mbo_ax_t [CLIENTS-1:0] client_aw,
    input logic    [CLIENTS-1:0] client_w_valid,
    input logic    [CLIENTS-1:0] client_w_ready,
    input mbo_w_t  [CLIENTS-1:0] client_w,
    input logic                  m_axi_awvalid,
    input logic                  m_axi_awready,
    input logic    [  HID_W-1:0] m_axi_awid,
    input logic    [ HLEN_W-1:0] m_axi_awlen,
    input logic    [        2:0] m_axi_awsize,
    input logic    [        1:0] m_axi_awburst,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    input logic                  m_axi_wlast,
    input logic                  m_axi_bvalid,
    input logic                  m_axi_bready,
    input logic    [  HID_W-1:0] m_axi_bid,
    input logic                  m_axi_arvalid,
    input logic                  m_axi_arready,
    input logic    [  HID_W-1:0] m_axi_arid,
    input logic    [        2:0] m_axi_arsize,
    input logic    [        1:0] m_axi_arburst,
    input logic                  m_axi_rvalid,
    input logic                  m_axi_rready,
    input logic    [  HID_W-1:0] m_axi_rid,
    input logic                  m_axi_rlast
);

  localparam int MODEL_DEPTH = 64;
  localparam int MODEL_PTR_W = $clog2(MODEL_DEPTH);
  localparam int MODEL_COUNT_W = 16;

  logic [       HLEN_W-1:0] len_queue     [MODEL_DEPTH];
  logic [  MODEL_PTR_W-1:0] len_write;
  logic [  MODEL_PTR_W-1:0] len_read;
  int                       aw_ahead;
  logic [       HLEN_W-1:0] w_beat;
  logic                     w_mid;
  logic [MODEL_COUNT_W-1:0] client_bursts [    CLIENTS];
  logic [MODEL_COUNT_W-1:0] rd_outstanding[    NUM_IDS];
  logic [MODEL_COUNT_W-1:0] wr_outstanding[    NUM_IDS];
  logic                     aw_fire;
  logic                     aw_offer;
  logic                     aw_open_q;
  logic                     w_len_known;
  logic [       HLEN_W-1:0] w_head_len;
  logic                     w_fire;
  logic                     w_end;
  logic                     len_push;
  logic                     len_pop;
  logic [       HLEN_W-1:0] len_in;
  int                       w_lead;
  logic                     ar_fire;
  logic                     r_fire;
  logic                     b_fire;

  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign aw_offer = m_axi_awvalid && !aw_open_q;
  assign w_fire = m_axi_wvalid && m_axi_wready;
  assign w_end = w_fire && m_axi_wlast;
  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_fire = m_axi_rvalid && m_axi_rready;
  assign b_fire = m_axi_bvalid && m_axi_bready;

  // Pair AW offers with bus W bursts in order
  // W bursts can run ahead of their AW offers, so the queue holds the lengths of whichever side
  // is ahead: AW lengths while aw_ahead is positive, finished W burst lengths while it is
  // negative.
  assign w_len_known = aw_ahead > 0 || (aw_ahead == 0 && aw_offer);
  assign w_head_len = (aw_ahead > 0) ? len_queue[len_read] : m_axi_awlen;
  assign len_push = (aw_offer && aw_ahead >= 0 && !(aw_ahead == 0 && w_end)) ||
      (w_end && aw_ahead <= 0 && !(aw_ahead == 0 && aw_offer));
  assign len_pop = (aw_offer && aw_ahead < 0) || (w_end && aw_ahead > 0);
  assign len_in = (aw_offer && aw_ahead >= 0) ? m_axi_awlen : w_beat;
  assign w_lead = int'((w_mid || m_axi_wvalid) && !w_len_known) - aw_ahead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open_q <= 1'b0;
      len_write <= '0;
      len_read  <= '0;
      aw_ahead  <= 0;
      w_beat    <= '0;
      w_mid     <= 1'b0;
    end else begin
      aw_open_q <= m_axi_awvalid && !m_axi_awready;
      if (len_push) begin
        len_write <= len_write + 1'b1;
      end
      if (len_pop) begin
        len_read <= len_read + 1'b1;
      end
      aw_ahead <= aw_ahead + int'(aw_offer) - int'(w_end);
      if (w_fire) begin
        w_beat <= m_axi_wlast ? '0 : w_beat + 1'b1;
        w_mid  <= !m_axi_wlast;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (len_push) begin
      len_queue[len_write] <= len_in;
    end
  end

  // Model granted bursts per client and accesses per ID
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CLIENTS; c++) begin
        client_bursts[c] <= '0;
      end
      for (int id = 0; id < NUM_IDS; id++) begin
        rd_outstanding[id] <= '0;
        wr_outstanding[id] <= '0;
      end
    end else begin
      for (int c = 0; c < CLIENTS; c++) begin
        client_bursts[c] <= client_bursts[c]
            + MODEL_COUNT_W'(client_aw_valid[c] && client_aw_ready[c])
            - MODEL_COUNT_W'(client_w_valid[c] && client_w_ready[c] && client_w[c].last);
      end
      for (int id = 0; id < NUM_IDS; id++) begin
        rd_outstanding[id] <= rd_outstanding[id]
            + MODEL_COUNT_W'(ar_fire && m_axi_arid == HID_W'(id))
            - MODEL_COUNT_W'(r_fire && m_axi_rlast && m_axi_rid == HID_W'(id));
        wr_outstanding[id] <= wr_outstanding[id]
            + MODEL_COUNT_W'(aw_fire && m_axi_awid == HID_W'(id))
            - MODEL_COUNT_W'(b_fire && m_axi_bid == HID_W'(id));
      end
    end
  end

  // Waive the mixed reset warning in checkers. The disable iff clause samples rst_n,
  // which the linter reports against the asynchronous reset of the design flops.
  /* verilator lint_off SYNCASYNCNET */

  // Fixed burst attributes
  a_ar_attributes :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> (m_axi_arsize == HSIZE_BEAT) && (m_axi_arburst == BURST_INCR))
  else $error("AR size or burst type wrong");

  a_aw_attributes :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> (m_axi_awsize == HSIZE_BEAT) && (m_axi_awburst == BURST_INCR))
  else $error("AW size or burst type wrong");

  // Response channels stay ready once raised
  a_rready_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rready |=> m_axi_rready)
  else $error("RREADY dropped");

  a_bready_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bready |=> m_axi_bready)
  else $error("BREADY dropped");

  // W bursts run ahead of their AW offers by no more than the held AW entries
  a_w_lead :
  assert property (@(posedge clk) disable iff (!rst_n) w_lead <= WR_HELD_DEPTH)
  else $error("%0d W bursts ahead of their AW offers", w_lead);

  // Every W burst has the length of its AW, whichever of the two comes first
  a_wlast_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && w_len_known |-> m_axi_wlast == (w_beat == w_head_len))
  else $error("WLAST does not match AWLEN");

  a_awlen_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_offer && aw_ahead < 0 |-> m_axi_awlen == len_queue[len_read])
  else $error("AWLEN %0d does not match its W burst, which came first", m_axi_awlen);

  a_aw_model_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_ahead < MODEL_DEPTH && -aw_ahead < MODEL_DEPTH)
  else $error("AW length model full");

  // Clients send W only for granted AWs
  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    a_client_w_granted :
    assert property (@(posedge clk) disable iff (!rst_n)
        client_w_valid[c] && client_w_ready[c] |-> client_bursts[c] != '0)
    else $error("W beat accepted from client %0d without a granted AW", c);

    a_client_ar_range :
    assert property (@(posedge clk) disable iff (!rst_n) client_ar_valid[c] |-> client_of(
        client_ar[c].id
    ) == CLIENT_W'(c))
    else $error("AR ID of client %0d outside its range", c);

    a_client_aw_range :
    assert property (@(posedge clk) disable iff (!rst_n) client_aw_valid[c] |-> client_of(
        client_aw[c].id
    ) == CLIENT_W'(c))
    else $error("AW ID of client %0d outside its range", c);
  end

  // Responses only for outstanding IDs
  a_r_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> rd_outstanding[m_axi_rid] != '0)
  else $error("R beat for ID %0d with no read outstanding", m_axi_rid);

  a_b_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> wr_outstanding[m_axi_bid] != '0)
  else $error("B for ID %0d with no write outstanding", m_axi_bid);

  /* verilator lint_on SYNCASYNCNET */

endmodule
