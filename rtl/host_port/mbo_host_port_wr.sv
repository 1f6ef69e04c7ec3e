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
    output logic         [MAX_FUNCS-1:0] wr_fn_idle,
    output logic                         wr_err_valid,
    input  logic                         wr_err_ready,
    output mbo_err_rec_t                 wr_err_record
);

  localparam int BLOCKED_COUNT_W = $clog2(BLOCKED_DEPTH + 1);

  logic                  [              CLIENT_W-1:0] aw_grant_index;
  logic                                               aw_take;
  logic                                               aw_send;
  logic                                               aw_block;
  mbo_ax_t                                            aw_pick;
  logic                                               aw_slice_ready;
  mbo_ax_t                                            aw_slice_out;
  logic                                               aw_handshake;
  logic                  [           AW_CREDIT_W-1:0] aw_credit;
  logic                  [               NUM_IDS-1:0] id_full;
  logic                  [               NUM_IDS-1:0] id_empty;
  mbo_hport_wsteer_t                                  wsteer_in;
  logic                                               wsteer_in_ready;
  logic                                               wsteer_out_valid;
  mbo_hport_wsteer_t                                  wsteer_head;
  logic                                               w_started;
  logic                                               w_real_open;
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
  logic                  [                 HID_W-1:0] b_id_s1              [CLIENTS];
  logic                  [                       1:0] b_resp_s1            [CLIENTS];
  logic                                               real_done_s1;
  logic                  [                 HID_W-1:0] real_id_s1;
  logic                  [                  FN_W-1:0] real_fn_s1;
  logic                                               internal_done_s1;
  logic                  [                  FN_W-1:0] internal_fn_s1;
  logic                                               bready;
  logic                  [       BLOCKED_COUNT_W-1:0] unused_blocked_count;
  logic                  [$clog2(WSTEER_DEPTH+1)-1:0] unused_wsteer_count;

  // Grant client addresses and answer blocked ones
  mbo_host_port_grant #(
      .NUM_FUNCS(NUM_FUNCS)
  ) u_grant (
      .clk              (clk),
      .rst_n            (rst_n),
      .client_valid     (client_aw_valid),
      .client_ready     (client_aw_ready),
      .client_ax        (client_aw),
      .cfg_bus_master_en(cfg_bus_master_en),
      .send_ready       (wsteer_in_ready && aw_slice_ready),
      .block_ready      (wsteer_in_ready && blocked_in_ready),
      .id_full          (id_full),
      .unblock_valid    (internal_go),
      .unblock_id       (blocked_head.id),
      .take             (aw_take),
      .send             (aw_send),
      .block            (aw_block),
      .grant_index      (aw_grant_index),
      .pick             (aw_pick),
      .err_valid        (wr_err_valid),
      .err_ready        (wr_err_ready),
      .err_record       (wr_err_record)
  );

  // Register the AXI write address
  mbo_skid #(
      .WIDTH($bits(mbo_ax_t))
  ) u_aw_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_send),
      .in_ready (aw_slice_ready),
      .in_data  (aw_pick),
      .out_valid(m_axi_awvalid),
      .out_ready(m_axi_awready),
      .out_data (aw_slice_out)
  );

  assign m_axi_awid    = aw_slice_out.id;
  assign m_axi_awaddr  = aw_slice_out.addr;
  assign m_axi_awlen   = aw_slice_out.len;
  assign m_axi_awsize  = HSIZE_BEAT;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awuser  = aw_slice_out.fn;
  assign aw_handshake  = m_axi_awvalid && m_axi_awready;

  // Track real writes per ID
  mbo_host_port_ids #(
      .NUM_FUNCS(NUM_FUNCS)
  ) u_ids (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(aw_send),
      .push_id   (aw_pick.id),
      .push_fn   (aw_pick.fn),
      .pop_valid (real_done_s1),
      .pop_id    (real_id_s1),
      .pop_fn    (real_fn_s1),
      .id_full   (id_full),
      .id_empty  (id_empty)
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

  // Open a real burst only after its AW left on the bus
  // Every granted real AW is counted at its AXI handshake and consumed by the first beat of
  // its burst, so the credit says whether the head burst's address is already out.
  assign w_real_open = w_slice_ready && (w_started || (aw_credit != '0));
  assign w_open      = wsteer_out_valid && (wsteer_head.drop || w_real_open);
  assign w_pick      = client_w[wsteer_head.client];
  assign w_move      = w_open && client_w_valid[wsteer_head.client];

  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      client_w_ready[c] = w_open && (wsteer_head.client == CLIENT_W'(c));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_started      <= 1'b0;
      aw_credit      <= '0;
      dropped_bursts <= '0;
    end else begin
      if (w_move && !wsteer_head.drop) begin
        w_started <= !w_pick.last;
      end
      if (aw_handshake != (w_move && !wsteer_head.drop && !w_started)) begin
        aw_credit <= aw_handshake ? aw_credit + 1'b1 : aw_credit - 1'b1;
      end
      if ((w_move && wsteer_head.drop && w_pick.last) != internal_go) begin
        dropped_bursts <= internal_go ? dropped_bursts - 1'b1 : dropped_bursts + 1'b1;
      end
    end
  end

  // Register the AXI write data
  mbo_skid #(
      .WIDTH($bits(mbo_w_t))
  ) u_w_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w_move && !wsteer_head.drop),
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
  assign blocked_in  = '{id: aw_pick.id, fn: aw_pick.fn};

  mbo_fifo #(
      .WIDTH($bits(mbo_hport_blocked_wr_t)),
      .DEPTH(BLOCKED_DEPTH)
  ) u_blocked (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_block),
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
  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      real_hit[c] = m_axi_bvalid && bready && (client_of(m_axi_bid) == CLIENT_W'(c));
    end
  end

  assign head_client = client_of(blocked_head.id);
  assign internal_go = blocked_out_valid && (dropped_bursts != '0) && id_empty[blocked_head.id]
      && !real_hit[head_client];

  // Register the routed responses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_s1       <= '0;
      real_done_s1     <= 1'b0;
      internal_done_s1 <= 1'b0;
    end else begin
      for (int c = 0; c < CLIENTS; c++) begin
        b_valid_s1[c] <= real_hit[c] || (internal_go && head_client == CLIENT_W'(c));
      end
      real_done_s1     <= m_axi_bvalid && bready;
      internal_done_s1 <= internal_go;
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
    if (m_axi_bvalid) begin
      real_id_s1 <= m_axi_bid;
    end
    if (internal_go) begin
      internal_fn_s1 <= blocked_head.fn;
    end
  end

  for (genvar c = 0; c < CLIENTS; c++) begin : g_b
    assign client_b_valid[c] = b_valid_s1[c];
    assign client_b[c]       = '{id: b_id_s1[c], resp: b_resp_s1[c]};
  end

  // Count outstanding writes per function
  mbo_fn_count #(
      .NUM_FUNCS(NUM_FUNCS),
      .COUNT_W  (FN_COUNT_W),
      .ADDS     (1),
      .SUBS     (2)
  ) u_fn_count (
      .clk      (clk),
      .rst_n    (rst_n),
      .add_valid(aw_take),
      .add_fn   ('{aw_pick.fn}),
      .sub_valid({internal_done_s1, real_done_s1}),
      .sub_fn   ('{real_fn_s1, internal_fn_s1}),
      .fn_idle  (wr_fn_idle)
  );

  // Hold BREADY high once out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bready <= 1'b0;
    end else begin
      bready <= 1'b1;
    end
  end

  assign m_axi_bready = bready;

endmodule
