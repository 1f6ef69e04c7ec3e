// Held list commands

module mbo_cmd_parse_held
  import mbo_pkg::*;
  import mbo_cmd_parse_pkg::*;
#(
    parameter int NUM_FUNCS = 1
) (
    input logic clk,
    input logic rst_n,

    // Current epoch of every function
    input logic [MAX_FUNCS-1:0][EPOCH_W-1:0] fn_epoch,

    // Slot for the registration on offer
    input  logic                   reg_valid,
    input  logic                   reg_offered,
    output logic                   slot_ready,
    output logic [LIST_SLOT_W-1:0] slot_next,

    // List command taken by the walker
    input logic       slot_alloc,
    input parse_rel_t alloc_rel,

    // Walker events
    input logic                   walk_parse_release_valid,
    input logic [LIST_SLOT_W-1:0] walk_parse_release_slot,
    input logic                   walk_parse_release_error,
    input logic [            7:0] walk_parse_release_code,
    input logic                   walk_parse_slot_free_valid,
    input logic [LIST_SLOT_W-1:0] walk_parse_slot_free_slot,

    // Held entry read back
    output logic          rel_request,
    input  logic          rel_grant,
    output parse_rel_t    rel,
    output logic          err_request,
    input  logic          err_grant,
    output mbo_err_rec_t  err_record,
    output logic          free_request,
    input  logic          free_grant,
    output mbo_tag_free_t free
);

  localparam int REL_W = $bits(parse_rel_t);
  localparam int SLOT_COUNT_W = $clog2(LIST_SLOTS + 1);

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

  logic         [  LIST_SLOTS-1:0] slot_walker;
  logic         [  LIST_SLOTS-1:0] slot_waiting;
  logic         [  LIST_SLOTS-1:0] slot_released;
  logic         [ LIST_SLOT_W-1:0] slot_pick;
  logic         [ LIST_SLOT_W-1:0] slot_offered;
  logic                            slot_cancel;
  release_evt_t                    release_in;
  logic                            release_fifo_valid;
  release_evt_t                    release_fifo_out;
  logic                            cancel_fifo_valid;
  logic         [ LIST_SLOT_W-1:0] cancel_fifo_slot;
  logic                            read;
  logic                            read_release;
  logic         [ LIST_SLOT_W-1:0] read_slot;
  logic                            read_s1;
  parse_rel_t                      rdata_s1;
  held_kind_e                      kind_s1;
  logic         [             7:0] code_s1;
  logic         [ LIST_SLOT_W-1:0] slot_s1;
  parse_rel_t                      entry_s2;
  held_kind_e                      kind_s2;
  logic         [             7:0] code_s2;
  logic         [ LIST_SLOT_W-1:0] slot_s2;
  logic                            done;
  logic                            held_valid;
  logic                            held_old;

  // Queue levels seen only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            release_fifo_in_ready;
  logic                            cancel_fifo_in_ready;
  logic         [SLOT_COUNT_W-1:0] release_fifo_count;
  logic         [SLOT_COUNT_W-1:0] cancel_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Track list slots
  // A slot is reused only when the walker has freed it and its held entry has been read, so
  // a late release never reads an entry that a newer command overwrote. A walker free of a
  // slot that was never released is a cancel, and the tag is closed here.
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
    if (reg_valid) begin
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
      if (done) begin
        slot_waiting[slot_s2] <= 1'b0;
      end
      if (slot_alloc) begin
        slot_walker[slot_next]   <= 1'b1;
        slot_waiting[slot_next]  <= 1'b1;
        slot_released[slot_next] <= 1'b0;
      end
    end
  end

  // Store the release of each held command
  mbo_ram_1r1w #(
      .DEPTH(LIST_SLOTS),
      .WIDTH(REL_W)
  ) u_held (
      .clk  (clk),
      .re   (read),
      .raddr(read_slot),
      .rdata(rdata_s1),
      .we   (slot_alloc),
      .waddr(slot_next),
      .wdata(alloc_rel)
  );

  // Queue releases and cancels from the walker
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
      .out_ready(read && read_release),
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
      .out_ready(read && !read_release),
      .out_data (cancel_fifo_slot),
      .count    (cancel_fifo_count)
  );

  // Read one held entry at a time, releases first
  assign read_release = release_fifo_valid;
  assign read_slot = read_release ? release_fifo_out.slot : cancel_fifo_slot;
  assign read = (release_fifo_valid || cancel_fifo_valid) && !read_s1 && !held_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s1    <= 1'b0;
      held_valid <= 1'b0;
    end else begin
      read_s1 <= read;
      if (read_s1) begin
        held_valid <= 1'b1;
      end else if (done) begin
        held_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read) begin
      slot_s1 <= read_slot;
      code_s1 <= release_fifo_out.code;
      if (!read_release) begin
        kind_s1 <= HELD_CANCEL;
      end else if (release_fifo_out.error) begin
        kind_s1 <= HELD_ERROR;
      end else begin
        kind_s1 <= HELD_RELEASE;
      end
    end
    if (read_s1) begin
      entry_s2 <= rdata_s1;
      kind_s2  <= kind_s1;
      code_s2  <= code_s1;
      slot_s2  <= slot_s1;
    end
  end

  // Check the held entry against the epoch of its function
  // The entry can wait here while its output is held, and its function can begin a disable
  // meanwhile, so the compare is made in every cycle it waits. With more than one function the
  // function is kept one-hot from the read, as at the queue heads.
  if (NUM_FUNCS > 1) begin : g_old_hot
    logic [MAX_FUNCS-1:0] fn_hot_s2;
    logic [MAX_FUNCS-1:0] epoch_moved;

    always_ff @(posedge clk) begin
      if (read_s1) begin
        fn_hot_s2 <= MAX_FUNCS'(1) << rdata_s1.fn;
      end
    end

    always_comb begin
      for (int f = 0; f < MAX_FUNCS; f++) begin
        epoch_moved[f] = fn_epoch[f] != entry_s2.epoch;
      end
    end

    assign held_old = |(fn_hot_s2 & epoch_moved);
  end else begin : g_old_index
    assign held_old = fn_epoch[entry_s2.fn] != entry_s2.epoch;
  end

  // Route the held entry
  // A list error before release sends an I/O command to firmware with its tag and an admin
  // command to the mailbox with the code in check and no data path. An entry of an older epoch
  // is closed here without a record, whatever the walker sent for it.
  assign rel_request = held_valid && !held_old && ((kind_s2 == HELD_RELEASE)
      || ((kind_s2 == HELD_ERROR) && entry_s2.admin));
  assign err_request = held_valid && !held_old && (kind_s2 == HELD_ERROR) && !entry_s2.admin;
  assign free_request = held_valid && (held_old || (kind_s2 == HELD_CANCEL));

  always_comb begin
    rel = entry_s2;
    if (kind_s2 == HELD_ERROR) begin
      rel.check = code_s2;
      rel.h2d   = 1'b0;
    end
  end

  always_comb begin
    err_record = '0;
    err_record.code = code_s2;
    err_record.fn = entry_s2.fn;
    err_record.qid = entry_s2.qid;
    err_record.tag = entry_s2.tag;
    err_record.tag_valid = 1'b1;
    err_record.info = {
      8'h00, entry_s2.sqe[SQE_OPCODE_LSB+:OPCODE_W], entry_s2.sqe[SQE_CID_LSB+:SQE_CID_W]
    };
  end

  assign free = '{tag: entry_s2.tag, fn: entry_s2.fn};
  assign done = (rel_request && rel_grant) || (err_request && err_grant)
      || (free_request && free_grant);

endmodule
