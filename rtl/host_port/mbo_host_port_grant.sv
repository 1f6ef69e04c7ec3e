// Host port address grant

module mbo_host_port_grant
  import mbo_pkg::*;
  import mbo_host_port_pkg::*;
#(
    parameter int NUM_FUNCS = PF_FUNCS,
    parameter bit STOPS     = 1'b0
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic         [  CLIENTS-1:0] client_valid,
    output logic         [  CLIENTS-1:0] client_ready,
    input  mbo_ax_t      [  CLIENTS-1:0] client_ax,
    input  logic                         low_stopped,
    input  logic         [MAX_FUNCS-1:0] cfg_bus_master_en,
    input  logic         [MAX_FUNCS-1:0] bus_master_en_next,
    input  logic                         send_ready,
    input  logic                         block_ready,
    input  logic                         cancel_valid,
    input  logic                         cancel_record,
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
    output logic                         block_quiet,
    output logic         [ CLIENT_W-1:0] grant_index,
    output mbo_ax_t                      pick,
    output logic                         err_valid,
    input  logic                         err_ready,
    output mbo_err_rec_t                 err_record
);

  localparam int BLOCKED_COUNT_W = $clog2(BLOCKED_DEPTH + 1);

  // Mark the positions above the lowest set bit
  function automatic logic [CLIENTS-1:0] above_lowest(input logic [CLIENTS-1:0] bits);
    logic [CLIENTS-1:0] result;
    result = '0;
    for (int i = 1; i < CLIENTS; i++) begin
      result[i] = result[i-1] | bits[i-1];
    end
    return result;
  endfunction

  logic [            CLIENTS-1:0] enabled;
  logic [            CLIENTS-1:0] sendable;
  logic [            CLIENTS-1:0] enabled_s1;
  logic [            CLIENTS-1:0] known_s1;
  logic [            CLIENTS-1:0] request;
  logic [            CLIENTS-1:0] grant;
  logic [            CLIENTS-1:0] ready_mask_n;
  logic [            CLIENTS-1:0] ready_masked;
  logic                           ready_above;
  logic [            CLIENTS-1:0] ready_first;
  logic [            CLIENTS-1:0] id_ok;
  logic [              HID_W-1:0] id_key           [CLIENTS];
  logic                           quiet_ready;
  logic                           loud_ready;
  logic [    BLOCKED_COUNT_W-1:0] id_blocked       [NUM_IDS];
  logic [            NUM_IDS-1:0] id_open;
  logic                           err_in_ready;
  logic [$clog2(ERR_DEPTH+1)-1:0] unused_err_count;
  logic                           blocked_new;
  logic [              HID_W-1:0] blocked_id;
  logic [               FN_W-1:0] blocked_fn;
  logic [                   31:0] blocked_addr_low;
  logic                           record_new;

  // Reduce the ID state to one bit per ID
  always_comb begin
    for (int id = 0; id < NUM_IDS; id++) begin
      id_open[id] = !id_full[id] && (id_blocked[id] == '0);
    end
  end

  // Look up the ID state of each client
  // The upper clients own eight IDs each, so only the low bits of their IDs are decoded.
  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      if (c == int'(CLIENT_LOW)) begin
        id_key[c] = client_ax[c].id;
      end else begin
        id_key[c] = HID_W'(client_base_of(CLIENT_W'(c))) |
            HID_W'(client_ax[c].id[CLIENT_SPAN_W-1:0]);
      end
      id_ok[c] = id_open[id_key[c]];
    end
  end

  // Register the enable of each offered address
  // A client holds its address until it is taken, so an address that waited a cycle is
  // qualified by these flops and the enable select stays off the path to ready. A new
  // address is granted only when both the sent and the blocked path have room.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enabled_s1 <= '0;
      known_s1   <= '0;
    end else begin
      for (int c = 0; c < CLIENTS; c++) begin
        enabled_s1[c] <= bus_master_en_next[(NUM_FUNCS>1)?client_ax[c].fn : '0];
        known_s1[c]   <= client_valid[c] && !grant[c];
      end
    end
  end

  // Qualify each client
  // The stop of a read is known only after the grant, so a client that can be stopped also
  // needs room in the blocked queue to be sent. A stopped read of an enabled function is
  // answered inside without a record.
  assign loud_ready  = block_ready && err_in_ready;
  assign quiet_ready = block_ready || !STOPS;

  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      if (!known_s1[c]) begin
        request[c] = client_valid[c] && send_ready && id_ok[c] && loud_ready;
      end else if (!enabled_s1[c]) begin
        request[c] = client_valid[c] && loud_ready;
      end else if (c == int'(CLIENT_LOW)) begin
        request[c] = client_valid[c] && send_ready && id_ok[c] && quiet_ready;
      end else begin
        request[c] = client_valid[c] && send_ready && id_ok[c];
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
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(take)
  );

  // Copy the arbiter for the ready outputs
  // The address select puts one gate per address bit on the grant, and the buffers for that
  // load would sit on the ready outputs. The copy keeps its pointer inverted, so synthesis
  // cannot merge it with the arbiter, and its grant drives nothing but ready.
  assign ready_masked = request & ~ready_mask_n;
  assign ready_above  = ready_masked != '0;
  assign ready_first  = ready_above ? ready_masked : request;
  assign client_ready = ready_first & ~above_lowest(ready_first);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_mask_n <= '0;
    end else if (request != '0) begin
      ready_mask_n <= ~above_lowest(client_ready);
    end
  end

  // Sort the grant into sent and blocked
  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      enabled[c]  = cfg_bus_master_en[(NUM_FUNCS>1)?client_ax[c].fn : '0];
      sendable[c] = enabled[c] && !(c == int'(CLIENT_LOW) && low_stopped);
    end
  end

  assign pick             = client_ax[grant_index];
  assign send             = take && sendable[grant_index];
  assign block            = take && !sendable[grant_index];
  assign block_quiet      = block && enabled[grant_index];

  // Take blocks from the grant or from a cancelled held address
  // The caller lets a grant be blocked only while no held address can be cancelled, so the
  // two never meet.
  assign blocked_new      = block || cancel_valid;
  assign record_new       = (block && !block_quiet) || (cancel_valid && cancel_record);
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
      .in_valid (record_new),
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
