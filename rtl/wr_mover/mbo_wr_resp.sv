// Write mover responses and records

module mbo_wr_resp
  import mbo_pkg::*;
#(
    localparam int WR_IDS  = ID_WR_NUM,
    localparam int WR_ID_W = $clog2(WR_IDS)
) (
    input logic clk,
    input logic rst_n,

    // Write ID allocation
    input  logic                          id_alloc,
    input  logic [  TAG_W-1:0]            id_alloc_tag,
    input  logic [   FN_W-1:0]            id_alloc_fn,
    output logic                          id_available,
    output logic [WR_ID_W-1:0]            id_next,
    output logic [ WR_IDS-1:0]            id_busy,
    output logic [ WR_IDS-1:0][TAG_W-1:0] id_tag,
    output logic [ WR_IDS-1:0]            id_release,

    // Host write responses
    input  logic             hport_wr_b_valid,
    input  mbo_b_t           hport_wr_b,
    output logic             record_write_valid,
    output logic [TAG_W-1:0] record_write_tag,

    // Completion engine
    output logic          wr_cpl_derr_valid,
    input  logic          cpl_wr_derr_ready,
    output mbo_data_err_t wr_cpl_derr,

    // Records of the request engine
    input  logic         req_err_out_valid,
    output logic         req_err_out_ready,
    input  mbo_err_rec_t req_err_out,

    // Error records
    output logic         wr_err_valid,
    input  logic         err_wr_ready,
    output mbo_err_rec_t wr_err_record
);

  logic         [ WR_IDS-1:0] id_error;
  logic         [ WR_IDS-1:0] id_derr_todo;
  logic         [ WR_IDS-1:0] id_record_todo;
  logic         [   FN_W-1:0] id_fn           [WR_IDS];
  logic         [WR_ID_W-1:0] b_index;
  logic                       b_error;
  logic                       derr_out_valid;
  logic         [WR_ID_W-1:0] derr_out_id;
  logic                       derr_pick_valid;
  logic         [WR_ID_W-1:0] derr_pick_id;
  logic                       brec_valid;
  logic         [WR_ID_W-1:0] brec_id;
  logic                       brec_pick_valid;
  logic         [WR_ID_W-1:0] brec_pick_id;
  logic                       brec_take;
  logic                       derr_take;
  logic                       err_out_valid;
  mbo_err_rec_t               err_out;
  logic                       err_out_load;
  logic                       b_error_q;
  logic         [WR_ID_W-1:0] b_index_q;
  logic                       derr_load;
  logic                       brec_load;
  logic                       queue_first;

  // Pick the lowest free write ID
  always_comb begin
    id_available = 1'b0;
    id_next      = '0;
    for (int i = WR_IDS - 1; i >= 0; i--) begin
      if (!id_busy[i]) begin
        id_available = 1'b1;
        id_next      = WR_ID_W'(i);
      end
    end
  end

  assign b_index = WR_ID_W'(hport_wr_b.id - HID_W'(ID_WR_BASE));
  assign b_error = hport_wr_b_valid && hport_wr_b.resp != RESP_OKAY;

  // Free IDs at B, or once both error reports are taken
  always_comb begin
    for (int i = 0; i < WR_IDS; i++) begin
      id_release[i] = id_busy[i] && ((hport_wr_b_valid && !b_error && b_index == WR_ID_W'(i)) ||
          (id_error[i] && !id_derr_todo[i] && !id_record_todo[i]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_busy        <= '0;
      id_error       <= '0;
      id_derr_todo   <= '0;
      id_record_todo <= '0;
    end else begin
      for (int i = 0; i < WR_IDS; i++) begin
        if (id_alloc && id_next == WR_ID_W'(i)) begin
          id_busy[i] <= 1'b1;
        end else if (id_release[i]) begin
          id_busy[i]  <= 1'b0;
          id_error[i] <= 1'b0;
        end
        if (b_error && b_index == WR_ID_W'(i)) begin
          id_error[i]       <= 1'b1;
          id_derr_todo[i]   <= 1'b1;
          id_record_todo[i] <= 1'b1;
        end else begin
          if (derr_take && derr_out_id == WR_ID_W'(i)) begin
            id_derr_todo[i] <= 1'b0;
          end
          if (brec_take && brec_id == WR_ID_W'(i)) begin
            id_record_todo[i] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (id_alloc) begin
      id_tag[id_next] <= id_alloc_tag;
      id_fn[id_next]  <= id_alloc_fn;
    end
  end

  // Tell the drain which tag a B error will report
  // The ID keeps its tag until the record is loaded, so the tag can be read a cycle late.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_error_q <= 1'b0;
      b_index_q <= '0;
    end else begin
      b_error_q <= b_error;
      b_index_q <= b_index;
    end
  end

  assign record_write_valid = b_error_q;
  assign record_write_tag   = id_tag[b_index_q];

  // Pick the IDs owing reports in turn
  // A fixed order would let busy low IDs hold back the report of a high ID, and with it the
  // drain of that ID's tag, for as long as errors keep coming.
  assign derr_load = !derr_out_valid && derr_pick_valid;
  assign brec_load = !brec_valid && brec_pick_valid;

  mbo_rr_arb #(
      .N(WR_IDS)
  ) u_derr_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (id_derr_todo),
      .advance    (derr_load),
      /* verilator lint_off PINCONNECTEMPTY */
      .grant      (),
      /* verilator lint_on PINCONNECTEMPTY */
      .grant_index(derr_pick_id),
      .grant_valid(derr_pick_valid)
  );

  mbo_rr_arb #(
      .N(WR_IDS)
  ) u_brec_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (id_record_todo),
      .advance    (brec_load),
      /* verilator lint_off PINCONNECTEMPTY */
      .grant      (),
      /* verilator lint_on PINCONNECTEMPTY */
      .grant_index(brec_pick_id),
      .grant_valid(brec_pick_valid)
  );

  assign derr_take = derr_out_valid && cpl_wr_derr_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      derr_out_valid <= 1'b0;
      derr_out_id    <= '0;
    end else if (derr_load) begin
      derr_out_valid <= 1'b1;
      derr_out_id    <= derr_pick_id;
    end else if (derr_take) begin
      derr_out_valid <= 1'b0;
    end
  end

  assign wr_cpl_derr_valid = derr_out_valid;
  assign wr_cpl_derr       = '{tag: id_tag[derr_out_id], kind: DERR_TRANSFER};

  // Latch a B error ID for the record path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      brec_valid <= 1'b0;
      brec_id    <= '0;
    end else if (brec_load) begin
      brec_valid <= 1'b1;
      brec_id    <= brec_pick_id;
    end else if (brec_take) begin
      brec_valid <= 1'b0;
    end
  end

  // Load the output register, taking turns when both kinds wait
  // Write errors alone could keep the queued records of the request engine waiting.
  assign err_out_load      = !err_out_valid || err_wr_ready;
  assign brec_take         = err_out_load && brec_valid && !(queue_first && req_err_out_valid);
  assign req_err_out_ready = err_out_load && !brec_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_first <= 1'b0;
    end else if (err_out_load && brec_valid && req_err_out_valid) begin
      queue_first <= !queue_first;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_out_valid <= 1'b0;
      err_out       <= '0;
    end else if (err_out_load) begin
      err_out_valid <= brec_valid || req_err_out_valid;
      if (brec_take) begin
        err_out <= '{
            code: ERR_DATA_WRITE,
            fn: id_fn[brec_id],
            qid: '0,
            tag: id_tag[brec_id],
            info: 32'(id_tag[brec_id]),
            tag_valid: 1'b1
        };
      end else if (req_err_out_valid) begin
        err_out <= req_err_out;
      end
    end
  end

  assign wr_err_valid  = err_out_valid;
  assign wr_err_record = err_out;

endmodule
