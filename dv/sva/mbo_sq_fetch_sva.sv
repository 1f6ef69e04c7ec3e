// Submission fetcher checker

module mbo_sq_fetch_sva
  import mbo_pkg::*;
// The checks read only some fields of the claim and R payloads.
/* verilator lint_off UNUSEDSIGNAL */
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    qctx_fetch_claim_valid,
    input mbo_claim_t                              qctx_fetch_claim,
    input logic          [                    1:0] fetch_arb_slot_free,
    input logic                                    fetch_qctx_retire_valid,
    input logic                                    qctx_fetch_retire_ready,
    input mbo_retire_t                             fetch_qctx_retire,
    input logic                                    fetch_hport_ar_valid,
    input logic                                    hport_fetch_ar_ready,
    input mbo_ax_t                                 fetch_hport_ar,
    input logic                                    hport_fetch_r_valid,
    input mbo_r_t                                  hport_fetch_r,
    input logic                                    fetch_parse_sqe_valid,
    input logic                                    parse_fetch_sqe_ready,
    input logic                                    parse_fetch_io_ready,
    input logic                                    parse_fetch_admin_ready,
    input mbo_sqe_t                                fetch_parse_sqe,
    input logic                                    fetch_err_valid,
    input logic                                    err_fetch_ready,
    input mbo_err_rec_t                            fetch_err_record,
    input logic                                    claim_alloc,
    input logic                                    ar_queue_in_ready,
    input logic          [                    1:0] out_push,
    input logic          [                    1:0] out_in_ready,
    input logic                                    fill_valid_s1,
    input logic                                    fill_last_s1,
    input logic          [                    3:0] fill_beat_s1,
    input logic          [            CLAIM_W-1:0] fill_count_s1,
    input logic                                    fill_admin_s1,
    input logic                                    fill_slot_admin_s1,
    input logic          [$clog2(FETCH_SLOTS)-1:0] fill_slot_s1,
    input logic          [$clog2(ID_FETCH_NUM)-1:0] fill_id_s1,
    input logic                                    drain_read,
    input logic                                    buffer_we,
    input mbo_fn_state_t [          MAX_FUNCS-1:0] ctrl_all_fn_state,
    input logic          [        FETCH_SLOTS-1:0] slot_dropped,
    input logic          [$clog2(FETCH_SLOTS)-1:0] alloc_slot,
    input logic          [$clog2(ID_FETCH_NUM)-1:0] alloc_id,
    input logic          [        FETCH_SLOTS-1:0] slot_returned,
    input logic          [        FETCH_SLOTS-1:0] slot_unretired,
    input logic                                    first_retire,
    input logic                                    early_retire,
    input logic          [$clog2(FETCH_SLOTS)-1:0] early_slot,
    input logic                                    out_last_pop,
    input logic          [$clog2(FETCH_SLOTS)-1:0] out_slot,
    input logic                                    shared_push,
    input logic                                    shared_in_ready,
    input logic                                    shared_pop,
    input logic                                    shared_valid,
    input logic                                    shared_io_valid,
    input logic                                    shared_io_pop,
    input logic                                    admin_ar_pop
);
  /* verilator lint_on UNUSEDSIGNAL */

  // Waive the mixed reset warning in checkers. The disable iff clause samples rst_n,
  // which the linter reports against the asynchronous reset of the design flops.
  /* verilator lint_off SYNCASYNCNET */

  localparam int CREDIT_W = $clog2(FETCH_SLOTS + 1) + 1;
  localparam int OUTSTANDING_W = $clog2(FETCH_SLOTS + 1);
  localparam int ADMIN_SLOTS = FETCH_ADMIN_SLOTS;
  localparam int IO_SLOTS = FETCH_IO_SLOTS;

  logic [                     1:0][CREDIT_W-1:0] credit_used;
  logic                                         claim_admin;
  logic [       OUTSTANDING_W-1:0]              outstanding   [ID_FETCH_NUM];
  logic [$clog2(ID_FETCH_NUM)-1:0]              ar_id;
  logic [$clog2(ID_FETCH_NUM)-1:0]              r_id;
  logic [$clog2(ID_FETCH_NUM)-1:0]              fill_slot_id;
  logic                                         offer_waiting;
  logic [$clog2(FETCH_SLOTS+1)-1:0]             admin_passes;
  logic [           MAX_FUNCS-1:0][EPOCH_W-1:0] epoch_d1;
  logic [           MAX_FUNCS-1:0][EPOCH_W-1:0] epoch_d2;
  logic [           MAX_FUNCS-1:0][EPOCH_W-1:0] epoch_d3;

  // Handshakes
  mbo_vr_sva #(
      .WIDTH($bits(mbo_ax_t))
  ) u_ar_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(fetch_hport_ar_valid),
      .ready(hport_fetch_ar_ready),
      .data (fetch_hport_ar)
  );

  mbo_vr_sva #(
      .WIDTH($bits(mbo_sqe_t))
  ) u_sqe_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(fetch_parse_sqe_valid),
      .ready(parse_fetch_sqe_ready),
      .data (fetch_parse_sqe)
  );

  mbo_vr_sva #(
      .WIDTH($bits(mbo_retire_t))
  ) u_retire_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(fetch_qctx_retire_valid),
      .ready(qctx_fetch_retire_ready),
      .data (fetch_qctx_retire)
  );

  mbo_vr_sva #(
      .WIDTH(ERR_REC_W)
  ) u_err_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(fetch_err_valid),
      .ready(err_fetch_ready),
      .data (fetch_err_record)
  );

  // Track slot credits and reads per ID
  assign ar_id = fetch_hport_ar.id[$clog2(ID_FETCH_NUM)-1:0];
  assign r_id  = hport_fetch_r.id[$clog2(ID_FETCH_NUM)-1:0];

  assign claim_admin = qctx_fetch_claim.qid == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_used <= '0;
      for (int id = 0; id < ID_FETCH_NUM; id++) begin
        outstanding[id] <= '0;
      end
    end else begin
      for (int c = 0; c < 2; c++) begin
        credit_used[c] <= credit_used[c]
            + CREDIT_W'(qctx_fetch_claim_valid && (claim_admin == (c == 1)))
            - CREDIT_W'(fetch_arb_slot_free[c]);
      end
      for (int id = 0; id < ID_FETCH_NUM; id++) begin
        outstanding[id] <= outstanding[id]
            + OUTSTANDING_W'(fetch_hport_ar_valid && hport_fetch_ar_ready && (32'(ar_id) == id))
            - OUTSTANDING_W'(hport_fetch_r_valid && hport_fetch_r.last && (32'(r_id) == id));
      end
    end
  end

  // Claims stay inside the slot credit of their class
  a_claim_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
    qctx_fetch_claim_valid |-> (claim_admin ? credit_used[1] < CREDIT_W'(ADMIN_SLOTS)
        : credit_used[0] < CREDIT_W'(IO_SLOTS)))
  else $error("claim with every fetch slot of its class in use");

  a_claim_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    qctx_fetch_claim_valid |-> qctx_fetch_claim.count <= CLAIM_W'(FETCH_MAX_ENTRIES))
  else $error("claim count %0d above %0d", qctx_fetch_claim.count, FETCH_MAX_ENTRIES);

  a_free_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!fetch_arb_slot_free[0] || credit_used[0] != '0)
        && (!fetch_arb_slot_free[1] || credit_used[1] != '0))
  else $error("slot free pulse with no slot of the class in use");

  a_alloc_class :
  assert property (@(posedge clk) disable iff (!rst_n)
    claim_alloc |-> (alloc_slot >= $clog2(FETCH_SLOTS)'(IO_SLOTS)) == claim_admin)
  else $error("slot %0d taken by a claim of the other class", alloc_slot);

  a_admin_id :
  assert property (@(posedge clk) disable iff (!rst_n)
    claim_alloc && claim_admin |-> alloc_id == $clog2(ID_FETCH_NUM)'(ID_FETCH_NUM - 1))
  else $error("admin claim allocated on fetch ID %0d", alloc_id);

  // Reads and their beats
  a_ar_id_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_hport_ar_valid |-> (fetch_hport_ar.id >= HID_W'(ID_FETCH_BASE))
        && (fetch_hport_ar.id < HID_W'(ID_FETCH_BASE + ID_FETCH_NUM)))
  else $error("fetch ARID %0d outside the fetch range", fetch_hport_ar.id);

  a_ar_len :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_hport_ar_valid |-> fetch_hport_ar.len[0] && (fetch_hport_ar.len < HLEN_W'(2 * FETCH_MAX_ENTRIES)))
  else $error("fetch ARLEN %0d is not a whole number of entries", fetch_hport_ar.len);

  a_ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_hport_ar_valid |-> fetch_hport_ar.addr[5:0] == '0)
  else $error("fetch ARADDR %h not entry aligned", fetch_hport_ar.addr);

  a_shared_room :
  assert property (@(posedge clk) disable iff (!rst_n) shared_push |-> shared_in_ready)
  else $error("class queue of the shared read ID overflow");

  a_shared_answer :
  assert property (@(posedge clk) disable iff (!rst_n) shared_pop |-> shared_valid)
  else $error("read of the shared ID answered with no read noted");

  // Admin reads pass a waiting I/O read of the shared ID at most once per admin slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admin_passes <= '0;
    end else if (!shared_io_valid || shared_io_pop) begin
      admin_passes <= '0;
    end else if (admin_ar_pop) begin
      admin_passes <= admin_passes + 1'b1;
    end
  end

  a_admin_passes :
  assert property (@(posedge clk) disable iff (!rst_n)
    admin_passes <= ($bits(admin_passes))'(ADMIN_SLOTS))
  else $error("%0d admin reads passed one waiting I/O read of the shared ID", admin_passes);

  a_ar_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) claim_alloc |-> ar_queue_in_ready)
  else $error("read queue overflow");

  // Offer a read only on an ID with room at the host port
  a_ar_id_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_hport_ar_valid |-> outstanding[ar_id] < OUTSTANDING_W'(HID_READS))
  else $error("read offered on fetch ID %0d with %0d reads out", ar_id, outstanding[ar_id]);

  a_r_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
    hport_fetch_r_valid |-> outstanding[r_id] != '0)
  else $error("R beat for ID %0d with no read outstanding", hport_fetch_r.id);

  a_r_last_iff_final_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_valid_s1 |-> fill_last_s1 == (fill_beat_s1 == 4'({fill_count_s1, 1'b0} - 1'b1)))
  else
    $error(
        "RLAST %0b on beat %0d of a %0d-entry read, but it must be set on the final beat %0d only",
        fill_last_s1,
        fill_beat_s1,
        fill_count_s1,
        2 * fill_count_s1 - 1
    );

  // Fill each beat into a slot of its class and ID
  assign fill_slot_id = (fill_slot_s1 >= $clog2(FETCH_SLOTS)'(IO_SLOTS))
      ? $clog2(ID_FETCH_NUM)'(ID_FETCH_NUM - 1) : fill_slot_s1[$clog2(ID_FETCH_NUM)-1:0];

  a_fill_class :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_valid_s1 |-> fill_admin_s1 == fill_slot_admin_s1)
  else $error("beat of class %0b filled into slot %0d of class %0b", fill_admin_s1, fill_slot_s1,
              fill_slot_admin_s1);

  a_fill_id :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_valid_s1 |-> fill_slot_id == fill_id_s1)
  else $error("beat of fetch ID %0d filled into slot %0d, which reads on ID %0d", fill_id_s1,
              fill_slot_s1, fill_slot_id);

  // Buffer port and queues
  a_fill_priority :
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid_s1 |-> buffer_we && !drain_read)
  else $error("drain read in a fill cycle");

  // Entries of a claim overtaken by a disable
  // The mark follows the disable start by up to two cycles, so the check waits until the
  // epoch has been steady for three. An entry already on offer keeps its payload.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_d1 <= '0;
      epoch_d2 <= '0;
      epoch_d3 <= '0;
    end else begin
      for (int f = 0; f < MAX_FUNCS; f++) begin
        epoch_d1[f] <= ctrl_all_fn_state[f].epoch;
      end
      epoch_d2 <= epoch_d1;
      epoch_d3 <= epoch_d2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_waiting <= 1'b0;
    end else begin
      offer_waiting <= fetch_parse_sqe_valid && !parse_fetch_sqe_ready;
    end
  end

  a_stale_epoch_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_parse_sqe_valid && !offer_waiting && (fetch_parse_sqe.epoch != ctrl_all_fn_state[fetch_parse_sqe.fn].epoch)
        && (epoch_d3[fetch_parse_sqe.fn] == ctrl_all_fn_state[fetch_parse_sqe.fn].epoch)
        |-> fetch_parse_sqe.drop)
  else $error("entry of function %0d with a stale epoch is not dropped", fetch_parse_sqe.fn);

  a_dropped_claim :
  assert property (@(posedge clk) disable iff (!rst_n)
    claim_alloc && !(ctrl_all_fn_state[qctx_fetch_claim.fn].ready
        && !ctrl_all_fn_state[qctx_fetch_claim.fn].disabling)
        |=> slot_dropped[$past(
      alloc_slot
  )])
  else $error("claim of a function that is not ready is not marked dropped");

  // Each claim retires once, early only when dropped and read
  a_alloc_retired :
  assert property (@(posedge clk) disable iff (!rst_n) claim_alloc |-> !slot_unretired[alloc_slot])
  else $error("slot %0d claimed again before its retire", alloc_slot);

  a_early_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
    early_retire |-> slot_unretired[early_slot] && slot_dropped[early_slot]
        && slot_returned[early_slot])
  else $error("early retire of slot %0d that is live, unread or retired", early_slot);

  a_one_retire :
  assert property (@(posedge clk) disable iff (!rst_n) !(first_retire && early_retire))
  else $error("two retires in one cycle");

  a_freed_retired :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_last_pop |-> !slot_unretired[out_slot] || first_retire)
  else $error("slot %0d freed before its retire", out_slot);

  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) (out_push & ~out_in_ready) == '0)
  else $error("entry queue overflow");

  // Offers only to a class with room, and always taken
  a_offer_class_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_parse_sqe_valid |-> ((fetch_parse_sqe.qid == '0) ? parse_fetch_admin_ready
        : parse_fetch_io_ready))
  else $error("entry of qid %0d offered while its class is full", fetch_parse_sqe.qid);

  a_offer_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_parse_sqe_valid |-> parse_fetch_sqe_ready)
  else $error("entry offered to the parser but not taken");

  /* verilator lint_on SYNCASYNCNET */

endmodule
