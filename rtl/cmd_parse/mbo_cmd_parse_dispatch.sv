// Command dispatch and release

module mbo_cmd_parse_dispatch
  import mbo_pkg::*;
  import mbo_cmd_parse_pkg::*;
#(
    parameter  int IO_DEPTH      = 6,
    parameter  int ADMIN_DEPTH   = 6,
    parameter  int NUM_FUNCS     = 1,
    localparam int IO_COUNT_W    = $clog2(IO_DEPTH + 1),
    localparam int ADMIN_COUNT_W = $clog2(ADMIN_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Current epoch of every function
    input logic [MAX_FUNCS-1:0][EPOCH_W-1:0] fn_epoch,

    // Checked entries
    input  logic                                    disp_valid_s5,
    input  parse_disp_t                             disp_s5,
    output logic        [DISP_QUEUES-1:0]           disp_return,
    output logic        [DISP_QUEUES-1:0]           disp_leave,
    output logic        [DISP_QUEUES-1:0][FN_W-1:0] disp_leave_fn,
    output logic        [DISP_QUEUES-1:0]           disp_drain,
    output logic        [DISP_QUEUES-1:0][FN_W-1:0] disp_drain_fn,

    // Command stream and mailbox
    output logic     cmd_valid,
    input  logic     cmd_ready,
    output mbo_cmd_t cmd,
    output logic     mbx_valid,
    input  logic     mbx_ready,
    output mbo_mbx_t mbx,

    // PRP walker
    output logic                           parse_walk_reg_valid,
    input  logic                           walk_parse_reg_ready,
    output mbo_prp_reg_t                   parse_walk_reg,
    input  logic                           walk_parse_release_valid,
    input  logic         [LIST_SLOT_W-1:0] walk_parse_release_slot,
    input  logic                           walk_parse_release_error,
    input  logic         [            7:0] walk_parse_release_code,
    input  logic                           walk_parse_slot_free_valid,
    input  logic         [LIST_SLOT_W-1:0] walk_parse_slot_free_slot,

    // Read mover
    output logic             parse_rd_release_valid,
    input  logic             rd_parse_release_ready,
    output mbo_h2d_release_t parse_rd_release,

    // Error records
    output logic         parse_err_valid,
    input  logic         err_parse_ready,
    output mbo_err_rec_t parse_err_record,

    // Tags handed over or closed here
    output logic          [BACK_SOURCES-1:0]            back_valid,
    output logic          [BACK_SOURCES-1:0][TAG_W-1:0] back_tag,
    output logic          [BACK_SOURCES-1:0][ FN_W-1:0] back_fn,
    output logic                                        front_free_valid,
    output mbo_tag_free_t                               front_free
);

  localparam int FREE_DEPTH = 2;

  // Queues and their heads
  logic             [         DISP_QUEUES-1:0]              queue_in_valid;
  logic             [         DISP_QUEUES-1:0]              queue_in_ready;
  logic             [         DISP_QUEUES-1:0]              head_valid;
  parse_disp_t      [         DISP_QUEUES-1:0]              head;
  logic             [         DISP_QUEUES-1:0]              head_old;
  logic             [         DISP_QUEUES-1:0]              head_pop;
  logic             [         DISP_QUEUES-1:0]              drain_valid;
  mbo_tag_free_t    [         DISP_QUEUES-1:0]              drain_free;
  logic             [         DISP_QUEUES-1:0]              drain_ready;
  logic             [         DISP_QUEUES-1:0]              err_request;
  logic             [         DISP_QUEUES-1:0]              err_grant;
  mbo_err_rec_t     [         DISP_QUEUES-1:0]              head_err;
  logic             [         DISP_QUEUES-1:0]              reg_request;
  logic             [         DISP_QUEUES-1:0]              reg_want;
  logic             [         DISP_QUEUES-1:0]              reg_select;
  logic             [         DISP_QUEUES-1:0]              reg_offered;
  mbo_prp_reg_t     [         DISP_QUEUES-1:0]              reg_payload;
  logic             [         DISP_QUEUES-1:0]              rel_request;
  logic             [         DISP_QUEUES-1:0]              rel_grant;
  logic             [         DISP_QUEUES-1:0]              rel_fire;
  parse_rel_t       [         DISP_QUEUES-1:0]              head_rel;
  logic             [         DISP_QUEUES-1:0]              free_request;
  logic             [         DISP_QUEUES-1:0]              free_grant;
  mbo_tag_free_t    [         DISP_QUEUES-1:0]              head_free;
  logic             [         DISP_QUEUES-1:0]              rd_request;

  // Turns of the heads on the shared steps
  logic                                                     err_admin_turn;
  logic                                                     err_pick_admin;
  logic                                                     err_head_fire;
  logic                                                     reg_admin_turn;
  logic                                                     free_admin_turn;
  logic                                                     free_pick_admin;
  logic                                                     free_head_fire;
  logic                                                     rd_admin_turn;
  logic                                                     rd_pick_admin;
  logic                                                     rd_head_fire;

  // Walker port owner
  logic                                                     reg_owner;
  logic                                                     reg_contest;
  logic                                                     reg_offered_any;
  logic                                                     reg_fire;
  logic                                                     slot_ready;
  logic             [         LIST_SLOT_W-1:0]              slot_next;

  // Held list commands
  logic                                                     held_cmd_claim;
  logic                                                     held_mbx_claim;
  logic                                                     held_err_claim;
  logic                                                     held_rd_claim;
  logic                                                     held_rel_request;
  logic                                                     held_rel_grant;
  parse_rel_t                                               held_rel;
  logic                                                     held_err_request;
  logic                                                     held_err_grant;
  mbo_err_rec_t                                             held_err;
  logic                                                     held_free_request;
  logic                                                     held_free_grant;
  mbo_tag_free_t                                            held_free;

  // Shared outputs
  logic                                                     err_in_valid;
  mbo_err_rec_t                                             err_in;
  logic                                                     err_in_ready;
  logic                                                     held_cmd;
  logic                                                     held_mbx;
  logic                                                     held_rd;
  logic                                                     admin_rd;
  logic                                                     cmd_push;
  logic                                                     mbx_push;
  logic                                                     rd_push;
  // Each output takes only its own fields of a release.
  /* verilator lint_off UNUSEDSIGNAL */
  parse_rel_t                                               cmd_rel;
  parse_rel_t                                               mbx_rel;
  parse_rel_t                                               rd_rel;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [             EPOCH_W-1:0]              cmd_epoch;
  logic             [             EPOCH_W-1:0]              mbx_epoch;
  logic                                                     cmd_in_ready;
  logic                                                     mbx_in_ready;
  logic                                                     rd_in_ready;
  mbo_cmd_t                                                 cmd_in;
  mbo_mbx_t                                                 mbx_in;
  mbo_h2d_release_t                                         rd_in;
  logic                                                     cmd_hand;
  logic                                                     mbx_hand;
  logic                                                     free_in_valid;
  mbo_tag_free_t                                            free_in;
  logic                                                     free_in_ready;
  logic                                                     drain_fifo_in_valid;
  mbo_tag_free_t                                            drain_fifo_in;
  logic                                                     drain_fifo_in_ready;
  logic                                                     free_fifo_valid;
  mbo_tag_free_t                                            free_fifo_out;
  logic                                                     drain_fifo_valid;
  mbo_tag_free_t                                            drain_fifo_out;

  // Levels and flags seen only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                     disp_in_ready;
  logic             [         DISP_QUEUES-1:0][   FN_W-1:0] rel_main_fn;
  logic             [         DISP_QUEUES-1:0][EPOCH_W-1:0] rel_main_epoch;
  logic             [          IO_COUNT_W-1:0]              io_count;
  logic             [       ADMIN_COUNT_W-1:0]              admin_count;
  logic             [$clog2(FREE_DEPTH+1)-1:0]              free_fifo_count;
  logic             [$clog2(FREE_DEPTH+1)-1:0]              drain_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Queue checked entries by class
  // The parser front only accepts an entry with room reserved in its queue, so the push never
  // waits. Admin entries for firmware never wait behind I/O entries for the back end.
  assign queue_in_valid[DISP_IO] = disp_valid_s5 && !disp_s5.admin;
  assign queue_in_valid[DISP_ADMIN] = disp_valid_s5 && disp_s5.admin;
  assign disp_in_ready = disp_s5.admin ? queue_in_ready[DISP_ADMIN] : queue_in_ready[DISP_IO];

  mbo_cmd_parse_queue #(
      .DEPTH    (IO_DEPTH),
      .NUM_FUNCS(NUM_FUNCS)
  ) u_io_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .fn_epoch   (fn_epoch),
      .in_valid   (queue_in_valid[DISP_IO]),
      .in_ready   (queue_in_ready[DISP_IO]),
      .in_data    (disp_s5),
      .head_valid (head_valid[DISP_IO]),
      .head_pop   (head_pop[DISP_IO]),
      .head       (head[DISP_IO]),
      .head_old   (head_old[DISP_IO]),
      .drain_valid(drain_valid[DISP_IO]),
      .drain_free (drain_free[DISP_IO]),
      .drain_ready(drain_ready[DISP_IO]),
      .drain_done (disp_drain[DISP_IO]),
      .drain_fn   (disp_drain_fn[DISP_IO]),
      .slot_return(disp_return[DISP_IO]),
      .count      (io_count)
  );

  mbo_cmd_parse_queue #(
      .DEPTH    (ADMIN_DEPTH),
      .NUM_FUNCS(NUM_FUNCS)
  ) u_admin_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .fn_epoch   (fn_epoch),
      .in_valid   (queue_in_valid[DISP_ADMIN]),
      .in_ready   (queue_in_ready[DISP_ADMIN]),
      .in_data    (disp_s5),
      .head_valid (head_valid[DISP_ADMIN]),
      .head_pop   (head_pop[DISP_ADMIN]),
      .head       (head[DISP_ADMIN]),
      .head_old   (head_old[DISP_ADMIN]),
      .drain_valid(drain_valid[DISP_ADMIN]),
      .drain_free (drain_free[DISP_ADMIN]),
      .drain_ready(drain_ready[DISP_ADMIN]),
      .drain_done (disp_drain[DISP_ADMIN]),
      .drain_fn   (disp_drain_fn[DISP_ADMIN]),
      .slot_return(disp_return[DISP_ADMIN]),
      .count      (admin_count)
  );

  // Take each head through its steps
  for (genvar q = 0; q < DISP_QUEUES; q++) begin : g_head
    mbo_cmd_parse_head u_head (
        .clk         (clk),
        .rst_n       (rst_n),
        .head_valid  (head_valid[q]),
        .head        (head[q]),
        .head_old    (head_old[q]),
        .head_pop    (head_pop[q]),
        .err_request (err_request[q]),
        .err_grant   (err_grant[q]),
        .err_record  (head_err[q]),
        .reg_request (reg_request[q]),
        .reg_want    (reg_want[q]),
        .reg_select  (reg_select[q]),
        .walk_ready  (walk_parse_reg_ready),
        .slot_ready  (slot_ready),
        .reg_offered (reg_offered[q]),
        .reg_payload (reg_payload[q]),
        .rel_request (rel_request[q]),
        .rel_grant   (rel_grant[q]),
        .rel         (head_rel[q]),
        .free_request(free_request[q]),
        .free_grant  (free_grant[q]),
        .free        (head_free[q])
    );

    assign disp_leave[q]    = head_pop[q] && !head[q].discard;
    assign disp_leave_fn[q] = head[q].fn;
  end

  // Error records
  // Held list errors go first, then the heads in turn.
  assign err_pick_admin = err_request[DISP_ADMIN] && (!err_request[DISP_IO] || err_admin_turn);
  assign held_err_grant = err_in_ready;
  assign err_grant[DISP_ADMIN] = err_in_ready && !held_err_request && !held_err_claim
      && err_pick_admin;
  assign err_grant[DISP_IO] = err_in_ready && !held_err_request && !held_err_claim
      && !err_pick_admin;
  assign err_in_valid = held_err_request || ((|err_request) && !held_err_claim);
  assign err_head_fire = err_in_ready && !held_err_request && !held_err_claim && (|err_request);

  always_comb begin
    if (held_err_request) begin
      err_in = held_err;
    end else if (err_pick_admin) begin
      err_in = head_err[DISP_ADMIN];
    end else begin
      err_in = head_err[DISP_IO];
    end
  end

  mbo_skid #(
      .WIDTH(ERR_REC_W)
  ) u_err_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (err_in_valid),
      .in_ready (err_in_ready),
      .in_data  (err_in),
      .out_valid(parse_err_valid),
      .out_ready(err_parse_ready),
      .out_data (parse_err_record)
  );

  // Walker registration
  // An offer stays with its head until the walker takes it, otherwise the heads take turns. The
  // owner follows the wants alone, so the payload never waits for the epoch checks, which read
  // the function state late in the cycle. A head whose function began a disable sends nothing
  // and keeps its turn for the cycle or two until it is closed, and the other head then waits.
  // While no head requests, the payload can show either head.
  assign reg_offered_any = |reg_offered;
  assign reg_contest = !reg_offered_any && reg_want[DISP_ADMIN] && reg_want[DISP_IO];
  assign reg_owner = reg_offered_any ? reg_offered[DISP_ADMIN]
      : (reg_contest ? reg_admin_turn : reg_want[DISP_ADMIN]);
  assign reg_select[DISP_ADMIN] = reg_owner;
  assign reg_select[DISP_IO] = !reg_owner;
  assign parse_walk_reg_valid = reg_owner ? reg_request[DISP_ADMIN] : reg_request[DISP_IO];
  assign reg_fire = parse_walk_reg_valid && walk_parse_reg_ready;

  always_comb begin
    parse_walk_reg = reg_owner ? reg_payload[DISP_ADMIN] : reg_payload[DISP_IO];
    parse_walk_reg.list_slot = parse_walk_reg.list ? slot_next : '0;
  end

  mbo_cmd_parse_held #(
      .NUM_FUNCS(NUM_FUNCS)
  ) u_held (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .fn_epoch                  (fn_epoch),
      .reg_valid                 (parse_walk_reg_valid),
      .reg_offered               (reg_offered_any),
      .slot_ready                (slot_ready),
      .slot_next                 (slot_next),
      .slot_alloc                (reg_fire && parse_walk_reg.list),
      .alloc_rel                 (reg_owner ? head_rel[DISP_ADMIN] : head_rel[DISP_IO]),
      .walk_parse_release_valid  (walk_parse_release_valid),
      .walk_parse_release_slot   (walk_parse_release_slot),
      .walk_parse_release_error  (walk_parse_release_error),
      .walk_parse_release_code   (walk_parse_release_code),
      .walk_parse_slot_free_valid(walk_parse_slot_free_valid),
      .walk_parse_slot_free_slot (walk_parse_slot_free_slot),
      .cmd_room                  (cmd_in_ready),
      .mbx_room                  (mbx_in_ready),
      .err_room                  (err_in_ready),
      .free_room                 (free_in_ready),
      .cmd_claim                 (held_cmd_claim),
      .mbx_claim                 (held_mbx_claim),
      .err_claim                 (held_err_claim),
      .rd_claim                  (held_rd_claim),
      .rel_request               (held_rel_request),
      .rel_grant                 (held_rel_grant),
      .rel                       (held_rel),
      .err_request               (held_err_request),
      .err_grant                 (held_err_grant),
      .err_record                (held_err),
      .free_request              (held_free_request),
      .free_grant                (held_free_grant),
      .free                      (held_free)
  );

  // Release to the offer stages
  // A held entry goes ahead of the head of its own class only, from the cycle it is read, and
  // one H2D release enters the read mover queue a cycle, so a held output never stops the other
  // class.
  assign held_cmd = held_rel_request && !held_rel.admin;
  assign held_mbx = held_rel_request && held_rel.admin;
  assign held_rel_grant = (held_rel.admin ? mbx_in_ready : cmd_in_ready)
      && (!held_rel.h2d || rd_in_ready);
  assign held_rd = held_rel_request && held_rel_grant && held_rel.h2d;

  // Heads that could release now but for the read mover queue take it in turn
  assign rd_request[DISP_ADMIN] = rel_request[DISP_ADMIN] && head_rel[DISP_ADMIN].h2d
      && !held_mbx && !held_mbx_claim && mbx_in_ready;
  assign rd_request[DISP_IO] = rel_request[DISP_IO] && head_rel[DISP_IO].h2d && !held_cmd
      && !held_cmd_claim && cmd_in_ready;
  assign rd_pick_admin = rd_request[DISP_ADMIN] && (!rd_request[DISP_IO] || rd_admin_turn);
  assign rd_head_fire = rd_in_ready && !held_rd && !held_rd_claim && (|rd_request);

  assign rel_grant[DISP_ADMIN] = !held_mbx && !held_mbx_claim && mbx_in_ready
      && (!head_rel[DISP_ADMIN].h2d
      || (rd_in_ready && !held_rd && !held_rd_claim && rd_pick_admin));
  assign admin_rd = rel_request[DISP_ADMIN] && rel_grant[DISP_ADMIN] && head_rel[DISP_ADMIN].h2d;
  assign rel_grant[DISP_IO] = !held_cmd && !held_cmd_claim && cmd_in_ready
      && (!head_rel[DISP_IO].h2d || (rd_in_ready && !held_rd && !held_rd_claim && !rd_pick_admin));

  assign rel_fire = rel_request & rel_grant;
  assign cmd_push = (held_cmd && held_rel_grant) || rel_fire[DISP_IO];
  assign mbx_push = (held_mbx && held_rel_grant) || rel_fire[DISP_ADMIN];
  assign rd_push = held_rd || admin_rd || (rel_fire[DISP_IO] && head_rel[DISP_IO].h2d);

  // Pick each release and its epoch
  // Every release carries the epoch of its fetch, so a held list release of an older epoch is
  // never offered as a live command and no function lookup follows the pick.
  assign cmd_rel = held_cmd ? held_rel : head_rel[DISP_IO];
  assign mbx_rel = held_mbx ? held_rel : head_rel[DISP_ADMIN];
  assign cmd_epoch = cmd_rel.epoch;
  assign mbx_epoch = mbx_rel.epoch;

  always_comb begin
    if (held_rd) begin
      rd_rel = held_rel;
    end else if (admin_rd) begin
      rd_rel = head_rel[DISP_ADMIN];
    end else begin
      rd_rel = head_rel[DISP_IO];
    end
  end

  always_comb begin
    cmd_in        = '0;
    cmd_in.sqe    = cmd_rel.sqe;
    cmd_in.tag    = cmd_rel.tag;
    cmd_in.fn     = cmd_rel.fn;
    cmd_in.qid    = cmd_rel.qid;
    cmd_in.length = cmd_rel.length;
    mbx_in        = '0;
    mbx_in.sqe    = mbx_rel.sqe;
    mbx_in.tag    = mbx_rel.tag;
    mbx_in.fn     = mbx_rel.fn;
    mbx_in.length = mbx_rel.length;
    mbx_in.check  = mbx_rel.check;
    rd_in         = '0;
    rd_in.tag     = rd_rel.tag;
    rd_in.fn      = rd_rel.fn;
    rd_in.length  = rd_rel.length;
  end

  for (genvar q = 0; q < DISP_QUEUES; q++) begin : g_main_release
    assign rel_main_fn[q]    = head[q].fn;
    assign rel_main_epoch[q] = head[q].epoch;
  end

  // Offer one command and one admin entry at a time
  // One entry every two cycles on each output is far above the command rate.
  mbo_cmd_parse_offer #(
      .WIDTH($bits(mbo_cmd_t))
  ) u_cmd_offer (
      .clk      (clk),
      .rst_n    (rst_n),
      .fn_epoch (fn_epoch),
      .in_valid (cmd_push),
      .in_ready (cmd_in_ready),
      .in_data  (cmd_in),
      .in_fn    (cmd_rel.fn),
      .in_epoch (cmd_epoch),
      .out_valid(cmd_valid),
      .out_ready(cmd_ready),
      .out_data (cmd),
      .hand     (cmd_hand)
  );

  mbo_cmd_parse_offer #(
      .WIDTH($bits(mbo_mbx_t))
  ) u_mbx_offer (
      .clk      (clk),
      .rst_n    (rst_n),
      .fn_epoch (fn_epoch),
      .in_valid (mbx_push),
      .in_ready (mbx_in_ready),
      .in_data  (mbx_in),
      .in_fn    (mbx_rel.fn),
      .in_epoch (mbx_epoch),
      .out_valid(mbx_valid),
      .out_ready(mbx_ready),
      .out_data (mbx),
      .hand     (mbx_hand)
  );

  // Hold one release at a time for the read mover
  // The read mover sees every release that has left here, so a close that overtakes its
  // command's release waits for it. A skid would hide a second release behind the offered one,
  // so the register takes the read mover's ready instead, which comes from its queue count.
  assign rd_in_ready = !parse_rd_release_valid || rd_parse_release_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parse_rd_release_valid <= 1'b0;
    end else if (rd_in_ready) begin
      parse_rd_release_valid <= rd_push;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_push) begin
      parse_rd_release <= rd_in;
    end
  end

  // Tags closed at the heads and by the walker
  assign free_pick_admin = free_request[DISP_ADMIN] && (!free_request[DISP_IO] || free_admin_turn);
  assign held_free_grant = free_in_ready;
  assign free_grant[DISP_ADMIN] = free_in_ready && !held_free_request && free_pick_admin;
  assign free_grant[DISP_IO] = free_in_ready && !held_free_request && !free_pick_admin;
  assign free_in_valid = held_free_request || (|(free_request & free_grant));
  assign free_head_fire = free_in_ready && !held_free_request && (|free_request);

  always_comb begin
    if (held_free_request) begin
      free_in = held_free;
    end else if (free_pick_admin) begin
      free_in = head_free[DISP_ADMIN];
    end else begin
      free_in = head_free[DISP_IO];
    end
  end

  mbo_fifo #(
      .WIDTH($bits(mbo_tag_free_t)),
      .DEPTH(FREE_DEPTH)
  ) u_free_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (free_in_valid),
      .in_ready (free_in_ready),
      .in_data  (free_in),
      .out_valid(free_fifo_valid),
      .out_ready(1'b1),
      .out_data (free_fifo_out),
      .count    (free_fifo_count)
  );

  // Pass each turn to the other head
  // A turn moves only when a head is served, so a head that waits is served before the other
  // head is served twice on the same step.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_admin_turn  <= 1'b0;
      reg_admin_turn  <= 1'b0;
      free_admin_turn <= 1'b0;
      rd_admin_turn   <= 1'b0;
    end else begin
      if (err_head_fire) begin
        err_admin_turn <= !err_pick_admin;
      end
      if (reg_fire) begin
        reg_admin_turn <= !reg_owner;
      end
      if (free_head_fire) begin
        free_admin_turn <= !free_pick_admin;
      end
      if (rd_head_fire) begin
        rd_admin_turn <= !rd_pick_admin;
      end
    end
  end

  // Tags of stale entries behind the heads
  // They have their own queue, so a drain never lengthens the head path.
  assign drain_ready[DISP_IO] = drain_fifo_in_ready;
  assign drain_ready[DISP_ADMIN] = drain_fifo_in_ready && !drain_valid[DISP_IO];
  assign drain_fifo_in_valid = |drain_valid;
  assign drain_fifo_in = drain_valid[DISP_IO] ? drain_free[DISP_IO] : drain_free[DISP_ADMIN];

  mbo_fifo #(
      .WIDTH($bits(mbo_tag_free_t)),
      .DEPTH(FREE_DEPTH)
  ) u_drain_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (drain_fifo_in_valid),
      .in_ready (drain_fifo_in_ready),
      .in_data  (drain_fifo_in),
      .out_valid(drain_fifo_valid),
      .out_ready(!free_fifo_valid),
      .out_data (drain_fifo_out),
      .count    (drain_fifo_count)
  );

  // Merge the two free queues onto the pool port
  // The free port to the pools is taken from the completion engine only in the cycles one of
  // these queues has a tag.
  assign front_free_valid = free_fifo_valid || drain_fifo_valid;
  assign front_free = free_fifo_valid ? free_fifo_out : drain_fifo_out;

  // Tags pass to the back end or firmware as they leave
  assign back_valid[BACK_CMD] = cmd_hand;
  assign back_tag[BACK_CMD]   = cmd.tag;
  assign back_fn[BACK_CMD]    = cmd.fn;
  assign back_valid[BACK_MBX] = mbx_hand;
  assign back_tag[BACK_MBX]   = mbx.tag;
  assign back_fn[BACK_MBX]    = mbx.fn;
  assign back_valid[BACK_ERR] = parse_err_valid && err_parse_ready && parse_err_record.tag_valid;
  assign back_tag[BACK_ERR]   = parse_err_record.tag;
  assign back_fn[BACK_ERR]    = parse_err_record.fn;

endmodule
