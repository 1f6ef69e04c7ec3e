// PRP walker

module mbo_prp_walk
  import mbo_pkg::*;
  import mbo_prp_walk_pkg::*;
#(
    parameter int NUM_FUNCS = PF_FUNCS,
    // verilator lint_off UNUSEDPARAM
    // Tags carry their function, so the walker does not depend on the queue count.
    parameter int IOQ_PER_FUNC = PF_IOQ_PER_FUNC,
    // verilator lint_on UNUSEDPARAM
    // Sizes of the per-tag state and the list slots
    // A layout of the unit alone sets them below the build's sizes.
    parameter int NUM_IO_TAGS = IO_TAGS,
    parameter int NUM_LIST_SLOTS = LIST_SLOTS
) (
    input logic clk,
    input logic rst_n,

    // Registration and release
    input  logic                           parse_walk_reg_valid,
    output logic                           walk_parse_reg_ready,
    input  mbo_prp_reg_t                   parse_walk_reg,
    output logic                           walk_parse_release_valid,
    output logic         [LIST_SLOT_W-1:0] walk_parse_release_slot,
    output logic                           walk_parse_release_error,
    output logic         [            7:0] walk_parse_release_code,
    output logic                           walk_parse_slot_free_valid,
    output logic         [LIST_SLOT_W-1:0] walk_parse_slot_free_slot,
    input  logic                           parse_walk_cmd_hand_valid,
    input  logic         [      TAG_W-1:0] parse_walk_cmd_hand_tag,
    input  logic                           parse_walk_mbx_hand_valid,
    input  logic         [      TAG_W-1:0] parse_walk_mbx_hand_tag,

    // Chunk service for the read mover
    input  logic           rd_walk_req_valid,
    output logic           walk_rd_req_ready,
    input  mbo_chunk_req_t rd_walk_req,
    output logic           walk_rd_rsp_valid,
    output mbo_chunk_rsp_t walk_rd_rsp,

    // Chunk service for the write mover
    input  logic           wr_walk_req_valid,
    output logic           walk_wr_req_ready,
    input  mbo_chunk_req_t wr_walk_req,
    output logic           walk_wr_rsp_valid,
    output mbo_chunk_rsp_t walk_wr_rsp,

    // Completion engine
    input  logic          cpl_walk_close_valid,
    output logic          walk_cpl_close_ready,
    input  mbo_tag_t      cpl_walk_close,
    input  logic          cpl_walk_stop_valid,
    input  mbo_tag_t      cpl_walk_stop,
    output logic          walk_cpl_derr_valid,
    input  logic          cpl_walk_derr_ready,
    output mbo_data_err_t walk_cpl_derr,

    // Function state
    input  mbo_fn_state_t [MAX_FUNCS-1:0] ctrl_all_fn_state,
    output logic          [MAX_FUNCS-1:0] walk_ctrl_fn_idle,

    // Host port list reads
    output logic    walk_hport_ar_valid,
    input  logic    hport_walk_ar_ready,
    output mbo_ax_t walk_hport_ar,
    input  logic    hport_walk_r_valid,
    input  mbo_r_t  hport_walk_r,

    // Error records
    output logic         walk_err_valid,
    input  logic         err_walk_ready,
    output mbo_err_rec_t walk_err_record,
    input  logic         err_walk_taken_valid,
    input  mbo_tag_t     err_walk_taken
);

  localparam int ADMIN_TAGS_BUILD = admin_tags_of(NUM_FUNCS);
  localparam int NUM_TAGS_BUILD = NUM_IO_TAGS + ADMIN_TAGS_BUILD;
  localparam int ROW_W = $clog2(NUM_TAGS_BUILD);
  localparam int SLOT_INDEX_W = (NUM_LIST_SLOTS > 1) ? $clog2(NUM_LIST_SLOTS) : 1;
  localparam int POS_W = LEN_W + 1;
  localparam int SHIFT_W = WALK_SHIFT_W;
  localparam int PAGE_SHIFT_MIN = 12;
  localparam int PAGE_INDEX_W = POS_W - PAGE_SHIFT_MIN;
  localparam int BLOCK_SHIFT = $clog2(CHUNK_BYTES);
  localparam int BLOCK_W = POS_W - BLOCK_SHIFT;
  localparam int REACH_W = CHUNK_W + 1;
  localparam int PAGE_OFFSET_W = PAGE_SHIFT_MIN + MPS_MAX;
  localparam logic [CHUNK_W-1:0] BLOCK_BYTES = CHUNK_W'(CHUNK_BYTES);
  localparam int ENTRY_W = WALK_ENTRY_W;
  localparam int GEN_W = WALK_GEN_W;
  localparam int QUEUE_DEPTH = 8;
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  // Chunk state per tag
  // The cursor counts bytes from the base of PRP1's page, so it starts at PRP1's page offset
  // and its low bits are the host address bits inside the page. The finish position is the
  // cursor value at the end of the transfer.
  typedef struct packed {
    logic [FN_W-1:0]        fn;
    logic [SHIFT_W-1:0]     shift;
    logic                   list;
    logic [LIST_SLOT_W-1:0] list_slot;
    logic [POS_W-1:0]       cursor;
    logic [POS_W-1:0]       finish;
  } walk_state_t;

  // PRP entries per tag
  typedef struct packed {
    logic [HADDR_W-1:0] prp1;
    logic [HADDR_W-1:0] prp2;
  } walk_prp_t;

  // Operation in the context pipeline
  typedef struct packed {
    logic                     valid;
    logic                     registration;
    logic                     sweep;
    logic                     from_wr;
    logic                     tag_valid;
    logic                     writes;
    logic [TAG_W-1:0]         tag;
    logic [CHUNK_W-1:0]       max_bytes;
    logic [FN_W-1:0]          fn;
    logic [SHIFT_W-1:0]       shift;
    logic                     list;
    logic [LIST_SLOT_W-1:0]   list_slot;
    logic [PAGE_OFFSET_W-1:0] prp1_offset;
    logic [LEN_W-1:0]         length;
  } walk_op_t;

  // List registration on its way to the list slots
  typedef struct packed {
    logic                   valid;
    logic [LIST_SLOT_W-1:0] slot;
    logic [TAG_W-1:0]       tag;
    logic [FN_W-1:0]        fn;
    logic [SHIFT_W-1:0]     shift;
    logic [HADDR_W-1:0]     prp2;
    logic [POS_W-1:0]       last_byte;
  } walk_list_reg_t;

  localparam int STATE_W = $bits(walk_state_t);
  localparam int PRP_W = $bits(walk_prp_t);

  // Derive the page geometry
  function automatic logic [POS_W-1:0] page_mask(input logic [SHIFT_W-1:0] shift);
    case (shift)
      3'd0: page_mask = POS_W'((1 << PAGE_SHIFT_MIN) - 1);
      3'd1: page_mask = POS_W'((1 << (PAGE_SHIFT_MIN + 1)) - 1);
      3'd2: page_mask = POS_W'((1 << (PAGE_SHIFT_MIN + 2)) - 1);
      3'd3: page_mask = POS_W'((1 << (PAGE_SHIFT_MIN + 3)) - 1);
      default: page_mask = POS_W'((1 << (PAGE_SHIFT_MIN + MPS_MAX)) - 1);
    endcase
  endfunction

  function automatic logic [PAGE_INDEX_W-1:0] page_index(input logic [POS_W-1:0] cursor,
                                                         input logic [SHIFT_W-1:0] shift);
    case (shift)
      3'd0: page_index = PAGE_INDEX_W'(cursor >> PAGE_SHIFT_MIN);
      3'd1: page_index = PAGE_INDEX_W'(cursor >> (PAGE_SHIFT_MIN + 1));
      3'd2: page_index = PAGE_INDEX_W'(cursor >> (PAGE_SHIFT_MIN + 2));
      3'd3: page_index = PAGE_INDEX_W'(cursor >> (PAGE_SHIFT_MIN + 3));
      default: page_index = PAGE_INDEX_W'(cursor >> (PAGE_SHIFT_MIN + MPS_MAX));
    endcase
  endfunction

  // Map a tag to its row of the per-tag state
  // The I/O tags take the first rows and the admin tags follow them, so at the build's tag count
  // the row is the tag itself.
  function automatic logic tag_in_range(input logic [TAG_W-1:0] tag);
    tag_in_range = tag < TAG_W'(NUM_IO_TAGS) || (tag >= TAG_W'(ADMIN_TAG_BASE) &&
        tag < TAG_W'(ADMIN_TAG_BASE + ADMIN_TAGS_BUILD));
  endfunction

  function automatic logic [ROW_W-1:0] tag_row(input logic [TAG_W-1:0] tag);
    if (tag >= TAG_W'(ADMIN_TAG_BASE)) begin
      tag_row = ROW_W'(NUM_IO_TAGS) + ROW_W'(tag - TAG_W'(ADMIN_TAG_BASE));
    end else begin
      tag_row = ROW_W'(tag);
    end
  endfunction

  logic                                           reg_valid_s0;
  mbo_prp_reg_t                                   reg_s0;
  logic                                           reg_take_s0;
  logic                                           sweep_take_s0;
  logic                                           rd_take_s0;
  logic                                           wr_take_s0;
  logic                                           mover_room_s0;
  logic                                           prefer_wr;
  logic           [         TAG_W-1:0]            tag_s0;
  walk_op_t                                       op_s0;
  logic                                           reg_in_range_s0;
  logic                                           rd_in_range_s0;
  logic                                           wr_in_range_s0;
  logic                                           rd_tag_valid_s0;
  logic                                           wr_tag_valid_s0;
  logic                                           reg_disabling_s0;
  logic                                           mover_read_s0;
  logic                                           prp_read_s0;
  logic                                           state_read_s0;
  logic                                           match_s2_s0;
  logic                                           match_s3_s0;
  logic                                           match_s4_s0;
  logic           [NUM_TAGS_BUILD-1:0]            tag_valid;

  logic           [     MAX_FUNCS-1:0]            fn_disabling;
  logic           [     MAX_FUNCS-1:0]            fn_disabling_q;
  logic           [     MAX_FUNCS-1:0]            sweep_mask;
  logic           [     MAX_FUNCS-1:0]            list_fn_busy;
  logic                                           sweep_active;
  logic                                           sweep_turn;
  logic           [         TAG_W-1:0]            sweep_tag;
  logic                                           sweep_in_flight;
  logic                                           sweep_clear_s2;

  walk_op_t                                       op_s1;
  logic                                           match_s2_s1;
  logic                                           match_s3_s1;
  logic                                           match_s4_s1;
  walk_state_t                                    ram_state_s1;
  walk_prp_t                                      ram_prp_s1;
  walk_state_t                                    reg_state_s1;
  walk_state_t                                    state_s1;

  walk_op_t                                       op_s2;
  walk_state_t                                    state_s2;
  walk_prp_t                                      prp_s2;
  walk_state_t                                    next_state_s2;
  logic           [       BLOCK_W-1:0]            block_s2;
  logic           [       CHUNK_W-1:0]            limit_s2;
  logic           [       REACH_W-1:0]            reach_s2;
  logic           [       CHUNK_W-1:0]            new_low_s2;
  logic           [         POS_W-1:0]            next_cursor_s2;
  logic                                           closed_s2;
  logic                                           beyond_s2;
  logic                                           advance_s2;
  logic                                           lookup_s2;
  logic           [  PAGE_INDEX_W-1:0]            page_index_s2;
  logic           [         POS_W-1:0]            page_mask_s2;
  logic           [       HADDR_W-1:0]            page_base_s2;
  logic           [       HADDR_W-1:0]            addr_s2;

  // verilator lint_off UNUSEDSIGNAL
  // Registration fields are consumed in stage 1 and only ride along afterwards.
  walk_op_t                                       op_s3;
  // verilator lint_on UNUSEDSIGNAL
  walk_state_t                                    state_s3;
  logic           [       CHUNK_W-1:0]            old_low_s3;
  logic           [       CHUNK_W-1:0]            new_low_s3;
  logic                                           closed_s3;
  logic                                           beyond_s3;
  logic                                           lookup_s3;
  logic           [       ENTRY_W-1:0]            entry_s3;
  logic           [         GEN_W-1:0]            gen_s3;
  logic           [       HADDR_W-1:0]            addr_s3;
  mbo_chunk_rsp_t                                 rsp_s3;
  mbo_walk_xlat_t                                 xlat_s3;
  logic                                           push_s3;

  walk_state_t                                    state_s4;
  logic           [NUM_LIST_SLOTS-1:0][GEN_W-1:0] slot_gen;

  logic           [ QUEUE_COUNT_W-1:0]            queue_count;
  logic           [               1:0]            in_flight;
  logic           [   LIST_SLOT_W-1:0]            lookup_next_slot;
  logic                                           lookup_valid;
  logic           [   LIST_SLOT_W-1:0]            lookup_slot;
  logic           [         GEN_W-1:0]            lookup_gen;
  logic           [       ENTRY_W-1:0]            lookup_entry;
  logic                                           lookup_go;
  logic           [               1:0]            lookup_status;
  logic           [               1:0]            lookup_lane;
  logic           [       HDATA_W-1:0]            lookup_rdata;

  walk_list_reg_t                                 list_reg_s1;
  walk_list_reg_t                                 list_reg_s2;
  logic           [       ENTRY_W-1:0]            list_entries_s2;

  // Sweep the tags of disabled functions
  assign sweep_in_flight = (op_s1.valid && op_s1.sweep) || (op_s2.valid && op_s2.sweep);

  mbo_prp_walk_sweep #(
      .NUM_IO_TAGS   (NUM_IO_TAGS),
      .NUM_ADMIN_TAGS(ADMIN_TAGS_BUILD)
  ) u_sweep (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctrl_all_fn_state(ctrl_all_fn_state),
      .list_fn_busy     (list_fn_busy),
      .fn_disabling     (fn_disabling),
      .fn_disabling_q   (fn_disabling_q),
      .walk_ctrl_fn_idle(walk_ctrl_fn_idle),
      .sweep_in_flight  (sweep_in_flight),
      .sweep_take       (sweep_take_s0),
      .sweep_active     (sweep_active),
      .sweep_turn       (sweep_turn),
      .sweep_tag        (sweep_tag),
      .sweep_mask       (sweep_mask)
  );

  // Take the registration into a flop
  // The parser drives the registration from deep in its dispatch queue, so it enters S0 a cycle
  // after the walker takes it. A mover request taken in the cycle of the take is answered from
  // the tag's earlier state. No command leaves the parser ahead of its registration, so no mover
  // asks for the tag that early.
  assign walk_parse_reg_ready = 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_valid_s0 <= 1'b0;
    end else begin
      reg_valid_s0 <= parse_walk_reg_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (parse_walk_reg_valid) begin
      reg_s0 <= parse_walk_reg;
    end
  end

  // Accept one operation a cycle
  // Registration wins the slot, then a sweep step on alternate cycles, and the two movers
  // alternate when both ask. A mover request is taken only when the translation queue has room
  // for it and for every request still ahead of the queue.
  assign in_flight = 2'(op_s1.valid && !op_s1.registration && !op_s1.sweep) +
      2'(op_s2.valid && !op_s2.registration && !op_s2.sweep);
  assign mover_room_s0 = (QUEUE_COUNT_W + 1)'(queue_count) + (QUEUE_COUNT_W + 1)'(in_flight) +
      (QUEUE_COUNT_W + 1)'(push_s3) < (QUEUE_COUNT_W + 1)'(QUEUE_DEPTH);
  assign reg_take_s0 = reg_valid_s0;
  assign sweep_take_s0 = !reg_take_s0 && sweep_active &&
      (sweep_turn || !(rd_walk_req_valid || wr_walk_req_valid) || !mover_room_s0);
  assign rd_take_s0 = !reg_take_s0 && !sweep_take_s0 && mover_room_s0 && rd_walk_req_valid &&
      (!wr_walk_req_valid || !prefer_wr);
  assign wr_take_s0 = !reg_take_s0 && !sweep_take_s0 && mover_room_s0 && wr_walk_req_valid &&
      (!rd_walk_req_valid || prefer_wr);
  assign walk_rd_req_ready = rd_take_s0;
  assign walk_wr_req_ready = wr_take_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_wr <= 1'b0;
    end else if (rd_take_s0 || wr_take_s0) begin
      prefer_wr <= rd_take_s0;
    end
  end

  // Build the operation
  always_comb begin
    if (reg_take_s0) begin
      tag_s0 = reg_s0.tag;
    end else if (sweep_take_s0) begin
      tag_s0 = sweep_tag;
    end else if (wr_take_s0) begin
      tag_s0 = wr_walk_req.tag;
    end else begin
      tag_s0 = rd_walk_req.tag;
    end
  end

  assign reg_in_range_s0  = tag_in_range(reg_s0.tag);
  assign rd_in_range_s0   = tag_in_range(rd_walk_req.tag);
  assign wr_in_range_s0   = tag_in_range(wr_walk_req.tag);
  assign reg_disabling_s0 = fn_disabling[reg_s0.fn] || fn_disabling_q[reg_s0.fn];

  // Look up the valid bit of both movers' tags ahead of the pick
  // The pick waits for the late request valids, so only a select of the two lookups may follow
  // it on the way to stage 1.
  always_comb begin
    rd_tag_valid_s0 = 1'b0;
    wr_tag_valid_s0 = 1'b0;
    if (rd_in_range_s0) begin
      rd_tag_valid_s0 = tag_valid[tag_row(rd_walk_req.tag)];
    end
    if (wr_in_range_s0) begin
      wr_tag_valid_s0 = tag_valid[tag_row(wr_walk_req.tag)];
    end
  end

  always_comb begin
    op_s0 = '0;
    op_s0.valid = reg_take_s0 || sweep_take_s0 || rd_take_s0 || wr_take_s0;
    op_s0.registration = reg_take_s0;
    op_s0.sweep = sweep_take_s0;
    op_s0.from_wr = wr_take_s0;
    op_s0.tag = tag_s0;
    op_s0.max_bytes = wr_take_s0 ? wr_walk_req.max_bytes : rd_walk_req.max_bytes;
    op_s0.fn = reg_s0.fn;
    op_s0.shift        = (reg_s0.mps > MPS_W'(MPS_MAX)) ? SHIFT_W'(MPS_MAX) :
        SHIFT_W'(reg_s0.mps);
    op_s0.list = reg_s0.list;
    op_s0.list_slot = reg_s0.list_slot;
    op_s0.prp1_offset = reg_s0.prp1[PAGE_OFFSET_W-1:0];
    op_s0.length = reg_s0.length;
    op_s0.tag_valid = (rd_take_s0 && rd_tag_valid_s0) || (wr_take_s0 && wr_tag_valid_s0);
    op_s0.writes = (reg_take_s0 && reg_in_range_s0) || op_s0.tag_valid;
  end

  // Track valid tags
  // A close in the same cycle as a request leaves that request served, because the request
  // sampled the valid bit before the clear. A registration of a disabling function stays
  // closed, because the sweep may already have passed its tag. A stop closes an H2D tag at its
  // claim, ahead of its close. Only a registration writes a set bit, so its write takes the
  // registration's own tag and stays off the path of the mover pick. A close or stop of the tag
  // in the cycle its registration is in S0 wins, because the walker took the registration a
  // cycle earlier.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid <= '0;
    end else begin
      if (reg_take_s0 && reg_in_range_s0) begin
        tag_valid[tag_row(reg_s0.tag)] <= !reg_disabling_s0;
      end
      if (sweep_clear_s2) begin
        tag_valid[tag_row(op_s2.tag)] <= 1'b0;
      end
      if (cpl_walk_close_valid && tag_in_range(cpl_walk_close.tag)) begin
        tag_valid[tag_row(cpl_walk_close.tag)] <= 1'b0;
      end
      if (cpl_walk_stop_valid && tag_in_range(cpl_walk_stop.tag)) begin
        tag_valid[tag_row(cpl_walk_stop.tag)] <= 1'b0;
      end
    end
  end

  // Compare against older operations still ahead of the RAM
  assign match_s2_s0   = op_s1.writes && op_s1.tag == op_s0.tag;
  assign match_s3_s0   = op_s2.writes && op_s2.tag == op_s0.tag;
  assign match_s4_s0   = op_s3.writes && op_s3.tag == op_s0.tag;

  // Enable the RAMs from each source's own range check
  assign mover_read_s0 = (rd_take_s0 && rd_in_range_s0) || (wr_take_s0 && wr_in_range_s0);
  assign prp_read_s0   = (reg_take_s0 && reg_in_range_s0) || mover_read_s0;
  assign state_read_s0 = sweep_take_s0 || mover_read_s0;

  // Store the PRP entries
  // The PRP entries change only at registration, so a single-port RAM serves them and the
  // registration write takes the cycle it owns in the pipeline anyway.
  mbo_ram_sp #(
      .DEPTH(NUM_TAGS_BUILD),
      .WIDTH(PRP_W)
  ) u_prp_ram (
      .clk  (clk),
      .en   (prp_read_s0),
      .we   (op_s0.registration),
      .addr (tag_row(op_s0.tag)),
      .wdata({reg_s0.prp1, reg_s0.prp2}),
      .rdata(ram_prp_s1)
  );

  // Store the chunk state
  // Every request reads and writes back its tag's state, and one request a cycle needs a read
  // and a write in the same cycle, so this store is a 1R1W RAM.
  mbo_ram_1r1w #(
      .DEPTH(NUM_TAGS_BUILD),
      .WIDTH(STATE_W)
  ) u_state_ram (
      .clk  (clk),
      .re   (state_read_s0),
      .raddr(tag_row(op_s0.tag)),
      .rdata(ram_state_s1),
      .we   (op_s3.writes),
      .waddr(tag_row(op_s3.tag)),
      .wdata(state_s3)
  );

  // Register stage 1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_s1       <= '0;
      match_s2_s1 <= 1'b0;
      match_s3_s1 <= 1'b0;
      match_s4_s1 <= 1'b0;
    end else begin
      op_s1       <= op_s0;
      match_s2_s1 <= match_s2_s0;
      match_s3_s1 <= match_s3_s0;
      match_s4_s1 <= match_s4_s0;
    end
  end

  // Start a registered transfer
  always_comb begin
    logic [POS_W-1:0] start;
    start                  = POS_W'(op_s1.prp1_offset) & page_mask(op_s1.shift);
    reg_state_s1.fn        = op_s1.fn;
    reg_state_s1.shift     = op_s1.shift;
    reg_state_s1.list      = op_s1.list;
    reg_state_s1.list_slot = op_s1.list_slot;
    reg_state_s1.cursor    = start;
    reg_state_s1.finish    = start + POS_W'(op_s1.length);
  end

  // Take the youngest older write to the same tag, else the RAM
  // The RAM returns old data when a read meets a write, so the write of three operations
  // ahead is kept in stage 4 for this select.
  always_comb begin
    if (op_s1.registration) begin
      state_s1 = reg_state_s1;
    end else if (match_s2_s1) begin
      state_s1 = next_state_s2;
    end else if (match_s3_s1) begin
      state_s1 = state_s3;
    end else if (match_s4_s1) begin
      state_s1 = state_s4;
    end else begin
      state_s1 = ram_state_s1;
    end
  end

  // Register stage 2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_s2 <= '0;
    end else begin
      op_s2 <= op_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (op_s1.valid) begin
      state_s2 <= state_s1;
      prp_s2   <= ram_prp_s1;
    end
  end

  // Advance the cursor to the next limit
  // Page ends are 512-byte host boundaries too, so the block limit already covers them. The
  // new low bits are the smaller of cursor plus max_bytes and the block or transfer end.
  assign block_s2 = state_s2.cursor[POS_W-1:BLOCK_SHIFT];
  assign limit_s2   = (state_s2.finish[POS_W-1:BLOCK_SHIFT] == block_s2) ?
      CHUNK_W'(state_s2.finish[BLOCK_SHIFT-1:0]) : BLOCK_BYTES;
  assign reach_s2 = REACH_W'(state_s2.cursor[BLOCK_SHIFT-1:0]) + REACH_W'(op_s2.max_bytes);
  assign new_low_s2 = (reach_s2 < REACH_W'(limit_s2)) ? CHUNK_W'(reach_s2) : limit_s2;
  assign next_cursor_s2 = {
    new_low_s2[BLOCK_SHIFT] ? block_s2 + 1'b1 : block_s2, new_low_s2[BLOCK_SHIFT-1:0]
  };

  // Check the tag and the translatable pages
  // A list transfer takes every page after PRP1's page from its list, and a two-page transfer
  // takes the second page from PRP2.
  assign page_index_s2 = page_index(state_s2.cursor, state_s2.shift);
  assign closed_s2 = !op_s2.tag_valid || state_s2.cursor == state_s2.finish ||
      fn_disabling_q[state_s2.fn];
  assign beyond_s2 = !state_s2.list && page_index_s2 > PAGE_INDEX_W'(1);
  assign lookup_s2 = state_s2.list && page_index_s2 != '0;
  assign advance_s2 = op_s2.valid && !op_s2.registration && !op_s2.sweep && !closed_s2 &&
      !beyond_s2;

  always_comb begin
    next_state_s2 = state_s2;
    if (advance_s2) begin
      next_state_s2.cursor = next_cursor_s2;
    end
  end

  // Clear a swept tag
  // A registration of the same tag behind the sweep step keeps its valid bit.
  assign sweep_clear_s2 = op_s2.valid && op_s2.sweep && sweep_mask[state_s2.fn] &&
      !(op_s1.valid && op_s1.registration && op_s1.tag == op_s2.tag) &&
      !(reg_take_s0 && reg_s0.tag == op_s2.tag);

  // Form the host address
  // The page offset never carries into the page base, so the address is an OR and needs no
  // 64-bit add. A list page leaves the base to the lookup.
  assign page_mask_s2 = page_mask(state_s2.shift);
  always_comb begin
    if (lookup_s2) begin
      page_base_s2 = '0;
    end else if (page_index_s2 == '0) begin
      page_base_s2 = prp_s2.prp1;
    end else begin
      page_base_s2 = prp_s2.prp2;
    end
  end
  assign addr_s2 = (page_base_s2 & ~HADDR_W'(page_mask_s2)) | HADDR_W'(state_s2.cursor &
      page_mask_s2);

  // Register stage 3
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_s3 <= '0;
    end else begin
      op_s3 <= op_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (op_s2.valid) begin
      state_s3   <= next_state_s2;
      old_low_s3 <= CHUNK_W'(state_s2.cursor[BLOCK_SHIFT-1:0]);
      new_low_s3 <= new_low_s2;
      closed_s3  <= closed_s2;
      beyond_s3  <= beyond_s2;
      lookup_s3  <= lookup_s2;
      entry_s3   <= ENTRY_W'(page_index_s2 - 1'b1);
      gen_s3     <= slot_gen[SLOT_INDEX_W'(state_s2.list_slot)];
      addr_s3    <= addr_s2;
    end
  end

  // Build the response
  always_comb begin
    rsp_s3        = '0;
    rsp_s3.tag    = op_s3.tag;
    rsp_s3.fn     = state_s3.fn;
    rsp_s3.addr   = addr_s3;
    rsp_s3.status = CHUNK_OK;
    if (closed_s3) begin
      rsp_s3.status = CHUNK_CLOSED;
    end else if (beyond_s3) begin
      rsp_s3.status = CHUNK_ERROR;
    end else begin
      rsp_s3.length = new_low_s3 - old_low_s3;
      rsp_s3.last   = state_s3.cursor == state_s3.finish;
    end
  end

  assign push_s3 = op_s3.valid && !op_s3.registration && !op_s3.sweep;

  always_comb begin
    xlat_s3        = '0;
    xlat_s3.rsp    = rsp_s3;
    xlat_s3.to_wr  = op_s3.from_wr;
    xlat_s3.lookup = lookup_s3 && !closed_s3;
    xlat_s3.slot   = state_s3.list_slot;
    xlat_s3.gen    = gen_s3;
    xlat_s3.entry  = entry_s3;
  end

  // Register stage 4
  always_ff @(posedge clk) begin
    if (op_s3.valid) begin
      state_s4 <= state_s3;
    end
  end

  // Queue translations in request order
  mbo_prp_walk_queue #(
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk              (clk),
      .rst_n            (rst_n),
      .push_valid       (push_s3),
      .push_xlat        (xlat_s3),
      .count            (queue_count),
      .lookup_next_slot (lookup_next_slot),
      .lookup_valid     (lookup_valid),
      .lookup_slot      (lookup_slot),
      .lookup_gen       (lookup_gen),
      .lookup_entry     (lookup_entry),
      .lookup_go        (lookup_go),
      .lookup_status    (lookup_status),
      .lookup_lane      (lookup_lane),
      .lookup_rdata     (lookup_rdata),
      .walk_rd_rsp_valid(walk_rd_rsp_valid),
      .walk_rd_rsp      (walk_rd_rsp),
      .walk_wr_rsp_valid(walk_wr_rsp_valid),
      .walk_wr_rsp      (walk_wr_rsp)
  );

  // Count the list entries of a registration
  // The last page index of the transfer is the number of list entries it needs.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_reg_s1 <= '0;
      list_reg_s2 <= '0;
    end else begin
      list_reg_s1.valid <= reg_take_s0 && reg_in_range_s0 && reg_s0.list;
      if (reg_take_s0) begin
        list_reg_s1.slot <= reg_s0.list_slot;
        list_reg_s1.tag <= reg_s0.tag;
        list_reg_s1.fn <= reg_s0.fn;
        list_reg_s1.shift <= op_s0.shift;
        list_reg_s1.prp2 <= reg_s0.prp2;
        list_reg_s1.last_byte <= (POS_W'(op_s0.prp1_offset) & page_mask(
            op_s0.shift
        )) + POS_W'(reg_s0.length) - 1'b1;
      end
      list_reg_s2 <= list_reg_s1;
    end
  end

  assign list_entries_s2 = ENTRY_W'(page_index(list_reg_s2.last_byte, list_reg_s2.shift));

  // Keep the list slots
  mbo_prp_list #(
      .NUM_SLOTS(NUM_LIST_SLOTS)
  ) u_list (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_valid       (list_reg_s2.valid),
      .reg_slot        (list_reg_s2.slot),
      .reg_tag         (list_reg_s2.tag),
      .reg_fn          (list_reg_s2.fn),
      .reg_shift       (list_reg_s2.shift),
      .reg_prp2        (list_reg_s2.prp2),
      .reg_entries     (list_entries_s2),
      .close_valid     (cpl_walk_close_valid),
      .close_ready     (walk_cpl_close_ready),
      .close_tag       (cpl_walk_close.tag),
      .stop_valid      (cpl_walk_stop_valid),
      .stop_tag        (cpl_walk_stop.tag),
      .cmd_hand_valid  (parse_walk_cmd_hand_valid),
      .cmd_hand_tag    (parse_walk_cmd_hand_tag),
      .mbx_hand_valid  (parse_walk_mbx_hand_valid),
      .mbx_hand_tag    (parse_walk_mbx_hand_tag),
      .fn_disabling    (fn_disabling_q),
      .fn_busy         (list_fn_busy),
      .slot_gen        (slot_gen),
      .lookup_next_slot(lookup_next_slot),
      .lookup_valid    (lookup_valid),
      .lookup_slot     (lookup_slot),
      .lookup_gen      (lookup_gen),
      .lookup_entry    (lookup_entry),
      .lookup_go       (lookup_go),
      .lookup_status   (lookup_status),
      .lookup_lane     (lookup_lane),
      .lookup_rdata    (lookup_rdata),
      .release_valid   (walk_parse_release_valid),
      .release_slot    (walk_parse_release_slot),
      .release_error   (walk_parse_release_error),
      .release_code    (walk_parse_release_code),
      .free_valid      (walk_parse_slot_free_valid),
      .free_slot       (walk_parse_slot_free_slot),
      .derr_valid      (walk_cpl_derr_valid),
      .derr_ready      (cpl_walk_derr_ready),
      .derr            (walk_cpl_derr),
      .err_valid       (walk_err_valid),
      .err_ready       (err_walk_ready),
      .err_record      (walk_err_record),
      .taken_valid     (err_walk_taken_valid),
      .taken_tag       (err_walk_taken.tag),
      .ar_valid        (walk_hport_ar_valid),
      .ar_ready        (hport_walk_ar_ready),
      .ar              (walk_hport_ar),
      .r_valid         (hport_walk_r_valid),
      .r               (hport_walk_r)
  );

endmodule
