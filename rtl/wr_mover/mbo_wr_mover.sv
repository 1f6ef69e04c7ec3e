// Host write mover

module mbo_wr_mover
  import mbo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // D2H stream
    input  logic               d2h_tvalid,
    output logic               d2h_tready,
    input  logic [HDATA_W-1:0] d2h_tdata,
    // Runs end on a change of tag or at the drain, so packet ends add nothing here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic               d2h_tlast,
    /* verilator lint_on UNUSEDSIGNAL */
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
    output mbo_err_rec_t wr_err_record
);

  localparam int BUF_BEATS = 128;
  localparam int BEAT_PTR_W = $clog2(BUF_BEATS);
  localparam int RUN_SLOTS = 16;
  localparam int RUN_PTR_W = $clog2(RUN_SLOTS);
  localparam int DESC_DEPTH = 4;
  localparam int WQ_DEPTH = 4;
  localparam int ERR_DEPTH = 2;
  localparam int DRAIN_SLOTS = 16;
  localparam int DRAIN_IDX_W = $clog2(DRAIN_SLOTS);
  localparam int WR_IDS = ID_WR_NUM;
  localparam int WR_ID_W = $clog2(WR_IDS);
  localparam int DWORD_W = $clog2(HBEAT_BYTES / 4);
  localparam int LANE_W = $clog2(HBEAT_BYTES);
  localparam int OUT_BEATS_W = $clog2(CHUNK_BYTES / HBEAT_BYTES);
  localparam int AVAIL_W = BEAT_PTR_W + LANE_W + 1;
  localparam int SPAN_W = CHUNK_W + 1;

  // Request engine modes
  typedef enum logic [1:0] {
    MODE_LIVE     = 2'd0,
    MODE_FINISHED = 2'd1,
    MODE_DEAD     = 2'd2
  } mode_e;

  // Contiguous beats of one tag in the chunk buffer
  typedef struct packed {
    logic [TAG_W-1:0]    tag;
    logic [BEAT_PTR_W:0] start;
    logic [BEAT_PTR_W:0] beats;
    logic                complete;
  } run_t;

  // One host write or one dropped stretch of the buffer
  typedef struct packed {
    logic                   write;
    logic [TAG_W-1:0]       tag;
    logic [FN_W-1:0]        fn;
    logic [HADDR_W-1:0]     addr;
    logic [BEAT_PTR_W-1:0]  start_beat;
    logic [DWORD_W-1:0]     start_dword;
    logic [OUT_BEATS_W-1:0] beats_m1;
    logic [LANE_W-1:0]      last_lane;
    logic [BEAT_PTR_W:0]    free_to;
    logic                   run_done;
    logic [WR_ID_W-1:0]     id;
  } desc_t;

  localparam int DESC_W = $bits(desc_t);

  // ------------------------------------------------------------------
  // Run queue and buffer write side
  // ------------------------------------------------------------------

  run_t                 runs           [RUN_SLOTS];
  logic [RUN_SLOTS-1:0] run_slot_valid;
  logic [  RUN_PTR_W:0] run_head;
  logic [  RUN_PTR_W:0] run_req;
  logic [  RUN_PTR_W:0] run_tail;
  logic [RUN_PTR_W-1:0] run_tail_index;
  logic [RUN_PTR_W-1:0] run_req_index;
  logic [ BEAT_PTR_W:0] write_ptr;
  logic [ BEAT_PTR_W:0] free_ptr;
  logic                 buffer_full;
  logic                 runs_full;
  logic                 tail_open;
  logic                 tail_cut;
  logic                 beat_accept;
  logic                 beat_append;
  logic                 beat_new_run;
  logic                 run_pop;
  logic [RUN_PTR_W-1:0] run_pop_index;

  logic                 drain_accept;
  logic [    TAG_W-1:0] drain_tag;

  assign run_tail_index = run_tail[RUN_PTR_W-1:0] - 1'b1;
  assign run_req_index = run_req[RUN_PTR_W-1:0];
  assign run_pop_index = run_head[RUN_PTR_W-1:0];

  assign buffer_full = (write_ptr - free_ptr) == (BEAT_PTR_W + 1)'(BUF_BEATS);
  assign runs_full = (run_tail - run_head) == (RUN_PTR_W + 1)'(RUN_SLOTS);
  assign tail_open = (run_tail != run_head) && !runs[run_tail_index].complete;
  assign tail_cut = drain_accept && tail_open && runs[run_tail_index].tag == drain_tag;

  assign d2h_tready = !buffer_full && !runs_full;
  assign beat_accept = d2h_tvalid && d2h_tready;
  assign beat_append = beat_accept && tail_open && !tail_cut && runs[run_tail_index].tag == d2h_tid;
  assign beat_new_run = beat_accept && !beat_append;

  // Request engine state used by the run queue
  logic                 req_advance;
  logic  [BEAT_PTR_W:0] req_beats;
  logic  [ DWORD_W-1:0] req_dword;
  mode_e                req_mode;
  logic                 req_excess_sent;
  logic  [    FN_W-1:0] req_fn;

  // Append beats and open runs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_head       <= '0;
      run_req        <= '0;
      run_tail       <= '0;
      run_slot_valid <= '0;
      write_ptr      <= '0;
      for (int s = 0; s < RUN_SLOTS; s++) begin
        runs[s] <= '0;
      end
    end else begin
      if (tail_cut) begin
        runs[run_tail_index].complete <= 1'b1;
      end
      if (beat_append) begin
        runs[run_tail_index].beats <= runs[run_tail_index].beats + 1'b1;
      end
      if (beat_new_run) begin
        if (tail_open) begin
          runs[run_tail_index].complete <= 1'b1;
        end
        runs[run_tail[RUN_PTR_W-1:0]] <= '{
            tag: d2h_tid,
            start: write_ptr,
            beats: (BEAT_PTR_W + 1)'(1),
            complete: 1'b0
        };
        run_tail <= run_tail + 1'b1;
      end
      if (beat_accept) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (req_advance) begin
        run_req <= run_req + 1'b1;
      end
      if (run_pop) begin
        run_head <= run_head + 1'b1;
      end
      for (int s = 0; s < RUN_SLOTS; s++) begin
        if (beat_new_run && run_tail[RUN_PTR_W-1:0] == RUN_PTR_W'(s)) begin
          run_slot_valid[s] <= 1'b1;
        end else if (run_pop && run_pop_index == RUN_PTR_W'(s)) begin
          run_slot_valid[s] <= 1'b0;
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Chunk requests
  // ------------------------------------------------------------------

  run_t                          req_run;
  logic                          req_run_valid;
  logic           [BEAT_PTR_W:0] avail_beats;
  logic           [ AVAIL_W-1:0] avail_bytes;
  logic                          flush;
  logic                          walk_busy;
  logic                          walk_req_valid_q;
  logic                          walk_wait_q;
  mbo_chunk_req_t                walk_req_q;
  logic                          walk_issue;
  logic                          drop_push;
  logic                          drop_needs_record;
  logic                          rsp_take;
  logic                          rsp_ok;
  logic                          desc_push;
  desc_t                         desc_in;
  logic                          desc_in_ready;
  logic                          req_err_push;
  mbo_err_rec_t                  req_err_in;
  logic                          req_err_in_ready;
  logic           [NUM_TAGS-1:0] tag_finished;

  // Cursor arithmetic of a response
  logic           [  SPAN_W-1:0] rsp_total;
  logic           [BEAT_PTR_W:0] rsp_adv_beats;
  logic           [ DWORD_W-1:0] rsp_new_dword;
  logic           [BEAT_PTR_W:0] rsp_end_beats;
  logic           [  SPAN_W-1:0] rsp_span_m1;
  logic                          rsp_run_done;

  assign req_run = runs[run_req_index];
  assign req_run_valid = run_req != run_tail;
  assign avail_beats = req_run.beats - req_beats;
  assign avail_bytes = (AVAIL_W'(avail_beats) << LANE_W) - (AVAIL_W'(req_dword) << 2);
  // Flush only a run that can no longer grow. The drain of its tag cuts the open run, so
  // a command's last bytes never wait for a later beat.
  assign flush = req_run.complete;
  assign walk_busy = walk_req_valid_q || walk_wait_q;

  // Ask for a chunk once a burst is buffered or the run has stopped growing
  assign walk_issue = req_run_valid && req_mode == MODE_LIVE && !walk_busy && desc_in_ready &&
      req_err_in_ready && (avail_bytes >= AVAIL_W'(CHUNK_BYTES) ||
      (avail_bytes != '0 && flush));

  // Drop the rest of a dead or finished run, or close an emptied one
  assign drop_needs_record = req_mode == MODE_FINISHED && avail_beats != '0 && !req_excess_sent;
  assign drop_push = req_run_valid && !walk_busy && desc_in_ready &&
      (req_err_in_ready || !drop_needs_record) &&
      ((req_mode != MODE_LIVE && (avail_beats != '0 || req_run.complete)) ||
       (req_mode == MODE_LIVE && avail_bytes == '0 && req_run.complete));

  assign rsp_take = walk_wait_q && walk_wr_rsp_valid;
  assign rsp_ok = walk_wr_rsp.status == CHUNK_OK && walk_wr_rsp.length != '0;

  assign rsp_total = SPAN_W'({req_dword, 2'b00}) + SPAN_W'(walk_wr_rsp.length);
  assign rsp_adv_beats = (BEAT_PTR_W + 1)'(rsp_total >> LANE_W);
  assign rsp_new_dword = rsp_total[LANE_W-1:2];
  assign rsp_end_beats = req_beats + rsp_adv_beats +
      (BEAT_PTR_W + 1)'(walk_wr_rsp.last && rsp_new_dword != '0);
  assign rsp_span_m1 = SPAN_W'(walk_wr_rsp.addr[LANE_W-1:0]) + SPAN_W'(walk_wr_rsp.length) - 1'b1;
  assign rsp_run_done  = req_run.complete && rsp_end_beats == req_run.beats &&
      (walk_wr_rsp.last || rsp_new_dword == '0);

  assign req_advance = (drop_push && req_run.complete) || (rsp_take && rsp_ok && rsp_run_done);

  // Build the descriptor for a translated chunk or a dropped stretch
  always_comb begin
    desc_push = 1'b0;
    desc_in   = '0;
    if (rsp_take && rsp_ok) begin
      desc_push           = 1'b1;
      desc_in.write       = 1'b1;
      desc_in.tag         = req_run.tag;
      desc_in.fn          = walk_wr_rsp.fn;
      desc_in.addr        = walk_wr_rsp.addr;
      desc_in.start_beat  = BEAT_PTR_W'(req_run.start + req_beats);
      desc_in.start_dword = req_dword;
      desc_in.beats_m1    = OUT_BEATS_W'(rsp_span_m1 >> LANE_W);
      desc_in.last_lane   = rsp_span_m1[LANE_W-1:0];
      desc_in.free_to     = req_run.start + rsp_end_beats;
      desc_in.run_done    = rsp_run_done;
    end else if (drop_push) begin
      desc_push        = 1'b1;
      desc_in.tag      = req_run.tag;
      desc_in.free_to  = req_run.start + req_run.beats;
      desc_in.run_done = req_run.complete;
    end
  end

  // Report closed tags and bytes past the length
  always_comb begin
    req_err_push = 1'b0;
    req_err_in   = '0;
    if (rsp_take && !rsp_ok && walk_wr_rsp.status == CHUNK_CLOSED) begin
      req_err_push = 1'b1;
      if (tag_finished[req_run.tag]) begin
        req_err_in.code      = ERR_D2H_EXCESS;
        req_err_in.fn        = walk_wr_rsp.fn;
        req_err_in.tag       = req_run.tag;
        req_err_in.tag_valid = 1'b1;
      end else begin
        req_err_in.code = ERR_D2H_CLOSED;
      end
      req_err_in.info = 32'(req_run.tag);
    end else if (drop_push && drop_needs_record) begin
      req_err_push         = 1'b1;
      req_err_in.code      = ERR_D2H_EXCESS;
      req_err_in.fn        = req_fn;
      req_err_in.tag       = req_run.tag;
      req_err_in.tag_valid = 1'b1;
      req_err_in.info      = 32'(req_run.tag);
    end
  end

  // Walker request register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_req_valid_q <= 1'b0;
      walk_wait_q      <= 1'b0;
      walk_req_q       <= '0;
    end else begin
      if (walk_issue) begin
        walk_req_valid_q <= 1'b1;
        walk_req_q.tag <= req_run.tag;
        walk_req_q.max_bytes <= (avail_bytes >= AVAIL_W'(CHUNK_BYTES)) ?
            CHUNK_W'(CHUNK_BYTES) : CHUNK_W'(avail_bytes);
      end else if (walk_req_valid_q && walk_wr_req_ready) begin
        walk_req_valid_q <= 1'b0;
        walk_wait_q      <= 1'b1;
      end else if (rsp_take) begin
        walk_wait_q <= 1'b0;
      end
    end
  end

  assign wr_walk_req_valid = walk_req_valid_q;
  assign wr_walk_req       = walk_req_q;

  // Advance the cursor through the run
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_beats       <= '0;
      req_dword       <= '0;
      req_mode        <= MODE_LIVE;
      req_excess_sent <= 1'b0;
      req_fn          <= '0;
    end else if (req_advance) begin
      req_beats       <= '0;
      req_dword       <= '0;
      req_mode        <= MODE_LIVE;
      req_excess_sent <= 1'b0;
    end else if (rsp_take) begin
      if (rsp_ok) begin
        req_fn <= walk_wr_rsp.fn;
        if (walk_wr_rsp.last) begin
          req_beats <= rsp_end_beats;
          req_dword <= '0;
          req_mode  <= MODE_FINISHED;
        end else begin
          req_beats <= req_beats + rsp_adv_beats;
          req_dword <= rsp_new_dword;
        end
      end else begin
        req_mode        <= MODE_DEAD;
        req_excess_sent <= 1'b1;
      end
    end else if (drop_push) begin
      req_beats <= req_run.beats;
      req_dword <= '0;
      if (drop_needs_record) begin
        req_excess_sent <= 1'b1;
      end
    end
  end

  // Remember which tags reached their last byte
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_finished <= '0;
    end else begin
      if (rsp_take && rsp_ok && walk_wr_rsp.last) begin
        tag_finished[walk_wr_rsp.tag] <= 1'b1;
      end
      if (drain_accept) begin
        tag_finished[drain_tag] <= 1'b0;
      end
    end
  end

  // ------------------------------------------------------------------
  // Descriptor queue and AW issue
  // ------------------------------------------------------------------

  logic                  desc_out_valid;
  logic                  desc_out_ready;
  desc_t                 desc_out;
  logic                  wq_in_valid;
  logic                  wq_in_ready;
  desc_t                 wq_in;
  logic                  aw_in_valid;
  logic                  aw_in_ready;
  mbo_ax_t               aw_in;
  logic    [ WR_IDS-1:0] id_busy;
  logic    [ WR_IDS-1:0] id_error;
  logic    [ WR_IDS-1:0] id_derr_todo;
  logic    [ WR_IDS-1:0] id_record_todo;
  logic    [  TAG_W-1:0] id_tag         [WR_IDS];
  logic    [   FN_W-1:0] id_fn          [WR_IDS];
  logic                  id_available;
  logic    [WR_ID_W-1:0] id_next;
  logic                  id_alloc;
  logic    [ WR_IDS-1:0] id_release;

  mbo_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(DESC_DEPTH)
  ) u_desc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (desc_push),
      .in_ready (desc_in_ready),
      .in_data  (desc_in),
      .out_valid(desc_out_valid),
      .out_ready(desc_out_ready),
      .out_data (desc_out),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed, in_ready gates the pushes
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Pick the lowest free write ID
  always_comb begin
    id_available = 1'b0;
    id_next      = '0;
    for (int i = WR_IDS - 1; i >= 0; i--) begin
      if (!id_busy[i]) begin
        id_available = 1'b1;
        id_next      = WR_ID_W'(i);
      end
    end
  end

  assign desc_out_ready = desc_out_valid && wq_in_ready &&
      (!desc_out.write || (aw_in_ready && id_available));
  assign id_alloc = desc_out_ready && desc_out.write;
  assign aw_in_valid = id_alloc;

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

  assign wq_in_valid = desc_out_ready;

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

  // ------------------------------------------------------------------
  // W data path
  // ------------------------------------------------------------------

  logic  wq_out_valid;
  logic  wq_out_ready;
  // The reader needs only the layout fields; tag, function and ID stay with the AW stage.
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t wq_out;
  /* verilator lint_on UNUSEDSIGNAL */

  mbo_fifo #(
      .WIDTH(DESC_W),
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
      .BUF_BEATS(BUF_BEATS)
  ) u_align (
      .clk             (clk),
      .rst_n           (rst_n),
      .buf_write       (beat_accept),
      .buf_write_beat  (write_ptr[BEAT_PTR_W-1:0]),
      .buf_write_data  (d2h_tdata),
      .desc_valid      (wq_out_valid),
      .desc_ready      (wq_out_ready),
      .desc_write      (wq_out.write),
      .desc_addr_lane  (wq_out.addr[LANE_W-1:0]),
      .desc_start_beat (wq_out.start_beat),
      .desc_start_dword(wq_out.start_dword),
      .desc_beats_m1   (wq_out.beats_m1),
      .desc_last_lane  (wq_out.last_lane),
      .w_valid         (wr_hport_w_valid),
      .w_ready         (hport_wr_w_ready),
      .w_beat          (wr_hport_w)
  );

  assign run_pop = wq_out_ready && wq_out.run_done;

  // Release buffer beats once the reader is past them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_ptr <= '0;
    end else if (wq_out_ready) begin
      free_ptr <= wq_out.free_to;
    end
  end

  // ------------------------------------------------------------------
  // Write responses
  // ------------------------------------------------------------------

  logic [WR_ID_W-1:0] b_index;
  logic               b_error;
  logic               derr_out_valid;
  logic [WR_ID_W-1:0] derr_out_id;
  logic               derr_pick_valid;
  logic [WR_ID_W-1:0] derr_pick_id;
  logic               brec_valid;
  logic [WR_ID_W-1:0] brec_id;
  logic               brec_pick_valid;
  logic [WR_ID_W-1:0] brec_pick_id;
  logic               brec_take;
  logic               derr_take;

  assign b_index = WR_ID_W'(hport_wr_b.id - HID_W'(ID_WR_BASE));
  assign b_error = hport_wr_b_valid && hport_wr_b.resp != RESP_OKAY;

  // Free IDs at B, or once both error reports are taken
  always_comb begin
    for (int i = 0; i < WR_IDS; i++) begin
      id_release[i] = id_busy[i] && ((hport_wr_b_valid && !b_error && b_index == WR_ID_W'(i)) ||
          (id_error[i] && !id_derr_todo[i] && !id_record_todo[i]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_busy        <= '0;
      id_error       <= '0;
      id_derr_todo   <= '0;
      id_record_todo <= '0;
    end else begin
      for (int i = 0; i < WR_IDS; i++) begin
        if (id_alloc && id_next == WR_ID_W'(i)) begin
          id_busy[i] <= 1'b1;
        end else if (id_release[i]) begin
          id_busy[i]  <= 1'b0;
          id_error[i] <= 1'b0;
        end
        if (b_error && b_index == WR_ID_W'(i)) begin
          id_error[i]       <= 1'b1;
          id_derr_todo[i]   <= 1'b1;
          id_record_todo[i] <= 1'b1;
        end else begin
          if (derr_take && derr_out_id == WR_ID_W'(i)) begin
            id_derr_todo[i] <= 1'b0;
          end
          if (brec_take && brec_id == WR_ID_W'(i)) begin
            id_record_todo[i] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (id_alloc) begin
      id_tag[id_next] <= desc_out.tag;
      id_fn[id_next]  <= desc_out.fn;
    end
  end

  // Pick the lowest ID owing a data error report
  always_comb begin
    derr_pick_valid = 1'b0;
    derr_pick_id    = '0;
    brec_pick_valid = 1'b0;
    brec_pick_id    = '0;
    for (int i = WR_IDS - 1; i >= 0; i--) begin
      if (id_derr_todo[i]) begin
        derr_pick_valid = 1'b1;
        derr_pick_id    = WR_ID_W'(i);
      end
      if (id_record_todo[i]) begin
        brec_pick_valid = 1'b1;
        brec_pick_id    = WR_ID_W'(i);
      end
    end
  end

  assign derr_take = derr_out_valid && cpl_wr_derr_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      derr_out_valid <= 1'b0;
      derr_out_id    <= '0;
    end else if (!derr_out_valid && derr_pick_valid) begin
      derr_out_valid <= 1'b1;
      derr_out_id    <= derr_pick_id;
    end else if (derr_take) begin
      derr_out_valid <= 1'b0;
    end
  end

  assign wr_cpl_derr_valid = derr_out_valid;
  assign wr_cpl_derr       = '{tag: id_tag[derr_out_id], kind: DERR_TRANSFER};

  // ------------------------------------------------------------------
  // Error records
  // ------------------------------------------------------------------

  logic         req_err_out_valid;
  logic         req_err_out_ready;
  mbo_err_rec_t req_err_out;
  logic         err_out_valid;
  mbo_err_rec_t err_out;
  logic         err_out_load;

  mbo_fifo #(
      .WIDTH(ERR_REC_W),
      .DEPTH(ERR_DEPTH)
  ) u_err_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (req_err_push),
      .in_ready (req_err_in_ready),
      .in_data  (req_err_in),
      .out_valid(req_err_out_valid),
      .out_ready(req_err_out_ready),
      .out_data (req_err_out),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed, in_ready gates the pushes
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Latch a B error ID for the record path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      brec_valid <= 1'b0;
      brec_id    <= '0;
    end else if (!brec_valid && brec_pick_valid) begin
      brec_valid <= 1'b1;
      brec_id    <= brec_pick_id;
    end else if (brec_take) begin
      brec_valid <= 1'b0;
    end
  end

  // Load the output register, write errors first
  assign err_out_load      = !err_out_valid || err_wr_ready;
  assign brec_take         = err_out_load && brec_valid;
  assign req_err_out_ready = err_out_load && !brec_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_out_valid <= 1'b0;
      err_out       <= '0;
    end else if (err_out_load) begin
      err_out_valid <= brec_valid || req_err_out_valid;
      if (brec_valid) begin
        err_out <= '{
            code: ERR_DATA_WRITE,
            fn: id_fn[brec_id],
            qid: '0,
            tag: id_tag[brec_id],
            info: 32'(id_tag[brec_id]),
            tag_valid: 1'b1
        };
      end else if (req_err_out_valid) begin
        err_out <= req_err_out;
      end
    end
  end

  assign wr_err_valid  = err_out_valid;
  assign wr_err_record = err_out;

  // ------------------------------------------------------------------
  // Drain tracking
  // ------------------------------------------------------------------

  logic     [DRAIN_SLOTS-1:0]                drain_valid;
  logic     [      TAG_W-1:0]                drain_slot_tag    [DRAIN_SLOTS];
  logic     [DRAIN_SLOTS-1:0][RUN_SLOTS-1:0] drain_runs;
  logic     [DRAIN_SLOTS-1:0][   WR_IDS-1:0] drain_ids;
  logic                                      drain_free_valid;
  logic     [DRAIN_IDX_W-1:0]                drain_free_index;
  logic                                      drain_ready_valid;
  logic     [DRAIN_IDX_W-1:0]                drain_ready_index;
  logic     [  RUN_SLOTS-1:0]                run_pop_mask;
  logic     [  RUN_SLOTS-1:0]                accept_runs;
  logic     [     WR_IDS-1:0]                accept_ids;
  logic     [     WR_IDS-1:0]                id_alloc_mask;
  logic                                      drain_done_q;
  mbo_tag_t                                  drain_done_tag_q;

  assign drain_tag    = cpl_wr_drain.tag;
  assign drain_accept = cpl_wr_drain_valid && drain_free_valid;
  assign wr_cpl_drain_ready = drain_free_valid;

  // Find a free slot and a finished drain
  always_comb begin
    drain_free_valid  = 1'b0;
    drain_free_index  = '0;
    drain_ready_valid = 1'b0;
    drain_ready_index = '0;
    for (int d = DRAIN_SLOTS - 1; d >= 0; d--) begin
      if (!drain_valid[d]) begin
        drain_free_valid = 1'b1;
        drain_free_index = DRAIN_IDX_W'(d);
      end
      if (drain_valid[d] && drain_runs[d] == '0 && drain_ids[d] == '0) begin
        drain_ready_valid = 1'b1;
        drain_ready_index = DRAIN_IDX_W'(d);
      end
    end
  end

  // Snapshot the runs and writes of the drained tag
  always_comb begin
    for (int s = 0; s < RUN_SLOTS; s++) begin
      run_pop_mask[s] = run_pop && run_pop_index == RUN_PTR_W'(s);
      accept_runs[s]  = run_slot_valid[s] && !run_pop_mask[s] && runs[s].tag == drain_tag;
    end
    for (int i = 0; i < WR_IDS; i++) begin
      id_alloc_mask[i] = id_alloc && id_next == WR_ID_W'(i);
      accept_ids[i]    = ((id_busy[i] && id_tag[i] == drain_tag) ||
          (id_alloc_mask[i] && desc_out.tag == drain_tag)) && !id_release[i];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_valid      <= '0;
      drain_runs       <= '0;
      drain_ids        <= '0;
      drain_done_q     <= 1'b0;
      drain_done_tag_q <= '0;
      for (int d = 0; d < DRAIN_SLOTS; d++) begin
        drain_slot_tag[d] <= '0;
      end
    end else begin
      for (int d = 0; d < DRAIN_SLOTS; d++) begin
        if (drain_accept && drain_free_index == DRAIN_IDX_W'(d)) begin
          drain_valid[d]    <= 1'b1;
          drain_slot_tag[d] <= drain_tag;
          drain_runs[d]     <= accept_runs;
          drain_ids[d]      <= accept_ids;
        end else begin
          drain_runs[d] <= drain_runs[d] & ~run_pop_mask;
          drain_ids[d]  <= (drain_ids[d] |
              (id_alloc_mask & {WR_IDS{desc_out.tag == drain_slot_tag[d]}})) & ~id_release;
          if (drain_ready_valid && drain_ready_index == DRAIN_IDX_W'(d)) begin
            drain_valid[d] <= 1'b0;
          end
        end
      end
      drain_done_q         <= drain_ready_valid;
      drain_done_tag_q.tag <= drain_slot_tag[drain_ready_index];
    end
  end

  assign wr_cpl_drain_done_valid = drain_done_q;
  assign wr_cpl_drain_done       = drain_done_tag_q;

endmodule
