// Host port address grant

module mbo_host_port_grant
  import mbo_pkg::*;
  import mbo_host_port_pkg::*;
#(
    parameter int NUM_FUNCS = PF_FUNCS
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic         [  CLIENTS-1:0] client_valid,
    output logic         [  CLIENTS-1:0] client_ready,
    input  mbo_ax_t      [  CLIENTS-1:0] client_ax,
    input  logic         [MAX_FUNCS-1:0] cfg_bus_master_en,
    input  logic                         send_ready,
    input  logic                         block_ready,
    input  logic                         cancel_valid,
    input  logic         [    HID_W-1:0] cancel_id,
    input  logic         [     FN_W-1:0] cancel_fn,
    input  logic         [         31:0] cancel_addr_low,
    output logic                         err_room,
    input  logic         [  NUM_IDS-1:0] id_full,
    input  logic                         unblock_valid,
    input  logic         [    HID_W-1:0] unblock_id,
    output logic                         take,
    output logic                         send,
    output logic                         block,
    output logic         [ CLIENT_W-1:0] grant_index,
    output mbo_ax_t                      pick,
    output logic                         err_valid,
    input  logic                         err_ready,
    output mbo_err_rec_t                 err_record
);

  localparam int BLOCKED_COUNT_W = $clog2(BLOCKED_DEPTH + 1);

  logic [            CLIENTS-1:0] enabled;
  logic [            CLIENTS-1:0] request;
  logic [    BLOCKED_COUNT_W-1:0] id_blocked       [NUM_IDS];
  logic [            NUM_IDS-1:0] id_open;
  logic                           err_in_ready;
  logic [$clog2(ERR_DEPTH+1)-1:0] unused_err_count;
  logic                           blocked_new;
  logic [              HID_W-1:0] blocked_id;
  logic [               FN_W-1:0] blocked_fn;
  logic [                   31:0] blocked_addr_low;

  // Qualify each client by its function and ID state
  // The ID state is reduced to one bit per ID ahead of the select, because the client ID to
  // ready path is the longest of the unit.
  always_comb begin
    for (int id = 0; id < NUM_IDS; id++) begin
      id_open[id] = !id_full[id] && (id_blocked[id] == '0);
    end
  end

  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      enabled[c] = cfg_bus_master_en[(NUM_FUNCS>1)?client_ax[c].fn : '0];
      if (enabled[c]) begin
        request[c] = client_valid[c] && send_ready && id_open[client_ax[c].id];
      end else begin
        request[c] = client_valid[c] && block_ready && err_in_ready;
      end
    end
  end

  mbo_rr_arb #(
      .N(CLIENTS)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (request),
      .advance    (1'b1),
      .grant      (client_ready),
      .grant_index(grant_index),
      .grant_valid(take)
  );

  assign pick             = client_ax[grant_index];
  assign send             = take && enabled[grant_index];
  assign block            = take && !enabled[grant_index];

  // Take blocks from the grant or from a cancelled held address
  // The caller grants nothing while it holds an address, so the two never meet.
  assign blocked_new      = block || cancel_valid;
  assign blocked_id       = cancel_valid ? cancel_id : pick.id;
  assign blocked_fn       = cancel_valid ? cancel_fn : pick.fn;
  assign blocked_addr_low = cancel_valid ? cancel_addr_low : pick.addr[31:0];
  assign err_room         = err_in_ready;

  // Queue the records of blocked accesses
  mbo_fifo #(
      .WIDTH(ERR_REC_W),
      .DEPTH(ERR_DEPTH)
  ) u_err (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (blocked_new),
      .in_ready (err_in_ready),
      .in_data  (bme_record(blocked_fn, blocked_addr_low)),
      .out_valid(err_valid),
      .out_ready(err_ready),
      .out_data (err_record),
      .count    (unused_err_count)
  );

  // Count blocked accesses per ID
  // A real access is held back while its ID has a blocked one pending, and the internal
  // answer waits until the ID has no real access left, so answers stay in order per ID.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int id = 0; id < NUM_IDS; id++) begin
        id_blocked[id] <= '0;
      end
    end else begin
      for (int id = 0; id < NUM_IDS; id++) begin
        if ((blocked_new && blocked_id == HID_W'(id)) !=
            (unblock_valid && unblock_id == HID_W'(id))) begin
          id_blocked[id] <= (blocked_new && blocked_id == HID_W'(id)) ? id_blocked[id] + 1'b1
              : id_blocked[id] - 1'b1;
        end
      end
    end
  end

endmodule
