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

    // Checked entries
    input  logic        disp_valid_s5,
    input  parse_disp_t disp_s5,
    output logic        disp_pop,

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

    // Tags handed over
    output logic [BACK_SOURCES-1:0]            back_valid,
    output logic [BACK_SOURCES-1:0][TAG_W-1:0] back_tag
);

  localparam int REL_W = $bits(parse_rel_t);
  localparam int SLOT_COUNT_W = $clog2(LIST_SLOTS + 1);

  // Dispatch queue
  logic                                head_valid;
  parse_disp_t                         head;

  // Steps of the head entry
  logic                                head_valid_cmd;
  logic                                need_err;
  logic                                need_reg;
  logic                                need_rel;
  logic                                need_hold;
  logic                                err_done;
  logic                                reg_done;
  logic                                rel_done;
  logic                                err_push;
  logic                                reg_fire;
  logic                                reg_clear;
  logic                                rel_push_main;
  mbo_err_rec_t                        head_err;
  parse_rel_t                          head_rel;

  // List slots and held entries
  logic                                slot_ready;
  logic             [ LIST_SLOT_W-1:0] slot_next;
  logic                                release_fifo_valid;
  logic             [ LIST_SLOT_W-1:0] release_fifo_slot;
  logic                                held_read;
  logic                                held_read_s1;
  parse_rel_t                          held_rdata_s1;
  logic                                held_valid_s2;
  parse_rel_t                          held_s2;
  logic                                rel_push_held;

  // Release queues
  parse_rel_t                          rel_in;
  logic                                rel_push;
  logic                                rel_room;
  logic                                cmd_in_ready;
  logic                                mbx_in_ready;
  logic                                rd_in_ready;
  mbo_cmd_t                            cmd_in;
  mbo_mbx_t                            mbx_in;
  mbo_h2d_release_t                    rd_in;
  logic                                err_in_ready;

  // Queue levels seen only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic             [     COUNT_W-1:0] disp_count;
  logic                                disp_in_ready;
  logic                                release_fifo_in_ready;
  logic                                slot_free_ready;
  logic             [SLOT_COUNT_W-1:0] slot_fresh_count;
  logic             [SLOT_COUNT_W-1:0] slot_fifo_count;
  logic             [SLOT_COUNT_W-1:0] release_fifo_count;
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
  assign head_valid_cmd = !head.discard && (head.code == ERR_NONE);
  assign need_err       = head.discard || (!head.admin && (head.code != ERR_NONE));
  assign need_reg       = head_valid_cmd && head.has_data;
  assign need_hold      = head_valid_cmd && head.list;
  assign need_rel       = !head.discard && (head.admin || head_valid_cmd) && !need_hold;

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

  assign err_push = head_valid && need_err && !err_done && err_in_ready;

  mbo_skid #(
      .WIDTH(ERR_REC_W)
  ) u_err_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (err_push),
      .in_ready (err_in_ready),
      .in_data  (head_err),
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

  // Retire the head when every step is done
  assign disp_pop = head_valid && (!need_err || err_done || err_push) && reg_clear
      && (!need_rel || rel_done || rel_push_main);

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

  // List slots
  mbo_cmd_parse_free_list #(
      .DEPTH(LIST_SLOTS)
  ) u_slot_list (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc      (reg_fire && need_hold),
      .alloc_ready(slot_ready),
      .alloc_value(slot_next),
      .free_valid (walk_parse_slot_free_valid),
      .free_value (walk_parse_slot_free_slot),
      .free_ready (slot_free_ready),
      .fresh_count(slot_fresh_count),
      .fifo_count (slot_fifo_count)
  );

  // Held list commands
  mbo_ram_1r1w #(
      .DEPTH(LIST_SLOTS),
      .WIDTH(REL_W)
  ) u_held (
      .clk  (clk),
      .re   (held_read),
      .raddr(release_fifo_slot),
      .rdata(held_rdata_s1),
      .we   (reg_fire && need_hold),
      .waddr(slot_next),
      .wdata(head_rel)
  );

  // Releases the walker asked for
  // At most one release per slot is outstanding, so this queue cannot overflow.
  mbo_fifo #(
      .WIDTH(LIST_SLOT_W),
      .DEPTH(LIST_SLOTS)
  ) u_release_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (walk_parse_release_valid),
      .in_ready (release_fifo_in_ready),
      .in_data  (walk_parse_release_slot),
      .out_valid(release_fifo_valid),
      .out_ready(held_read),
      .out_data (release_fifo_slot),
      .count    (release_fifo_count)
  );

  assign held_read = release_fifo_valid && !held_read_s1 && !held_valid_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_read_s1  <= 1'b0;
      held_valid_s2 <= 1'b0;
    end else begin
      held_read_s1 <= held_read;
      if (held_read_s1) begin
        held_valid_s2 <= 1'b1;
      end else if (rel_push_held) begin
        held_valid_s2 <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (held_read_s1) begin
      held_s2 <= held_rdata_s1;
    end
  end

  // Held releases go ahead of the queue head
  assign rel_in = held_valid_s2 ? held_s2 : head_rel;
  assign rel_room = (rel_in.admin ? mbx_in_ready : cmd_in_ready) && (!rel_in.h2d || rd_in_ready);
  assign rel_push_held = held_valid_s2 && rel_room;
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

  mbo_skid #(
      .WIDTH($bits(mbo_cmd_t))
  ) u_cmd_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rel_push && !rel_in.admin),
      .in_ready (cmd_in_ready),
      .in_data  (cmd_in),
      .out_valid(cmd_valid),
      .out_ready(cmd_ready),
      .out_data (cmd)
  );

  mbo_skid #(
      .WIDTH($bits(mbo_mbx_t))
  ) u_mbx_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rel_push && rel_in.admin),
      .in_ready (mbx_in_ready),
      .in_data  (mbx_in),
      .out_valid(mbx_valid),
      .out_ready(mbx_ready),
      .out_data (mbx)
  );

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

  // Tags pass to the back end or firmware as they leave
  assign back_valid[BACK_CMD] = cmd_valid && cmd_ready;
  assign back_tag[BACK_CMD]   = cmd.tag;
  assign back_valid[BACK_MBX] = mbx_valid && mbx_ready;
  assign back_tag[BACK_MBX]   = mbx.tag;
  assign back_valid[BACK_ERR] = parse_err_valid && err_parse_ready && parse_err_record.tag_valid;
  assign back_tag[BACK_ERR]   = parse_err_record.tag;

endmodule
