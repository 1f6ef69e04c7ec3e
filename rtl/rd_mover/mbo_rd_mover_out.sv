// Read mover realignment and output

module mbo_rd_mover_out
  import mbo_pkg::*;
  import mbo_rd_mover_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Drained beats
    input  rd_item_t               drain_out_item_s0,
    input  logic     [HDATA_W-1:0] slot_out_data_d1,
    output logic                   out_drain_room_s0,

    // H2D stream
    output logic               h2d_tvalid,
    input  logic               h2d_tready,
    output logic [HDATA_W-1:0] h2d_tdata,
    output logic [HSTRB_W-1:0] h2d_tkeep,
    output logic               h2d_tlast,
    output logic [  TAG_W-1:0] h2d_tid,
    output logic               h2d_tuser
);

  rd_item_t                        item_d1;
  rd_item_t                        item_d2;
  logic     [         HDATA_W-1:0] data_d2;
  logic     [         HDATA_W-1:0] source_d2;
  logic     [         HDATA_W-1:0] carry;
  logic     [         HDATA_W-1:0] merged_d2;
  rd_beat_t                        beat_d2;
  logic     [OUT_FIFO_COUNT_W-1:0] out_count;
  rd_beat_t                        out_beat;
  // verilator lint_off UNUSEDSIGNAL
  // The output FIFO ready is only watched by the bound assertions.
  logic                            out_in_ready;
  // verilator lint_on UNUSEDSIGNAL

  // Rotate a beat down by whole dwords
  function automatic logic [HDATA_W-1:0] rotate_dwords(input logic [HDATA_W-1:0] data,
                                                       input logic [ROT_W-1:0] rot);
    logic [HDATA_W-1:0] rotated;
    for (int i = 0; i < DWORDS; i++) begin
      rotated[32*i+:32] = data[32*((i+int'(rot))%DWORDS)+:32];
    end
    return rotated;
  endfunction

  // Leave room for the beats already in the pipeline
  assign out_drain_room_s0 = OUT_FIFO_COUNT_W'(out_count + OUT_FIFO_COUNT_W'(item_d1.valid) +
      OUT_FIFO_COUNT_W'(item_d2.valid)) < OUT_FIFO_COUNT_W'(OUT_DEPTH);

  // Register the drain pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_d1 <= '0;
      item_d2 <= '0;
    end else begin
      item_d1 <= drain_out_item_s0;
      item_d2 <= item_d1;
    end
  end

  always_ff @(posedge clk) begin
    if (item_d1.read) begin
      data_d2 <= slot_out_data_d1;
    end
  end

  // Rotate to stream order and merge with the carry
  assign source_d2 = (item_d2.read && !item_d2.error) ? rotate_dwords(data_d2, item_d2.rot) : '0;

  always_comb begin
    for (int i = 0; i < DWORDS; i++) begin
      if (item_d2.rot != '0 && i < DWORDS - int'(item_d2.rot)) begin
        merged_d2[32*i+:32] = carry[32*i+:32];
      end else begin
        merged_d2[32*i+:32] = source_d2[32*i+:32];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (item_d2.valid) begin
      carry <= source_d2;
    end
  end

  always_comb begin
    beat_d2      = '0;
    beat_d2.data = item_d2.error ? '0 : merged_d2;
    beat_d2.keep = '1;
    if (item_d2.last && item_d2.tail_bytes != '0) begin
      beat_d2.keep = HSTRB_W'((HSTRB_W + 1)'(1) << item_d2.tail_bytes) - 1'b1;
    end
    beat_d2.last = item_d2.last;
    beat_d2.tid  = item_d2.tag;
    beat_d2.user = item_d2.error;
  end

  // Queue stream beats
  mbo_fifo #(
      .WIDTH($bits(rd_beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (item_d2.valid && item_d2.emits),
      .in_ready (out_in_ready),
      .in_data  (beat_d2),
      .out_valid(h2d_tvalid),
      .out_ready(h2d_tready),
      .out_data (out_beat),
      .count    (out_count)
  );

  assign h2d_tdata = out_beat.data;
  assign h2d_tkeep = out_beat.keep;
  assign h2d_tlast = out_beat.last;
  assign h2d_tid   = out_beat.tid;
  assign h2d_tuser = out_beat.user;

endmodule
