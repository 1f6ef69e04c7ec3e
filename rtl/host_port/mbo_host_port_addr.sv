// Host port address channel

module mbo_host_port_addr
  import mbo_pkg::*;
  import mbo_host_port_pkg::*;
#(
    parameter int NUM_FUNCS  = PF_FUNCS,
    parameter bit STOPS      = 1'b0,
    parameter int HELD_DEPTH = 1,
    parameter bit COMMITS    = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Client addresses
    input  logic    [  CLIENTS-1:0] client_valid,
    output logic    [  CLIENTS-1:0] client_ready,
    input  mbo_ax_t [  CLIENTS-1:0] client_ax,
    input  logic    [MAX_FUNCS-1:0] cfg_bus_master_en,
    input  logic    [MAX_FUNCS-1:0] bus_master_en_next,
    input  logic    [ID_RD_NUM-1:0] id_stopped,
    input  logic                    send_room,
    input  logic                    block_ready,
    input  logic                    cancel_room,
    output logic                    take,
    output logic                    block,
    output logic    [ CLIENT_W-1:0] grant_index,
    output logic                    queue_block,
    output logic    [    HID_W-1:0] queue_id,
    output logic    [   HLEN_W-1:0] queue_len,
    output logic    [     FN_W-1:0] queue_fn,
    output logic                    queue_stopped,
    input  logic                    commit,
    output logic                    held_commit,
    output logic                    settle_valid,
    output logic                    settle_cancel,
    output logic                    settle_committed,

    // AXI address
    output logic               m_axi_axvalid,
    input  logic               m_axi_axready,
    output logic [  HID_W-1:0] m_axi_axid,
    output logic [HADDR_W-1:0] m_axi_axaddr,
    output logic [ HLEN_W-1:0] m_axi_axlen,
    output logic [        2:0] m_axi_axsize,
    output logic [        1:0] m_axi_axburst,
    output logic [   FN_W-1:0] m_axi_axuser,

    // Responses from the bus and for blocked accesses
    input  logic                 resp_valid,
    input  logic [    HID_W-1:0] resp_id,
    input  logic                 resp_done,
    output logic                 resp_ready,
    output logic [  CLIENTS-1:0] real_hit,
    input  logic                 unblock_valid,
    input  logic [    HID_W-1:0] unblock_id,
    input  logic [     FN_W-1:0] unblock_fn,
    output logic [  NUM_IDS-1:0] id_empty,
    output logic [MAX_FUNCS-1:0] fn_idle,

    // Error records
    output logic         err_valid,
    input  logic         err_ready,
    output mbo_err_rec_t err_record
);

  localparam int HELD_PTR_W = (HELD_DEPTH > 1) ? $clog2(HELD_DEPTH) : 1;
  localparam int HELD_COUNT_W = $clog2(HELD_DEPTH + 1);

  function automatic logic [HELD_PTR_W-1:0] held_next(input logic [HELD_PTR_W-1:0] pointer);
    return (pointer == HELD_PTR_W'(HELD_DEPTH - 1)) ? '0 : pointer + 1'b1;
  endfunction

  logic                       send;
  mbo_ax_t                    pick;
  logic                       main_valid;
  mbo_ax_t                    main_ax;
  mbo_ax_t                    held_entry       [HELD_DEPTH];
  logic    [  HELD_PTR_W-1:0] held_head;
  logic    [  HELD_PTR_W-1:0] held_tail;
  logic    [HELD_COUNT_W-1:0] held_count;
  logic    [HELD_COUNT_W-1:0] held_count_next;
  logic    [HELD_COUNT_W-1:0] commit_count;
  logic                       held_valid;
  logic                       held_full;
  logic                       held_settled;
  mbo_ax_t                    held_ax;
  logic                       held_bus_en;
  logic                       held_enabled;
  logic                       held_stopped;
  logic                       block_quiet;
  logic    [     NUM_IDS-1:0] stop_of_id;
  logic                       main_load;
  logic                       held_load;
  logic                       held_move;
  logic                       held_pop;
  logic                       cancel;
  logic                       cancel_record;
  logic                       cancel_ready;
  logic                       err_cancel_room;
  logic    [     NUM_IDS-1:0] id_full;
  logic    [     NUM_IDS-1:0] id_busy;
  logic                       real_done_s1;
  logic    [       HID_W-1:0] real_id_s1;
  logic    [        FN_W-1:0] real_fn_s1;
  logic                       internal_done_s1;
  logic    [        FN_W-1:0] internal_fn_s1;

  // Grant client addresses and answer blocked ones
  assign stop_of_id = NUM_IDS'(id_stopped);

  mbo_host_port_grant #(
      .NUM_FUNCS(NUM_FUNCS),
      .STOPS    (STOPS)
  ) u_grant (
      .clk               (clk),
      .rst_n             (rst_n),
      .client_valid      (client_valid),
      .client_ready      (client_ready),
      .client_ax         (client_ax),
      .low_stopped       (STOPS && stop_of_id[client_ax[CLIENT_LOW].id]),
      .cfg_bus_master_en (cfg_bus_master_en),
      .bus_master_en_next(bus_master_en_next),
      .send_ready        (send_room && !held_full),
      .block_ready       (block_ready && held_settled),
      .cancel_valid      (cancel),
      .cancel_record     (cancel_record),
      .cancel_id         (held_ax.id),
      .cancel_fn         (held_ax.fn),
      .cancel_addr_low   (held_ax.addr[31:0]),
      .err_room          (err_cancel_room),
      .id_full           (id_busy),
      .unblock_valid     (unblock_valid),
      .unblock_id        (unblock_id),
      .take              (take),
      .send              (send),
      .block             (block),
      .block_quiet       (block_quiet),
      .grant_index       (grant_index),
      .pick              (pick),
      .err_valid         (err_valid),
      .err_ready         (err_ready),
      .err_record        (err_record)
  );

  // Register the AXI address behind a queue of held entries
  // Held entries go on offer in grant order, and each is checked against the enables and the
  // read stops again on its way. One whose function has lost bus master enable, or a read of a
  // stopped tag, is cancelled into the blocked path. The offered address stays, since AXI does
  // not let it be withdrawn, and so does a committed entry, one whose W beats have begun.
  assign held_valid      = held_count != '0;
  assign held_full       = held_count == HELD_COUNT_W'(HELD_DEPTH);
  assign held_ax         = held_entry[held_head];
  assign held_commit     = commit_count != '0 || (COMMITS && commit);
  assign held_bus_en     = cfg_bus_master_en[(NUM_FUNCS>1)?held_ax.fn : '0];
  assign held_enabled    = held_bus_en || held_commit;
  assign held_stopped    = STOPS && stop_of_id[held_ax.id];
  assign main_load       = !main_valid || m_axi_axready;
  assign held_load       = send && (held_valid || !main_load);
  assign held_move       = held_valid && held_enabled && !held_stopped && main_load;
  assign cancel_record   = !held_enabled;
  assign cancel_ready    = held_enabled ? held_stopped : err_cancel_room;
  assign cancel          = held_valid && cancel_room && cancel_ready;
  assign held_pop        = held_move || cancel;

  assign held_count_next = held_count + HELD_COUNT_W'(held_load) - HELD_COUNT_W'(held_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid <= 1'b0;
      held_head  <= '0;
      held_tail  <= '0;
      held_count <= '0;
    end else begin
      if (main_load) begin
        main_valid <= held_move || (send && !held_valid);
      end
      if (held_load) begin
        held_tail <= held_next(held_tail);
      end
      if (held_pop) begin
        held_head <= held_next(held_head);
      end
      held_count <= held_count_next;
    end
  end

  always_ff @(posedge clk) begin
    if (main_load && (held_move || send)) begin
      main_ax <= held_valid ? held_ax : pick;
    end
    if (held_load) begin
      held_entry[held_tail] <= pick;
    end
  end

  // Count the committed entries at the head of the queue
  // The W side commits entries in grant order, so they are the oldest held ones. A blocked
  // grant waits until every held entry is committed, because a later cancel would put an
  // older access behind it in the blocked path.
  if (COMMITS) begin : g_commit
    logic [HELD_COUNT_W-1:0] commit_count_next;

    assign commit_count_next = commit_count + HELD_COUNT_W'(commit)
        - HELD_COUNT_W'(held_move && held_commit);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        commit_count <= '0;
        held_settled <= 1'b1;
      end else begin
        commit_count <= commit_count_next;
        held_settled <= held_count_next == commit_count_next;
      end
    end
  end else begin : g_no_commit
    logic unused_commit;

    assign unused_commit = commit;
    assign commit_count  = '0;
    assign held_settled  = !held_valid;
  end

  // Hold back a grant whose ID waits in the queue
  // A cancel then always takes back the youngest access of its ID, which keeps the per-ID
  // tracker and the order of answers within the ID.
  if (HELD_DEPTH > 1) begin : g_id_held
    logic [NUM_IDS-1:0] id_held;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        id_held <= '0;
      end else begin
        for (int id = 0; id < NUM_IDS; id++) begin
          if (held_load && pick.id == HID_W'(id)) begin
            id_held[id] <= 1'b1;
          end else if (held_pop && held_ax.id == HID_W'(id)) begin
            id_held[id] <= 1'b0;
          end
        end
      end
    end

    assign id_busy = id_full | id_held;
  end else begin : g_single
    assign id_busy = id_full;
  end

  assign m_axi_axvalid    = main_valid;
  assign m_axi_axid       = main_ax.id;
  assign m_axi_axaddr     = main_ax.addr;
  assign m_axi_axlen      = main_ax.len;
  assign m_axi_axsize     = HSIZE_BEAT;
  assign m_axi_axburst    = BURST_INCR;
  assign m_axi_axuser     = main_ax.fn;

  // Queue grant blocks and cancels alike
  assign queue_block      = block || cancel;
  assign queue_id         = cancel ? held_ax.id : pick.id;
  assign queue_len        = cancel ? held_ax.len : pick.len;
  assign queue_fn         = cancel ? held_ax.fn : pick.fn;
  assign queue_stopped    = cancel ? !cancel_record : block_quiet;

  // Settle each sent address as issued or cancelled, in grant order
  assign settle_valid     = (send && main_load && !held_valid) || held_move || cancel;
  assign settle_cancel    = cancel;
  assign settle_committed = held_move && held_commit;

  // Track real accesses per ID
  mbo_host_port_ids #(
      .NUM_FUNCS(NUM_FUNCS)
  ) u_ids (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid  (send),
      .push_id     (pick.id),
      .push_fn     (pick.fn),
      .cancel_valid(cancel),
      .cancel_id   (held_ax.id),
      .pop_valid   (real_done_s1),
      .pop_id      (real_id_s1),
      .pop_fn      (real_fn_s1),
      .id_full     (id_full),
      .id_empty    (id_empty)
  );

  // Route bus responses by client
  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      real_hit[c] = resp_valid && resp_ready && (client_of(resp_id) == CLIENT_W'(c));
    end
  end

  // Register finished accesses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      real_done_s1     <= 1'b0;
      internal_done_s1 <= 1'b0;
    end else begin
      real_done_s1     <= resp_valid && resp_ready && resp_done;
      internal_done_s1 <= unblock_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (resp_valid) begin
      real_id_s1 <= resp_id;
    end
    if (unblock_valid) begin
      internal_fn_s1 <= unblock_fn;
    end
  end

  // Count outstanding accesses per function
  mbo_fn_count #(
      .NUM_FUNCS(NUM_FUNCS),
      .COUNT_W  (FN_COUNT_W),
      .ADDS     (1),
      .SUBS     (2)
  ) u_fn_count (
      .clk      (clk),
      .rst_n    (rst_n),
      .add_valid(take),
      .add_fn   ('{pick.fn}),
      .sub_valid({internal_done_s1, real_done_s1}),
      .sub_fn   ('{real_fn_s1, internal_fn_s1}),
      .fn_idle  (fn_idle)
  );

  // Hold the response ready high once out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resp_ready <= 1'b0;
    end else begin
      resp_ready <= 1'b1;
    end
  end

endmodule
