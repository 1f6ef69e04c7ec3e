// Host write mover

module mbo_wr_mover
  import mbo_pkg::*;
  import mbo_wr_pkg::*;
#(
    parameter int NUM_FUNCS = PF_FUNCS,
    parameter int CONTEXTS  = WR_CONTEXTS
) (
    input logic clk,
    input logic rst_n,

    // D2H stream
    input  logic               d2h_tvalid,
    output logic               d2h_tready,
    input  logic [HDATA_W-1:0] d2h_tdata,
    input  logic               d2h_tlast,
    input  logic [  TAG_W-1:0] d2h_tid,

    // Chunk service
    output logic           wr_walk_req_valid,
    input  logic           walk_wr_req_ready,
    output mbo_chunk_req_t wr_walk_req,
    input  logic           walk_wr_rsp_valid,
    input  mbo_chunk_rsp_t walk_wr_rsp,

    // Host port writes
    output logic    wr_hport_aw_valid,
    input  logic    hport_wr_aw_ready,
    output mbo_ax_t wr_hport_aw,
    output logic    wr_hport_w_valid,
    input  logic    hport_wr_w_ready,
    output mbo_w_t  wr_hport_w,
    input  logic    hport_wr_b_valid,
    input  mbo_b_t  hport_wr_b,

    // Completion engine
    input  logic          cpl_wr_drain_valid,
    output logic          wr_cpl_drain_ready,
    input  mbo_tag_t      cpl_wr_drain,
    output logic          wr_cpl_drain_done_valid,
    output mbo_tag_t      wr_cpl_drain_done,
    output logic          wr_cpl_derr_valid,
    input  logic          cpl_wr_derr_ready,
    output mbo_data_err_t wr_cpl_derr,

    // Error records
    output logic         wr_err_valid,
    input  logic         err_wr_ready,
    output mbo_err_rec_t wr_err_record,
    input  logic         err_wr_taken_valid,
    // Only the tag flag is used, and the checker reads the tag.
    /* verilator lint_off UNUSEDSIGNAL */
    input  mbo_err_rec_t err_wr_taken
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int RING_BEATS = WR_RING_BEATS;
  localparam int CTX_W = $clog2(CONTEXTS);
  localparam int RING_W = WR_RING_W;
  localparam int DWORD_W = WR_DWORD_W;
  localparam int LANE_W = WR_LANE_W;
  localparam int WR_IDS = ID_WR_NUM;
  localparam int WQ_DEPTH = 4;
  localparam int BLOCK_W = $clog2(CHUNK_BYTES);

  logic                                     buf_write;
  logic         [   CTX_W-1:0]              buf_write_ctx;
  logic         [  RING_W-1:0]              buf_write_beat;
  logic         [ HDATA_W-1:0]              buf_write_data;
  wr_ctx_t      [CONTEXTS-1:0]              ctx_state;
  logic         [CONTEXTS-1:0]              ctx_want_walk;
  logic         [CONTEXTS-1:0]              ctx_want_drop;
  logic         [CONTEXTS-1:0]              ctx_want_push;
  logic         [CONTEXTS-1:0][CHUNK_W-1:0] ctx_max_bytes;
  logic         [CONTEXTS-1:0]              ctx_walking;
  logic                                     rsp_take;
  logic                                     rsp_ok;
  logic                                     rsp_last;
  logic         [   CTX_W-1:0]              rsp_ctx;
  logic         [    FN_W-1:0]              rsp_fn;
  logic                                     rsp_probe;
  logic         [    RING_W:0]              rsp_slot_req;
  logic         [ DWORD_W-1:0]              rsp_slot_dword;
  logic         [CONTEXTS-1:0]              drop_grant;
  logic                                     drop_record;
  logic         [    RING_W:0]              drop_to;
  logic                                     grant_push;
  logic                                     rsp_closed;
  logic                                     rsp_check;
  logic                                     evict_ready;
  logic         [   CTX_W-1:0]              evict_ctx;
  logic                                     rsp_evict;
  logic         [ HADDR_W-1:0]              rsp_addr;
  logic         [ CHUNK_W-1:0]              rsp_length;
  logic         [WR_DESC_SERIAL_W-1:0]      desc_pushes;
  logic                                     desc_out_valid;
  logic                                     desc_out_ready;
  wr_desc_t                                 desc_out;
  logic                                     req_err_out_valid;
  logic                                     req_err_out_ready;
  mbo_err_rec_t                             req_err_out;
  logic         [CONTEXTS-1:0]              ctx_drain_match;
  logic         [CONTEXTS-1:0]              ctx_close;
  logic                                     drain_hold;
  logic                                     drain_finish_valid;
  mbo_tag_t                                 drain_finish;
  // These are read only by the checker, the unit bench and the testbench probe.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                     evict;
  logic                                     walk_wait;
  logic                                     rsp_keep;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     wq_in_valid;
  logic                                     wq_in_ready;
  wr_desc_t                                 wq_in;
  logic                                     wq_out_valid;
  logic                                     wq_out_ready;
  // The reader needs only the layout fields, and tag, function and ID stay with the AW stage.
  /* verilator lint_off UNUSEDSIGNAL */
  wr_desc_t                                 wq_out;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     aw_in_valid;
  logic                                     aw_in_ready;
  mbo_ax_t                                  aw_in;
  logic         [  WR_IDS-1:0]              id_busy;
  logic         [  WR_IDS-1:0][  TAG_W-1:0] id_tag;
  logic                                     id_available;
  logic         [ WR_ID_W-1:0]              id_next;
  logic                                     id_alloc;
  logic         [  WR_IDS-1:0]              id_release;
  logic                                     record_write_valid;
  logic         [   TAG_W-1:0]              record_write_tag;
  logic                                     record_excess_valid;
  logic         [   TAG_W-1:0]              record_excess_tag;

  // Open chunk contexts
  // A layout run can lower CONTEXTS. It must not exceed WR_CONTEXTS, because the queued
  // descriptors carry the context in a field of the package width.
  mbo_wr_ctx #(
      .CONTEXTS(CONTEXTS)
  ) u_ctx (
      .clk            (clk),
      .rst_n          (rst_n),
      .d2h_tvalid     (d2h_tvalid),
      .d2h_tready     (d2h_tready),
      .d2h_tdata      (d2h_tdata),
      .d2h_tlast      (d2h_tlast),
      .d2h_tid        (d2h_tid),
      .buf_write      (buf_write),
      .buf_write_ctx  (buf_write_ctx),
      .buf_write_beat (buf_write_beat),
      .buf_write_data (buf_write_data),
      .ctx_state      (ctx_state),
      .ctx_want_walk  (ctx_want_walk),
      .ctx_want_drop  (ctx_want_drop),
      .ctx_want_push  (ctx_want_push),
      .ctx_max_bytes  (ctx_max_bytes),
      .ctx_walking    (ctx_walking),
      .rsp_take       (rsp_take),
      .rsp_ok         (rsp_ok),
      .rsp_last       (rsp_last),
      .rsp_ctx        (rsp_ctx),
      .rsp_fn         (rsp_fn),
      .rsp_slot_req   (rsp_slot_req),
      .rsp_slot_dword (rsp_slot_dword),
      .drop_grant     (drop_grant),
      .drop_record    (drop_record),
      .drop_to        (drop_to),
      .grant_push     (grant_push),
      .rsp_closed     (rsp_closed),
      .rsp_check      (rsp_check),
      .rsp_evict      (rsp_evict),
      .rsp_probe      (rsp_probe),
      .rsp_addr       (rsp_addr),
      .rsp_length     (rsp_length),
      .release_valid  (wq_out_ready),
      .release_ctx    (wq_out.ctx[CTX_W-1:0]),
      .release_to     (wq_out.free_to),
      .drain_valid    (cpl_wr_drain_valid),
      .drain_tag      (cpl_wr_drain.tag),
      .drain_hold     (drain_hold),
      .ctx_drain_match(ctx_drain_match),
      .ctx_close      (ctx_close),
      .evict_ready    (evict_ready),
      .evict_ctx      (evict_ctx),
      .evict          (evict)
  );

  // Chunk requests
  mbo_wr_req #(
      .NUM_FUNCS(NUM_FUNCS),
      .CONTEXTS (CONTEXTS)
  ) u_req (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctx_state         (ctx_state),
      .ctx_want_walk     (ctx_want_walk),
      .ctx_want_drop     (ctx_want_drop),
      .ctx_want_push     (ctx_want_push),
      .ctx_max_bytes     (ctx_max_bytes),
      .ctx_walking       (ctx_walking),
      .rsp_take          (rsp_take),
      .rsp_ok            (rsp_ok),
      .rsp_last          (rsp_last),
      .rsp_ctx           (rsp_ctx),
      .rsp_fn            (rsp_fn),
      .rsp_slot_req      (rsp_slot_req),
      .rsp_slot_dword    (rsp_slot_dword),
      .drop_grant        (drop_grant),
      .drop_record       (drop_record),
      .drop_to           (drop_to),
      .grant_push        (grant_push),
      .rsp_closed        (rsp_closed),
      .rsp_check         (rsp_check),
      .rsp_evict         (rsp_evict),
      .rsp_probe         (rsp_probe),
      .rsp_addr          (rsp_addr),
      .rsp_length        (rsp_length),
      .evict_ready       (evict_ready),
      .evict_ctx         (evict_ctx),
      .wr_walk_req_valid (wr_walk_req_valid),
      .walk_wr_req_ready (walk_wr_req_ready),
      .wr_walk_req       (wr_walk_req),
      .walk_wr_rsp_valid (walk_wr_rsp_valid),
      .walk_wr_rsp       (walk_wr_rsp),
      .desc_pushes       (desc_pushes),
      .desc_out_valid    (desc_out_valid),
      .desc_out_ready    (desc_out_ready),
      .desc_out          (desc_out),
      .req_err_out_valid (req_err_out_valid),
      .req_err_out_ready (req_err_out_ready),
      .req_err_out       (req_err_out),
      .record_excess_valid(record_excess_valid),
      .record_excess_tag (record_excess_tag),
      .drain_finish_valid(drain_finish_valid),
      .drain_finish      (drain_finish),
      .walk_wait         (walk_wait)
  );

  // Tell the testbench probe whether an answer leaves its part held
  assign rsp_keep = !(walk_wr_rsp.last || rsp_probe ||
      BLOCK_W'(walk_wr_rsp.addr[BLOCK_W-1:0] + walk_wr_rsp.length[BLOCK_W-1:0] - 1'b1) == '1);

  // Issue a write with the lowest free ID
  assign desc_out_ready = desc_out_valid && wq_in_ready &&
      (!desc_out.write || (aw_in_ready && id_available));
  assign id_alloc = desc_out_ready && desc_out.write;
  assign aw_in_valid = id_alloc;
  assign wq_in_valid = desc_out_ready;

  always_comb begin
    wq_in = desc_out;
    wq_in.id = id_next;
    aw_in = '{
        id: HID_W'(ID_WR_BASE) + HID_W'(id_next),
        addr: desc_out.addr,
        len: HLEN_W'(desc_out.beats_m1),
        fn: desc_out.fn
    };
  end

  mbo_skid #(
      .WIDTH($bits(mbo_ax_t))
  ) u_aw_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_in_valid),
      .in_ready (aw_in_ready),
      .in_data  (aw_in),
      .out_valid(wr_hport_aw_valid),
      .out_ready(hport_wr_aw_ready),
      .out_data (wr_hport_aw)
  );

  // W data path
  mbo_fifo #(
      .WIDTH($bits(wr_desc_t)),
      .DEPTH(WQ_DEPTH)
  ) u_w_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wq_in_valid),
      .in_ready (wq_in_ready),
      .in_data  (wq_in),
      .out_valid(wq_out_valid),
      .out_ready(wq_out_ready),
      .out_data (wq_out),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed, in_ready gates the pushes
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  mbo_wr_align #(
      .CONTEXTS  (CONTEXTS),
      .RING_BEATS(RING_BEATS)
  ) u_align (
      .clk             (clk),
      .rst_n           (rst_n),
      .buf_write       (buf_write),
      .buf_write_ctx   (buf_write_ctx),
      .buf_write_beat  (buf_write_beat),
      .buf_write_data  (buf_write_data),
      .desc_valid      (wq_out_valid),
      .desc_ready      (wq_out_ready),
      .desc_write      (wq_out.write),
      .desc_ctx        (wq_out.ctx[CTX_W-1:0]),
      .desc_addr_lane  (wq_out.addr[LANE_W-1:0]),
      .desc_start_beat (wq_out.start_beat),
      .desc_start_dword(wq_out.start_dword),
      .desc_beats_m1   (wq_out.beats_m1),
      .desc_last_lane  (wq_out.last_lane),
      .w_valid         (wr_hport_w_valid),
      .w_ready         (hport_wr_w_ready),
      .w_beat          (wr_hport_w)
  );

  // Write responses and records
  mbo_wr_resp u_resp (
      .clk              (clk),
      .rst_n            (rst_n),
      .id_alloc         (id_alloc),
      .id_alloc_tag     (desc_out.tag),
      .id_alloc_fn      (desc_out.fn),
      .id_available     (id_available),
      .id_next          (id_next),
      .id_busy          (id_busy),
      .id_tag           (id_tag),
      .id_release       (id_release),
      .hport_wr_b_valid (hport_wr_b_valid),
      .hport_wr_b       (hport_wr_b),
      .record_write_valid(record_write_valid),
      .record_write_tag (record_write_tag),
      .wr_cpl_derr_valid(wr_cpl_derr_valid),
      .cpl_wr_derr_ready(cpl_wr_derr_ready),
      .wr_cpl_derr      (wr_cpl_derr),
      .req_err_out_valid(req_err_out_valid),
      .req_err_out_ready(req_err_out_ready),
      .req_err_out      (req_err_out),
      .wr_err_valid     (wr_err_valid),
      .err_wr_ready     (err_wr_ready),
      .wr_err_record    (wr_err_record)
  );

  // Drain tracking
  mbo_wr_drain #(
      .NUM_FUNCS(NUM_FUNCS),
      .CONTEXTS (CONTEXTS)
  ) u_drain (
      .clk         (clk),
      .rst_n       (rst_n),
      .drain_valid (cpl_wr_drain_valid),
      .drain_ready (wr_cpl_drain_ready),
      .drain       (cpl_wr_drain),
      .drain_hold  (drain_hold),
      .done_valid  (wr_cpl_drain_done_valid),
      .done        (wr_cpl_drain_done),
      .finish_valid(drain_finish_valid),
      .finish      (drain_finish),
      .ctx_match   (ctx_drain_match),
      .ctx_close   (ctx_close),
      .desc_pushes (desc_pushes),
      .desc_pop    (desc_out_ready),
      .id_busy     (id_busy),
      .id_tag      (id_tag),
      .id_release  (id_release),
      .id_alloc    (id_alloc),
      .id_next     (id_next),
      .id_alloc_tag(desc_out.tag),
      .record_write_valid (record_write_valid),
      .record_write_tag   (record_write_tag),
      .record_excess_valid(record_excess_valid),
      .record_excess_tag  (record_excess_tag),
      .out_valid          (wr_err_valid && wr_err_record.tag_valid),
      .out_ready          (err_wr_ready),
      .out_excess         (wr_err_record.code == ERR_D2H_EXCESS),
      .out_tag            (wr_err_record.tag),
      .taken_valid        (err_wr_taken_valid && err_wr_taken.tag_valid)
  );

  // Flatten the context state for the checker
  // verilator lint_off UNUSEDSIGNAL
  logic [CONTEXTS-1:0]            ctx_valid_bits;
  logic [CONTEXTS-1:0][TAG_W-1:0] ctx_tag_bits;
  logic [CONTEXTS-1:0][ RING_W:0] ctx_used;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      ctx_valid_bits[c] = ctx_state[c].valid;
      ctx_tag_bits[c]   = ctx_state[c].tag;
      ctx_used[c]       = ctx_state[c].write - ctx_state[c].free;
    end
  end

endmodule
