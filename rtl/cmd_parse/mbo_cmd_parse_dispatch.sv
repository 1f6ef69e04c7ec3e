// Command dispatch and release

module mbo_cmd_parse_dispatch
  import mbo_pkg::*;
  import mbo_cmd_parse_pkg::*;
#(
    parameter  int DEPTH   = 6,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Current epoch of every function
    input logic [MAX_FUNCS-1:0][EPOCH_W-1:0] fn_epoch,

    // Checked entries
    input  logic                   disp_valid_s5,
    input  parse_disp_t            disp_s5,
    output logic                   disp_pop,
    output logic        [FN_W-1:0] disp_pop_fn,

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

  localparam int REL_W = $bits(parse_rel_t);
  localparam int SLOT_COUNT_W = $clog2(LIST_SLOTS + 1);
  localparam int FREE_DEPTH = 2;

  // Walker events for a held command
  typedef enum logic [1:0] {
    HELD_RELEASE = 2'd0,
    HELD_ERROR   = 2'd1,
    HELD_CANCEL  = 2'd2
  } held_kind_e;

  typedef struct packed {
    logic [LIST_SLOT_W-1:0] slot;
    logic                   error;
    logic [7:0]             code;
  } release_evt_t;

  // Dispatch queue
  logic                                        head_valid;
  parse_disp_t                                 head;

  // Steps of the head entry
  logic                                        head_valid_cmd;
  logic                                        head_old;
  logic                                        head_stale;
  logic                                        reg_offered;
  logic                                        need_free;
  logic                                        head_free_push;
  logic                                        need_err;
  logic                                        need_reg;
  logic                                        need_rel;
  logic                                        need_hold;
  logic                                        err_done;
  logic                                        reg_done;
  logic                                        rel_done;
  logic                                        err_push;
  logic                                        reg_fire;
  logic                                        reg_clear;
  logic                                        rel_push_main;
  mbo_err_rec_t                                head_err;
  parse_rel_t                                  head_rel;

  // List slots and held entries
  logic             [          LIST_SLOTS-1:0] slot_walker;
  logic             [          LIST_SLOTS-1:0] slot_waiting;
  logic             [          LIST_SLOTS-1:0] slot_released;
  logic                                        slot_ready;
  logic             [         LIST_SLOT_W-1:0] slot_next;
  logic             [         LIST_SLOT_W-1:0] slot_pick;
  logic             [         LIST_SLOT_W-1:0] slot_offered;
  logic                                        slot_alloc;
  logic                                        slot_cancel;
  release_evt_t                                release_in;
  logic                                        release_fifo_valid;
  release_evt_t                                release_fifo_out;
  logic                                        cancel_fifo_valid;
  logic             [         LIST_SLOT_W-1:0] cancel_fifo_slot;
  logic                                        held_read;
  logic                                        held_read_release;
  logic             [         LIST_SLOT_W-1:0] held_read_slot;
  logic                                        held_read_s1;
  parse_rel_t                                  held_rdata_s1;
  held_kind_e                                  held_kind_s1;
  logic             [                     7:0] held_code_s1;
  logic             [         LIST_SLOT_W-1:0] held_slot_s1;
  logic                                        held_valid_s2;
  parse_rel_t                                  held_s2;
  held_kind_e                                  held_kind_s2;
  logic             [                     7:0] held_code_s2;
  logic             [         LIST_SLOT_W-1:0] held_slot_s2;
  logic                                        held_to_release;
  logic                                        held_to_err;
  logic                                        held_to_free;
  parse_rel_t                                  held_rel;
  mbo_err_rec_t                                held_err;
  logic                                        rel_push_held;
  logic                                        err_push_held;
  logic                                        free_push_held;
  logic                                        held_done;

  // Tags closed before release
  logic                                        free_in_valid;
  mbo_tag_free_t                               free_in;
  logic                                        free_in_ready;
  logic                                        err_in_valid;
  mbo_err_rec_t                                err_in;

  // Release queues
  parse_rel_t                                  rel_in;
  logic                                        rel_push;
  logic                                        rel_room;
  logic                                        cmd_in_ready;
  logic                                        mbx_in_ready;
  logic                                        rd_in_ready;
  mbo_cmd_t                                    cmd_in;
  mbo_mbx_t                                    mbx_in;
  mbo_h2d_release_t                            rd_in;
  logic                                        err_in_ready;

  // Offered entries with the epoch of their release
  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    mbo_cmd_t           cmd;
  } cmd_stage_t;

  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    mbo_mbx_t           mbx;
  } mbx_stage_t;

  cmd_stage_t                                  cmd_stage_in;
  cmd_stage_t                                  cmd_stage;
  mbx_stage_t                                  mbx_stage_in;
  mbx_stage_t                                  mbx_stage;
  logic                                        cmd_disabled;
  logic                                        mbx_disabled;
  logic                                        cmd_hand;
  logic                                        mbx_hand;
  logic                                        cmd_handed;
  logic                                        mbx_handed;

  // Queue levels seen only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic             [             COUNT_W-1:0] disp_count;
  logic                                        disp_in_ready;
  logic                                        release_fifo_in_ready;
  logic                                        cancel_fifo_in_ready;
  logic             [        SLOT_COUNT_W-1:0] release_fifo_count;
  logic             [        SLOT_COUNT_W-1:0] cancel_fifo_count;
  logic             [$clog2(FREE_DEPTH+1)-1:0] free_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Queue checked entries
  // The parser front only accepts an entry with room reserved here, so the push never waits.
  mbo_fifo #(
      .WIDTH($bits(parse_disp_t)),
      .DEPTH(DEPTH)
  ) u_disp_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (disp_valid_s5),
      .in_ready (disp_in_ready),
      .in_data  (disp_s5),
      .out_valid(head_valid),
      .out_ready(disp_pop),
      .out_data (head),
      .count    (disp_count)
  );

  // Steps the head entry needs
  // A tagged head whose function began a disable after its allocation is closed here and never
  // released. A registration already offered to the walker is finished first, because the
  // offer cannot be withdrawn.
  assign head_old = !head.discard && (fn_epoch[head.fn] != head.epoch);
  assign head_stale = head_old && !reg_offered;
  assign head_valid_cmd = !head.discard && (head.code == ERR_NONE);
  assign need_free = head_stale;
  assign need_err = !head_old && (head.discard || (!head.admin && (head.code != ERR_NONE)));
  assign need_reg = !head_stale && head_valid_cmd && head.has_data;
  assign need_hold = head_valid_cmd && head.list;
  assign need_rel = !head_old && !head.discard && (head.admin || head_valid_cmd) && !need_hold;
  assign disp_pop_fn = head.fn;

  // Error record
  always_comb begin
    head_err = '0;
    head_err.code = head.discard ? ERR_ENTRY_DISCARDED : head.code;
    head_err.fn = head.fn;
    head_err.qid = head.qid;
    head_err.tag = head.discard ? '0 : head.tag;
    head_err.tag_valid = !head.discard;
    head_err.info = {8'h00, head.sqe[SQE_OPCODE_LSB+:OPCODE_W], head.sqe[SQE_CID_LSB+:SQE_CID_W]};
  end

  assign err_push     = head_valid && need_err && !err_done && err_in_ready && !err_push_held;

  // Held list errors go ahead of the queue head
  assign err_in_valid = err_push || err_push_held;
  assign err_in       = err_push_held ? held_err : head_err;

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

  // Register with the walker
  always_comb begin
    parse_walk_reg           = '0;
    parse_walk_reg.tag       = head.tag;
    parse_walk_reg.fn        = head.fn;
    parse_walk_reg.prp1      = head.sqe[SQE_PRP1_LSB+:HADDR_W];
    parse_walk_reg.prp2      = head.sqe[SQE_PRP2_LSB+:HADDR_W];
    parse_walk_reg.length    = head.length;
    parse_walk_reg.mps       = head.mps;
    parse_walk_reg.list      = need_hold;
    parse_walk_reg.list_slot = need_hold ? slot_next : '0;
  end

  assign parse_walk_reg_valid = head_valid && need_reg && !reg_done && (!need_hold || slot_ready);
  assign reg_fire             = parse_walk_reg_valid && walk_parse_reg_ready;
  assign reg_clear            = !need_reg || reg_done || reg_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_offered <= 1'b0;
    end else begin
      reg_offered <= parse_walk_reg_valid && !walk_parse_reg_ready;
    end
  end

  // Release the head once registered
  always_comb begin
    head_rel        = '0;
    head_rel.sqe    = head.sqe;
    head_rel.tag    = head.tag;
    head_rel.fn     = head.fn;
    head_rel.qid    = head.qid;
    head_rel.length = head.length;
    head_rel.check  = head.code;
    head_rel.admin  = head.admin;
    head_rel.h2d    = head_valid_cmd && head.h2d && head.has_data;
  end

  assign rel_push_main = head_valid && need_rel && !rel_done && reg_clear && !held_valid_s2
      && rel_room;

  // Close the tag of a stale head
  assign head_free_push = head_valid && need_free && free_in_ready && !free_push_held;

  // Retire the head when every step is done
  // An old head that finishes an offered registration stays for its close, unless it is a list
  // command, which the walker now holds and cancels.
  assign disp_pop = head_valid && (need_free ? head_free_push
      : ((!need_err || err_done || err_push) && reg_clear
      && (!need_rel || rel_done || rel_push_main) && (!head_old || need_hold)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_done <= 1'b0;
      reg_done <= 1'b0;
      rel_done <= 1'b0;
    end else if (disp_pop) begin
      err_done <= 1'b0;
      reg_done <= 1'b0;
      rel_done <= 1'b0;
    end else begin
      if (err_push) begin
        err_done <= 1'b1;
      end
      if (reg_fire) begin
        reg_done <= 1'b1;
      end
      if (rel_push_main) begin
        rel_done <= 1'b1;
      end
    end
  end

  // Track list slots
  // A slot is reused only when the walker has freed it and its held entry has been read, so
  // a late release never reads an entry that a newer command overwrote. A walker free of a
  // slot that was never released is a cancel, and the tag is closed here.
  assign slot_alloc = reg_fire && need_hold;
  assign slot_cancel = walk_parse_slot_free_valid && !slot_released[walk_parse_slot_free_slot]
      && !(walk_parse_release_valid && (walk_parse_release_slot == walk_parse_slot_free_slot));
  assign slot_ready = reg_offered || !(&(slot_walker | slot_waiting));

  always_comb begin
    slot_pick = '0;
    for (int s = LIST_SLOTS - 1; s >= 0; s--) begin
      if (!slot_walker[s] && !slot_waiting[s]) begin
        slot_pick = LIST_SLOT_W'(s);
      end
    end
  end

  // Keep the offered slot until the walker takes the registration
  // A walker free can expose a lower free slot while the offer waits.
  assign slot_next = reg_offered ? slot_offered : slot_pick;

  always_ff @(posedge clk) begin
    if (parse_walk_reg_valid) begin
      slot_offered <= slot_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_walker   <= '0;
      slot_waiting  <= '0;
      slot_released <= '0;
    end else begin
      if (walk_parse_slot_free_valid) begin
        slot_walker[walk_parse_slot_free_slot] <= 1'b0;
      end
      if (walk_parse_release_valid) begin
        slot_released[walk_parse_release_slot] <= 1'b1;
      end
      if (held_done) begin
        slot_waiting[held_slot_s2] <= 1'b0;
      end
      if (slot_alloc) begin
        slot_walker[slot_next]   <= 1'b1;
        slot_waiting[slot_next]  <= 1'b1;
        slot_released[slot_next] <= 1'b0;
      end
    end
  end

  // Held list commands
  mbo_ram_1r1w #(
      .DEPTH(LIST_SLOTS),
      .WIDTH(REL_W)
  ) u_held (
      .clk  (clk),
      .re   (held_read),
      .raddr(held_read_slot),
      .rdata(held_rdata_s1),
      .we   (slot_alloc),
      .waddr(slot_next),
      .wdata(head_rel)
  );

  // Releases and cancels from the walker
  // A slot has at most one event outstanding, so neither queue can overflow.
  assign release_in = '{
          slot: walk_parse_release_slot,
          error: walk_parse_release_error,
          code: walk_parse_release_code
      };

  mbo_fifo #(
      .WIDTH($bits(release_evt_t)),
      .DEPTH(LIST_SLOTS)
  ) u_release_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (walk_parse_release_valid),
      .in_ready (release_fifo_in_ready),
      .in_data  (release_in),
      .out_valid(release_fifo_valid),
      .out_ready(held_read && held_read_release),
      .out_data (release_fifo_out),
      .count    (release_fifo_count)
  );

  mbo_fifo #(
      .WIDTH(LIST_SLOT_W),
      .DEPTH(LIST_SLOTS)
  ) u_cancel_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (slot_cancel),
      .in_ready (cancel_fifo_in_ready),
      .in_data  (walk_parse_slot_free_slot),
      .out_valid(cancel_fifo_valid),
      .out_ready(held_read && !held_read_release),
      .out_data (cancel_fifo_slot),
      .count    (cancel_fifo_count)
  );

  // Read one held entry at a time, releases first
  assign held_read_release = release_fifo_valid;
  assign held_read_slot = held_read_release ? release_fifo_out.slot : cancel_fifo_slot;
  assign held_read = (release_fifo_valid || cancel_fifo_valid) && !held_read_s1 && !held_valid_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_read_s1  <= 1'b0;
      held_valid_s2 <= 1'b0;
    end else begin
      held_read_s1 <= held_read;
      if (held_read_s1) begin
        held_valid_s2 <= 1'b1;
      end else if (held_done) begin
        held_valid_s2 <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (held_read) begin
      held_slot_s1 <= held_read_slot;
      held_code_s1 <= release_fifo_out.code;
      if (!held_read_release) begin
        held_kind_s1 <= HELD_CANCEL;
      end else if (release_fifo_out.error) begin
        held_kind_s1 <= HELD_ERROR;
      end else begin
        held_kind_s1 <= HELD_RELEASE;
      end
    end
    if (held_read_s1) begin
      held_s2      <= held_rdata_s1;
      held_kind_s2 <= held_kind_s1;
      held_code_s2 <= held_code_s1;
      held_slot_s2 <= held_slot_s1;
    end
  end

  // Route the held entry
  // A list error before release sends an I/O command to firmware with its tag and an admin
  // command to the mailbox with the code in check and no data path.
  assign held_to_release = (held_kind_s2 == HELD_RELEASE)
      || ((held_kind_s2 == HELD_ERROR) && held_s2.admin);
  assign held_to_err = (held_kind_s2 == HELD_ERROR) && !held_s2.admin;
  assign held_to_free = held_kind_s2 == HELD_CANCEL;

  always_comb begin
    held_rel = held_s2;
    if (held_kind_s2 == HELD_ERROR) begin
      held_rel.check = held_code_s2;
      held_rel.h2d   = 1'b0;
    end
  end

  always_comb begin
    held_err = '0;
    held_err.code = held_code_s2;
    held_err.fn = held_s2.fn;
    held_err.qid = held_s2.qid;
    held_err.tag = held_s2.tag;
    held_err.tag_valid = 1'b1;
    held_err.info = {
      8'h00, held_s2.sqe[SQE_OPCODE_LSB+:OPCODE_W], held_s2.sqe[SQE_CID_LSB+:SQE_CID_W]
    };
  end

  assign err_push_held = held_valid_s2 && held_to_err && err_in_ready;
  assign free_push_held = held_valid_s2 && held_to_free && free_in_ready;
  assign held_done = rel_push_held || err_push_held || free_push_held;

  // Held releases go ahead of the queue head
  assign rel_in = (held_valid_s2 && held_to_release) ? held_rel : head_rel;
  assign rel_room = (rel_in.admin ? mbx_in_ready : cmd_in_ready) && (!rel_in.h2d || rd_in_ready);
  assign rel_push_held = held_valid_s2 && held_to_release && rel_room;
  assign rel_push = rel_push_held || rel_push_main;

  always_comb begin
    cmd_in        = '0;
    cmd_in.sqe    = rel_in.sqe;
    cmd_in.tag    = rel_in.tag;
    cmd_in.fn     = rel_in.fn;
    cmd_in.qid    = rel_in.qid;
    cmd_in.length = rel_in.length;
    mbx_in        = '0;
    mbx_in.sqe    = rel_in.sqe;
    mbx_in.tag    = rel_in.tag;
    mbx_in.fn     = rel_in.fn;
    mbx_in.length = rel_in.length;
    mbx_in.check  = rel_in.check;
    rd_in         = '0;
    rd_in.tag     = rel_in.tag;
    rd_in.fn      = rel_in.fn;
    rd_in.length  = rel_in.length;
  end

  // Offer one command or admin entry at a time
  // A one-entry stage keeps a second entry from waiting behind the offered one, where a disable
  // could no longer withdraw it. One entry every two cycles is far above the command rate.
  assign cmd_stage_in.epoch = fn_epoch[rel_in.fn];
  assign cmd_stage_in.cmd   = cmd_in;
  assign mbx_stage_in.epoch = fn_epoch[rel_in.fn];
  assign mbx_stage_in.mbx   = mbx_in;

  mbo_reg_slice #(
      .WIDTH($bits(cmd_stage_t))
  ) u_cmd_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rel_push && !rel_in.admin),
      .in_ready (cmd_in_ready),
      .in_data  (cmd_stage_in),
      .out_valid(cmd_valid),
      .out_ready(cmd_ready),
      .out_data (cmd_stage)
  );

  mbo_reg_slice #(
      .WIDTH($bits(mbx_stage_t))
  ) u_mbx_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rel_push && rel_in.admin),
      .in_ready (mbx_in_ready),
      .in_data  (mbx_stage_in),
      .out_valid(mbx_valid),
      .out_ready(mbx_ready),
      .out_data (mbx_stage)
  );

  assign cmd = cmd_stage.cmd;
  assign mbx = mbx_stage.mbx;

  // Hand over an offered entry when its function begins a disable
  // The offer cannot be withdrawn, so the tag leaves the front end at once and its completion
  // later finds the stale mark. The flag keeps the handshake from counting the tag again.
  assign cmd_disabled = fn_epoch[cmd.fn] != cmd_stage.epoch;
  assign mbx_disabled = fn_epoch[mbx.fn] != mbx_stage.epoch;
  assign cmd_hand = cmd_valid && !cmd_handed && (cmd_ready || cmd_disabled);
  assign mbx_hand = mbx_valid && !mbx_handed && (mbx_ready || mbx_disabled);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_handed <= 1'b0;
      mbx_handed <= 1'b0;
    end else begin
      if (cmd_valid && cmd_ready) begin
        cmd_handed <= 1'b0;
      end else if (cmd_hand) begin
        cmd_handed <= 1'b1;
      end
      if (mbx_valid && mbx_ready) begin
        mbx_handed <= 1'b0;
      end else if (mbx_hand) begin
        mbx_handed <= 1'b1;
      end
    end
  end

  mbo_skid #(
      .WIDTH($bits(mbo_h2d_release_t))
  ) u_rd_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rel_push && rel_in.h2d),
      .in_ready (rd_in_ready),
      .in_data  (rd_in),
      .out_valid(parse_rd_release_valid),
      .out_ready(rd_parse_release_ready),
      .out_data (parse_rd_release)
  );

  // Tags closed before release
  // They wait in a short queue, and the free port to the pools is taken from the completion
  // engine only in the cycles this queue has a tag.
  assign free_in_valid = head_free_push || free_push_held;
  assign free_in = free_push_held ?
      '{tag: held_s2.tag, fn: held_s2.fn}
      : '{tag: head.tag, fn: head.fn};

  mbo_fifo #(
      .WIDTH($bits(mbo_tag_free_t)),
      .DEPTH(FREE_DEPTH)
  ) u_free_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (free_in_valid),
      .in_ready (free_in_ready),
      .in_data  (free_in),
      .out_valid(front_free_valid),
      .out_ready(1'b1),
      .out_data (front_free),
      .count    (free_fifo_count)
  );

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
