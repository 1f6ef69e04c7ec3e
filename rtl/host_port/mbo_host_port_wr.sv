// Host port write side

module mbo_host_port_wr
  import mbo_pkg::*;
  import mbo_host_port_pkg::*;
#(
    parameter int NUM_FUNCS = PF_FUNCS
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic         [  CLIENTS-1:0] client_aw_valid,
    output logic         [  CLIENTS-1:0] client_aw_ready,
    input  mbo_ax_t      [  CLIENTS-1:0] client_aw,
    input  logic         [  CLIENTS-1:0] client_w_valid,
    output logic         [  CLIENTS-1:0] client_w_ready,
    input  mbo_w_t       [  CLIENTS-1:0] client_w,
    output logic         [  CLIENTS-1:0] client_b_valid,
    output mbo_b_t       [  CLIENTS-1:0] client_b,
    output logic                         m_axi_awvalid,
    input  logic                         m_axi_awready,
    output logic         [    HID_W-1:0] m_axi_awid,
    output logic         [  HADDR_W-1:0] m_axi_awaddr,
    output logic         [   HLEN_W-1:0] m_axi_awlen,
    output logic         [          2:0] m_axi_awsize,
    output logic         [          1:0] m_axi_awburst,
    output logic         [     FN_W-1:0] m_axi_awuser,
    output logic                         m_axi_wvalid,
    input  logic                         m_axi_wready,
    output logic         [  HDATA_W-1:0] m_axi_wdata,
    output logic         [  HSTRB_W-1:0] m_axi_wstrb,
    output logic                         m_axi_wlast,
    input  logic                         m_axi_bvalid,
    output logic                         m_axi_bready,
    input  logic         [    HID_W-1:0] m_axi_bid,
    input  logic         [          1:0] m_axi_bresp,
    input  logic         [MAX_FUNCS-1:0] cfg_bus_master_en,
    input  logic         [MAX_FUNCS-1:0] bus_master_en_next,
    output logic         [MAX_FUNCS-1:0] wr_fn_idle,
    output logic                         wr_err_valid,
    input  logic                         wr_err_ready,
    output mbo_err_rec_t                 wr_err_record
);

  localparam int BLOCKED_COUNT_W = $clog2(BLOCKED_DEPTH + 1);

  logic                  [              CLIENT_W-1:0] aw_grant_index;
  logic                                               aw_take;
  logic                                               aw_block;
  logic                                               aw_queue_block;
  logic                  [                 HID_W-1:0] aw_queue_id;
  logic                  [                HLEN_W-1:0] unused_aw_queue_len;
  logic                  [                  FN_W-1:0] aw_queue_fn;
  logic                                               unused_aw_queue_stopped;
  logic                                               aw_commit;
  logic                                               unused_aw_held_commit;
  logic                                               aw_settle_valid;
  logic                                               aw_settle_cancel;
  logic                                               aw_settle_committed;
  logic                                               fate_in_valid;
  logic                                               fate_valid;
  logic                                               fate_out_cancel;
  logic                                               fate_cancel;
  logic                                               w_commit_mid;
  logic                                               head_drop;
  logic                  [$clog2(WSTEER_DEPTH+1)-1:0] unused_fate_count;
  logic                                               unused_fate_ready;
  logic                  [               NUM_IDS-1:0] id_empty;
  mbo_hport_wsteer_t                                  wsteer_in;
  logic                                               wsteer_in_ready;
  logic                                               wsteer_out_valid;
  mbo_hport_wsteer_t                                  wsteer_head;
  logic                                               w_open;
  mbo_w_t                                             w_pick;
  logic                                               w_move;
  logic                                               w_slice_ready;
  mbo_w_t                                             w_slice_out;
  logic                  [       BLOCKED_COUNT_W-1:0] dropped_bursts;
  logic                                               blocked_in_ready;
  logic                                               blocked_out_valid;
  mbo_hport_blocked_wr_t                              blocked_in;
  mbo_hport_blocked_wr_t                              blocked_head;
  logic                  [               CLIENTS-1:0] real_hit;
  logic                  [              CLIENT_W-1:0] head_client;
  logic                                               internal_go;
  logic                  [               CLIENTS-1:0] b_valid_s1;
  logic                  [                 HID_W-1:0] b_id_s1                 [CLIENTS];
  logic                  [                       1:0] b_resp_s1               [CLIENTS];
  logic                  [       BLOCKED_COUNT_W-1:0] unused_blocked_count;
  logic                  [$clog2(WSTEER_DEPTH+1)-1:0] unused_wsteer_count;

  // Issue write addresses and count the writes
  mbo_host_port_addr #(
      .NUM_FUNCS (NUM_FUNCS),
      .HELD_DEPTH(WR_HELD_DEPTH),
      .COMMITS   (1'b1)
  ) u_addr (
      .clk               (clk),
      .rst_n             (rst_n),
      .client_valid      (client_aw_valid),
      .client_ready      (client_aw_ready),
      .client_ax         (client_aw),
      .cfg_bus_master_en (cfg_bus_master_en),
      .bus_master_en_next(bus_master_en_next),
      .id_stopped        ('0),
      .send_room         (wsteer_in_ready),
      .block_ready       (wsteer_in_ready && blocked_in_ready),
      .cancel_room       (blocked_in_ready),
      .take              (aw_take),
      .block             (aw_block),
      .grant_index       (aw_grant_index),
      .queue_block       (aw_queue_block),
      .queue_id          (aw_queue_id),
      .queue_len         (unused_aw_queue_len),
      .queue_fn          (aw_queue_fn),
      .queue_stopped     (unused_aw_queue_stopped),
      .commit            (aw_commit),
      .held_commit       (unused_aw_held_commit),
      .settle_valid      (aw_settle_valid),
      .settle_cancel     (aw_settle_cancel),
      .settle_committed  (aw_settle_committed),
      .m_axi_axvalid     (m_axi_awvalid),
      .m_axi_axready     (m_axi_awready),
      .m_axi_axid        (m_axi_awid),
      .m_axi_axaddr      (m_axi_awaddr),
      .m_axi_axlen       (m_axi_awlen),
      .m_axi_axsize      (m_axi_awsize),
      .m_axi_axburst     (m_axi_awburst),
      .m_axi_axuser      (m_axi_awuser),
      .resp_valid        (m_axi_bvalid),
      .resp_id           (m_axi_bid),
      .resp_done         (1'b1),
      .resp_ready        (m_axi_bready),
      .real_hit          (real_hit),
      .unblock_valid     (internal_go),
      .unblock_id        (blocked_head.id),
      .unblock_fn        (blocked_head.fn),
      .id_empty          (id_empty),
      .fn_idle           (wr_fn_idle),
      .err_valid         (wr_err_valid),
      .err_ready         (wr_err_ready),
      .err_record        (wr_err_record)
  );

  // Steer W bursts in grant order
  assign wsteer_in = '{client: aw_grant_index, drop: aw_block};

  mbo_fifo #(
      .WIDTH($bits(mbo_hport_wsteer_t)),
      .DEPTH(WSTEER_DEPTH)
  ) u_wsteer (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_take),
      .in_ready (wsteer_in_ready),
      .in_data  (wsteer_in),
      .out_valid(wsteer_out_valid),
      .out_ready(w_move && w_pick.last),
      .out_data (wsteer_head),
      .count    (unused_wsteer_count)
  );

  // Settle each sent burst that was not committed as issued or cancelled
  // Such AWs settle in grant order and their bursts leave in the same order, so the head of
  // this queue belongs to the oldest such burst whose beats have not all been taken. The queue
  // holds no more entries than the steering FIFO.
  assign fate_in_valid = aw_settle_valid && !aw_settle_committed;

  mbo_fifo #(
      .WIDTH(1),
      .DEPTH(WSTEER_DEPTH)
  ) u_fate (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fate_in_valid),
      .in_ready (unused_fate_ready),
      .in_data  (aw_settle_cancel),
      .out_valid(fate_valid),
      .out_ready(w_move && w_pick.last && !wsteer_head.drop && !w_commit_mid),
      .out_data (fate_out_cancel),
      .count    (unused_fate_count)
  );

  // Open every burst without waiting for AWREADY
  // A sent burst whose AW has not settled when its first beat is taken commits that AW, which
  // then goes on offer whatever its function's enable. A burst with a settle entry follows it,
  // and a cancelled one is dropped like a blocked one.
  assign fate_cancel = fate_valid && !w_commit_mid && fate_out_cancel;
  assign head_drop   = wsteer_head.drop || fate_cancel;
  assign w_open      = wsteer_out_valid && (head_drop || w_slice_ready);
  assign w_pick      = client_w[wsteer_head.client];
  assign w_move      = w_open && client_w_valid[wsteer_head.client];
  assign aw_commit   = w_move && !wsteer_head.drop && !w_commit_mid && !fate_valid;

  // Follow a committed burst to its last beat
  // Settle entries behind it belong to later bursts.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_commit_mid <= 1'b0;
    end else if (w_move) begin
      w_commit_mid <= (aw_commit || w_commit_mid) && !w_pick.last;
    end
  end

  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      client_w_ready[c] = w_open && (wsteer_head.client == CLIENT_W'(c));
    end
  end

  // Count dropped bursts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_bursts <= '0;
    end else if ((w_move && head_drop && w_pick.last) != internal_go) begin
      dropped_bursts <= internal_go ? dropped_bursts - 1'b1 : dropped_bursts + 1'b1;
    end
  end

  // Register the AXI write data
  mbo_skid #(
      .WIDTH($bits(mbo_w_t))
  ) u_w_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w_move && !head_drop),
      .in_ready (w_slice_ready),
      .in_data  (w_pick),
      .out_valid(m_axi_wvalid),
      .out_ready(m_axi_wready),
      .out_data (w_slice_out)
  );

  assign m_axi_wdata = w_slice_out.data;
  assign m_axi_wstrb = w_slice_out.strb;
  assign m_axi_wlast = w_slice_out.last;

  // Queue blocked writes
  assign blocked_in  = '{id: aw_queue_id, fn: aw_queue_fn};

  mbo_fifo #(
      .WIDTH($bits(mbo_hport_blocked_wr_t)),
      .DEPTH(BLOCKED_DEPTH)
  ) u_blocked (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_queue_block),
      .in_ready (blocked_in_ready),
      .in_data  (blocked_in),
      .out_valid(blocked_out_valid),
      .out_ready(internal_go),
      .out_data (blocked_head),
      .count    (unused_blocked_count)
  );

  // Pick the response for each client
  // A blocked write answers only after its W beats were dropped. Dropped bursts finish in
  // grant order, so a nonzero count means the head of the blocked queue is done.
  assign head_client = client_of(blocked_head.id);
  assign internal_go = blocked_out_valid && (dropped_bursts != '0) && id_empty[blocked_head.id]
      && !real_hit[head_client];

  // Register the routed responses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_s1 <= '0;
    end else begin
      for (int c = 0; c < CLIENTS; c++) begin
        b_valid_s1[c] <= real_hit[c] || (internal_go && head_client == CLIENT_W'(c));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CLIENTS; c++) begin
      if (real_hit[c]) begin
        b_id_s1[c]   <= m_axi_bid;
        b_resp_s1[c] <= m_axi_bresp;
      end else if (internal_go && head_client == CLIENT_W'(c)) begin
        b_id_s1[c]   <= blocked_head.id;
        b_resp_s1[c] <= RESP_SLVERR;
      end
    end
  end

  for (genvar c = 0; c < CLIENTS; c++) begin : g_b
    assign client_b_valid[c] = b_valid_s1[c];
    assign client_b[c]       = '{id: b_id_s1[c], resp: b_resp_s1[c]};
  end

endmodule
