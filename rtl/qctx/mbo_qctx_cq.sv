// CQ context pipeline

module mbo_qctx_cq
  import mbo_pkg::*;
  import mbo_qctx_pkg::*;
#(
    parameter  int NUM_FUNCS       = PF_FUNCS,
    parameter  int IOQ_PER_FUNC    = PF_IOQ_PER_FUNC,
    localparam int QUEUES_PER_FUNC = IOQ_PER_FUNC + 1,
    localparam int NUM_QUEUES      = NUM_FUNCS * QUEUES_PER_FUNC
) (
    input logic clk,
    input logic rst_n,

    // Selected operation and the held controller request
    input logic                           op_valid_s0,
    input mbo_qctx_cq_op_t                op_s0,
    input logic            [CQ_GEN_W-1:0] post_gen_s0,
    input logic            [  BASE_W-1:0] create_base,
    input logic            [  QPTR_W-1:0] create_size_m1,
    input logic            [   VEC_W-1:0] create_vector,
    input logic                           create_ien,

    // Results
    output logic                               qctx_cpl_post_rsp_valid,
    output mbo_post_rsp_t                      qctx_cpl_post_rsp,
    output logic                               qctx_cpl_cq_head_valid,
    output logic          [          GQ_W-1:0] qctx_cpl_cq_head_gq,
    output logic                               qctx_cpl_cq_deleted_valid,
    output logic          [          GQ_W-1:0] qctx_cpl_cq_deleted_gq,
    output logic                               cq_done_valid,
    output logic          [STATUS_FIELD_W-1:0] cq_done_status,
    output logic                               cq_qinfo_valid,
    output mbo_qinfo_t                         cq_qinfo,
    output logic                               cq_err_valid,
    output mbo_err_rec_t                       cq_err_record,

    // Queue state flops
    output logic [NUM_QUEUES-1:0]               cq_valid,
    output logic [NUM_QUEUES-1:0][CQ_GEN_W-1:0] qctx_parse_cq_gen
);

  localparam int INDEX_W = $clog2(NUM_QUEUES);
  localparam int RAM_W = $bits(mbo_qctx_cq_ram_t);
  localparam logic [31:0] CQ_DOORBELL_INFO = 32'(1) << CQ_DOORBELL_FLAG;

  // Carry the result to S3
  typedef struct packed {
    logic                      post;
    logic                      live;
    logic                      full;
    logic                      head;
    logic                      deleted;
    logic                      done;
    logic [STATUS_FIELD_W-1:0] status;
    logic                      qinfo;
    logic                      qinfo_exists;
    logic [7:0]                err_code;
    logic                      phase;
    logic [QPTR_W-1:0]         index;
    logic [CQ_ADDR_LOW_W-1:0]  addr_low;
    logic                      addr_carry;
    logic [QPTR_W-1:0]         value;
  } result_t;

  logic                                        valid_s1;
  mbo_qctx_cq_op_t                             op_s1;
  logic             [                FN_W-1:0] fn_s1;
  logic                                        valid_s2;
  mbo_qctx_cq_op_t                             op_s2;
  logic             [                FN_W-1:0] fn_s2;
  logic             [               QID_W-1:0] qid_s2;
  mbo_qctx_cq_ram_t                            ram_rdata_s1;
  mbo_qctx_cq_ram_t                            ram_s2;
  logic                                        valid_flag_s2;
  logic             [            CQ_GEN_W-1:0] gen_flag_s2;
  logic             [            CQ_GEN_W-1:0] post_gen_s1;
  logic             [            CQ_GEN_W-1:0] post_gen_s2;
  mbo_qctx_cq_ctx_t                            ctx_s2;
  mbo_qctx_cq_ctx_t                            ctx_next_s2;
  result_t                                     result_s2;
  logic                                        valid_s3;
  logic             [                GQ_W-1:0] gq_s3;
  logic             [                FN_W-1:0] fn_s3;
  logic             [               QID_W-1:0] qid_s3;
  mbo_qctx_cq_ctx_t                            ctx_s3;
  result_t                                     result_s3;
  logic                                        valid_s4;
  logic             [                GQ_W-1:0] gq_s4;
  mbo_qctx_cq_ctx_t                            ctx_s4;
  mbo_qctx_cq_ctx_t                            ctx_s5;
  logic             [BASE_W-CQ_ADDR_LOW_W-1:0] addr_high_s3;

  // Store the contexts
  mbo_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(RAM_W)
  ) u_ram (
      .clk  (clk),
      .re   (op_valid_s0),
      .raddr(INDEX_W'(op_s0.gq)),
      .rdata(ram_rdata_s1),
      .we   (valid_s3),
      .waddr(INDEX_W'(gq_s3)),
      .wdata(ctx_s3.ram)
  );

  // Register S0 into S1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= op_valid_s0;
    end
  end

  // Load the operation every cycle, because an enable on its flops puts the
  // request valid on a fan-out of every operation bit. valid_s1 qualifies it.
  // Only a post reads its generation, so it skips the operation select.
  always_ff @(posedge clk) begin
    op_s1       <= op_s0;
    post_gen_s1 <= post_gen_s0;
  end

  // Register S1 into S2
  assign fn_s1 = queue_function(op_s1.gq, QUEUES_PER_FUNC, NUM_FUNCS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      op_s2         <= op_s1;
      fn_s2         <= fn_s1;
      qid_s2        <= queue_id(op_s1.gq, fn_s1, QUEUES_PER_FUNC);
      ram_s2        <= ram_rdata_s1;
      valid_flag_s2 <= cq_valid[INDEX_W'(op_s1.gq)];
      post_gen_s2   <= post_gen_s1;
      gen_flag_s2   <= qctx_parse_cq_gen[INDEX_W'(op_s1.gq)];
    end
  end

  // Take the youngest matching write
  mbo_qctx_bypass #(
      .WIDTH($bits(mbo_qctx_cq_ctx_t))
  ) u_bypass (
      .clk        (clk),
      .valid_s1   (valid_s1),
      .gq_s1      (op_s1.gq),
      .valid_s2   (valid_s2),
      .gq_s2      (op_s2.gq),
      .valid_s3   (valid_s3),
      .gq_s3      (gq_s3),
      .valid_s4   (valid_s4),
      .gq_s4      (gq_s4),
      .read_ctx_s2({valid_flag_s2, gen_flag_s2, ram_s2}),
      .ctx_s3     (ctx_s3),
      .ctx_s4     (ctx_s4),
      .ctx_s5     (ctx_s5),
      .ctx_s2     (ctx_s2)
  );

  // Compute in S2
  always_comb begin
    logic [QPTR_W-1:0] old_head;
    logic [QPTR_W-1:0] old_tail;
    logic [QPTR_W-1:0] new_head;
    logic [QPTR_W-1:0] tail_next;
    logic              wrap;
    logic              full;
    logic              head_fits;

    ctx_next_s2 = ctx_s2;
    result_s2 = '0;
    result_s2.value = op_s2.value;
    result_s2.index = ctx_s2.ram.tail;
    result_s2.phase = ctx_s2.ram.phase;
    {result_s2.addr_carry, result_s2.addr_low} =
        (CQ_ADDR_LOW_W + 1)'(ctx_s2.ram.base[CQ_ADDR_LOW_W-1:0])
        + (CQ_ADDR_LOW_W + 1)'(ctx_s2.ram.tail[QPTR_W-1:CQE_PER_PAGE_W]);

    old_head = ctx_s2.ram.head;
    old_tail = ctx_s2.ram.tail;
    new_head = op_s2.value;

    // Find the post slot and the wrap
    wrap = old_tail == ctx_s2.ram.size_m1;
    tail_next = wrap ? '0 : old_tail + 1'b1;
    full = tail_next == old_head;

    // Keep the new head between the head and the tail
    if (old_head <= old_tail) begin
      head_fits = new_head >= old_head && new_head <= old_tail;
    end else begin
      head_fits = new_head >= old_head || new_head <= old_tail;
    end
    head_fits = head_fits && new_head <= ctx_s2.ram.size_m1;

    unique case (op_s2.kind)
      CQOP_CREATE: begin
        result_s2.done = 1'b1;
        if (ctx_s2.valid) begin
          result_s2.status = FWS_QUEUE_EXISTS;
        end else begin
          result_s2.status = FWS_OK;
          result_s2.qinfo = 1'b1;
          result_s2.qinfo_exists = 1'b1;
          ctx_next_s2.valid = 1'b1;
          ctx_next_s2.gen = ctx_s2.gen + 1'b1;
          ctx_next_s2.ram = '{
              base: create_base,
              size_m1: create_size_m1,
              tail: '0,
              head: '0,
              phase: 1'b1,
              vector: create_vector,
              ien: create_ien
          };
        end
      end

      CQOP_DELETE: begin
        result_s2.done = 1'b1;
        if (!ctx_s2.valid) begin
          result_s2.status = FWS_QUEUE_ABSENT;
        end else begin
          result_s2.status  = FWS_OK;
          result_s2.qinfo   = 1'b1;
          result_s2.deleted = 1'b1;
          ctx_next_s2.valid = 1'b0;
        end
      end

      CQOP_HEAD: begin
        if (!ctx_s2.valid) begin
          result_s2.err_code = ERR_DB_DELETED;
        end else if (!head_fits) begin
          result_s2.err_code = ERR_DB_CQ_OVERRUN;
        end else begin
          result_s2.head       = 1'b1;
          ctx_next_s2.ram.head = new_head;
        end
      end

      // Post only to the CQ the completion was bound to
      CQOP_POST: begin
        result_s2.post = 1'b1;
        result_s2.live = ctx_s2.valid && ctx_s2.gen == post_gen_s2;
        result_s2.full = full;
        if (result_s2.live && !full) begin
          ctx_next_s2.ram.tail = tail_next;
          if (wrap) begin
            ctx_next_s2.ram.phase = !ctx_s2.ram.phase;
          end
        end
      end

      default: begin
      end
    endcase
  end

  // Register S2 into S3
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      gq_s3     <= op_s2.gq;
      fn_s3     <= fn_s2;
      qid_s3    <= qid_s2;
      ctx_s3    <= ctx_next_s2;
      result_s3 <= result_s2;
    end
  end

  // Keep the last two writes
  // S5 needs no queue index of its own, because its match is taken from S4 a cycle earlier.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      gq_s4  <= gq_s3;
      ctx_s4 <= ctx_s3;
    end
    if (valid_s4) begin
      ctx_s5 <= ctx_s4;
    end
  end

  // Update the valid and generation flops at S3
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cq_valid[q]          <= 1'b0;
        qctx_parse_cq_gen[q] <= '0;
      end else if (valid_s3 && gq_s3 == GQ_W'(q)) begin
        cq_valid[q]          <= ctx_s3.valid;
        qctx_parse_cq_gen[q] <= ctx_s3.gen;
      end
    end
  end

  // Finish the address add in S3
  assign addr_high_s3 = ctx_s3.ram.base[BASE_W-1:CQ_ADDR_LOW_W]
      + (BASE_W - CQ_ADDR_LOW_W)'(result_s3.addr_carry);

  // Register the results
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qctx_cpl_post_rsp_valid   <= 1'b0;
      qctx_cpl_cq_head_valid    <= 1'b0;
      qctx_cpl_cq_deleted_valid <= 1'b0;
      cq_done_valid             <= 1'b0;
      cq_qinfo_valid            <= 1'b0;
    end else begin
      qctx_cpl_post_rsp_valid   <= valid_s3 && result_s3.post;
      qctx_cpl_cq_head_valid    <= valid_s3 && result_s3.head;
      qctx_cpl_cq_deleted_valid <= valid_s3 && result_s3.deleted;
      cq_done_valid             <= valid_s3 && result_s3.done;
      cq_qinfo_valid            <= valid_s3 && result_s3.qinfo;
    end
  end

  // A full or missing CQ returns zero fields besides its flags
  always_ff @(posedge clk) begin
    if (valid_s3 && result_s3.post) begin
      qctx_cpl_post_rsp <= '0;
      qctx_cpl_post_rsp.valid <= result_s3.live;
      if (result_s3.live && result_s3.full) begin
        qctx_cpl_post_rsp.full <= 1'b1;
      end else if (result_s3.live) begin
        qctx_cpl_post_rsp.addr <= {
          addr_high_s3, result_s3.addr_low, result_s3.index[CQE_PER_PAGE_W-1:0], CQE_SHIFT'(0)
        };
        qctx_cpl_post_rsp.phase <= result_s3.phase;
        qctx_cpl_post_rsp.vector <= ctx_s3.ram.vector;
        qctx_cpl_post_rsp.ien <= ctx_s3.ram.ien;
      end
    end
    if (valid_s3 && result_s3.head) begin
      qctx_cpl_cq_head_gq <= gq_s3;
    end
    if (valid_s3 && result_s3.deleted) begin
      qctx_cpl_cq_deleted_gq <= gq_s3;
    end
    if (valid_s3 && result_s3.done) begin
      cq_done_status <= result_s3.status;
    end
    if (valid_s3 && result_s3.qinfo) begin
      cq_qinfo.is_cq   <= 1'b1;
      cq_qinfo.gq      <= gq_s3;
      cq_qinfo.exists  <= result_s3.qinfo_exists;
      cq_qinfo.size_m1 <= ctx_s3.ram.size_m1;
    end
  end

  // Report doorbell records from S3
  assign cq_err_valid = valid_s3 && result_s3.err_code != ERR_NONE;
  assign cq_err_record = '{
          code: result_s3.err_code,
          fn: fn_s3,
          qid: qid_s3,
          tag: '0,
          info: CQ_DOORBELL_INFO | 32'(result_s3.value),
          tag_valid: 1'b0
      };

endmodule
