// Completion engine per-CQ lists

module mbo_cpl_cq_list
  import mbo_pkg::*;
#(
    parameter int NUM_FUNCS = PF_FUNCS,
    parameter int IOQ_PER_FUNC = PF_IOQ_PER_FUNC,
    parameter int NUM_TAGS = num_tags_of(NUM_FUNCS),
    localparam int QUEUES_PER_FUNC = IOQ_PER_FUNC + 1,
    localparam int NUM_QUEUES = NUM_FUNCS * QUEUES_PER_FUNC,
    localparam int CQ_W = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1
) (
    input logic clk,
    input logic rst_n,

    // Completions ready for their CQ
    input  logic              head_list_append_valid,
    output logic              list_head_append_ready,
    input  logic [ TAG_W-1:0] head_list_append_tag,
    input  logic [  CQ_W-1:0] head_list_append_cq,
    input  logic [QPTR_W-1:0] head_list_append_sq_head,

    // Pops after a post result
    input  logic             post_list_pop_valid,
    input  logic [ CQ_W-1:0] post_list_pop_cq,
    input  logic [TAG_W-1:0] post_list_pop_tag,
    input  logic             post_list_link_read,
    input  logic [TAG_W-1:0] post_list_link_read_tag,
    output logic             list_post_pop_done_valid,
    output logic [ CQ_W-1:0] list_post_pop_done_cq,

    // List head and SQ head lookups of the pick pipeline
    input  logic [  CQ_W-1:0] pick_list_head_cq,
    output logic [ TAG_W-1:0] list_pick_head_tag,
    input  logic              pick_list_sq_head_read,
    input  logic [ TAG_W-1:0] pick_list_sq_head_tag,
    output logic [QPTR_W-1:0] list_post_sq_head,

    // CQ delete
    input logic            qctx_cpl_cq_deleted_valid,
    input logic [GQ_W-1:0] qctx_cpl_cq_deleted_gq,

    // List state
    output logic [NUM_QUEUES-1:0] list_pick_nonempty,
    output logic [NUM_QUEUES-1:0] list_pick_dropping
);

  localparam int TAGS = NUM_TAGS;
  localparam int TAG_INDEX_W = $clog2(TAGS);

  logic [     TAG_W-1:0]            list_head     [NUM_QUEUES];
  logic [     TAG_W-1:0]            list_tail     [NUM_QUEUES];
  logic [NUM_QUEUES-1:0]            list_nonempty;
  logic [NUM_QUEUES-1:0]            cq_dropping;
  logic [NUM_QUEUES-1:0]            cq_emptied;
  logic [NUM_QUEUES-1:0]            cq_drop_done;
  logic [NUM_QUEUES-1:0][TAG_W-1:0] drop_last;
  logic [      CQ_W-1:0]            append_index;
  logic                             append_fire;
  logic                             append_link;
  logic                             pop_finish_q;
  logic [      CQ_W-1:0]            pop_cq_q;
  logic [     TAG_W-1:0]            pop_tag_q;
  logic [     TAG_W-1:0]            next_rdata;

  assign append_index = head_list_append_cq;
  assign list_head_append_ready = !post_list_pop_valid && !pop_finish_q;
  assign append_fire = head_list_append_valid && list_head_append_ready;
  assign append_link = list_nonempty[append_index];

  // Link behind the current tail
  // The write port is registered next to its banks, because the tail select fans out to
  // every macro of the array. The link is read for any result, which is a superset of the
  // pops, so the read enable does not wait for the CQE issue decision.
  mbo_ram_1r1w #(
      .DEPTH      (TAGS),
      .WIDTH      (TAG_W),
      .WRITE_STAGE(1'b1)
  ) u_next_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (post_list_link_read),
      .raddr(post_list_link_read_tag[TAG_INDEX_W-1:0]),
      .rdata(next_rdata),
      .we   (append_fire && append_link),
      .waddr(list_tail[append_index][TAG_INDEX_W-1:0]),
      .wdata(head_list_append_tag)
  );

  // Remember the SQ head read for each queued completion
  mbo_ram_1r1w #(
      .DEPTH      (TAGS),
      .WIDTH      (QPTR_W),
      .WRITE_STAGE(1'b1)
  ) u_sq_head_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (pick_list_sq_head_read),
      .raddr(pick_list_sq_head_tag[TAG_INDEX_W-1:0]),
      .rdata(list_post_sq_head),
      .we   (append_fire),
      .waddr(head_list_append_tag[TAG_INDEX_W-1:0]),
      .wdata(head_list_append_sq_head)
  );

  // Append and pop
  // A pop reads the link first and holds off appends for two cycles. The popped tag is
  // the list head that was read at the pick, because a busy CQ keeps its head.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_nonempty <= '0;
      pop_finish_q  <= 1'b0;
      pop_cq_q      <= '0;
      pop_tag_q     <= '0;
      for (int c = 0; c < NUM_QUEUES; c++) begin
        list_head[c] <= '0;
        list_tail[c] <= '0;
      end
    end else begin
      pop_finish_q <= post_list_pop_valid;
      if (post_list_pop_valid) begin
        pop_cq_q  <= post_list_pop_cq;
        pop_tag_q <= post_list_pop_tag;
      end
      if (append_fire) begin
        list_tail[append_index]     <= head_list_append_tag;
        list_nonempty[append_index] <= 1'b1;
        if (!append_link) begin
          list_head[append_index] <= head_list_append_tag;
        end
      end
      if (pop_finish_q) begin
        if (list_tail[pop_cq_q] == pop_tag_q) begin
          list_nonempty[pop_cq_q] <= 1'b0;
        end else begin
          list_head[pop_cq_q] <= next_rdata;
        end
      end
    end
  end

  assign list_post_pop_done_valid = pop_finish_q;
  assign list_post_pop_done_cq    = pop_cq_q;
  assign list_pick_head_tag       = list_head[pick_list_head_cq];

  // Find the pops that empty a list or end a drop
  for (genvar c = 0; c < NUM_QUEUES; c++) begin : g_cq_pop
    assign cq_emptied[c]   = pop_finish_q && pop_cq_q == CQ_W'(c) && list_tail[c] == pop_tag_q;
    assign cq_drop_done[c] = pop_finish_q && pop_cq_q == CQ_W'(c) && drop_last[c] == pop_tag_q;
  end

  // Drain the list of a deleted CQ
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_dropping <= '0;
    end else begin
      for (int c = 0; c < NUM_QUEUES; c++) begin
        if (cq_drop_done[c]) begin
          cq_dropping[c] <= 1'b0;
        end else if (qctx_cpl_cq_deleted_valid && qctx_cpl_cq_deleted_gq == GQ_W'(c) &&
                     list_nonempty[c] && !cq_emptied[c]) begin
          cq_dropping[c] <= 1'b1;
        end
      end
    end
  end

  // Remember the last completion listed before the delete
  // Completions listed later go to the CQ context, which may hold a new CQ by then.
  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_QUEUES; c++) begin
      if (qctx_cpl_cq_deleted_valid && qctx_cpl_cq_deleted_gq == GQ_W'(c)) begin
        drop_last[c] <= list_tail[c];
      end
    end
  end

  assign list_pick_nonempty = list_nonempty;
  assign list_pick_dropping = cq_dropping;

endmodule
