// PRP walker translation queue

module mbo_prp_walk_queue
  import mbo_pkg::*;
  import mbo_prp_walk_pkg::*;
#(
    parameter int DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    // Translations from the context pipeline
    input  logic                                   push_valid,
    input  mbo_walk_xlat_t                         push_xlat,
    output logic           [$clog2(DEPTH + 1)-1:0] count,

    // Entry lookup at the head
    output logic [ LIST_SLOT_W-1:0] lookup_next_slot,
    output logic                    lookup_valid,
    output logic [ LIST_SLOT_W-1:0] lookup_slot,
    output logic [  WALK_GEN_W-1:0] lookup_gen,
    output logic [WALK_ENTRY_W-1:0] lookup_entry,
    input  logic                    lookup_go,
    input  logic [             1:0] lookup_status,
    input  logic [             1:0] lookup_lane,
    input  logic [     HDATA_W-1:0] lookup_rdata,

    // Answers to the movers
    output logic           walk_rd_rsp_valid,
    output mbo_chunk_rsp_t walk_rd_rsp,
    output logic           walk_wr_rsp_valid,
    output mbo_chunk_rsp_t walk_wr_rsp
);

  localparam int XLAT_W = $bits(mbo_walk_xlat_t);

  // verilator lint_off UNUSEDSIGNAL
  // The queue has room by construction, because requests are taken only against free entries.
  logic                         queue_in_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic                         queue_out_valid;
  logic                         queue_pop;
  mbo_walk_xlat_t               queue_out;
  logic                         head_valid;
  mbo_walk_xlat_t               head;
  logic                         head_go;
  logic                         head_load;
  logic                         done_valid_s1;
  // verilator lint_off UNUSEDSIGNAL
  // The lookup fields are spent once the translation is resolved.
  mbo_walk_xlat_t               done_s1;
  // verilator lint_on UNUSEDSIGNAL
  logic           [        1:0] done_status_s1;
  logic           [HADDR_W-1:0] entry_value_s1;
  mbo_chunk_rsp_t               rsp_out;
  logic                         rsp_valid_out;
  logic                         rsp_to_wr_out;

  // Queue translations in request order
  mbo_fifo #(
      .WIDTH(XLAT_W),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_valid),
      .in_ready (queue_in_ready),
      .in_data  (push_xlat),
      .out_valid(queue_out_valid),
      .out_ready(queue_pop),
      .out_data (queue_out),
      .count    (count)
  );

  // Hold the queue head until its list entry is resident
  assign head_load = !head_valid || head_go;
  assign queue_pop = queue_out_valid && head_load;
  assign lookup_next_slot = head_load ? queue_out.slot : head.slot;
  assign head_go = head_valid && (!head.lookup || lookup_go);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
    end else if (head_load) begin
      head_valid <= queue_out_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      head <= queue_out;
    end
  end

  // Register the resolved translation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_s1 <= 1'b0;
    end else begin
      done_valid_s1 <= head_go;
    end
  end

  always_ff @(posedge clk) begin
    if (head_go) begin
      done_s1        <= head;
      done_status_s1 <= head.lookup ? lookup_status : head.rsp.status;
    end
  end

  // Take the entry from the cache line
  always_comb begin
    entry_value_s1 = lookup_rdata[lookup_lane*64+:64];
  end

  always_comb begin
    rsp_out = done_s1.rsp;
    if (done_s1.lookup) begin
      rsp_out.status = done_status_s1;
      if (done_status_s1 == CHUNK_OK) begin
        rsp_out.addr = done_s1.rsp.addr | entry_value_s1;
      end else begin
        rsp_out.length = '0;
        rsp_out.last   = 1'b0;
      end
    end
  end

  // Answer the movers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_out <= 1'b0;
    end else begin
      rsp_valid_out <= done_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (done_valid_s1) begin
      rsp_to_wr_out <= done_s1.to_wr;
      walk_rd_rsp   <= rsp_out;
    end
  end

  assign walk_rd_rsp_valid = rsp_valid_out && !rsp_to_wr_out;
  assign walk_wr_rsp_valid = rsp_valid_out && rsp_to_wr_out;
  assign walk_wr_rsp       = walk_rd_rsp;

  // Drive the lookup
  assign lookup_valid      = head_valid && head.lookup;
  assign lookup_slot       = head.slot;
  assign lookup_gen        = head.gen;
  assign lookup_entry      = head.entry;

endmodule
