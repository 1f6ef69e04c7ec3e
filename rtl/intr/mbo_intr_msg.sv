// MSI-X message writer

module mbo_intr_msg
  import mbo_pkg::*;
  import mbo_intr_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       reserve,
    output logic                       credit,
    input  logic                       send_valid,
    input  mbo_intr_msg_t              send_msg,
    input  mbo_intr_entry_t            send_entry,
    output logic                       intr_hport_aw_valid,
    input  logic                       hport_intr_aw_ready,
    output mbo_ax_t                    intr_hport_aw,
    output logic                       intr_hport_w_valid,
    input  logic                       hport_intr_w_ready,
    output mbo_w_t                     intr_hport_w,
    input  logic                       hport_intr_b_valid,
    input  mbo_b_t                     hport_intr_b,
    output logic                       done_valid,
    output logic            [FN_W-1:0] done_fn,
    output logic                       msg_err_valid,
    input  logic                       msg_err_ready,
    output mbo_err_rec_t               msg_err_record
);

  localparam int LANE_W = $clog2(HBEAT_BYTES / 4);
  localparam int DWORDS_PER_BEAT = HBEAT_BYTES / 4;

  typedef struct packed {
    logic [31:0]       data;
    logic [LANE_W-1:0] lane;
  } msg_data_t;

  logic          [    MSG_IDS-1:0] id_busy;
  logic          [   MSG_ID_W-1:0] id_free;
  mbo_intr_msg_t                   id_msg          [MSG_IDS];
  logic          [   MSG_ID_W-1:0] b_index;
  logic          [MSG_COUNT_W-1:0] reserved;
  logic          [MSG_COUNT_W-1:0] err_count;
  logic                            err_push;
  mbo_err_rec_t                    err_in;
  mbo_ax_t                         aw_in;
  msg_data_t                       w_in;
  msg_data_t                       w_out;
  // verilator lint_off UNUSEDSIGNAL
  // The queue room flags are read only by the bound checker.
  logic                            aw_room;
  logic                            w_room;
  logic                            err_room;
  // verilator lint_on UNUSEDSIGNAL
  logic          [MSG_COUNT_W-1:0] unused_aw_count;
  logic          [MSG_COUNT_W-1:0] unused_w_count;

  // Reserve an ID, an output slot and an error slot per message
  // The error FIFO holds one slot per reserved message, so a failed write always finds room.
  assign credit = (reserved + err_count) < MSG_COUNT_W'(MSG_IDS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved <= '0;
    end else if (reserve != hport_intr_b_valid) begin
      reserved <= reserve ? reserved + 1'b1 : reserved - 1'b1;
    end
  end

  // Allocate the lowest free ID
  always_comb begin
    id_free = '0;
    for (int i = MSG_IDS - 1; i >= 0; i--) begin
      if (!id_busy[i]) begin
        id_free = MSG_ID_W'(i);
      end
    end
  end

  assign b_index = MSG_ID_W'(hport_intr_b.id - HID_W'(ID_INTR_BASE));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_busy <= '0;
    end else begin
      for (int i = 0; i < MSG_IDS; i++) begin
        if (send_valid && id_free == MSG_ID_W'(i)) begin
          id_busy[i] <= 1'b1;
        end else if (hport_intr_b_valid && b_index == MSG_ID_W'(i)) begin
          id_busy[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (send_valid) begin
      id_msg[id_free] <= send_msg;
    end
  end

  // Queue the address and the data dword
  assign aw_in = '{
          id: HID_W'(ID_INTR_BASE) + HID_W'(id_free),
          addr: {send_entry.addr_hi, send_entry.addr_lo},
          len: '0,
          fn: send_msg.fn
      };
  assign w_in = '{data: send_entry.data, lane: send_entry.addr_lo[2+:LANE_W]};

  mbo_fifo #(
      .WIDTH($bits(mbo_ax_t)),
      .DEPTH(MSG_IDS)
  ) u_aw (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (send_valid),
      .in_ready (aw_room),
      .in_data  (aw_in),
      .out_valid(intr_hport_aw_valid),
      .out_ready(hport_intr_aw_ready),
      .out_data (intr_hport_aw),
      .count    (unused_aw_count)
  );

  mbo_fifo #(
      .WIDTH($bits(msg_data_t)),
      .DEPTH(MSG_IDS)
  ) u_w (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (send_valid),
      .in_ready (w_room),
      .in_data  (w_in),
      .out_valid(intr_hport_w_valid),
      .out_ready(hport_intr_w_ready),
      .out_data (w_out),
      .count    (unused_w_count)
  );

  // Place the dword in its lane
  always_comb begin
    intr_hport_w.data = {DWORDS_PER_BEAT{w_out.data}};
    intr_hport_w.strb = '0;
    intr_hport_w.last = 1'b1;
    for (int lane = 0; lane < DWORDS_PER_BEAT; lane++) begin
      if (w_out.lane == LANE_W'(lane)) begin
        intr_hport_w.strb[4*lane+:4] = 4'hF;
      end
    end
  end

  // Retire messages at their response
  assign done_valid = hport_intr_b_valid;
  assign done_fn    = id_msg[b_index].fn;
  assign err_push   = hport_intr_b_valid && (hport_intr_b.resp != RESP_OKAY);

  always_comb begin
    err_in      = '0;
    err_in.code = ERR_MSIX_WRITE;
    err_in.fn   = id_msg[b_index].fn;
    err_in.info = 32'(id_msg[b_index].vector);
  end

  mbo_fifo #(
      .WIDTH(ERR_REC_W),
      .DEPTH(MSG_IDS)
  ) u_err (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (err_push),
      .in_ready (err_room),
      .in_data  (err_in),
      .out_valid(msg_err_valid),
      .out_ready(msg_err_ready),
      .out_data (msg_err_record),
      .count    (err_count)
  );

endmodule
