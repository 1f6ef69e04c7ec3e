// Host port read side

module mbo_host_port_rd
  import mbo_pkg::*;
  import mbo_host_port_pkg::*;
#(
    parameter int NUM_FUNCS = PF_FUNCS
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic         [  CLIENTS-1:0] client_ar_valid,
    output logic         [  CLIENTS-1:0] client_ar_ready,
    input  mbo_ax_t      [  CLIENTS-1:0] client_ar,
    output logic         [  CLIENTS-1:0] client_r_valid,
    output mbo_r_t       [  CLIENTS-1:0] client_r,
    output logic                         m_axi_arvalid,
    input  logic                         m_axi_arready,
    output logic         [    HID_W-1:0] m_axi_arid,
    output logic         [  HADDR_W-1:0] m_axi_araddr,
    output logic         [   HLEN_W-1:0] m_axi_arlen,
    output logic         [          2:0] m_axi_arsize,
    output logic         [          1:0] m_axi_arburst,
    output logic         [     FN_W-1:0] m_axi_aruser,
    input  logic                         m_axi_rvalid,
    output logic                         m_axi_rready,
    input  logic         [    HID_W-1:0] m_axi_rid,
    input  logic         [  HDATA_W-1:0] m_axi_rdata,
    input  logic         [          1:0] m_axi_rresp,
    input  logic                         m_axi_rlast,
    input  logic         [MAX_FUNCS-1:0] cfg_bus_master_en,
    input  logic         [MAX_FUNCS-1:0] bus_master_en_next,
    input  logic         [ID_RD_NUM-1:0] id_stopped,
    output logic         [MAX_FUNCS-1:0] rd_fn_idle,
    output logic                         rd_err_valid,
    input  logic                         rd_err_ready,
    output mbo_err_rec_t                 rd_err_record
);

  localparam int BLOCKED_COUNT_W = $clog2(BLOCKED_DEPTH + 1);

  logic                  [       CLIENT_W-1:0] unused_grant_index;
  logic                                        unused_ar_take;
  logic                                        unused_ar_block;
  logic                                        unused_ar_held_commit;
  logic                                        unused_ar_settle_valid;
  logic                                        unused_ar_settle_cancel;
  logic                                        unused_ar_settle_committed;
  logic                                        ar_queue_block;
  logic                  [          HID_W-1:0] ar_queue_id;
  logic                  [         HLEN_W-1:0] ar_queue_len;
  logic                  [           FN_W-1:0] ar_queue_fn;
  logic                                        ar_queue_stopped;
  logic                  [        NUM_IDS-1:0] id_empty;
  logic                                        blocked_in_ready;
  logic                                        blocked_out_valid;
  mbo_hport_blocked_rd_t                       blocked_in;
  mbo_hport_blocked_rd_t                       blocked_head;
  logic                  [        CLIENTS-1:0] real_hit;
  logic                  [       CLIENT_W-1:0] head_client;
  logic                                        internal_go;
  logic                                        internal_last;
  logic                  [         HLEN_W-1:0] internal_beat;
  logic                  [        CLIENTS-1:0] r_valid_s1;
  logic                  [        CLIENTS-1:0] r_internal_s1;
  logic                  [          HID_W-1:0] r_id_s1                    [CLIENTS];
  logic                  [                1:0] r_resp_s1                  [CLIENTS];
  logic                  [        CLIENTS-1:0] r_last_s1;
  logic                  [        HDATA_W-1:0] r_data_s1;
  logic                  [BLOCKED_COUNT_W-1:0] unused_blocked_count;

  // Issue read addresses and count the reads
  mbo_host_port_addr #(
      .NUM_FUNCS(NUM_FUNCS),
      .STOPS    (1'b1)
  ) u_addr (
      .clk               (clk),
      .rst_n             (rst_n),
      .client_valid      (client_ar_valid),
      .client_ready      (client_ar_ready),
      .client_ax         (client_ar),
      .cfg_bus_master_en (cfg_bus_master_en),
      .bus_master_en_next(bus_master_en_next),
      .id_stopped        (id_stopped),
      .send_room         (1'b1),
      .block_ready       (blocked_in_ready),
      .cancel_room       (blocked_in_ready),
      .take              (unused_ar_take),
      .block             (unused_ar_block),
      .grant_index       (unused_grant_index),
      .queue_block       (ar_queue_block),
      .queue_id          (ar_queue_id),
      .queue_len         (ar_queue_len),
      .queue_fn          (ar_queue_fn),
      .queue_stopped     (ar_queue_stopped),
      .commit            (1'b0),
      .held_commit       (unused_ar_held_commit),
      .settle_valid      (unused_ar_settle_valid),
      .settle_cancel     (unused_ar_settle_cancel),
      .settle_committed  (unused_ar_settle_committed),
      .m_axi_axvalid     (m_axi_arvalid),
      .m_axi_axready     (m_axi_arready),
      .m_axi_axid        (m_axi_arid),
      .m_axi_axaddr      (m_axi_araddr),
      .m_axi_axlen       (m_axi_arlen),
      .m_axi_axsize      (m_axi_arsize),
      .m_axi_axburst     (m_axi_arburst),
      .m_axi_axuser      (m_axi_aruser),
      .resp_valid        (m_axi_rvalid),
      .resp_id           (m_axi_rid),
      .resp_done         (m_axi_rlast),
      .resp_ready        (m_axi_rready),
      .real_hit          (real_hit),
      .unblock_valid     (internal_last),
      .unblock_id        (blocked_head.id),
      .unblock_fn        (blocked_head.fn),
      .id_empty          (id_empty),
      .fn_idle           (rd_fn_idle),
      .err_valid         (rd_err_valid),
      .err_ready         (rd_err_ready),
      .err_record        (rd_err_record)
  );

  // Queue blocked reads
  // A cancelled read of a stopped tag is answered with OKAY and zero data. Its slot holds
  // no data that the read mover still sends, so the answer only frees the slot.
  assign blocked_in = '{
          id: ar_queue_id,
          len: ar_queue_len,
          fn: ar_queue_fn,
          stopped: ar_queue_stopped
      };

  mbo_fifo #(
      .WIDTH($bits(mbo_hport_blocked_rd_t)),
      .DEPTH(BLOCKED_DEPTH)
  ) u_blocked (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_queue_block),
      .in_ready (blocked_in_ready),
      .in_data  (blocked_in),
      .out_valid(blocked_out_valid),
      .out_ready(internal_last),
      .out_data (blocked_head),
      .count    (unused_blocked_count)
  );

  // Pick the beat for each client
  assign head_client   = client_of(blocked_head.id);
  assign internal_go   = blocked_out_valid && id_empty[blocked_head.id] && !real_hit[head_client];
  assign internal_last = internal_go && (internal_beat == blocked_head.len);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      internal_beat <= '0;
    end else if (internal_go) begin
      internal_beat <= internal_last ? '0 : internal_beat + 1'b1;
    end
  end

  // Register the routed beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_s1 <= '0;
    end else begin
      for (int c = 0; c < CLIENTS; c++) begin
        r_valid_s1[c] <= real_hit[c] || (internal_go && head_client == CLIENT_W'(c));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CLIENTS; c++) begin
      if (real_hit[c]) begin
        r_internal_s1[c] <= 1'b0;
        r_id_s1[c]       <= m_axi_rid;
        r_resp_s1[c]     <= m_axi_rresp;
        r_last_s1[c]     <= m_axi_rlast;
      end else if (internal_go && head_client == CLIENT_W'(c)) begin
        r_internal_s1[c] <= 1'b1;
        r_id_s1[c]       <= blocked_head.id;
        r_resp_s1[c]     <= blocked_head.stopped ? RESP_OKAY : RESP_SLVERR;
        r_last_s1[c]     <= internal_last;
      end
    end
    if (m_axi_rvalid) begin
      r_data_s1 <= m_axi_rdata;
    end
  end

  for (genvar c = 0; c < CLIENTS; c++) begin : g_r
    assign client_r_valid[c] = r_valid_s1[c];
    assign client_r[c] = '{
            id: r_id_s1[c],
            data: r_internal_s1[c] ? '0 : r_data_s1,
            resp: r_resp_s1[c],
            last: r_last_s1[c]
        };
  end

endmodule
