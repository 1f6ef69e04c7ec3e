// Doorbell checks and error records

module mbo_regs_doorbell
  import mbo_pkg::*;
  import mbo_regs_pkg::*;
#(
    parameter  int NUM_QUEUES = 129,
    localparam int ENTRIES    = 2 * NUM_QUEUES,
    localparam int ENTRY_W    = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    // Write leaving the decode stage
    input  logic                           wr_leave_s1,
    input  logic                           wr_lookup_s1,
    input  logic          [      FN_W-1:0] wr_fn_s1,
    input  logic          [     QID_W-1:0] wr_queue_s1,
    input  logic                           wr_db_is_cq_s1,
    input  logic          [      GQ_W-1:0] wr_db_gq_s1,
    input  logic          [BAR_ADDR_W-1:0] wr_addr_s1,
    input  logic          [BAR_DATA_W-1:0] wr_data_s1,
    input  logic          [           3:0] wr_strb_s1,
    input  logic          [           1:0] wr_resp_s1,
    input  mbo_err_code_e                  wr_code_s1,
    output logic                           wr_pipe_empty,

    // Write response
    output logic       wr_valid_s4,
    output logic [1:0] wr_resp_s4,

    // Queue context store
    output logic           regs_qctx_commit_valid,
    input  logic           qctx_regs_commit_ready,
    output mbo_db_commit_t regs_qctx_commit,
    input  logic           qctx_regs_qinfo_valid,
    input  mbo_qinfo_t     qctx_regs_qinfo,

    // Error records
    output logic         regs_err_valid,
    input  logic         err_regs_ready,
    output mbo_err_rec_t regs_err_record,
    output logic         regs_err_drop
);

  localparam int ERR_DEPTH = 4;

  logic                                    wr_valid_s2;
  logic          [               FN_W-1:0] wr_fn_s2;
  logic          [              QID_W-1:0] wr_queue_s2;
  logic                                    wr_is_cq_s2;
  logic          [         BAR_DATA_W-1:0] wr_data_s2;
  logic          [         BAR_ADDR_W-1:0] wr_addr_s2;
  logic          [                    3:0] wr_strb_s2;
  logic          [                    1:0] wr_resp_s2;
  mbo_err_code_e                           wr_code_s2;
  logic                                    wr_lookup_s2;
  logic          [            ENTRY_W-1:0] wr_entry_s2;
  logic                                    qinfo_valid_s1;
  mbo_qinfo_t                              qinfo_s1;

  logic                                    wr_valid_s3;
  logic          [               FN_W-1:0] wr_fn_s3;
  logic          [              QID_W-1:0] wr_queue_s3;
  logic                                    wr_is_cq_s3;
  logic          [         BAR_DATA_W-1:0] wr_data_s3;
  logic          [         BAR_ADDR_W-1:0] wr_addr_s3;
  logic          [                    3:0] wr_strb_s3;
  logic          [                    1:0] wr_resp_s3;
  mbo_err_code_e                           wr_code_s3;
  logic                                    wr_lookup_s3;
  logic          [            ENTRY_W-1:0] wr_entry_s3;
  logic                                    db_exists_s3;
  logic          [             QPTR_W-1:0] db_size_m1_s3;
  mbo_err_code_e                           wr_final_code_s3;

  logic          [               FN_W-1:0] wr_fn_s4;
  logic          [              QID_W-1:0] wr_queue_s4;
  logic          [             QPTR_W-1:0] wr_value_s4;
  logic          [                   31:0] wr_info_s4;
  logic          [                   31:0] wr_info_s3;
  mbo_err_code_e                           wr_code_s4;
  logic                                    wr_update_s4;
  logic          [            ENTRY_W-1:0] wr_entry_s4;

  mbo_err_rec_t                            err_record_s4;
  logic                                    err_push_s4;
  logic                                    err_fifo_ready;
  // verilator lint_off UNUSEDSIGNAL
  // The record buffer count is not needed.
  logic          [$clog2(ERR_DEPTH+1)-1:0] err_fifo_count;
  // verilator lint_on UNUSEDSIGNAL

  // Keep CC and forwarded accesses behind older doorbells
  assign wr_pipe_empty = !wr_valid_s2 && !wr_valid_s3 && !wr_valid_s4;

  // Move the write to the doorbell lookup
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_s2  <= 1'b0;
      wr_lookup_s2 <= 1'b0;
    end else begin
      wr_valid_s2  <= wr_leave_s1;
      wr_lookup_s2 <= wr_leave_s1 && wr_lookup_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_leave_s1) begin
      wr_fn_s2    <= wr_fn_s1;
      wr_queue_s2 <= wr_queue_s1;
      wr_is_cq_s2 <= wr_db_is_cq_s1;
      wr_data_s2  <= wr_data_s1;
      wr_addr_s2  <= wr_addr_s1;
      wr_strb_s2  <= wr_strb_s1;
      wr_resp_s2  <= wr_resp_s1;
      wr_code_s2  <= wr_code_s1;
      wr_entry_s2 <= ENTRY_W'({wr_db_gq_s1, wr_db_is_cq_s1});
    end
  end

  // Register queue sizes from the context store
  // The size write decodes one of every doorbell entry and meets the drain compares, so it starts
  // from a flop here rather than from the context store's output mux.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qinfo_valid_s1 <= 1'b0;
    end else begin
      qinfo_valid_s1 <= qctx_regs_qinfo_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (qctx_regs_qinfo_valid) begin
      qinfo_s1 <= qctx_regs_qinfo;
    end
  end

  mbo_regs_db #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_db (
      .clk              (clk),
      .rst_n            (rst_n),
      .lookup_valid_s2  (wr_lookup_s2),
      .lookup_entry_s2  (wr_entry_s2),
      .lookup_exists_s3 (db_exists_s3),
      .lookup_size_m1_s3(db_size_m1_s3),
      .update_valid_s4  (wr_update_s4),
      .update_entry_s4  (wr_entry_s4),
      .update_value_s4  (wr_value_s4),
      .qinfo_valid      (qinfo_valid_s1),
      .qinfo            (qinfo_s1),
      .commit_valid     (regs_qctx_commit_valid),
      .commit_ready     (qctx_regs_commit_ready),
      .commit           (regs_qctx_commit)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_s3  <= 1'b0;
      wr_lookup_s3 <= 1'b0;
    end else begin
      wr_valid_s3  <= wr_valid_s2;
      wr_lookup_s3 <= wr_lookup_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_valid_s2) begin
      wr_fn_s3    <= wr_fn_s2;
      wr_queue_s3 <= wr_queue_s2;
      wr_is_cq_s3 <= wr_is_cq_s2;
      wr_data_s3  <= wr_data_s2;
      wr_addr_s3  <= wr_addr_s2;
      wr_strb_s3  <= wr_strb_s2;
      wr_resp_s3  <= wr_resp_s2;
      wr_code_s3  <= wr_code_s2;
      wr_entry_s3 <= wr_entry_s2;
    end
  end

  // Check existence and value
  always_comb begin
    wr_final_code_s3 = wr_code_s3;
    if (wr_lookup_s3) begin
      if (!db_exists_s3) begin
        wr_final_code_s3 = ERR_DB_DELETED;
      end else if ((wr_data_s3[BAR_DATA_W-1:QPTR_W] != '0)
          || (wr_data_s3[QPTR_W-1:0] > db_size_m1_s3)) begin
        wr_final_code_s3 = ERR_DB_VALUE;
      end
    end
  end

  // Form the record info
  assign wr_info_s3 = (wr_code_s3 == ERR_BAR_ACCESS) ? {12'd0, wr_strb_s3, 2'd0, wr_addr_s3}
      : {wr_is_cq_s3, wr_data_s3[BAR_DATA_W-2:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_s4  <= 1'b0;
      wr_update_s4 <= 1'b0;
    end else begin
      wr_valid_s4  <= wr_valid_s3;
      wr_update_s4 <= wr_lookup_s3 && (wr_final_code_s3 == ERR_NONE);
    end
  end

  always_ff @(posedge clk) begin
    if (wr_valid_s3) begin
      wr_fn_s4    <= wr_fn_s3;
      wr_queue_s4 <= wr_queue_s3;
      wr_value_s4 <= wr_data_s3[QPTR_W-1:0];
      wr_info_s4  <= wr_info_s3;
      wr_resp_s4  <= wr_resp_s3;
      wr_code_s4  <= wr_final_code_s3;
      wr_entry_s4 <= wr_entry_s3;
    end
  end

  // Build the doorbell error record
  always_comb begin
    err_record_s4           = '0;
    err_record_s4.code      = wr_code_s4;
    err_record_s4.fn        = wr_fn_s4;
    err_record_s4.qid       = wr_queue_s4;
    err_record_s4.info      = wr_info_s4;
    err_record_s4.tag_valid = 1'b0;
  end

  assign err_push_s4 = wr_valid_s4 && (wr_code_s4 != ERR_NONE);

  // Queue tagless records locally
  // The write path never waits for the error stream. A record that finds this FIFO full is
  // dropped here and reported on regs_err_drop for the overflow count.
  mbo_fifo #(
      .WIDTH($bits(mbo_err_rec_t)),
      .DEPTH(ERR_DEPTH)
  ) u_err_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (err_push_s4),
      .in_ready (err_fifo_ready),
      .in_data  (err_record_s4),
      .out_valid(regs_err_valid),
      .out_ready(err_regs_ready),
      .out_data (regs_err_record),
      .count    (err_fifo_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_err_drop <= 1'b0;
    end else begin
      regs_err_drop <= err_push_s4 && !err_fifo_ready;
    end
  end

endmodule
