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
    // The PF build reads function 0 only.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [MAX_FUNCS-1:0][EPOCH_W-1:0] fn_epoch,
    /* verilator lint_on UNUSEDSIGNAL */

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

    // Room on each output
    input logic cmd_room,
    input logic mbx_room,
    input logic err_room,
    input logic free_room,

    // Outputs taken for the entry read in this cycle
    output logic cmd_claim,
    output logic mbx_claim,
    output logic err_claim,
    output logic rd_claim,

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

  // Outputs of a held entry
  localparam int OUT_MBX = 0;
  localparam int OUT_CMD = 1;
  localparam int OUT_ERR = 2;
  localparam int OUT_CLOSE = 3;
  localparam int OUTPUTS = 4;

  logic [ LIST_SLOTS-1:0]      slot_walker;
  logic [ LIST_SLOTS-1:0]      slot_waiting;
  logic [ LIST_SLOTS-1:0]      slot_released;
  logic [ LIST_SLOTS-1:0]      slot_pending;
  logic [ LIST_SLOTS-1:0]      slot_error;
  logic [ LIST_SLOTS-1:0]      slot_cancel;
  logic [ LIST_SLOTS-1:0]      slot_stale;
  logic [ LIST_SLOTS-1:0]      slot_admin;
  logic [ LIST_SLOTS-1:0]      slot_h2d;
  logic [ LIST_SLOTS-1:0][7:0] slot_code;
  logic [ LIST_SLOTS-1:0]      slot_moved;
  logic [LIST_SLOT_W-1:0]      slot_pick;
  logic [LIST_SLOT_W-1:0]      slot_offered;
  logic                        cancel_in;
  logic                        alloc_old;

  // Entry picks
  logic [ LIST_SLOTS-1:0]      live;
  logic [ LIST_SLOTS-1:0]      want_mbx;
  logic [ LIST_SLOTS-1:0]      want_cmd;
  logic [ LIST_SLOTS-1:0]      want_err;
  logic [ LIST_SLOTS-1:0]      want_close;
  logic [    OUTPUTS-1:0]      want_any;
  logic [    OUTPUTS-1:0]      room;
  logic [    OUTPUTS-1:0]      output_pick;
  logic [    OUTPUTS-1:0][ LIST_SLOTS-1:0] want;
  logic [    OUTPUTS-1:0][ LIST_SLOTS-1:0] entry_pick;
  logic [    OUTPUTS-1:0][LIST_SLOT_W-1:0] entry_index;
  logic [ LIST_SLOTS-1:0]      pick;
  logic [LIST_SLOT_W-1:0]      pick_slot;
  logic                        read;
  logic                        pick_stale;

  // Entry read back
  logic [ LIST_SLOTS-1:0]      slot_s1;
  logic [LIST_SLOT_W-1:0]      index_s1;
  logic                        mbx_s1;
  logic                        cmd_s1;
  logic                        err_s1;
  logic                        close_s1;
  logic                        error_s1;
  logic                        h2d_s1;
  logic                        stale_s1;
  logic [            7:0]      code_s1;
  parse_rel_t                  entry_s1;
  logic                        old_s1;
  logic                        done;

  // Track list slots
  // A slot is reused only when the walker has freed it and its held entry has been read, so
  // a late release never reads an entry that a newer command overwrote. A walker free of a
  // slot that was never released is a cancel, and the tag is closed here.
  assign cancel_in = walk_parse_slot_free_valid && !slot_released[walk_parse_slot_free_slot]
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
      slot_pending  <= '0;
      slot_cancel   <= '0;
      slot_stale    <= '0;
    end else begin
      if (walk_parse_slot_free_valid) begin
        slot_walker[walk_parse_slot_free_slot] <= 1'b0;
      end
      if (walk_parse_release_valid) begin
        slot_released[walk_parse_release_slot] <= 1'b1;
        slot_pending[walk_parse_release_slot]  <= 1'b1;
      end
      if (cancel_in) begin
        slot_pending[walk_parse_slot_free_slot] <= 1'b1;
        slot_cancel[walk_parse_slot_free_slot]  <= 1'b1;
      end
      if (done) begin
        slot_waiting[index_s1] <= 1'b0;
        slot_pending[index_s1] <= 1'b0;
      end
      slot_stale <= slot_stale | slot_moved;
      if (slot_alloc) begin
        slot_walker[slot_next]   <= 1'b1;
        slot_waiting[slot_next]  <= 1'b1;
        slot_released[slot_next] <= 1'b0;
        slot_pending[slot_next]  <= 1'b0;
        slot_cancel[slot_next]   <= 1'b0;
        slot_stale[slot_next]    <= alloc_old;
      end
    end
  end

  // Keep the routing of each held command in flops
  always_ff @(posedge clk) begin
    if (walk_parse_release_valid) begin
      slot_error[walk_parse_release_slot] <= walk_parse_release_error;
      slot_code[walk_parse_release_slot]  <= walk_parse_release_code;
    end
    if (slot_alloc) begin
      slot_admin[slot_next] <= alloc_rel.admin;
      slot_h2d[slot_next]   <= alloc_rel.h2d;
    end
  end

  // Store the release of each held command
  mbo_ram_1r1w #(
      .DEPTH(LIST_SLOTS),
      .WIDTH(REL_W)
  ) u_held (
      .clk  (clk),
      .re   (read),
      .raddr(pick_slot),
      .rdata(entry_s1),
      .we   (slot_alloc),
      .waddr(slot_next),
      .wdata(alloc_rel)
  );

  // Mark held entries of a function that began a disable
  // Every epoch change is registered once and sets the stale flag of each slot of that function,
  // so the flag lags the change by two cycles. The entry read back is compared again against the
  // changes since its flag was read, which keeps a release of an older epoch off the outputs.
  if (NUM_FUNCS > 1) begin : g_stale_fn
    logic [NUM_FUNCS-1:0][  EPOCH_W-1:0] epoch_last;
    logic [NUM_FUNCS-1:0]                moved_now;
    logic [NUM_FUNCS-1:0]                moved_last;
    logic [LIST_SLOTS-1:0][     FN_W-1:0] slot_fn;
    logic [NUM_FUNCS-1:0]                pick_fn_hot;
    logic [NUM_FUNCS-1:0]                fn_hot_s1;

    always_comb begin
      for (int f = 0; f < NUM_FUNCS; f++) begin
        moved_now[f] = fn_epoch[f] != epoch_last[f];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        epoch_last <= '0;
        moved_last <= '0;
      end else begin
        for (int f = 0; f < NUM_FUNCS; f++) begin
          epoch_last[f] <= fn_epoch[f];
        end
        moved_last <= moved_now;
      end
    end

    always_ff @(posedge clk) begin
      if (slot_alloc) begin
        slot_fn[slot_next] <= alloc_rel.fn;
      end
    end

    always_comb begin
      for (int s = 0; s < LIST_SLOTS; s++) begin
        slot_moved[s] = moved_last[slot_fn[s]];
      end
      pick_fn_hot = NUM_FUNCS'(1) << slot_fn[pick_slot];
    end

    assign alloc_old  = epoch_last[alloc_rel.fn] != alloc_rel.epoch;
    assign pick_stale = |(pick_fn_hot & (moved_last | moved_now));

    always_ff @(posedge clk) begin
      if (read) begin
        fn_hot_s1 <= pick_fn_hot;
      end
    end

    assign old_s1 = stale_s1 || (|(fn_hot_s1 & moved_now));
  end else begin : g_stale_one
    logic [EPOCH_W-1:0] epoch_last;
    logic               moved_now;
    logic               moved_last;

    assign moved_now = fn_epoch[0] != epoch_last;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        epoch_last <= '0;
        moved_last <= 1'b0;
      end else begin
        epoch_last <= fn_epoch[0];
        moved_last <= moved_now;
      end
    end

    assign slot_moved = {LIST_SLOTS{moved_last}};
    assign alloc_old  = epoch_last != alloc_rel.epoch;
    assign pick_stale = moved_last || moved_now;
    assign old_s1     = stale_s1 || moved_now;
  end

  // Sort waiting entries by the output they need
  // The entry read back is left out, because its slot is cleared only after that cycle.
  assign live = slot_pending & ~slot_cancel & ~slot_stale & ~slot_s1;
  assign want_mbx = live & slot_admin;
  assign want_cmd = live & ~slot_admin & ~slot_error;
  assign want_err = live & ~slot_admin & slot_error;
  assign want_close = slot_pending & (slot_cancel | slot_stale) & ~slot_s1;

  // Pick an output with room, then the next entry for it
  // An output is offered only while it is empty and the entry before it is not going there, so
  // the entry read now finds its output free in the next cycle and a held output never stops
  // the entries of another. The output is picked before the entry to keep the claims short.
  assign want_any = {|want_close, |want_err, |want_cmd, |want_mbx};
  assign room = {free_room, err_room && !err_s1, cmd_room && !cmd_s1, mbx_room && !mbx_s1};

  // Leave the unused arbiter outputs open
  /* verilator lint_off PINCONNECTEMPTY */
  mbo_rr_arb #(
      .N(OUTPUTS)
  ) u_output_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (want_any & room),
      .advance    (1'b1),
      .grant      (output_pick),
      .grant_index(),
      .grant_valid(read)
  );

  assign want = {want_close, want_err, want_cmd, want_mbx};

  for (genvar o = 0; o < OUTPUTS; o++) begin : g_entry_pick
    mbo_rr_arb #(
        .N(LIST_SLOTS)
    ) u_entry_pick (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (want[o]),
        .advance    (output_pick[o]),
        .grant      (entry_pick[o]),
        .grant_index(entry_index[o]),
        .grant_valid()
    );
  end
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    pick      = '0;
    pick_slot = '0;
    for (int o = 0; o < OUTPUTS; o++) begin
      if (output_pick[o]) begin
        pick      = pick | entry_pick[o];
        pick_slot = pick_slot | entry_index[o];
      end
    end
  end

  // Keep the heads off the outputs of the picked entry
  assign mbx_claim = output_pick[OUT_MBX];
  assign cmd_claim = output_pick[OUT_CMD];
  assign err_claim = output_pick[OUT_ERR];
  assign rd_claim  = (mbx_claim && (|(entry_pick[OUT_MBX] & slot_h2d & ~slot_error)))
      || (cmd_claim && (|(entry_pick[OUT_CMD] & slot_h2d)));

  // Register the picked entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_s1  <= '0;
      mbx_s1   <= 1'b0;
      cmd_s1   <= 1'b0;
      err_s1   <= 1'b0;
      close_s1 <= 1'b0;
    end else begin
      slot_s1  <= pick;
      mbx_s1   <= mbx_claim;
      cmd_s1   <= cmd_claim;
      err_s1   <= err_claim;
      close_s1 <= output_pick[OUT_CLOSE];
    end
  end

  always_ff @(posedge clk) begin
    if (read) begin
      index_s1 <= pick_slot;
      error_s1 <= slot_error[pick_slot];
      h2d_s1   <= rd_claim;
      code_s1  <= slot_code[pick_slot];
      stale_s1 <= slot_stale[pick_slot] || pick_stale;
    end
  end

  // Route the entry read back
  // A list error before release sends an I/O command to firmware with its tag and an admin
  // command to the mailbox with the code in check and no data path. An entry of an older epoch
  // is closed here without a record, whatever the walker sent for it.
  assign rel_request  = (mbx_s1 || cmd_s1) && !old_s1;
  assign err_request  = err_s1 && !old_s1;
  assign free_request = close_s1 || ((mbx_s1 || cmd_s1 || err_s1) && old_s1);

  always_comb begin
    rel       = entry_s1;
    rel.admin = mbx_s1;
    rel.h2d   = h2d_s1;
    if (error_s1) begin
      rel.check = code_s1;
    end
  end

  always_comb begin
    err_record = '0;
    err_record.code = code_s1;
    err_record.fn = entry_s1.fn;
    err_record.qid = entry_s1.qid;
    err_record.tag = entry_s1.tag;
    err_record.tag_valid = 1'b1;
    err_record.info = {
      8'h00, entry_s1.sqe[SQE_OPCODE_LSB+:OPCODE_W], entry_s1.sqe[SQE_CID_LSB+:SQE_CID_W]
    };
  end

  assign free = '{tag: entry_s1.tag, fn: entry_s1.fn};

  // Free the slot once its entry has left
  // An entry whose output was lost in the cycle it was read stays waiting and is picked again.
  assign done = (rel_request && rel_grant) || (err_request && err_grant)
      || (free_request && free_grant);

endmodule
