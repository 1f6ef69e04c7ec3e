// Completion engine drain and close

module mbo_cpl_close
  import mbo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Claimed tags
    input  logic             claim_close_valid,
    output logic             close_claim_ready,
    input  logic [TAG_W-1:0] claim_close_tag,

    // Drain at the write mover
    output logic     cpl_wr_drain_valid,
    input  logic     wr_cpl_drain_ready,
    output mbo_tag_t cpl_wr_drain,
    input  logic     wr_cpl_drain_done_valid,
    input  mbo_tag_t wr_cpl_drain_done,

    // Close at the walker and the read mover
    output logic     cpl_walk_close_valid,
    input  logic     walk_cpl_close_ready,
    output mbo_tag_t cpl_walk_close,
    output logic     cpl_rd_close_valid,
    input  logic     rd_cpl_close_ready,
    output mbo_tag_t cpl_rd_close,
    input  logic     rd_cpl_close_done_valid,
    input  mbo_tag_t rd_cpl_close_done,

    // Closed tags
    output logic     close_head_valid,
    input  logic     head_close_ready,
    output mbo_tag_t close_head_tag
);

  localparam int DRAIN_DEPTH = 4;
  localparam int DONE_DEPTH = 16;
  localparam int DONE_COUNT_W = $clog2(DONE_DEPTH + 1);

  logic                        drain_out_valid;
  mbo_tag_t                    drain_out;
  logic                        drain_fire;
  logic     [DONE_COUNT_W-1:0] drains_out;
  logic                        done_out_valid;
  logic                        done_out_ready;
  mbo_tag_t                    done_out;
  logic                        walk_sent;
  logic                        rd_sent;
  logic                        walk_fire;
  logic                        rd_fire;
  logic     [DONE_COUNT_W-1:0] closes_out;
  logic                        close_room;

  mbo_fifo #(
      .WIDTH($bits(mbo_tag_t)),
      .DEPTH(DRAIN_DEPTH)
  ) u_drain_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (claim_close_valid),
      .in_ready (close_claim_ready),
      .in_data  (claim_close_tag),
      .out_valid(drain_out_valid),
      .out_ready(drain_fire),
      .out_data (drain_out),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed, in_ready gates the pushes
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Keep drains outstanding within the done queue
  assign cpl_wr_drain_valid = drain_out_valid && drains_out < DONE_COUNT_W'(DONE_DEPTH);
  assign cpl_wr_drain       = drain_out;
  assign drain_fire         = cpl_wr_drain_valid && wr_cpl_drain_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drains_out <= '0;
    end else if (drain_fire != done_out_ready) begin
      drains_out <= drain_fire ? drains_out + 1'b1 : drains_out - 1'b1;
    end
  end

  mbo_fifo #(
      .WIDTH($bits(mbo_tag_t)),
      .DEPTH(DONE_DEPTH)
  ) u_done_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wr_cpl_drain_done_valid),
      /* verilator lint_off PINCONNECTEMPTY */  // bounded by drains_out
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  (wr_cpl_drain_done),
      .out_valid(done_out_valid),
      .out_ready(done_out_ready),
      .out_data (done_out),
      /* verilator lint_off PINCONNECTEMPTY */  // bounded by drains_out
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Close at the walker and the read mover
  // The read mover is closed only once the walker has taken the close, because the walker holds
  // it while list reads of the tag are in flight and the CQE follows the read mover's answer.
  assign close_room = closes_out < DONE_COUNT_W'(DONE_DEPTH);
  assign cpl_walk_close_valid = done_out_valid && close_room && !walk_sent;
  assign cpl_walk_close = done_out;
  assign cpl_rd_close_valid   = done_out_valid && close_room && !rd_sent &&
      (walk_sent || walk_cpl_close_ready);
  assign cpl_rd_close = done_out;
  assign walk_fire = cpl_walk_close_valid && walk_cpl_close_ready;
  assign rd_fire = cpl_rd_close_valid && rd_cpl_close_ready;
  assign done_out_ready = done_out_valid && (walk_sent || walk_fire) && (rd_sent || rd_fire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_sent  <= 1'b0;
      rd_sent    <= 1'b0;
      closes_out <= '0;
    end else begin
      if (done_out_ready) begin
        walk_sent <= 1'b0;
        rd_sent   <= 1'b0;
      end else begin
        if (walk_fire) begin
          walk_sent <= 1'b1;
        end
        if (rd_fire) begin
          rd_sent <= 1'b1;
        end
      end
      if (done_out_ready != head_close_ready) begin
        closes_out <= done_out_ready ? closes_out + 1'b1 : closes_out - 1'b1;
      end
    end
  end

  mbo_fifo #(
      .WIDTH($bits(mbo_tag_t)),
      .DEPTH(DONE_DEPTH)
  ) u_closed_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_cpl_close_done_valid),
      /* verilator lint_off PINCONNECTEMPTY */  // bounded by closes_out
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  (rd_cpl_close_done),
      .out_valid(close_head_valid),
      .out_ready(head_close_ready),
      .out_data (close_head_tag),
      /* verilator lint_off PINCONNECTEMPTY */  // bounded by closes_out
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

endmodule
