// PRP walker

module mbo_prp_walk
  import mbo_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // Both builds share one context per tag, so the walker does not depend on the build shape.
    parameter int NUM_FUNCS = PF_FUNCS,
    parameter int IOQ_PER_FUNC = PF_IOQ_PER_FUNC
    // verilator lint_on UNUSEDPARAM
) (
    input logic clk,
    input logic rst_n,

    // Registration and release
    input  logic                           parse_walk_reg_valid,
    output logic                           walk_parse_reg_ready,
    input  mbo_prp_reg_t                   parse_walk_reg,
    output logic                           walk_parse_release_valid,
    output logic         [LIST_SLOT_W-1:0] walk_parse_release_slot,
    output logic                           walk_parse_slot_free_valid,
    output logic         [LIST_SLOT_W-1:0] walk_parse_slot_free_slot,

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
    output logic          walk_cpl_derr_valid,
    // verilator lint_off UNUSEDSIGNAL
    // List errors are not produced yet, so the derr, list read and error handshakes are idle.
    input  logic          cpl_walk_derr_ready,
    // verilator lint_on UNUSEDSIGNAL
    output mbo_data_err_t walk_cpl_derr,

    // Host port list reads
    output logic    walk_hport_ar_valid,
    // verilator lint_off UNUSEDSIGNAL
    input  logic    hport_walk_ar_ready,
    // verilator lint_on UNUSEDSIGNAL
    output mbo_ax_t walk_hport_ar,
    // verilator lint_off UNUSEDSIGNAL
    input  logic    hport_walk_r_valid,
    input  mbo_r_t  hport_walk_r,
    // verilator lint_on UNUSEDSIGNAL

    // Error records
    output logic         walk_err_valid,
    // verilator lint_off UNUSEDSIGNAL
    input  logic         err_walk_ready,
    // verilator lint_on UNUSEDSIGNAL
    output mbo_err_rec_t walk_err_record
);

  localparam int POS_W = LEN_W + 1;
  localparam int SHIFT_W = 3;
  localparam int PAGE_SHIFT_MIN = 12;
  localparam int PAGE_INDEX_W = POS_W - PAGE_SHIFT_MIN;
  localparam int BLOCK_SHIFT = $clog2(CHUNK_BYTES);
  localparam int BLOCK_W = POS_W - BLOCK_SHIFT;
  localparam int REACH_W = CHUNK_W + 1;
  localparam int PAGE_OFFSET_W = PAGE_SHIFT_MIN + MPS_MAX;
  localparam logic [CHUNK_W-1:0] BLOCK_BYTES = CHUNK_W'(CHUNK_BYTES);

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

  logic                              reg_take_s0;
  logic                              rd_take_s0;
  logic                              wr_take_s0;
  logic                              prefer_wr;
  logic           [       TAG_W-1:0] tag_s0;
  walk_op_t                          op_s0;
  logic                              tag_in_range_s0;
  logic                              match_s2_s0;
  logic                              match_s3_s0;
  logic                              match_s4_s0;
  logic           [    NUM_TAGS-1:0] tag_valid;

  walk_op_t                          op_s1;
  logic                              match_s2_s1;
  logic                              match_s3_s1;
  logic                              match_s4_s1;
  walk_state_t                       ram_state_s1;
  walk_prp_t                         ram_prp_s1;
  walk_state_t                       reg_state_s1;
  walk_state_t                       state_s1;

  walk_op_t                          op_s2;
  walk_state_t                       state_s2;
  walk_prp_t                         prp_s2;
  walk_state_t                       next_state_s2;
  logic           [     BLOCK_W-1:0] block_s2;
  logic           [     CHUNK_W-1:0] limit_s2;
  logic           [     REACH_W-1:0] reach_s2;
  logic           [     CHUNK_W-1:0] new_low_s2;
  logic           [       POS_W-1:0] next_cursor_s2;
  logic                              closed_s2;
  logic                              beyond_s2;
  logic                              advance_s2;
  logic           [PAGE_INDEX_W-1:0] page_index_s2;
  logic           [       POS_W-1:0] page_mask_s2;
  logic           [     HADDR_W-1:0] page_base_s2;
  logic           [     HADDR_W-1:0] addr_s2;

  // verilator lint_off UNUSEDSIGNAL
  // Registration fields are consumed in stage 1 and only ride along afterwards.
  walk_op_t                          op_s3;
  // verilator lint_on UNUSEDSIGNAL
  walk_state_t                       state_s3;
  logic           [     CHUNK_W-1:0] old_low_s3;
  logic           [     CHUNK_W-1:0] new_low_s3;
  logic                              closed_s3;
  logic                              beyond_s3;
  logic           [     HADDR_W-1:0] addr_s3;
  mbo_chunk_rsp_t                    rsp_s3;

  walk_state_t                       state_s4;
  logic                              rsp_valid_s4;
  logic                              rsp_to_wr_s4;
  mbo_chunk_rsp_t                    rsp_s4;

  // Accept one operation a cycle
  // Registration wins the slot, and the two movers alternate when both ask.
  assign walk_parse_reg_ready = 1'b1;
  assign walk_cpl_close_ready = 1'b1;
  assign reg_take_s0 = parse_walk_reg_valid;
  assign rd_take_s0 = !reg_take_s0 && rd_walk_req_valid && (!wr_walk_req_valid || !prefer_wr);
  assign wr_take_s0 = !reg_take_s0 && wr_walk_req_valid && (!rd_walk_req_valid || prefer_wr);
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
  assign tag_s0 = reg_take_s0 ? parse_walk_reg.tag : wr_take_s0 ? wr_walk_req.tag : rd_walk_req.tag;
  assign tag_in_range_s0 = tag_s0 < TAG_W'(NUM_TAGS);

  always_comb begin
    op_s0 = '0;
    op_s0.valid = reg_take_s0 || rd_take_s0 || wr_take_s0;
    op_s0.registration = reg_take_s0;
    op_s0.from_wr = wr_take_s0;
    op_s0.tag = tag_s0;
    op_s0.max_bytes = wr_take_s0 ? wr_walk_req.max_bytes : rd_walk_req.max_bytes;
    op_s0.fn = parse_walk_reg.fn;
    op_s0.shift        = (parse_walk_reg.mps > MPS_W'(MPS_MAX)) ? SHIFT_W'(MPS_MAX) :
        SHIFT_W'(parse_walk_reg.mps);
    op_s0.list = parse_walk_reg.list;
    op_s0.list_slot = parse_walk_reg.list_slot;
    op_s0.prp1_offset = parse_walk_reg.prp1[PAGE_OFFSET_W-1:0];
    op_s0.length = parse_walk_reg.length;
    if (tag_in_range_s0) begin
      op_s0.tag_valid = tag_valid[tag_s0];
    end
    op_s0.writes = op_s0.valid && tag_in_range_s0 && (reg_take_s0 || op_s0.tag_valid);
  end

  // Track valid tags
  // A close in the same cycle as a request leaves that request served, because the request
  // sampled the valid bit before the clear.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid <= '0;
    end else begin
      if (cpl_walk_close_valid && cpl_walk_close.tag < TAG_W'(NUM_TAGS)) begin
        tag_valid[cpl_walk_close.tag] <= 1'b0;
      end
      if (reg_take_s0 && tag_in_range_s0) begin
        tag_valid[tag_s0] <= 1'b1;
      end
    end
  end

  // Compare against older operations still ahead of the RAM
  assign match_s2_s0 = op_s1.writes && op_s1.tag == op_s0.tag;
  assign match_s3_s0 = op_s2.writes && op_s2.tag == op_s0.tag;
  assign match_s4_s0 = op_s3.writes && op_s3.tag == op_s0.tag;

  // Store the PRP entries
  // The PRP entries change only at registration, so a single-port RAM serves them and the
  // registration write takes the cycle it owns in the pipeline anyway.
  mbo_ram_sp #(
      .DEPTH(NUM_TAGS),
      .WIDTH(PRP_W)
  ) u_prp_ram (
      .clk  (clk),
      .en   (op_s0.valid && tag_in_range_s0),
      .we   (op_s0.registration),
      .addr (op_s0.tag),
      .wdata({parse_walk_reg.prp1, parse_walk_reg.prp2}),
      .rdata(ram_prp_s1)
  );

  // Store the chunk state
  // Every request reads and writes back its tag's state, and one request a cycle needs a read
  // and a write in the same cycle, so this store is a 1R1W RAM.
  mbo_ram_1r1w #(
      .DEPTH(NUM_TAGS),
      .WIDTH(STATE_W)
  ) u_state_ram (
      .clk  (clk),
      .re   (op_s0.valid && !op_s0.registration && tag_in_range_s0),
      .raddr(op_s0.tag),
      .rdata(ram_state_s1),
      .we   (op_s3.writes),
      .waddr(op_s3.tag),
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
  // Without list support only PRP1's page and PRP2's page can be translated.
  assign page_index_s2 = page_index(state_s2.cursor, state_s2.shift);
  assign closed_s2 = !op_s2.tag_valid || state_s2.cursor == state_s2.finish;
  assign beyond_s2 = page_index_s2 > PAGE_INDEX_W'(state_s2.list ? 0 : 1);
  assign advance_s2 = op_s2.valid && !op_s2.registration && !closed_s2 && !beyond_s2;

  always_comb begin
    next_state_s2 = state_s2;
    if (advance_s2) begin
      next_state_s2.cursor = next_cursor_s2;
    end
  end

  // Form the host address
  // The page offset never carries into the page base, so the address is an OR and needs no
  // 64-bit add.
  assign page_mask_s2 = page_mask(state_s2.shift);
  assign page_base_s2 = (page_index_s2 == '0) ? prp_s2.prp1 : prp_s2.prp2;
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

  // Register stage 4
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_s4 <= 1'b0;
    end else begin
      rsp_valid_s4 <= op_s3.valid && !op_s3.registration;
    end
  end

  always_ff @(posedge clk) begin
    if (op_s3.valid) begin
      state_s4     <= state_s3;
      rsp_to_wr_s4 <= op_s3.from_wr;
      rsp_s4       <= rsp_s3;
    end
  end

  // Answer the movers
  assign walk_rd_rsp_valid = rsp_valid_s4 && !rsp_to_wr_s4;
  assign walk_wr_rsp_valid = rsp_valid_s4 && rsp_to_wr_s4;
  assign walk_rd_rsp = rsp_s4;
  assign walk_wr_rsp = rsp_s4;

  // Hold the list and error ports idle
  assign walk_parse_release_valid = 1'b0;
  assign walk_parse_release_slot = '0;
  assign walk_parse_slot_free_valid = 1'b0;
  assign walk_parse_slot_free_slot = '0;
  assign walk_cpl_derr_valid = 1'b0;
  assign walk_cpl_derr = '0;
  assign walk_hport_ar_valid = 1'b0;
  assign walk_hport_ar = '0;
  assign walk_err_valid = 1'b0;
  assign walk_err_record = '0;

endmodule
