// Error record merge

module mbo_err_merge #(
    parameter int N_SRC = 4,
    parameter int REC_W = mbo_pkg::ERR_REC_W,
    parameter int DEPTH = 32,
    parameter int TAG_BIT = 0,
    parameter logic [N_SRC-1:0] NO_DROP_MASK = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [N_SRC-1:0] src_valid,
    output logic [N_SRC-1:0] src_ready,
    input  logic [REC_W-1:0] src_record    [N_SRC],
    input  logic [N_SRC-1:0] src_drop,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [REC_W-1:0] out_record,
    output logic [N_SRC-1:0] taken_valid,
    output logic [REC_W-1:0] taken_record,
    output logic [     15:0] overflow_count
);

  // A tagless record is dropped and counted when its source's two-entry holding register is
  // already full in the cycle it arrives, while a tagged record waits for room instead. Sources
  // in NO_DROP_MASK have every record treated as tagged, and src_drop counts records that a
  // source lost before they reached this block. Each record carries its source index through
  // the output FIFO, so taken_valid can tell its source a cycle after the output handshake.

  localparam int HOLD_DEPTH = 2;
  localparam int HOLD_COUNT_WIDTH = $clog2(HOLD_DEPTH + 1);
  localparam int DROP_SUM_WIDTH = $clog2(2 * N_SRC + 1);
  localparam int INDEX_WIDTH = (N_SRC > 1) ? $clog2(N_SRC) : 1;

  logic [           N_SRC-1:0] src_tagged;
  logic [           N_SRC-1:0] src_waits;
  logic [           N_SRC-1:0] hold_push;
  logic [           N_SRC-1:0] hold_ready;
  logic [           N_SRC-1:0] hold_valid;
  logic [           N_SRC-1:0] hold_pop;
  logic [           N_SRC-1:0] direct_accept;
  logic [           REC_W-1:0] hold_record       [N_SRC];
  // verilator lint_off UNUSEDSIGNAL
  // The occupancy counts are read only by the bound checker.
  logic [HOLD_COUNT_WIDTH-1:0] hold_count        [N_SRC];
  logic [ $clog2(DEPTH+1)-1:0] merge_fifo_count;
  // verilator lint_on UNUSEDSIGNAL
  logic [           N_SRC-1:0] drop;
  logic [           N_SRC-1:0] arbiter_req;
  logic [           N_SRC-1:0] arbiter_grant;
  logic [     INDEX_WIDTH-1:0] arbiter_index;
  logic                        arbiter_valid;
  logic                        merge_fifo_push;
  logic                        merge_fifo_ready;
  logic [           REC_W-1:0] merge_fifo_record;
  logic [     INDEX_WIDTH-1:0] merge_fifo_source;
  logic [     INDEX_WIDTH-1:0] out_source;
  logic [  DROP_SUM_WIDTH-1:0] drop_sum;
  logic [                16:0] overflow_sum;

  // Hold tagless records per source
  for (genvar s = 0; s < N_SRC; s++) begin : g_source
    assign src_tagged[s] = src_record[s][TAG_BIT];
    assign src_waits[s]  = src_tagged[s] || NO_DROP_MASK[s];
    assign hold_push[s]  = src_valid[s] && !src_waits[s];
    assign drop[s]       = hold_push[s] && !hold_ready[s];

    mbo_fifo #(
        .WIDTH(REC_W),
        .DEPTH(HOLD_DEPTH)
    ) u_hold (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (hold_push[s]),
        .in_ready (hold_ready[s]),
        .in_data  (src_record[s]),
        .out_valid(hold_valid[s]),
        .out_ready(hold_pop[s]),
        .out_data (hold_record[s]),
        .count    (hold_count[s])
    );

    // Serve held records first to keep each source in order
    assign arbiter_req[s] = hold_valid[s] || (src_valid[s] && src_waits[s]);
    assign hold_pop[s] = hold_valid[s] && arbiter_grant[s] && merge_fifo_ready;
    assign direct_accept[s] = !hold_valid[s] && arbiter_grant[s] && merge_fifo_ready;
    assign src_ready[s] = !src_waits[s] || direct_accept[s];
  end

  // Arbitrate between sources
  mbo_rr_arb #(
      .N(N_SRC)
  ) u_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (arbiter_req),
      .advance    (merge_fifo_push),
      .grant      (arbiter_grant),
      .grant_index(arbiter_index),
      .grant_valid(arbiter_valid)
  );

  // Select the granted record
  always_comb begin
    merge_fifo_record = '0;
    for (int s = 0; s < N_SRC; s++) begin
      if (arbiter_grant[s]) begin
        merge_fifo_record = merge_fifo_record | (hold_valid[s] ? hold_record[s] : src_record[s]);
      end
    end
  end

  // Queue the merged stream with the source of each record
  assign merge_fifo_push   = arbiter_valid && merge_fifo_ready;
  assign merge_fifo_source = arbiter_index;

  mbo_fifo #(
      .WIDTH(INDEX_WIDTH + REC_W),
      .DEPTH(DEPTH)
  ) u_merge_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (arbiter_valid),
      .in_ready (merge_fifo_ready),
      .in_data  ({merge_fifo_source, merge_fifo_record}),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data ({out_source, out_record}),
      .count    (merge_fifo_count)
  );

  // Tell each source when the port took its record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_valid  <= '0;
      taken_record <= '0;
    end else begin
      taken_valid <= '0;
      if (out_valid && out_ready) begin
        taken_valid[out_source] <= 1'b1;
        taken_record            <= out_record;
      end
    end
  end

  // Count drops, saturating
  always_comb begin
    drop_sum = '0;
    for (int s = 0; s < N_SRC; s++) begin
      drop_sum = drop_sum + DROP_SUM_WIDTH'(drop[s]) + DROP_SUM_WIDTH'(src_drop[s]);
    end
  end

  assign overflow_sum = {1'b0, overflow_count} + 17'(drop_sum);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_count <= '0;
    end else if (|drop || |src_drop) begin
      overflow_count <= overflow_sum[16] ? '1 : overflow_sum[15:0];
    end
  end

endmodule
