// Host port address channel

module mbo_host_port_addr
  import mbo_pkg::*;
  import mbo_host_port_pkg::*;
#(
    parameter int NUM_FUNCS = PF_FUNCS
) (
    input logic clk,
    input logic rst_n,

    // Client addresses
    input  logic    [  CLIENTS-1:0] client_valid,
    output logic    [  CLIENTS-1:0] client_ready,
    input  mbo_ax_t [  CLIENTS-1:0] client_ax,
    input  logic    [MAX_FUNCS-1:0] cfg_bus_master_en,
    input  logic                    send_room,
    input  logic                    block_ready,
    output logic                    take,
    output logic                    block,
    output logic    [ CLIENT_W-1:0] grant_index,
    output logic    [    HID_W-1:0] pick_id,
    output logic    [   HLEN_W-1:0] pick_len,
    output logic    [     FN_W-1:0] pick_fn,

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

  logic                  send;
  mbo_ax_t               pick;
  logic                  slice_ready;
  mbo_ax_t               slice_out;
  logic    [NUM_IDS-1:0] id_full;
  logic                  real_done_s1;
  logic    [  HID_W-1:0] real_id_s1;
  logic    [   FN_W-1:0] real_fn_s1;
  logic                  internal_done_s1;
  logic    [   FN_W-1:0] internal_fn_s1;

  // Grant client addresses and answer blocked ones
  mbo_host_port_grant #(
      .NUM_FUNCS(NUM_FUNCS)
  ) u_grant (
      .clk              (clk),
      .rst_n            (rst_n),
      .client_valid     (client_valid),
      .client_ready     (client_ready),
      .client_ax        (client_ax),
      .cfg_bus_master_en(cfg_bus_master_en),
      .send_ready       (send_room && slice_ready),
      .block_ready      (block_ready),
      .id_full          (id_full),
      .unblock_valid    (unblock_valid),
      .unblock_id       (unblock_id),
      .take             (take),
      .send             (send),
      .block            (block),
      .grant_index      (grant_index),
      .pick             (pick),
      .err_valid        (err_valid),
      .err_ready        (err_ready),
      .err_record       (err_record)
  );

  // Register the AXI address
  mbo_skid #(
      .WIDTH($bits(mbo_ax_t))
  ) u_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (send),
      .in_ready (slice_ready),
      .in_data  (pick),
      .out_valid(m_axi_axvalid),
      .out_ready(m_axi_axready),
      .out_data (slice_out)
  );

  assign pick_id  = pick.id;
  assign pick_len = pick.len;
  assign pick_fn  = pick.fn;

  assign m_axi_axid    = slice_out.id;
  assign m_axi_axaddr  = slice_out.addr;
  assign m_axi_axlen   = slice_out.len;
  assign m_axi_axsize  = HSIZE_BEAT;
  assign m_axi_axburst = BURST_INCR;
  assign m_axi_axuser  = slice_out.fn;

  // Track real accesses per ID
  mbo_host_port_ids #(
      .NUM_FUNCS(NUM_FUNCS)
  ) u_ids (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(send),
      .push_id   (pick.id),
      .push_fn   (pick.fn),
      .pop_valid (real_done_s1),
      .pop_id    (real_id_s1),
      .pop_fn    (real_fn_s1),
      .id_full   (id_full),
      .id_empty  (id_empty)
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
